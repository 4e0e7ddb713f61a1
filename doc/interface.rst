=====================================
Normanton-TM Block Specification
=====================================

1. Design
=========

1.1 Function
------------

Normanton-TM (``nmt_top``) is the egress packet scheduler of one 400 GbE
port. It decides which flow may send its head frame next, and when. The
transmit queue manager owns the packet queues and reports each flow's head
frame through backlog events. The block answers with grants, one frame per
grant, at up to one grant every two cycles. Completions from the transmit path
return the bytes of granted frames, and eight pause inputs stop the traffic
classes one by one.

Flows are scheduled in a three-level hierarchy. Eight traffic classes are
served in strict priority. Within a class, tenants are served by WF2Q+ on
tenant weights and held back by their token buckets. Within a tenant, flows are
served by WF2Q+ on flow weights and held back by their pacing rates. Flows and
tenants are created, moved, reweighted and removed in operation through a
command queue behind the AXI4-Lite register port.

The block keeps three ordered lists in SRAM: flows under tenants, tenants
under classes, and every flow and tenant that waits on real time. The list
engine is described in the Normanton-TM Ordered-List Engine specification.
Nothing of the list layout is visible at the ports.

1.2 Block diagram
-----------------

The units and the data paths between them are shown below.

::

   evt_* ──► nmt_evt ──► nmt_flowtab ◄──► nmt_vtime, nmt_shaper
               │              │
               │              ▼
               │     nmt_olist (flows) ◄── refill ──┐
               │              ▲                     │
               ▼              │                     │
        nmt_release ──► nmt_olist (tenants) ◄── nmt_sched
        (olist)                                     │
   xoff[7:0] ─► nmt_sync ─► nmt_root ◄──────────────┤
                                                    ▼
   cpl_* ──► nmt_evt (bytes in flight)      grant FIFO ──► gnt_*
   s_axil_* ──► nmt_csr ──► nmt_ctl (commands, starvation alarm)
                   └──► irq

1.3 Build sizes
---------------

The same RTL is built at two sizes. The build is selected by the macro
``NMT_REDUCED`` and sets the parameters ``NUM_FLOWS`` and ``NUM_TENANTS`` of
``nmt_top``. Port widths are the same in both builds. The sizes are given in
the following table.

================================ ============ ============
Item                             Full build   Reduced build
================================ ============ ============
Flows (``NUM_FLOWS``)            65,536       4,096
Tenants (``NUM_TENANTS``)        1,024        64
Classes                          8            8
Flows per tenant, at most        1,024        1,024
Tenants per class, at most       1,024        64
Release groups of flows          64           4
================================ ============ ============

A flow id at or above ``NUM_FLOWS`` and a tenant id at or above
``NUM_TENANTS`` are out of range. Frame lengths are 64 to 9,216 bytes in both
builds.

1.4 Clock and reset
-------------------

The block has one clock, ``clk``, at 425 MHz (2,353 ps), and one synchronous,
active-low reset, ``rst_n``. There is a single clock domain, so ``rst_n``
resets the whole block and no part of it can be reset alone. The ``xoff``
inputs are the only asynchronous inputs. Every other input is sampled on the
rising edge of ``clk`` and every output changes only after it.

Time in this document is counted in cycles of ``clk``, and a slot is two
cycles. Cycle n is the cycle that ends with the n-th rising edge after the
first rising edge at which ``rst_n`` is sampled high, so cycle 0 is the first
cycle out of reset.

1.5 Flow and tenant states
--------------------------

A flow id is free until it is added to a tenant, and free again after it is
removed. An added flow is in exactly one of the states in the following table.

================ ==============================================================
State            Meaning
================ ==============================================================
Idle             No backlog. The flow is in no list.
Listed           Backlogged and in its tenant's flow list, waiting to be chosen
                 as the tenant's head.
Committed head   Chosen as its tenant's next frame. The tenant's class-list
                 rank is computed from this flow's head length.
In service       Granted. The flow waits for the queue manager's post-grant
                 event.
Waiting          Backlogged and in the release list until its pacing time.
================ ==============================================================

Internally a listed flow may also sit in its tenant's parking slot while the
tenant refills. The slot is invisible at the ports, and a parked flow behaves
in every respect as a listed flow.

A tenant is unconfigured until its first configure tenant command. A
configured tenant is in one of the states in the following table.

================ ==============================================================
State            Meaning
================ ==============================================================
Inactive         No committed head and not in any list.
Listed           Has a committed head and is in its class list.
Refilling        Was granted, and its next committed head has been chosen but
                 is not yet visible to its class (section 6.5).
Deferred         Was granted, and the choice of its next committed head waits
                 for the post-grant event of the granted flow (section 6.5).
Waiting          Is in the release list, because its token bucket is
                 negative. A waiting tenant has a committed head, except after
                 a withdrawal has taken its last flow (section 5.4).
================ ==============================================================

A refilling or deferred tenant is in no class list, so no decision can choose
it. Section 6 gives every state change.

2. Ports
========

2.1 Parameters
--------------

The parameters of ``nmt_top`` are listed in the following table. They must
be left at the values set by the build.

=============== ==================== ==========================================
Parameter       Default              Meaning
=============== ==================== ==========================================
NUM_FLOWS       ``nmt_pkg::FLOWS``   Number of flows (section 1.3)
NUM_TENANTS     ``nmt_pkg::TENANTS`` Number of tenants (section 1.3)
=============== ==================== ==========================================

2.2 Clock, reset, pause and interrupt
-------------------------------------

These signals are listed in the following table.

=============== ===== ===== =================================================
Port            Dir   Width Meaning
=============== ===== ===== =================================================
clk             in    1     Clock, 425 MHz
rst_n           in    1     Synchronous reset, active low
xoff            in    8     Per-class pause, bit i for class i, asynchronous,
                            high pauses the class
irq             out   1     Interrupt, active high, level
=============== ===== ===== =================================================

2.3 AXI4-Lite
-------------

The register port is an AXI4-Lite slave with 12-bit addresses and 32-bit
data. Its signals are listed in the following table.

=============== ===== ===== =================================================
Port            Dir   Width Meaning
=============== ===== ===== =================================================
s_axil_awvalid  in    1     Write address valid
s_axil_awready  out   1     Write address ready
s_axil_awaddr   in    12    Write byte address
s_axil_awprot   in    3     Ignored
s_axil_wvalid   in    1     Write data valid
s_axil_wready   out   1     Write data ready
s_axil_wdata    in    32    Write data
s_axil_wstrb    in    4     Write byte strobes
s_axil_bvalid   out   1     Write response valid
s_axil_bready   in    1     Write response ready
s_axil_bresp    out   2     Write response, OKAY (00) or SLVERR (10)
s_axil_arvalid  in    1     Read address valid
s_axil_arready  out   1     Read address ready
s_axil_araddr   in    12    Read byte address
s_axil_arprot   in    3     Ignored
s_axil_rvalid   out   1     Read data valid
s_axil_rready   in    1     Read data ready
s_axil_rdata    out   32    Read data
s_axil_rresp    out   2     Read response, OKAY (00) or SLVERR (10)
=============== ===== ===== =================================================

2.4 Backlog events
------------------

