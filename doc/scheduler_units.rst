==================================================
Normanton-TM Tag, Shaper and Flow-Table Units
==================================================

1. Design
=========

nmt_vtime computes the WF2Q+ tags and keeps the virtual time of every tenant
and class. nmt_shaper keeps the token bucket of every tenant and computes flow
pacing times and tenant release times. nmt_flowtab holds the state of every
flow. The arithmetic follows the block specification, sections 6.1, 6.3, 6.8
and 6.9.

The tag unit and the shaper have PORTS request ports. Every port is its own
pipeline of fixed latency and accepts one request in every cycle in which
``req_ready`` is high, with no arbitration between ports, so a client that
owns a port gets the same latency whatever the other ports carry.
``req_ready`` is low only in reset and during the initialization walk, and is
the same on every port. Responses leave each port in request order and are
never back-pressured.

The flow table serves each path of the Normanton-TM Scheduler Design through
a fixed RAM port or a fixed phase of the slot (section 5). Its reads answer
in a fixed number of cycles and see every write accepted up to their own
cycle.

2. Ports and timing
===================

2.1 Parameters
--------------

The parameters of the tag unit and the shaper are given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Parameter
     - Default
     - Meaning
   * - NUM_TENANTS
     - TENANTS
     - Tenants held (64 reduced, 1,024 full)
   * - CTX_W
     - 8
     - Width of the context returned with each response
   * - PORTS
     - VT_PORTS (3), SH_PORTS (2)
     - Request ports, each an ``nmt_vtime_if`` or ``nmt_shaper_if`` unit
       modport

2.2 Paths and ports
-------------------

Each path of the scheduler owns one port of each unit it uses. The decision
port is the last port of both units, so that within one cycle the requests
of every other path come before the decision's charges, as the tenant rule
of the scheduler design requires. The port numbers are package constants,
given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Constant
     - Port
     - Requests
   * - VT_PORT_EVENT
     - 0
     - Flow tags of the event and release paths
   * - VT_PORT_REFILL
     - 1
     - V_t read and clamp of a refill
   * - VT_PORT_DECISION
     - 2
     - Class charge and tenant charge of a decision
   * - SH_PORT_EVENT
     - 0
     - Bucket fill of an activated tenant, pacing check and advance
   * - SH_PORT_DECISION
     - 1
     - Bucket fill and charge of a decision

The present top level builds both units with one port and drives port 0.

2.3 Latency
-----------

The latencies are package constants, in cycles from the accepting edge to
the cycle in which ``rsp_valid`` is high, or in which the class history
shows a charge. The following table gives them.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Constant
     - Cycles
     - Main stages
   * - VT_LATENCY
     - 12
     - Multiplies (six stages), RAM read, one update stage, two 64-bit adds
       of two stages each
   * - VT_CLASS_LANDING
     - 8
     - Class charge from its request to ``class_vtime`` and
       ``class_window`` (section 3.2)
   * - SH_LATENCY
     - 25
     - Parameter read and update, elapsed time, fill multiply, token update,
       debt multiply, release add, rounding and the due compare
   * - Flow-table read
     - 2
     - RAM read, forwarding and the XOR of the banks (section 5.3)

A multiply takes six stages (operands, 16 x 16 partial products, column
sums, carry-save, two final add stages), because one 16 x 16 multiply takes
about 1.5 ns and a 32-bit add about 1.1 ns at the slow corner of the
reference flow.

3. Order and forwarding
=======================

3.1 Order of requests
---------------------

Requests take effect in the order of their accepting cycles, and requests
accepted in one cycle take effect in port order, port 0 first. Each request
therefore sees the result of every request of an earlier cycle and of every
lower port in its own cycle, on any port, whether or not those requests
have responded yet. Requests on one tenant or class from the event, refill
and decision ports are thus applied in issue order, and the decision port
comes last within a cycle.

