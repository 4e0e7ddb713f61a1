The registers occupy the 4 KiB space of the AXI4-Lite port. Every register
is 32 bits wide and word aligned, and the two low address bits are ignored.
Bits not listed in a register's field table are reserved. They read zero, and
writes to them are ignored. Section 3.6 gives the access rules, the byte
strobes and the responses.

The access types are listed in the following table.

====== =====================================================================
Type   Meaning
====== =====================================================================
RO     Read only. A write is ignored and returns OKAY.
RW     Read and write.
W1C    Read, and cleared by writing one. Writing zero has no effect.
WO     Write only. A read returns zero.
====== =====================================================================

4.1 Register map
----------------

The register map is given in the following table. Addresses are byte
addresses, and c in an address is a class number from 0 to 7.

=============== ==================== ====== ============ ==========================================
Address         Name                 Type   Reset        Contents
=============== ==================== ====== ============ ==========================================
0x000           ID                   RO     0x4E4D5400   Block identifier
0x004           VERSION              RO     0x00010000   Register map version 1.0
0x008           BUILD                RO     see 4.2      Build sizes
0x010           CTRL                 RW     0x00000000   Global enable
0x014           STATUS               RO     0x00000000   Walk done and command queue state
0x020           TIME_INC             RW     0x00025A5A   Time increment per cycle
0x024           TIME_LO              RO     0x00000000   Time base bits 31:0, latches the rest
0x028           TIME_MID             RO     0x00000000   Time base bits 63:32, as latched
0x02C           TIME_HI              RO     0x00000000   Time base bits 79:64, as latched
0x030           ERR_STATUS           W1C    0x00000000   Error status
0x034           IRQ_ENABLE           RW     0x00000000   Interrupt enable per error bit
0x040 - 0x054   CMD_ARG0 - CMD_ARG5  RW     0x00000000   Command arguments
0x058           CMD_DOORBELL         WO     0x00000000   Command opcode, queues the command
0x05C           CMD_RESULT           RO     0x00000000   Oldest command result, removed by the read
0x060           CMD_RESULT_TIME      RO     0x00000000   Time of the result last read
0x100 + 0x20c   CLASS_CTRL           RW     0x00000001   Class enable and shaping
0x104 + 0x20c   CLASS_RATE           RW     0x00000000   Class shaping rate
0x108 + 0x20c   CLASS_BURST          RW     0x00000000   Class shaping burst
0x10C + 0x20c   CLASS_INFLIGHT       RW     0x00FFFFFF   Class bytes-in-flight limit
0x110 + 0x20c   CLASS_AGE            RW     0x00000000   Class starvation age limit
0x114 + 0x20c   CLASS_SIGMA          RW     0x01000000   Class sigma
0x118 + 0x20c   CLASS_STATUS         RO/W1C 0x00000000   Pause seen and starvation alarm
0x200           CNT_GRANTS           RO     0x00000000   Grants
0x204           CNT_REPLAYS          RO     0x00000000   List replays
0x208           CNT_BANK_STALLS      RO     0x00000000   RAM bank stalls
0x20C           CNT_DROPPED          RO     0x00000000   Events dropped with an error
0x210           CNT_REFUSED          RO     0x00000000   Refused commands
0x214           CNT_HAZARD_STALLS    RO     0x00000000   List hazard waits
0x218           CNT_DECISION_WAITS   RO     0x00000000   Decision slots held for a late input
0x21C           CNT_PENDING_FULL     RO     0x00000000   Decision slots given to a pending push
0x220 + 4c      CNT_BYTES            RO     0x00000000   Granted bytes of class c
0x240           CNT_COMMAND_SLOTS    RO     0x00000000   Decision slots taken by commands
=============== ==================== ====== ============ ==========================================

Every other address is unmapped. This includes 0x11C + 0x20c in each class
block. An access to an unmapped address returns SLVERR, a read of it returns
zero data, and a write to it changes nothing.

4.2 Identification and control
------------------------------

ID reads 0x4E4D5400 ("NMT" and a zero byte). VERSION holds the major number
of the register map in bits 31:16 and the minor number in bits 15:0. The
fields of BUILD are given in the following table.

====== ============ ===================================================
Bits   Field        Value
====== ============ ===================================================
7:0    FLOW_BITS    log2 of ``NUM_FLOWS``: 16 full, 12 reduced
15:8   TENANT_BITS  log2 of ``NUM_TENANTS``: 10 full, 6 reduced
23:16  CLASSES      8
====== ============ ===================================================

BUILD therefore reads 0x00080A10 in the full build and 0x0008060C in the
reduced build.

The fields of CTRL are given in the following table.

====== ============ ====== ===============================================
Bits   Field        Reset  Meaning
====== ============ ====== ===============================================
0      ENABLE       0      Decisions may be issued (section 6.2)
====== ============ ====== ===============================================

The fields of STATUS are given in the following table.

====== ============ ===============================================================
Bits   Field        Meaning
====== ============ ===============================================================
0      INIT_DONE    The initialization walk has ended (section 8.2)
1      CMD_BUSY     A command is queued, or has left the queue and its result has
                    not been posted