Backlog events come from the queue manager. Their signals are listed in the
following table.

=============== ===== ===== =================================================
Port            Dir   Width Meaning
=============== ===== ===== =================================================
evt_valid       in    1     Event valid
evt_ready       out   1     Event accepted when valid
evt_flow        in    16    Flow id
evt_len         in    14    Head frame length in bytes
evt_flags       in    2     Bit 0 POST_GRANT, bit 1 EMPTY
=============== ===== ===== =================================================

2.5 Grants
----------

Grants go to the queue manager and the transmit path. Their signals are listed
in the following table.

=============== ===== ===== =================================================
Port            Dir   Width Meaning
=============== ===== ===== =================================================
gnt_valid       out   1     Grant valid
gnt_ready       in    1     Grant accepted when valid
gnt_flow        out   16    Flow id
gnt_class       out   3     Class of the flow's tenant at the decision
gnt_len         out   14    Frame length in bytes
gnt_time        out   64    Decision time, whole ns of the time base
=============== ===== ===== =================================================

2.6 Completions
---------------

Completions come from the transmit path. Their signals are listed in the
following table.

=============== ===== ===== =================================================
Port            Dir   Width Meaning
=============== ===== ===== =================================================
cpl_valid       in    1     Completion valid
cpl_ready       out   1     Completion accepted when valid
cpl_class       in    3     Class of the transmitted bytes
cpl_bytes       in    16    Bytes transmitted
=============== ===== ===== =================================================

3. Protocols
============

3.1 Handshakes
--------------

Events, grants, completions and the five AXI4-Lite channels use valid and
ready. A transfer takes place in a cycle in which both are high. The sender
keeps its payload stable and its valid high until the transfer. The block's
valid outputs do not depend on the matching ready, and its ready outputs do
not depend on the matching valid.

A transfer is accepted in the cycle in which it takes place. Section 7 states
when the effect of an accepted transfer becomes visible.

3.2 Backlog events
------------------

An event reports the head of one flow's packet queue. Its fields are given in
the following table.

=============== ==============================================================
Field           Meaning
=============== ==============================================================
evt_flow        Flow id. It must name an added flow.
evt_len         Length of the head frame, 64 to 9,216. Ignored when EMPTY is
                set.
POST_GRANT      The event answers a grant of this flow and reports the queue
                as it stands after the granted frame has left it.
EMPTY           The queue is empty. Only valid with POST_GRANT.
=============== ==============================================================

The queue manager sends an unflagged event whenever a flow's queue goes from
empty to non-empty, and it may send more of them at any time. After every
grant transfer it sends exactly one event for that flow with POST_GRANT set,
holding the length of the new head frame or EMPTY. It must not send the
post-grant event before the grant transfer. Unflagged events for the same
flow may be sent between the grant and its post-grant event.

An event is checked in the order below, and the first failing check drops it
with the error shown. A dropped event changes no state other than the error
status and the counters.

1. ``evt_flow`` is out of range or names a free flow: ERR_EVT_FLOW.
2. EMPTY is set without POST_GRANT: ERR_EVT_UNEXPECTED.
3. EMPTY is clear and ``evt_len`` is outside 64 to 9,216: ERR_EVT_LEN.
4. The flow state does not admit the event (table below): ERR_EVT_UNEXPECTED.

The checks are made against the state of the event's visibility cycle
(section 7), and a dropped event sets its error bit and counts in that
cycle. An event that passes the checks acts on the flow as shown in the
following table, at its visibility cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Flow state
     - Unflagged
     - POST_GRANT, length L
     - POST_GRANT, EMPTY
   * - Idle
     - New backlog with head length L (section 6.7)
     - ERR_EVT_UNEXPECTED
     - ERR_EVT_UNEXPECTED
   * - Listed
     - Coalesced
     - ERR_EVT_UNEXPECTED
     - ERR_EVT_UNEXPECTED
   * - Committed head
     - Coalesced
     - ERR_EVT_UNEXPECTED
     - ERR_EVT_UNEXPECTED
   * - In service
     - Coalesced
     - Service ends, head length L, continued backlog (section 6.7)
     - Service ends, the flow goes idle
   * - Waiting
     - Coalesced
     - ERR_EVT_UNEXPECTED
     - ERR_EVT_UNEXPECTED
   * - In service, removal pending
     - Coalesced
     - Service ends, the flow becomes free
     - Service ends, the flow becomes free
   * - Waiting, removal pending
     - Coalesced
     - ERR_EVT_UNEXPECTED
     - ERR_EVT_UNEXPECTED

A coalesced event is dropped without an error. The length it carries is not
used, because the head frame of a backlogged flow can only change at a
post-grant event. Note that an unflagged event for a flow in
service is the normal case in which the queue manager reports an arrival
while the grant is still in the grant FIFO. Only the post-grant event ends
service, because it reports the queue after the granted frame.

A missing post-grant event leaves the flow in service for ever, and the block
does not detect it. A post-grant event that is dropped for its length leaves
the flow in service, so a corrected event can still end it.

``evt_ready`` is low during reset and the initialization walk. After the walk
it is low only in cycles in which the event queue is full. It does not
depend on ``evt_valid``.

3.3 Grants
----------

A grant names the flow whose head frame may be sent. Its fields are given in
the following table.

=============== ==============================================================
Field           Meaning
=============== ==============================================================
gnt_flow        The committed head of the tenant chosen by the decision
gnt_class       The class chosen by the decision
gnt_len         The flow's head length from the event that keyed it
gnt_time        Whole ns of the time base in the decision cycle
=============== ==============================================================

Each grant comes from one decision. The decision is made in one cycle, its
decision cycle, and every effect of the decision on the scheduling state is
defined at that cycle (section 6.4). In particular the granted flow is in
service from the decision cycle on, before the grant can leave the block, so a
post-grant event always finds it in service.

Grants leave in decision order through a grant FIFO. Decisions stop while the
FIFO is full. ``gnt_valid`` stays high until the transfer, and a grant in the
FIFO is delivered whatever happens to its flow, tenant or class later (pause,
class disable, remove, move, flush). Only reset discards it.

No bound is given on the number of cycles from a decision cycle to the
grant's entry into the grant FIFO. The grant enters the FIFO only after the
tenant list has answered the decision and the scheduler has finished the work
in hand at that time, for example a refill outcome or a release of a tenant of
another class, which can wait for room in the class pending set or in the
release list. The delay therefore depends on load, and a testbench cannot
conclude from the grants seen up to a cycle that every earlier decision has
been seen.

Because the time base advances by at least 1 ns per cycle (section 6.1), no
two cycles have the same ``gnt_time``, and the testbench recovers the decision
cycle of every grant from ``gnt_time``.

3.4 Completions
---------------

A completion returns ``cpl_bytes`` bytes of class ``cpl_class`` that have left
the port. It lowers that class's bytes in flight (section 6.10) at its
visibility cycle. When the bytes in flight are smaller than ``cpl_bytes``, they
become zero and ERR_CPL_UNDERFLOW is set. A completion may cover part of a
frame or several frames, and the block does not match completions to grants.

``cpl_ready`` is low during reset and the walk and high in every cycle after
the walk.

3.5 Pause
---------