The state that this order covers is given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Unit
     - State
     - Requests that change it
   * - nmt_vtime
     - V_t of each tenant
     - VT_CHARGE, VT_CLAMP, and VT_TAG with ``req_clamp`` set
   * - nmt_vtime
     - V_c history of each class
     - VT_CHARGE and VT_CHARGE_PRODUCT at class level
   * - nmt_shaper
     - Rate, inverse rate, burst and last fill time of each tenant
     - SH_FILL and SH_CONFIG
   * - nmt_shaper
     - Tokens of each tenant
     - SH_FILL and SH_CONFIG

SH_PACE carries its stored release time in the request and changes no
state.

A tenant-level VT_CHARGE advances V_t by L x sigma_t, shifted right by eight
bits to tag resolution, with sigma_t taken from ``req_tenant_sigma`` (raw
UQ9.24, 33 bits, the answer of a charge port of nmt_ready_weight). Class
charges take ``req_sigma``. The present top level drives
``req_tenant_sigma`` with the programmed tenant sigma of ``req_sigma``.

3.2 Class charge and class history
----------------------------------

A class charge sets W(k) = max(W(k - 1), clamp(V_c, C_d)) + L x sigma_c,
where V_c is the class value that the decision saw and C_d the clamped key in
``req_key``. VT_CHARGE forms L x sigma_c from ``req_len`` and ``req_sigma``.
VT_CHARGE_PRODUCT takes it ready-made in ``req_product`` (``vtime_product_t``,
L x sigma_c shifted right by eight bits to tag resolution), so the client can
form the product once, when the head is committed, and keep it beside the
head length. VT_CHARGE_PRODUCT is legal only at class level.

Both charges update the class history in the same stage, so they keep their
issue order with each other and with every other class request. The charge
is in the history VT_CLASS_LANDING = 8 cycles after its request: a charge
accepted in cycle c changes ``class_vtime`` and ``class_window`` from cycle
c + 8 on. The response still comes after VT_LATENCY cycles.

The history holds D_V + 1 entries per class. The unit shows the following
entries of it, the same on every port.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Output
     - Entry
   * - ``class_vtime[c]``
     - W(n - 1 - D_V) after n charges of class c, the value decisions see
   * - ``class_window[c][w]``
     - W(n - 1 - D_V + w) for w = 0 to VT_WINDOW - 1 (VT_WINDOW = 3), so
       entry 0 equals ``class_vtime[c]``

An entry before the first charge reads zero. ``class_window`` lets the listing
pipeline pick the class value of a later cycle from the values it will take
after the next one or two charges land. A change of CLASS_SIGMA is not seen
by the unit, because the product comes with each charge.

3.3 Forwarding
--------------

Each unit updates its state in one stage of the pipeline, and every port
has that stage in the same cycle after its request. In the update stage
each port takes, in this order of precedence:

1. The result of the highest lower port in the same stage with the same
   tenant or class.
2. The result of the newest operation with the same tenant or class in the
   stages between the RAM read and the write becoming readable, the
   highest port first within one stage.
3. The RAM.

Every tenant operation carries the value after it, written or not, so the
newest operation on a tenant is always a valid source. The same-cycle
results of lower ports are chained in the update stage, so the stage holds
one update per port in series (section 7).

3.4 Memories
------------

Every table of the tag unit and the shaper is built from ``nmt_ram_1r1w``
instances by ``nmt_ram_lvt``. Write port b owns bank b, each bank holds one
copy for every read port, and a live-value table in flops, reset to bank 0,
names the bank that holds the newest value of each entry. When two ports
write one entry in one cycle the higher port wins, which is the later
request in the order of section 3.1. The RAMs of each unit are given in the
following table, per bank.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Table
     - Width
     - Copies per bank
     - Reads per port
   * - V_t (nmt_vtime)
     - 64
     - 2 x PORTS
     - Parent, and the new parent of a VT_REBASE
   * - Shaper parameters
     - 168
     - PORTS
     - Tenant
   * - Tokens
     - 52
     - PORTS
     - Tenant

With one port the table has no live-value flops and one bank. The
initialization walk clears bank 0 through write port 0.

4. Class history in flops
=========================