11:8   CMD_LEVEL    Commands in the command queue, 0 to 8
19:16  RESULT_LEVEL Results in the result queue, 0 to 8
31:24  NEXT_SEQ     Sequence number that the next queued command will get
====== ============ ===============================================================

4.3 Time base
-------------

TIME_INC holds the time increment in UQ16.16 ns per cycle (section 6.1). Its
reset value 0x00025A5A (154,202) is 2.352936 ns, the nearest value to one
period of 425 MHz. The increment may be changed at any time, and the time base
itself cannot be written.

The block applies each input in its own logical cycle, which can lie many
cycles behind the clock, and needs the time base of that cycle. It therefore
keeps every change of the increment until its release list time has reached
the cycle of the change, up to 16 changes. A TIME_INC write that finds 16
changes kept is accepted but waits, and its ``s_axil_bvalid`` rises once the
release list time has reached the oldest of them (section 3.6). The write then
takes effect like any other. The wait lasts as long as the block takes to
apply the inputs of the cycles up to that change, which after a long burst of
new backlogs can be thousands of cycles. A write that leaves the increment as
it was adds no change, but it waits in the same way.

The time base is 80 bits wide: bits 15:0 are the fraction of a ns and bits
79:16 are whole ns. It is read through three registers, as given in the
following table.

========= ========== ==========================================================
Register  Bits       Contents
========= ========== ==========================================================
TIME_LO   31:0       Time base bits 31:0 (ns bits 15:0 and the fraction)
TIME_MID  31:0       Time base bits 63:32, latched by the last TIME_LO read
TIME_HI   15:0       Time base bits 79:64, latched by the last TIME_LO read
========= ========== ==========================================================

A read of TIME_LO returns the low word of the time base in the cycle after its
address transfer (section 3.6) and latches the upper 48 bits of the same value.
Software reads TIME_LO, then TIME_MID and TIME_HI, and the three words form
one coherent 80-bit value. TIME_MID and TIME_HI read zero until the first
TIME_LO read after reset.

4.4 Errors and interrupt
------------------------

ERR_STATUS holds one sticky bit per error of section 9.1, in bits 6:0, with
the same bit numbers. Bit 7 is reserved. A bit is set in the cycle after its
error occurs and is cleared by writing one to it with the strobe of byte 0
high. An error in the cycle in which a clear of its bit takes effect leaves
the bit set.

ERR_CMD_OVERFLOW is set by a doorbell write that finds the command queue full
(section 4.5). ERR_STARVATION is set whenever the alarm of any class rises,
in the same cycle as the ALARM bit of that class (section 4.6).

IRQ_ENABLE holds one enable bit per error bit, in bits 6:0. ``irq`` follows
the error bits that are set and enabled as given in section 9.4.

4.5 Command queue
-----------------

A command is written as up to six argument words in CMD_ARG0 to CMD_ARG5
followed by its opcode in CMD_DOORBELL. The argument registers keep their
values, so arguments that do not change between commands need not be written
again. The fields of CMD_DOORBELL are given in the following table.

====== ============ ===========================================================
Bits   Field        Meaning
====== ============ ===========================================================
3:0    OPCODE       Command opcode (section 5.2)
====== ============ ===========================================================

A doorbell write with the strobe of byte 0 high puts the opcode and the six
argument registers into the command queue as they stand after every earlier
write. The queue holds 8 commands. A doorbell write that finds it full
returns OKAY, queues nothing and sets ERR_CMD_OVERFLOW. Any opcode is queued,
and an undefined one completes with CMD_ERR_OPCODE.

Each queued command gets a sequence number, starting at zero after reset and
counting modulo 256. A doorbell write that overflows gets no number.

Each command posts one result into the result queue, in command order (section
5.1). The result queue holds 8 results. A command leaves the command queue
only while the results held and the results still owed leave room for its
own, so software must read results to keep commands flowing.

A read of CMD_RESULT returns the oldest result and removes it from the result
queue. When the queue is empty the read returns zero and removes nothing. The
fields of CMD_RESULT are given in the following table.

====== ============ ===========================================================
Bits   Field        Meaning
====== ============ ===========================================================
3:0    OPCODE       Opcode of the command
7:4    STATUS       Status code (section 5.3)
15:8   SEQ          Sequence number of the command
19:16  LEVEL        Results in the queue, counting this one
31     VALID        One when a result is returned
====== ============ ===========================================================

A read of CMD_RESULT that returns a result also copies the result's time, the
low 32 bits of the whole ns of the time base at the command's effect cycle
(section 5.1), into CMD_RESULT_TIME. CMD_RESULT_TIME keeps it until the next
such read.

4.5.1 Argument words
^^^^^^^^^^^^^^^^^^^^

The arguments keep the same place for every opcode. The argument words are
given in the following table, with the formats of section 6.1.

========= ======= =================== ======================================
Register  Bits    Field               Format
========= ======= =================== ======================================
CMD_ARG0  15:0    FLOW                Flow id
CMD_ARG0  25:16   TENANT              Tenant id
CMD_ARG0  31:28   CLASS               Class, checked against 7
CMD_ARG1  31:0    INV_WEIGHT          UQ16.16, inverse weight of the flow
                                      or tenant