``xoff[i]`` pauses class i. Each bit passes through a synchronizer on its own.
When ``xoff[i]`` takes a new value before the rising edge that ends cycle c and
keeps it, decisions issued in cycles up to c + 2 see the old value and
decisions issued from cycle c + 3 on (N_XOFF = 3) see the new one. A change
inside the capture window of that edge is seen either at c + 3 or at c + 4.
The capture window lies within the cycle that the edge ends, because the path
from the pin to the first synchronizer stage is held within one period
(Normanton-TM Synthesis and Timing, section 3.2).

A decision issued before the pause is seen completes, and its grant is
delivered. Grants of a paused class that are already in the grant FIFO are
delivered as well. While its pause is seen, a class takes part in no decision
(section 6.2). Releases, events, commands and completions for the class go on
as usual.

3.6 AXI4-Lite
-------------

The slave holds at most one write address, one write data word and one read
address. A write address and its data may arrive in either order or in the
same cycle. A write takes effect in the cycle in which ``s_axil_bvalid`` rises
for it, and no write takes effect while an earlier write response waits to be
accepted. A read returns the register value of the cycle after its address
transfer, and ``s_axil_arready`` stays low from that transfer until its data
has been accepted. ``s_axil_rvalid`` rises two cycles after the read address
transfer. ``s_axil_bvalid`` rises two cycles after the latest of the write
address transfer, the write data transfer and the acceptance of the previous
write response, later for CLASS_SIGMA by the check of section 4.6, and, once
16 changes of TIME_INC have been written since reset, later for TIME_INC by
any number of cycles (section 4.3). Reads
and writes proceed independently. When a read returns the value of the cycle
in which a write to the same register takes effect, it returns the new value.
The ready outputs may be low in any cycle, and the master must not rely on
their pattern.

A write with a byte strobe low leaves that byte of the register as it was.
Fields that act on a write (the command doorbell, the write-one-to-clear
error bits and the control bits) act only when the strobe of their byte is
high. A write to a read-only register is ignored and returns OKAY.

The response is SLVERR, and the access has no effect, in the following cases.
Every other access returns OKAY.

- The address is not mapped in section 4.
- A write of a class sigma that would break the sigma rule for that class
  (section 5.3).

A doorbell write while the command queue is full returns OKAY, queues nothing
and sets ERR_CMD_OVERFLOW.

The slave does not accept a transfer during reset or in cycle 0. It accepts
reads and writes from cycle 1, during the initialization walk as after it.
During the walk every register reads and writes as after it, the status
register shows the walk in progress, and commands are queued but none starts
(section 8).

4. Registers
============

.. include:: registers.rst

5. Commands
===========

5.1 Command queue
-----------------

Software writes a command's arguments into CMD_ARG0 to CMD_ARG5 and then its
opcode into CMD_DOORBELL. The doorbell write puts the command into
the command queue. The command is accepted in the cycle in which the doorbell
write takes effect (section 3.6).

Commands are executed one at a time, in queue order. Each command takes
effect in one cycle, its effect cycle E. Every check of the command is made
against the state at E, after every input visible at E (section 7.2), and the
whole effect of the command, including on flows and tenants in other lists,
is visible to every decision issued from E on. A refused command changes no
scheduling state.

The effect cycle of command k, accepted in cycle A(k), is at least A(k) +
N_VIS and later than the effect cycle of command k - 1. When the command queue
is empty, the walk has ended, the result of command k - 1 has been posted
before A(k) and the result queue has room, then E(k) = A(k) + N_VIS exactly.
A command does not start while the result queue could not take its result, so
software must read the results. A command accepted during the
walk takes effect no earlier than N_VIS cycles after the walk ends.

Each command posts one result, in command order, holding the opcode, the
status code and the low 32 bits of the whole ns of the time base at E, and is
read through CMD_RESULT and CMD_RESULT_TIME (section 4.5). The
testbench recovers E from that time, as it does for grants. A result is posted
within 256 cycles of E, or within 8,192 cycles for a flush.

5.2 Opcodes and arguments
-------------------------

The commands and their arguments are listed in the following table. The word
layout of the arguments is given in section 4.5.1.

====================== ===== ==================================================
Command                Code  Arguments
====================== ===== ==================================================
CMD_NOP                0     none
CMD_CFG_TENANT         1     tenant, class, inverse weight, sigma, rate,
                             inverse rate, burst
CMD_ADD_FLOW           2     flow, tenant, inverse weight, inverse pacing rate
CMD_REMOVE_FLOW        3     flow
CMD_MOVE_FLOW          4     flow, new tenant
CMD_SET_FLOW_WEIGHT    5     flow, inverse weight
CMD_SET_FLOW_RATE      6     flow, inverse pacing rate
CMD_SET_TENANT_WEIGHT  7     tenant, inverse weight
CMD_SET_TENANT_RATE    8     tenant, rate, inverse rate, burst
CMD_FLUSH_TENANT       9     tenant
====================== ===== ==================================================

The formats of the arguments are given in section 6.1.

5.3 Checks and status codes
---------------------------

A command is checked in the order of the following table, and the first check
that fails gives the status. A command that passes every check has status
CMD_OK. Every status other than CMD_OK is an error of the command's effect
cycle, which sets ERR_CMD_REFUSED and counts the command in CNT_REFUSED with
the timing of sections 4.4 and 4.7.

===================== ==== ===================================================
Status                Code Check that fails
===================== ==== ===================================================
CMD_ERR_OPCODE        1    The opcode is above 9.
CMD_ERR_FLOW_ID       2    The flow id is at or above ``NUM_FLOWS``.
CMD_ERR_TENANT_ID     3    The tenant id is at or above ``NUM_TENANTS``, or
                           the tenant of an add, move, set tenant weight, set
                           tenant rate or flush is unconfigured, or the
                           tenant of an add, or of a move to another tenant,
                           already holds 1,024 flows. A move of a flow that
                           is free or whose removal is pending counts as a
                           move to another tenant.
CMD_ERR_CLASS         4    The class argument is above 7.
CMD_ERR_WEIGHT        5    An inverse weight is zero, or 9,216 x w^-1 exceeds
                           2^22 key units (w^-1 above 29,826,161 in raw
                           UQ16.16 units, about 455.11).
CMD_ERR_SIGMA         6    The sigma rule below would be broken for the
                           tenant or the class that the command changes.
CMD_ERR_RATE          7    A rate, inverse rate or pacing rate is outside its
                           range, below.
CMD_ERR_NOT_IDLE      8    An add names a flow that is not free, or whose
                           removal waits for its post-grant event or its
                           release.
CMD_ERR_IDLE          9    A remove, move, set flow weight or set flow rate
                           names a free flow.
CMD_ERR_NOT_READY     10   A remove, move, set flow weight or set flow rate
                           names a flow whose removal waits for its
                           post-grant event or its release.
===================== ==== ===================================================

The sigma rule keeps every parent's virtual time from running ahead of its
children. The weight of a child is derived from its inverse weight as
w = ceil(2^32 / w^-1) in raw UQ16.16 units, so that w x w^-1 is at least one.
The weight sum of a tenant is the sum of the weights of its added flows, and
the weight sum of a class is the sum of the weights of its configured tenants.
A parent with sigma sigma_p (raw UQ8.24) and weight sum W (raw UQ16.16) obeys
the rule when sigma_p x W is at most 2^40, that is when sigma_p never exceeds
1 / W. The rule is checked on the state that the command would leave, for the
parents in the following table.