The class history is D_V + 1 = 17 entries of 64 bits for each of the eight
classes, in flops, because the update stage shifts it and the decision path
reads it in the same cycle. The class clamp of a charge reads the entry that
its decision saw, counted back past the class charges of the same class
still between the clamp stage and the update stage.

5. Flow table
=============

5.1 Ports
---------

The flow table has one status record (state and flags), a tenant and a head
length per flow, which together form the record, and the tags and pacing
fields. The ports and their clients are given in the following table. Phase
0 is the decision cycle of the slot (``phase`` is ``PHASE_0``).

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - RAM port
     - Interface signals
     - Clients and phases
   * - Record read 0
     - ``evt.lookup_*``
     - Event lookup, every cycle
   * - Record read 1
     - ``sched.refill_rd_*``, ``cmd.read_*``
     - Refill head read in either phase, command read in phase 1
   * - Record read 2
     - ``evt.status_rd_*``
     - Event status (branch B), every cycle, status only
   * - Tags read 0
     - ``evt.rekey_rd_*``
     - Event and release tags, every cycle
   * - Tags read 1
     - ``sched.refill_rsp_tags``, ``cmd.read_rsp_tags``
     - Read with record read 1, at the same flow
   * - Status write 0
     - ``evt.write_*``, ``cmd.write_*``
     - Event write in either phase (with the head length), command write in
       phase 1
   * - Status write 1
     - ``sched.grant_*``, ``rel.release_*``
     - Grant in phase 0, release in phase 1
   * - Status write 2
     - ``sched.refill_wr_*``, ``sched.push_*``
     - Refill in phase 0, push in phase 1
   * - Tags write
     - ``evt.rekey_wr_*``, ``cmd.write_*``
     - Event re-key in either phase, command write in phase 1
   * - Tenant write
     - ``cmd.write_*``
     - Command write in phase 1

The command unit uses its phase 1 share of a port only while every path is
quiet, so it never meets an event write, a re-key write or a refill read in
one cycle. The bound checker asserts that no port serves two clients in one
cycle and that each client keeps to its phases.

5.2 Record read 2
-----------------

Record read 2 is built only when the parameter RECORD_READ_2 is set. A table
built without it ignores ``evt.status_rd_valid`` and ``evt.status_rd_flow``
and holds ``evt.status_rsp_valid`` low, so that a client which does not use
the port can leave its inputs unconnected. The present top level builds the
table without it, and the unit testbench with it.

5.3 Latency and forwarding
--------------------------