CMD_ARG2  31:0    SIGMA               UQ8.24, sigma of the tenant
CMD_ARG3  31:0    RATE                UQ6.26 bytes per ns, tenant rate
CMD_ARG4  31:0    INV_RATE            UQ10.22 ns per byte, tenant inverse
                                      rate or flow pacing inverse rate
CMD_ARG5  23:0    BURST               Bytes, tenant burst
========= ======= =================== ======================================

The words that each command reads are given in the following table. Fields
that a command does not read are ignored.

====================== ====== ===========================================
Command                Code   Fields read
====================== ====== ===========================================
CMD_NOP                0      none
CMD_CFG_TENANT         1      TENANT, CLASS, INV_WEIGHT, SIGMA, RATE,
                              INV_RATE, BURST
CMD_ADD_FLOW           2      FLOW, TENANT, INV_WEIGHT, INV_RATE
CMD_REMOVE_FLOW        3      FLOW
CMD_MOVE_FLOW          4      FLOW, TENANT (the new tenant)
CMD_SET_FLOW_WEIGHT    5      FLOW, INV_WEIGHT
CMD_SET_FLOW_RATE      6      FLOW, INV_RATE
CMD_SET_TENANT_WEIGHT  7      TENANT, INV_WEIGHT
CMD_SET_TENANT_RATE    8      TENANT, RATE, INV_RATE, BURST
CMD_FLUSH_TENANT       9      TENANT
====================== ====== ===========================================

4.6 Class registers
-------------------

Each class c has a block of registers at 0x100 + 0x20 x c. A write to a class
register reaches the scheduling state as given in section 7.1. The fields of
CLASS_CTRL are given in the following table.

====== ============ ====== =====================================================
Bits   Field        Reset  Meaning
====== ============ ====== =====================================================
0      ENABLE       1      The class may take part in decisions (section 6.2)
1      SHAPE        0      Class shaping is on (section 6.10)
====== ============ ====== =====================================================

The other class registers are given in the following table.

=============== ======= ============ ===================================================
Register        Bits    Reset        Contents
=============== ======= ============ ===================================================
CLASS_RATE      31:0    0x00000000   Shaping rate r_c, UQ6.26 bytes per ns
CLASS_BURST     23:0    0x000000     Shaping burst B_c, bytes
CLASS_INFLIGHT  23:0    0xFFFFFF     Bytes-in-flight limit, bytes
CLASS_AGE       31:0    0x00000000   Starvation age limit, cycles, zero disables the
                                     alarm (section 9.2)
CLASS_SIGMA     31:0    0x01000000   Sigma of the class, UQ8.24 (1.0 at reset)
=============== ======= ============ ===================================================

A write to CLASS_SIGMA is checked against the sigma rule of section 5.3, with
the class weight sum of the first cycle in which its address and data are both
held and no earlier write response waits, and the value that the
write would leave after its byte strobes. A write that would break the rule
returns SLVERR and leaves the register as it was. The check delays the
write response by 6 cycles. Software must write CLASS_SIGMA only while
STATUS.CMD_BUSY reads zero, because a configure tenant or set tenant weight
command of the class that is already in flight is checked against the old
sigma, and the write against the weight sum before that command.

The fields of CLASS_STATUS are given in the following table.

====== ============ ====== ==================================================
Bits   Field        Type   Meaning
====== ============ ====== ==================================================
0      XOFF         RO     The class pause as seen by the root (section 3.5)
1      ALARM        W1C    The starvation alarm of the class has risen
                           (section 9.2)
====== ============ ====== ==================================================

ALARM is set in the cycle after the alarm of the class rises (section 9.2)
and stays set until software writes one to it with the strobe of byte 0 high. An
alarm in the cycle of the clear leaves it set.

4.7 Counters
------------

The counters of section 9.3 are given in the following table. Each one is 32
bits wide, wraps, and is cleared only by reset. An event in cycle t is
included in the value read from cycle t + 2 on.

=================== =========================================================
Register            Counts
=================== =========================================================
CNT_GRANTS          Grants
CNT_REPLAYS         List replays, over every list engine
CNT_BANK_STALLS     Cycles lost to RAM bank conflicts, over every list engine
CNT_DROPPED         Events dropped with an error (ERR_EVT_FLOW, ERR_EVT_LEN,
                    ERR_EVT_UNEXPECTED)
CNT_REFUSED         Commands completed with a status other than CMD_OK
CNT_HAZARD_STALLS   Cycles in which a list request waited on a hazard, over
                    every list engine, counted once per cycle
CNT_DECISION_WAITS  Decision slots held because an input whose visibility
                    cycle had come was not yet applied
CNT_PENDING_FULL    Decision slots given to a plain PUSH because a class
                    pending set was full
CNT_BYTES           Granted bytes of class c, at 0x220 + 4 x c
CNT_COMMAND_SLOTS   Decision slots taken by a command
=================== =========================================================

CNT_GRANTS and CNT_BYTES count a grant in the cycle it enters the grant FIFO,
which lies between its decision cycle and the cycle before ``gnt_valid``
first presents it.