===================== =========================================================
Command               Parents checked
===================== =========================================================
CMD_CFG_TENANT        The tenant (its new sigma against its flows) and its new
                      class (with the tenant's new weight)
CMD_ADD_FLOW          The tenant
CMD_MOVE_FLOW         The new tenant
CMD_SET_FLOW_WEIGHT   The flow's tenant
CMD_SET_TENANT_WEIGHT The tenant's class
===================== =========================================================

A move to another tenant adds the flow's weight to the new tenant for this
check. A command that cannot change its flow adds nothing to the check. An add of a flow that
is not free, and a move or set flow weight of a flow that is free or whose
removal is pending, pass the sigma rule, and their status is given by the
checks that follow CMD_ERR_SIGMA in the table.

A write of CLASS_SIGMA (section 4.6) that would break the rule for that class
returns SLVERR and leaves the register as it was.

Rates are checked as follows. A pacing inverse rate of zero means the flow is
not paced, and any other value must lie in 83,886 to 3,355,443,200 raw UQ10.22
units (0.02 to 800 ns per byte, 400 Gb/s to 10 Mb/s). A tenant's rate and
inverse rate must be both zero (the tenant is not shaped) or both non-zero.
Non-zero, the rate must lie in 83,886 to 3,355,443,200 raw UQ6.26 units (0.00125
to 50 bytes per ns), the inverse rate in the pacing range, and their raw
product must lie in 2^48 to 2^48 + 2^36. The inverse rate is therefore never
below the reciprocal of the rate, so a tenant is never released before its
tokens have refilled (section 6.9), and is at most 2^-12 above it. The burst
is not checked.

The flows of a tenant count toward its limit of 1,024 from the effect of the
add or move that brings them to the tenant until the effect of the remove,
move or flush that takes them away, whatever their state.

5.4 Effect on a flow
--------------------

The commands that name a flow act on it as shown in the following table, in
which "re-keyed" means that the flow leaves its tenant's flow list and is
listed again with the new tags, with the listing time of E (section 6.6).
Parked flows are listed flows and are handled as such. The granted flow of a
deferred tenant is in service until its post-grant event.

================ =================== =================== =================== ===================
Flow state       Remove              Move to tenant t'   Set weight          Set pacing rate
================ =================== =================== =================== ===================
Free             CMD_ERR_IDLE        CMD_ERR_IDLE        CMD_ERR_IDLE        CMD_ERR_IDLE
Idle             Free at E           Rebased into t' at  New w^-1 used from  New rate used from
                                     E                   the next backlog    the next grant
Listed           Leaves the list,    Leaves the list,    F = S + L x w^-1    New rate used from
                 free at E           rebased, placed in  with the new w^-1,  the next grant
                                     t' at E             re-keyed
Committed head   Withdrawn (below),  Withdrawn, rebased, F = S + L x w^-1    New rate used from
                 free at E           placed in t' at E   with the new        its grant
                                                         w^-1, still head
In service       Removal pending,    Tenant becomes t'   Tags of the granted New rate used from
                 free at its post-   at E, rebased at    frame stand, new    the next grant
                 grant event         its post-grant      w^-1 from the post-
                                     event               grant event
Waiting          Removal pending,    Tenant becomes t'   New w^-1 used at    Release time stands,
                 free at its         at E, rebased at    its release         new rate from the
                 release             its release                             next grant
================ =================== =================== =================== ===================

A move to the flow's own tenant completes with CMD_OK and changes nothing,
unless the flow's removal is pending (section 5.3).
A flow "placed" in its new tenant is handled as a ready flow of that tenant
(section 6.7), so it becomes the committed head of an inactive tenant. A moved
flow's weight moves from one weight sum to the other at E, in every state. A
flow that becomes free leaves its tenant's weight sum at E, also when its
removal is pending. An idle flow is made free by remove with no other effect,
and a flow id that is free can be added again at once.

An ungranted committed head is withdrawn as follows. The flow leaves the head.
The tenant then chooses its next head at E by the choice of section 6.5 with
V = V_t, without deferral, without a refill delay and without a charge to V_t
or the token bucket. A listed tenant's rank is recomputed as F_t = S_t + L x
w_t^-1 from the new head. The head chosen by a refill counts as the committed
head from the refill's start, so a withdrawal during a refill replaces it and
the refill's outcome uses the new head. A listed tenant is listed again with the new tags, and a listed tenant with no
flow left in its list goes inactive and leaves its class list at once. A
waiting tenant stays waiting, with the new head or, when no flow is left, with
none. It keeps its tags and its place in the release list, and its release
tags it when it has a head then and makes it inactive when it has none
(section 6.11). Withdrawal needs no grant, so
remove, move and flush take effect on a committed head that cannot be granted
because its class is paused or disabled or its tenant waits for tokens.

A deferred tenant has no committed head. Its deferral ends at the post-grant
event of its granted flow in every case. When that flow has been removed or
moved meanwhile, the refill that starts then is made without it, so a flush
of a deferred tenant leaves it deferred until that event and inactive N_REF
cycles later.

A flow whose removal is pending is in service or waiting. Its next post-grant
event, with or without EMPTY, or its release makes it free (sections 3.2 and
6.11). A waiting flow keeps its release-list entry until then, so that no flow
id is ever in the release list twice.

5.5 Add flow
------------

Add flow makes a free flow idle under the named tenant, with the given inverse
weight and inverse pacing rate, and adds its weight to the tenant's weight
sum. Its finish tag is set to the tenant's V_t at E, so that its first
backlog starts at the tenant's virtual time, and its next release time to the
time base at E.

5.6 Effect on a tenant
----------------------

The tenant commands act as shown in the following table.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Command
     - Effect at E
   * - Configure, unconfigured tenant
     - The tenant becomes inactive under the given class with the given
       parameters. F_t is set to V_c of its class, V_t keeps its value (zero
       after reset), and the token bucket is set full (tokens equal to the
       burst).
   * - Configure, configured tenant
     - The new parameters replace the old. A change of class rebases the
       tenant into the new class (section 6.12) and moves a listed tenant to
       the new class list. A listed tenant keeps its tags and uses the new
       inverse weight from its next keying, and a change of class tags it at
       E with the new inverse weight. The token bucket is first filled to E
       at the old rate and then capped at the new burst.
   * - Set tenant weight
     - A listed tenant gets F_t = S_t + L x w_t^-1 with the new inverse weight
       and is re-keyed. An inactive or waiting tenant keeps its tags, and the
       new inverse weight is used at its next keying.
   * - Set tenant rate
     - As configure for the bucket. A waiting tenant keeps its release time.
   * - Flush tenant
     - Every added flow of the tenant is removed as by remove flow, all at E,
       and the tenant is left configured with a weight sum of zero. Its flows
       in service or waiting have their removal pending. A listed tenant goes
       inactive, and a waiting tenant stays waiting with no head until its
       release.

6. Scheduling
=============

6.1 Fixed-point formats
-----------------------

Every quantity that the model must reproduce uses one of the formats in the
following table. UQm.n is an unsigned number with m integer and n fraction
bits, and SQm.n the signed two's-complement equivalent. Tag units are bytes
times inverse weight.

===================== ========= ================ ==============================
Quantity              Format    Unit             Notes
===================== ========= ================ ==============================
Time base             UQ64.16   ns               Never stepped
Time increment        UQ16.16   ns per cycle     At least 1.0, reset value
                                                 154,202 raw (2.352936 ns)
Tags S, F, V_c, V_t   UQ48.16   tag units        Stored 64 bits, wrap at 2^48
List rank and key     24 bits   tag units        Tag bits [39:16], wrap-safe
Inverse weight w^-1   UQ16.16   tag units / byte Above 0, at most 455.11
Weight w (derived)    UQ17.16   1 / tag units    ceil(2^32 / raw w^-1)
Sigma                 UQ8.24    tag units / byte Per tenant and per class
Inverse rate          UQ10.22   ns / byte        Pacing and tenant buckets
Rate                  UQ6.26    bytes / ns       Tenant and class buckets
Burst                 UQ24.0    bytes
Release time          UQ64.22   ns               Flows and tenants
Release key           24 bits   ns               ceil(release time) mod 2^24
Tokens                SQ26.26   bytes            Tenant and class buckets
Bytes in flight       UQ24.0    bytes            Per class, saturates
===================== ========= ================ ==============================

Products are exact where the target format holds every bit, and are otherwise
truncated toward zero to the target fraction, except the release time of a
tenant, which is rounded up. Sums wrap at the width of their format.

The time base T(n) of cycle n is zero in cycles 0 and 1 and from then on
T(n) = T(n-1) + I(n-2), where I(n) is the value of TIME_INC in cycle n.
A new increment written in cycle c is therefore first added in cycle c + 2.
Software must keep the increment at or above 1.0 ns, so that every cycle has
its own whole ns value. The block does not check it.

A list key is the whole part of a tag, modulo 2^24. Keys compare wrap-safe:
a precedes or equals b when (b - a) mod 2^24 is below 2^23. Decisions compare
keys rather than full tags, so the fraction and the upper bits of a tag take
no part in the choice. The weight limit and the sigma rule keep every
live key of one parent within 2^22 of the parent's virtual time, and release
horizons stay below 2^23 ns.

6.2 Root
--------

The root chooses the class of each decision. A class may take part in a
decision issued in cycle n when all of the following hold in cycle n:

- CTRL.ENABLE and its CLASS_CTRL.ENABLE are set (section 4),
- its pause is not seen (section 3.5),
- CLASS_CTRL.SHAPE is clear, or its class tokens are not negative (section
  6.10),
- its bytes in flight are below CLASS_INFLIGHT (section 6.10),
- it has at least one listed tenant.

The decision takes the lowest-numbered class that may take part (class 0 has
the highest priority). When no class may take part, no decision is issued.

The block chooses the cycles in which it issues decisions, at most one per
cycle and only while the grant FIFO has room. The testbench takes them from
the grants (section 3.3). The rate target (section 6.13) and the release bound
(section 6.11) limit how long the block may hold a decision back.

6.3 Tags and virtual time
-------------------------

Each level is a WF2Q+ scheduler programmed as rank and eligibility, as in Fast,
Scalable, and Programmable Packet Scheduler in Hardware, sections 4.1 and 4.3.
Each child (flow under a tenant, tenant under a class) has a start tag S and a
finish tag F, and each parent a virtual time V (V_t for a tenant, V_c for a
class). A child with inverse weight w^-1 and head frame length L is tagged as
follows.

- On a new backlog, S = max(F, V_p), with V_p the parent's virtual time in the
  cycle of the backlog. F here is the finish tag of the child's last frame.
- While backlogged (its next frame after a grant), S = F.
- In both cases F = S + L x w^-1.

A flow's L is its head length. A tenant's L is the head length of its
committed head, and its w^-1 is the tenant's own.

In S = max(F, V_p), F counts as later than V_p only when (F - V_p) mod 2^64,
in raw UQ48.16 units, lies in 1 to 2^38 + 2^16 - 1, that is when F leads V_p
by less than 2^22 + 1 tag units. Otherwise S = V_p. A flow chosen by its
tenant leads V_t by less than that afterwards (one frame at the weight limit),
so a larger difference is treated as an old tag of a child that stayed idle
while V_p ran on. The rule holds across the 2^48 wrap of the tags, so a child
idle for any length of time never aliases.

A child is listed with rank F and eligibility key S, both cut to 24-bit keys.
When a parent chooses a child with virtual time V, it first clamps V. Let m
be the smallest S key among the listed children and v the whole part of V.
When m is later than key(V), V takes the value v + ((m - v) mod 2^24) with a
zero fraction, and otherwise V is unchanged. The chosen child is then the listed child
with the smallest F key among those whose S key precedes or equals key(V).
Ties are settled as in section 6.6. The clamp is kept in V. Because of the
clamp, a parent with any listed child always has an eligible one.

A flow that becomes its tenant's committed head without a choice (section
6.7) clamps V_t in the same way, with m the key of its own S. Without this
clamp, a tenant whose flows are backlogged one at a time never raises V_t to
their start tags, and when sigma_t is below the flow's w^-1 the flow's keys
run ahead of V_t by L x (w^-1 - sigma_t) per frame until they leave the half
range.