Every read answers two cycles after its request (the scheduler's FT_READ)
and returns the value after every write accepted in the cycles before it and
in its own cycle, on any write port. A read of a flow written in the same
cycle therefore returns the new value. The writes of the two cycles that
have not reached the RAMs are forwarded from registers, the younger first.
When two status writes name one flow in one cycle, write 0 wins over write
1, and write 1 over write 2.

5.4 Memories
------------

Every field is built from ``nmt_ram_1r1w`` instances. The status takes three
writes per cycle, so it is an XOR memory of three banks, each bank written by
one port with its data XORed with the other banks' words at the address, and
each bank holds a copy for every read port and for the encode reads of the
other two writers. The other fields take one write per cycle and are
replicated for their read ports. The memories are given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 25 15 15 15 30

   * - Field
     - Width
     - Writes
     - Reads
     - RAMs
   * - Status
     - 6
     - 3
     - 3
     - 15 (3 banks of 5 copies)
   * - Tenant
     - TENANT_ID_W
     - 1
     - 2
     - 2
   * - Head length
     - 14
     - 1
     - 2
     - 2
   * - Tags and pacing
     - TAGS_W
     - 1
     - 2
     - 2

Without record read 2 the status takes 12 RAMs (3 banks of 4 copies). The
initialization walk clears every copy in NUM_FLOWS cycles.

6. Verification
===============

The unit testbenches drive every port in random cycles and compare every
response with their own references: the C models of dv/vtime and dv/shaper,
which apply the requests of one cycle in port order, and the array model of
dv/flowtab, which applies the writes of a cycle before its reads. Every test
fails if its meetings on one parent, tenant or flow never occur. The tests
that cover the ports of this document are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Make target
     - Cases
   * - ``test-vtime-ports``
     - Three ports in every cycle, mostly on three tenants and two classes;
       fails unless all three ports meet on one tenant in one cycle
   * - ``test-vtime-class``
     - VT_CHARGE_PRODUCT on the last port in every cycle beside class and
       tenant requests on the others
   * - ``test-vtime-dual-ports``
     - The ports scenario on a two-port build
   * - ``test-shaper-paths``, ``test-shaper-paths-full``
     - Event port in every cycle, decision fill and charge in phase 0 only;
       fails unless a decision charge follows an event fill on its tenant
       in the same cycle
   * - ``test-flowtab-paths-1``, ``test-flowtab-paths-resets``,
       ``test-flowtab-paths-full``
     - Event writes, re-key reads and refill reads in both phases, record
       read 2 every cycle, reads of flows written in the same cycle, and
       commands in quiet phase 1 cycles

Every vtime test checks ``class_window`` against the reference in every cycle
after the walk, VT_CLASS_LANDING cycles after the requests that set it, and
fails if no charge lands. The existing scenarios (random, hazard, reset,
full size, one port) run on the three-port build as well, and the flow-table
tests without ``+paths`` keep the phases of the present scheduler.

7. Timing
=========

The update stage of nmt_vtime holds, for each port, a 64-bit add or a
24-bit key compare with its high-half increment, and the chain of ports
puts PORTS of these in series in one cycle. The token update of nmt_shaper
holds a 52-bit add beside a 56-bit compare per port, in series in the same
way. The figures measured by ``make synth-unit-vtime`` and
``make synth-unit-shaper`` are given in Normanton-TM Synthesis and Timing,
section 4. They are taken with one port, as nmt_top uses, and the
three-port tag unit and the two-port shaper have not been synthesized.

8. Ready weight unit
====================

8.1 Design
----------

nmt_ready_weight keeps the ready weight W_t of every tenant and the weight w
of every flow, and computes the sigma_t of each tenant charge. It serves the
tenant virtual time over the weight of ready flows (architecture of the block,
tenant level of the WF2Q+ tags), which the block specification and the
reference model do not yet apply. The unit is built and tested alone and is
not instantiated in the top level. A path that
moves a flow between ready and not ready presents a signed change of W_t
(+w when the flow becomes ready, -w when it stops, the difference of the new
and old weight for a reweight). The unit adds the change to W_t. A charge
reads W_t and computes sigma_t = floor(2^40 / W_t) in a pipelined radix-4
divider, one per charge port, with no divide operator, so each charge uses
the W_t of its own cycle. The widths and rounding are w = ceil(2^32 / w^-1)
as a raw UQ16.16 value of 33 bits, W_t as 43 bits, and sigma_t as raw UQ9.24
of 33 bits, so that sigma_t rounds down and w rounds up. A W_t of zero gives a
sigma_t of zero. A W_t from 1 to 128, which legal weights cannot form, gives
the largest sigma_t, so the product sigma_t x W_t never exceeds 2^40.

W_t is held in flops, because every change port and every charge port needs
its own access in every cycle. The flow weights are held in one 1R1W RAM per
weight read port, all written together through the one write port. The unit
has no initialization walk: W_t clears in reset, and a flow weight is read
only after the add that wrote it.

8.2 Ports
---------

Every port is used in any cycle without a handshake. The ports of
``nmt_ready_weight_if`` are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Signal
     - Width
     - Use
   * - ``change_valid[p]``, ``change_tenant[p]``
     - 1, 10
     - One readiness change on port p in this cycle
   * - ``change_delta[p]``
     - 44
     - Signed change of W_t, two's complement
   * - ``weight_write_valid``, ``weight_write_flow``, ``weight_write_value``
     - 1, 16, 33
     - Flow weight written at an add or reweight
   * - ``weight_read_valid[r]``, ``weight_read_flow[r]``
     - 1, 16
     - Flow weight read on port r
   * - ``weight_read_value[r]``
     - 33
     - Weight read, valid in the cycle after the read
   * - ``charge_valid[c]``, ``charge_tenant[c]``
     - 1, 10
     - Charge of one tenant on charge port c
   * - ``sigma_valid[c]``, ``sigma_value[c]``
     - 1, 33
     - sigma_t of the charge, READY_SIGMA_LATENCY cycles after it
   * - ``sigma_weight[c]``
     - 43
     - The W_t that the charge read

The parameters and the port use planned for the scheduler paths are given in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Parameter
     - Default
     - Planned use
   * - CHANGE_PORTS
     - 4
     - Port 0 event path, port 1 event path or command path for a second
       tenant (a move), port 2 release path, port 3 command path
   * - WEIGHT_READS
     - 2
     - Read 0 event path, read 1 release path
   * - CHARGE_PORTS
     - 1
     - Tenant charge of the decision path

8.3 Latency, order and forwarding
---------------------------------

A change presented in cycle c is seen by charges issued in cycle
c + READY_WEIGHT_LATENCY (4) and later, and by none before. A charge issued
in cycle y is answered in cycle y + READY_SIGMA_LATENCY (19). The stages are
given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycle
     - Stage
   * - c + 1
     - Intake registers. Each port compares its tenant with the other ports
       and adds the changes of its tenant in pairs.
   * - c + 2
     - The pair sums are added, so every port on one tenant holds the sum of
       that tenant's changes of cycle c.
   * - c + 3
     - W_t is read, the sum added and W_t written, in one cycle.
   * - y
     - A charge reads W_t from the flops into the divider input registers.
   * - y + 1
     - 3 x W_t.
   * - y + 2 to y + 18
     - Seventeen digit stages, two quotient bits each, from three trial
       subtracts side by side.
   * - y + 19
     - Zero and saturation select, and the answer.

Several changes of one tenant in one cycle are summed before W_t is written.
Changes in later cycles read the W_t written by earlier ones with no
forwarding, because the read, the add and the write of W_t share one stage.
Answers leave each charge port in charge order. A weight read in the cycle
of a write to the same flow returns the old weight.

For a rule that applies every readiness change visible in cycle v to the
tenant charge of every decision issued in v or later, when every path
presents its changes in cycle v + K_W, the charge of decision d must
therefore be issued in cycle d + K_W + 4 exactly, and its sigma_t is
answered in d + K_W + 23.

8.4 Checks and tests
--------------------

The bound checker nmt_ready_weight_chk asserts at every answer that
sigma_t x W_t does not exceed 2^40, that sigma_t + 1 would exceed it for
every W_t above 128, and that a zero W_t gives a zero sigma_t. It also
asserts that no change takes W_t below zero. The tests are given in the
following table. Each checks every answer against floor(2^40 / W_t) and W_t
computed by the testbench from its own list of ready flows, with both
latencies applied.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Make target
     - Cases
   * - ``test-weight-random``, ``test-weight-random-full``
     - Joins, leaves and reweights on every port, on four tenants and then
       on all, with a charge in every cycle, often three or four cycles after
       a change of its tenant
   * - ``test-weight-ports``
     - Four ports on one tenant in one cycle, two pairs, changes that cancel,
       and the same tenant in the next cycle
   * - ``test-weight-extremes``
     - W_t from 0 to 2^43 - 1 across the saturation edge, 145 (one flow at
       the largest w^-1), 2^40 and 2^42 (1,024 flows of the largest weight),
       built up and taken down by single flows
   * - ``test-weight-long``
     - One flow at the largest w^-1 for 1,000,000 frames, emptying and
       refilling, charged with each frame's sigma_t; the tenant virtual time
       never passes the frame's finish tag
   * - ``test-weight-weights``
     - Flow weight writes and reads on both read ports, with reads in the
       cycle of a write
   * - ``test-weight-reset``
     - Reset with changes and charges in every stage, then traffic
   * - ``test-weight-rounding``
     - nmt_ctl_recip at w^-1 of 1, 2^32 - 1, 29,826,161 and its neighbours,
       powers of two and random values: w = ceil(2^32 / w^-1) and
       w x w^-1 >= 2^32