A parent's virtual time advances by L x sigma_p for each frame of length L
granted from it, added after the choice. Between grants it changes only by the
clamp and by rebasing (section 6.12).

6.4 Decisions
-------------

A decision issued in cycle d does the following, in order, after every input
visible in cycle d has been applied (section 7.2).

1. Root: the class c of section 6.2.
2. Class: the key K is the class virtual time seen by the decision (below).
   The tenant t is chosen from c's listed tenants by section 6.3 with V = K,
   and the clamped K is the decision's clamp value C_d.
3. Grant: t's committed head h is granted with its head length L, class c and
   the time of cycle d. h is in service from cycle d on.
4. Tenant charges: V_t advances by L x sigma_t. The token bucket of t is
   filled to the time of cycle d, capped at the burst and charged L
   (section 6.9). The pacing release time of h advances (section 6.8).
5. Refill: t leaves its class list and starts a refill in cycle d (section
   6.5).
6. Class charges: V_c, the class tokens and the class bytes in flight are
   charged as described below and in section 6.10.

The class virtual time is charged with a lag of D_V = 16 decisions of the same
class. Let decisions of class c be numbered k = 0, 1, 2 from reset. Decision
k produces its clamp value C_k and its length L_k, and the class keeps the
running value W with W(-1) the class virtual time at reset (zero) and W(k) =
max(W(k-1), C_k) + L_k x sigma_c. The class virtual time seen in a cycle in
which n decisions of class c have already been issued is W(n - 1 - D_V), or
W(-1) while n is at most D_V. Every use of V_c sees this value, including
decisions, the tags of a tenant's new backlog and rebasing.

Each charge uses the sigma in force at its decision. A tenant's V_t has no
lag, and decisions and tag computations see the charges and clamps of all
earlier decisions.

6.5 Refill and deferral
-----------------------

A refill chooses a tenant's next committed head. It starts in a cycle s and
its outcome takes effect in cycle s + N_REF, with N_REF = 64. Between the two
the tenant is refilling and in no class list, so a tenant is granted at most
once every N_REF cycles. A refill starts at each grant of the tenant (s = d,
the decision cycle) and at the end of a deferral (below).

Choice. At s the tenant chooses from its listed flows of cycle s by section
6.3 with V = V_t (after the charge of step 4 when s is a decision cycle). The
chosen flow leaves the list and is the refill's head. When no flow is listed
the refill has no head.

Deferral. At a grant the choice is deferred when the granted flow h could be
the next head. Let V be V_t after the charge, m the smallest S key among t's
listed flows, V' the clamp of V over them (section 6.3), b the flow that the
choice would take with V', and F_h the finish tag of the granted frame. The
choice is deferred when any of the following holds in cycle d:

- t has no listed flow,
- key(V) precedes m and key(F_h) precedes m, so that h alone would be
  eligible if it were listed,
- key(F_h) precedes or equals key(V') and key(F_h + 64 x w_h^-1) precedes
  the F key of b, so that h with the shortest frame would win.

A deferred tenant chooses nothing at d and keeps V_t without the clamp. Every
listed flow, b included, stays in the list with its listing time unchanged. It stays deferred until the cycle v in
which the post-grant event of h is applied, and is absent from its class meanwhile. At v, after h has been
placed as a ready flow, waiting, idle or free by that event (section 6.7), the
tenant starts a refill with s = v. No charge is made at v.

Outcome. At s + N_REF the refill takes effect as follows.

- With a head h' and the tenant's tokens not negative, h' becomes the
  committed head, the clamp of the choice is kept in V_t, and the tenant is
  listed in its class with S_t = max(F_t, V_c) by the rule of section 6.3
  and F_t = S_t + L' x w_t^-1 (L' the head length of h'), listing time
  s + N_REF.
- With a head and negative tokens, h' becomes the committed head and the
  tenant goes to the release list in cycle s + N_REF with the release time
  computed at its last grant (section 6.9), or is listed as above when that
  time is already due.
- Without a head and with flows listed in the tenant's flow list in cycle
  s + N_REF (flows that became ready during the refill), the tenant starts a
  new refill with s' = s + N_REF.
- Without a head and with no listed flow, the tenant goes inactive.

Every outcome that lists the tenant tags it as a new backlog, with V_c seen
in cycle s + N_REF. A tenant that goes to the release list instead is tagged
at its release (section 6.11), so each listing charges its head frame to F_t
once. The token bucket is not filled at an outcome, so its tokens are
those left by the charge of the tenant's last grant. A tenant that stays backlogged would keep S_t = F_t under WF2Q+,
but the refill delay can keep a tenant with a large share of its class's
weight from taking every grant that share calls for. Its F_t would then fall
behind V_c without bound and its keys would leave the half range, so the
start tag is raised to V_c instead, and such a tenant gives up the service it
could not take.

The clamp of a choice is applied to V_t at s, so tags computed for the
tenant's flows during the refill see it. The head chosen at s is the
tenant's committed head for every command from s on.

6.6 Ties and listing time
-------------------------

When two children of one parent have equal F keys and both are eligible, the
one listed earlier wins. A child's listing time is the cycle of the input or
decision that last listed it, and within one cycle the order of section 7.2.
Parking a flow and merging it into a refill do not change its listing time.
A deferral leaves every listing time as it was. Re-keying by a
command gives the command's effect cycle.

6.7 Flow backlog
----------------

A flow becomes backlogged at an unflagged event for an idle flow (new backlog)
and at a post-grant event with a length (continued backlog), both at the
event's visibility cycle v. In either case its pacing release time R is
checked first (section 6.8). When R is due in cycle v, the flow is ready at
once. Otherwise it goes to the release list and becomes ready at its release
(section 6.11), which counts as a new backlog.

A flow that becomes ready is tagged by section 6.3 against its tenant's V_t,
as a new backlog or a continued one, and then placed as follows.

- When its tenant is inactive, it becomes the committed head, V_t is clamped
  to its S (section 6.3), and the tenant's token bucket is filled to the
  current time. With tokens not negative the tenant has a new backlog,
  S_t = max(F_t, V_c) and F_t = S_t + L x w_t^-1, and is listed in its class
  in the same cycle. Otherwise it goes to the release list as in section 6.9
  and is tagged at its release.
- When its tenant is waiting with no committed head, it becomes the committed
  head, V_t is clamped to its S, and the tenant stays waiting.
- Otherwise (the tenant is listed, refilling, deferred or waiting with a
  head) it is listed in its tenant's flow list with listing time v.

6.8 Pacing
----------

A paced flow has an inverse pacing rate rho^-1 and a next release time R
(UQ64.22 ns). R is due in cycle n when ceil(R) is at most the whole ns of the
time base in cycle n.

- When an idle flow gets a new backlog, R becomes the later of its stored value
  and the time base, so an idle flow banks no credit.
- At each grant of the flow, R advances by L x rho^-1 at the rate in force at
  that grant (section 5.4), and the fraction is carried.
- A flow that is not paced (rho^-1 = 0) is always due, and its grants leave R
  unchanged.

6.9 Tenant token buckets
------------------------

A shaped tenant has a rate r, an inverse rate r^-1, a burst B, a token count
(SQ26.26 bytes) and the time u of its last fill. Filling the bucket to time
now adds r x (now - u), truncated, caps the tokens at B and sets u to now. The
elapsed time saturates at 2^34 ns, which fills any legal burst at the lowest
rate.

At each grant the tenant's bucket is filled to the decision time and charged
the granted length. When the tokens are then negative and the tenant has a
new head, the tenant goes to the release list with release time now +
(-tokens) x r^-1, rounded up. Its release is a new backlog of the tenant. A
tenant that goes inactive with negative tokens keeps them, and its next new
backlog fills the bucket first and goes to the release list while the tokens
are still negative. A released tenant is listed without a further check of
its tokens, which are not negative at its release time. A tenant that is not
shaped does not wait.

The bucket of a tenant that is not shaped is filled at rate zero and charged
at each grant like any other, and its tokens wrap at their width, so a rate
set later starts from the tokens then held.

6.10 Class shaping and bytes in flight
--------------------------------------

A class with shaping on has a rate r_c (CLASS_RATE) and a burst B_c
(CLASS_BURST) and a token
count that starts full. In every cycle the tokens gain r_c x I, truncated,
where I is the time increment added in that cycle, and are capped at B_c. The
tokens are kept and filled whether shaping is on or off. The class bytes in
flight start at zero.

A decision of class c issued in cycle d charges its length L to the class
tokens and adds L to the class bytes in flight in cycle d + N_VIS. In each
cycle the gain is added and capped at B_c before a charge landing in that
cycle is subtracted. A
completion of class c visible in cycle v subtracts its bytes in cycle v, after
any charge landing in the same cycle, and clamps at zero with ERR_CPL_UNDERFLOW.
Bytes in flight saturate at 2^24 - 1. Because the charges land N_VIS cycles
after the decision, a class may overrun its limit and its bucket by the grants
of up to N_VIS / 2 decisions.

6.11 Release list
-----------------

Flows waiting for their pacing time and tenants waiting for tokens are held in
one release list, ordered by release key and then by arrival stamp. The stamp
is the order in which entries were placed in the list, in the cycle order of
section 7.2. An entry is due in the first cycle in which its release time is
due (section 6.8). Releases leave in list order, at most one every two cycles.
Release i, whose entry is due in cycle q(i), is visible in cycle

   r(i) = max(q(i) + N_REL, r(i - 1) + 2)

with N_REL = 12. A release makes the flow or tenant ready as a new backlog, in
the cycle order of section 7.2. A released tenant with a committed head is
tagged then, S_t = max(F_t, V_c) with F_t the finish tag of its last granted
frame and V_c seen in the release cycle, and F_t = S_t + L x w_t^-1 with L the
head length.

The release bound below is stated in the time base. It applies while every
increment added from the due cycle on is at most 0x44924 (4.285706 ns), a
range that holds every slew of the 425 MHz clock. The time base of the cycle
before the due cycle is below ceil(R), the release is visible N_REL + 2k
cycles after the due cycle, and the decision after it may come one cycle
later, because decisions are issued once per slot (section 6.13). The bound
grants the 2k cycles, so N_REL + 2 = 14 increments must fit in 60 ns, and
14 x 0x44924 is 59.9998 ns. No bound is given while a larger increment is in
force.

Entries leave the release list only by release, and every release takes its
two-cycle place. A flow whose removal is pending becomes free at its release
and is not listed. A tenant released with no committed head goes inactive. A
flow moved while waiting stays waiting and is released into its new tenant.
Because a waiting flow or tenant is never made free or inactive before its
release, no id is in the release list twice.

Release bound. For an entry with release time R, let k be the number of
entries before it in the list that are still waiting when it is due. The entry
is visible no later than N_REL + 2k cycles after it is due. When from then on
its class may take part with no higher-priority class taking part, the block
is enabled, the grant FIFO has room, and the decision after its release
chooses it (for a flow, with its tenant), that decision is issued no later than
ceil(R) + 60 ns + 2k cycles. No entry is granted before its release time,
because its decision cannot come before its visibility cycle.

6.12 Rebasing
-------------

A child that moves to another parent keeps its credit against its old parent's
virtual time. Its reference tag G is rebased as G' = V_new + max(0, G - V_old),
with V_old and V_new the virtual times of the old and new parent at the
rebase. G - V_old counts only when G is later than V_old by the rule of
section 6.3, and is zero otherwise. G is S for a listed child or a committed
head, which is then tagged as a new backlog against V_new (section 6.3), so
that its new start tag is G'. G is F for an idle, waiting or in-service child,
and G' is used at its next backlog. A flow moved by CMD_MOVE_FLOW is rebased
against V_t of the two tenants. A tenant that changes class is rebased against
V_c of the two classes. An added flow starts at V_t of its tenant and a newly
configured tenant at V_c of its class (section 5).

6.13 Throughput
---------------

With every flow backlogged, events at one per cycle and one command per 1,000
cycles, the block issues one decision per slot, which is 212.5 M grants per
second. This holds when successive decisions of one class fall in different
sublists of one parent with mixed weights and when every class holds enough
tenants to cover the refill time. It is a performance target, measured by the
rate tests with the replay and stall counters, and changes no behaviour in
this section.

A tenant is granted at most once every N_REF cycles (section 6.5), and a
deferred tenant waits in addition for the queue manager's post-grant event.
A class that holds fewer than N_REF / 2 backlogged tenants therefore cannot
take every slot, and one tenant holding a class receives at most one grant
every N_REF cycles. The rate tests report these cases as figures.

6.14 Consecutive grants of one flow
-----------------------------------

A flow in service is in none of its tenant's lists. When it could be its
tenant's next head, the tenant's choice is deferred to its post-grant event
(section 6.5), so the flow competes with its new head length and S = F as a
backlogged flow. A flow that holds most of its tenant's weight therefore
receives consecutive grants of its tenant as WF2Q+ requires, one every N_REF
cycles or more, and each backlogged flow stays within one maximum frame of
its fluid fair share at every grant of its tenant.

7. Visibility and ordering
==========================

7.1 Visibility times
--------------------

Every input has a fixed visibility cycle, and a decision issued in cycle d
sees exactly the inputs visible in cycle d or earlier. The visibility cycles
are given in the following table.

==================================== =============================================
Input                                Visible in cycle
==================================== =============================================
Event accepted in cycle c            c + N_VIS (N_VIS = 24)
Completion accepted in cycle c       c + N_VIS
Command                              Its effect cycle E, at least A + N_VIS
                                     (section 5.1)
Register write taking effect in c    c + N_VIS, except the time increment
                                     (section 6.1)
Pause edge before the end of cycle c c + N_XOFF (N_XOFF = 3)
Release of an entry due in cycle q   r = max(q + N_REL, previous release + 2)
Class charges of a decision in d     d + N_VIS
Refill started in s                  s + N_REF (N_REF = 64, section 6.5)
Class virtual time                   After D_V further decisions of the class
                                     (section 6.4)
==================================== =============================================

The block holds an early update back, and makes a decision wait for a late
one, so these cycles do not vary with load. A decision depends only on the
visible inputs and the earlier decisions, so the testbench derives what each
decision saw from its decision cycle (section 3.3) and the command effect
cycles (section 5.1).

7.2 Order within one cycle
--------------------------

When several inputs become visible in the same cycle, they are applied in the
following order, and the decision of that cycle, if any, comes last.

1. Register writes.
2. The command whose effect cycle it is.
3. Refill outcomes, in the order in which their refills started.
4. The release of that cycle.
5. The event of that cycle, and the refill that it starts.
6. Class charges that land, then the completion of that cycle.
7. The decision, and the refill that it starts.

7.3 Requests that meet
----------------------

The outcome of requests that meet on one flow, tenant, class or resource is
given in the following table. "Before" and "after" refer to visibility
cycles.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Requests
     - Outcome
   * - Two events for one flow
     - Applied one per cycle in acceptance order. An unflagged event for an
       idle flow followed by a second one: the second is coalesced.
   * - Unflagged event and grant of the flow (event crosses grant)
     - The event is coalesced. It does not end service.
   * - Post-grant event before the flow's decision
     - Visible while the flow is not yet in service: ERR_EVT_UNEXPECTED. The
       queue manager must not do this (section 3.2).
   * - Event and decision of the flow, same cycle
     - The event is applied first, and the decision sees it.
   * - Event for a flow of a refilling or deferred tenant
     - The flow is listed in its tenant's flow list. A refill that started
       before the event does not see it.
   * - Refill outcome and event for a flow of the same tenant, same cycle
     - The outcome first. When it makes the tenant inactive, the event's
       flow becomes its committed head.
   * - Post-grant event of the granted flow of a deferred tenant
     - The flow is placed first, then the tenant starts its refill in the
       same cycle, so the flow can be chosen again.
   * - Command and event on one flow, same cycle
     - The command first. Add then event: the event starts a backlog. Remove
       of an idle or listed flow then event: ERR_EVT_FLOW. Remove of a flow
       in service then its post-grant event: the flow becomes free.
   * - Move or reweight while the grant is in the grant FIFO
     - The granted frame keeps the old tenant and tags. The new tenant and
       weight apply from the post-grant event.
   * - Remove, move or flush of an ungranted committed head
     - Withdrawn at E without a grant (section 5.4).
   * - Command and decision, same cycle
     - The command first. A head removed at E is not granted at E.
   * - Remove and release of one waiting flow, same cycle
     - The command first. The removal is pending, and the release makes the
       flow free without listing it.
   * - Remove of a waiting flow, then add of the same id
     - CMD_ERR_NOT_IDLE until the flow's release has made it free.
   * - Release and event for two flows of one inactive tenant, same cycle
     - The release first, so the released flow becomes the committed head.
   * - Release of a tenant and a decision of its class, same cycle
     - The release first, so the decision can choose the tenant.
   * - Two releases due together
     - Released in stamp order, two cycles apart.
   * - Two commands
     - Never in one cycle. Executed in queue order.
   * - Two decisions of one class
     - The later one sees every tenant and flow effect of the earlier one and
       V_c without the last D_V charges.
   * - Grant charge and completion on one class, same cycle
     - The charge first, then the completion, in the cycle they become
       visible.
   * - Completion before the charge of its grant
     - Cannot occur for an honest transmit path, as a completion follows its
       grant transfer. Otherwise clamps with ERR_CPL_UNDERFLOW.
   * - Pause and decision of the class
     - Decisions up to c + 2 go ahead and their grants are delivered.
   * - Class enable write and decision
     - From c + N_VIS. Decisions before it go ahead.
   * - Read and write of one register, same cycle
     - A read that returns the value of the write's effect cycle, or of a
       later cycle, returns the new value (section 3.6).
   * - Doorbell with the queue full
     - OKAY, ERR_CMD_OVERFLOW, nothing queued.
   * - Time increment write and a release due
     - The due cycle follows the time base as written (section 6.1).
   * - Two tenants or flows with equal F keys
     - The one listed earlier (section 6.6).
   * - Configure tenant and add flow to it
     - In queue order. The add is checked against the sigma and state after
       the configure.
   * - Add, or move from another tenant, into a tenant that holds 1,024
       flows
     - CMD_ERR_TENANT_ID. A flow whose removal or move out of the tenant has
       taken effect no longer counts, even while it is still in service or
       waiting.
   * - Flush and a later add to the same flow
     - The add succeeds once the flow is free. A flow in service or waiting
       is free only after its post-grant event or its release
       (CMD_ERR_NOT_IDLE before).

Requests that share no state are unordered, and their order is free. This
covers two flows of different tenants, two classes (except through the root
priority), and AXI4-Lite accesses to different registers.

8. Reset and initialization
===========================

8.1 Reset
---------

Reset is synchronous and active low and takes effect at every rising edge at
which ``rst_n`` is low. It clears all control state. After reset, all flows
are free, all tenants unconfigured, all lists empty, the grant FIFO and the
command queue empty, the time base, counters, errors and bytes in flight zero,
and the registers at their reset values (section 4). Grants in the grant FIFO
and commands in the queue are lost, and the queue manager must treat all
flows as ungranted after a reset.

While ``rst_n`` is low and in cycle 0 every ready and valid output is low and
``irq`` is low. A transfer offered during reset is not accepted.

8.2 Initialization walk
-----------------------

The initialization walk starts in cycle 0 and clears the list descriptors,
free lists and flow and tenant tables. It ends within ``NUM_FLOWS`` + 4,096
cycles, and STATUS.INIT_DONE (section 4.2) reads one
from the cycle it ends, W.

What each port accepts is given in the following table.

================ ================== ===================== =====================
Port             During reset       During the walk       From cycle W
================ ================== ===================== =====================
AXI4-Lite        Nothing            Reads and writes from Reads and writes
                                    cycle 1
Commands         Nothing            Queued, none starts   Start, first effect
                                                          no earlier than
                                                          W + N_VIS
Events           Nothing            Nothing               Accepted
Completions      Nothing            Nothing               Accepted
Grants           None               None                  Issued
Pause            Ignored            Synchronized, seen    Seen
================ ================== ===================== =====================

The first event may be offered in cycle W and is accepted there. An access
on AXI4-Lite offered in cycle 0 is accepted in cycle 1.

9. Errors, counters and interrupts
==================================

9.1 Errors
----------

Errors never corrupt the scheduling state. Each error sets a sticky bit in
ERR_STATUS (section 4.4), cleared by writing one. An error that
occurs in the cycle of the clear leaves its bit set. The bits are given in the
following table.

===================== === ======================================================
Error                 Bit Cause
===================== === ======================================================
ERR_EVT_FLOW          0   Event for a flow out of range or free, dropped
ERR_EVT_LEN           1   Event length outside 64 to 9,216, dropped
ERR_EVT_UNEXPECTED    2   Event that the flow state does not admit, or EMPTY
                          without POST_GRANT, dropped
ERR_CPL_UNDERFLOW     3   Completion larger than the bytes in flight, clamped
ERR_CMD_REFUSED       4   Command completed with a status other than CMD_OK
ERR_CMD_OVERFLOW      5   Doorbell write with the command queue full
ERR_STARVATION        6   A class starvation alarm rose
(reserved)            7   Reads zero
===================== === ======================================================

Pool exhaustion and a broken list invariant cannot occur while the checks of
section 5 hold. They are covered by assertions and have no error bit.

9.2 Starvation alarm
--------------------

Each class has an age counter and an age limit (CLASS_AGE, zero disables the
alarm). The counter counts the cycles in which the class may take part
(section 6.2) and no decision of the class is issued. It returns to zero at
each decision of the class and in each cycle in which the class may not take
part. The alarm rises once in each run of the count, in the first cycle in which
the count is at or above the limit, and sets CLASS_STATUS.ALARM of the class
and ERR_STARVATION. A limit written at or below the running count therefore
raises the alarm in the cycle in which it becomes visible (section 7.1).
Section 4.6 gives how the alarm bit reads and clears.
The alarm is the starvation check of Fast, Scalable, and Programmable Packet
Scheduler in Hardware, section 4.4, applied per class.

9.3 Counters
------------

The counters (section 4.7) are 32 bits wide, wrap, and are cleared only by
reset. They count grants (CNT_GRANTS), events dropped with an error
(CNT_DROPPED), refused commands (CNT_REFUSED), granted bytes per class
(CNT_BYTES), list replays (CNT_REPLAYS), RAM bank stalls (CNT_BANK_STALLS),
cycles with a list hazard wait (CNT_HAZARD_STALLS), decision slots held for
a late input (CNT_DECISION_WAITS), decision slots given to a plain PUSH of a
full pending set (CNT_PENDING_FULL) and decision slots taken by commands
(CNT_COMMAND_SLOTS). The replay, stall, wait and slot counters are
performance counters. Their values depend on the implementation, and the
tests report them but do not compare them with the model.

9.4 Interrupt
-------------

``irq`` is registered. In each cycle it is high when, in the cycle before, an
error status bit was set together with its bit in IRQ_ENABLE (section 4.4).
It therefore rises one cycle after the first such bit
is set and falls one cycle after the last one is cleared.
