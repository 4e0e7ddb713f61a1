=====================================
Normanton-TM Scheduler Design
=====================================

1. Design
=========

1.1 Paths
---------

``nmt_sched`` applies every input of the block specification, section 7.1, in
its visibility cycle and issues decisions in real time. Each kind of input has
a path of its own, and the paths run side by side. A path is a pipeline of
fixed latency. It starts in a fixed cycle relative to its input's visibility
cycle and waits only for its own data (a table read, a tag, a list answer),
never for another path's answer. The paths are listed in the following table.

============ ======== =======================================================
Path         Start    Work
============ ======== =======================================================
Decision     d        Root choice of class c, tenant-list PUSH_DEQ with the
                      best pending tenant of c, grant of the chosen tenant's
                      committed head, tenant and class charges, refill start
Refill       s        Flow-list DEQ or PUSH_DEQ with key V_t, head read,
                      outcome at s + N_REF into the pending set, the release
                      list or the inactive state
Event        v        Flow state read-modify-write, tags and pacing check,
                      then committed head (with a class listing), parking
                      slot, flow list or release list
Release      r        As an event, for a released flow or tenant
Command      E        Command effect on quiet tables (section 7)
Class charge d + 24   Root state only, unchanged from the present root
============ ======== =======================================================

Every time in this document is a cycle offset from the start of its path:
d for a decision, s for a refill, v for an event, r for a release and E for a
command. A slot is two cycles. Decisions issue only in phase 0 of the slot
(the cycles in which the flow table's ``phase`` is ``PHASE_0``), so d is
always even and the tenant-list engine's other cycle of the slot is free for
plain pushes.

1.2 The tenant rule
-------------------

A decision's tenant is known 21 cycles after its issue, when the tenant list
answers, and its charges are issued one cycle later. Until then no path can
know whether a listed tenant has been taken. Every path therefore reads a
listed, refilling or deferred tenant's state and V_t, and issues its requests
for that tenant, at its visibility cycle plus R, with R = 22. In the cycle
y + 22 the charges of every decision issued before y have been issued to
``nmt_vtime`` and ``nmt_shaper``, and the charge of a decision issued in y
itself is issued in the same cycle behind the path's request, which keeps
the order of the block specification, section 7.2, in which every input of a
cycle comes before that cycle's decision.

An inactive or waiting tenant is read at once, because no decision in flight
can hold it. This is what lets a new backlog or a release list a tenant in its
visibility cycle.

1.3 Fixed numbers
-----------------

The numbers that set the paths are listed in the following table. The first
four are the visibility numbers of the block specification, section 7.1, and
are the fixed latencies of the paths.

=============== ======= ======================================================
Name            Value   Meaning
=============== ======= ======================================================
N_VIS           24      Event and completion visibility, class charge landing
N_REL           12      Release visibility after the due cycle
N_REF           64      Refill outcome after the refill start
D_V             16      Class key lag in decisions of the class (section 6.2)
R               22      Tenant rule offset (section 1.2)
L_LIST          21      Answer latency of an idle list engine
VT_LATENCY      12      Tag and virtual-time latency of ``nmt_vtime``
SH_LATENCY      25      Bucket and pacing latency of ``nmt_shaper``
FT_READ         2       Flow-table read latency
K_LIST          34      Flow-list issue offset, the same for every path
K_KEY           4       Listing pipeline, from tenant fields to a pending key
PENDING         16      Entries of the class pending set
=============== ======= ======================================================

2. Decision path
================

2.1 Issue
---------

A decision is issued in an even cycle d when all of the following hold:

- a class may take part (block specification, section 6.2), from the class
  state registered in d - 1 and the listed count of each class, which counts
  tenants in the class list and in the pending set,
- the grant FIFO has room for every decision in flight and this one,
- the tenant-list engine's decision port is ready,
- no input whose visibility cycle is d or earlier and which could change the
  root's choice is still unapplied (section 9).

The root takes the lowest-numbered class that may take part. A class whose
listed count may still change in d because a listing of the cycle is not yet
resolved holds back every decision of that class and of every class after it.
Decisions of classes before it go ahead.

2.2 Pipeline
------------

The decision pipeline is given cycle by cycle in the following table.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Work
   * - d
     - Root choice of c. Tenant-list PUSH_DEQ on parent c, key V_c seen in
       d, carrying the registered best pending tenant of c (section 6), or
       DEQ when none is pending. The time base of d is latched for the
       grant. The decision count of c advances.
   * - d + 21
     - Tenant-list answer: tenant t and the clamped key C_d. The class
       charge W(k) = max(W(k - 1), C_d) + L x sigma_c is issued to
       ``nmt_vtime`` with L from the head-length flops of t. Tenant record
       read of t.
   * - d + 22
     - Record of t: committed head h, F_h, w_h^-1, sigma_t. Grant FIFO write
       (h, c, L, time of d). Flow h marked in service in the flow table
       (grant port, phase 0) and in the event table. V_t charge by L x
       sigma_t and bucket fill to the time of d with charge L issued. L
       handed to the root (N_VIS - 2). Phase of t set to refilling. Refill
       record opened with s = d.
   * - d + 33
     - W(k) lands in the class history of ``nmt_vtime``.
   * - d + 34
     - Charged V_t' returned to the refill path.
   * - d + 47
     - Bucket result: tokens negative or not, and the release time of a
       negative bucket, written to the tenant record.

The grant carries the time base of d, so it is the time of its real decision
cycle. The flow h is in service from d for every reader, because no reader
looks at a flow of a listed tenant before y + R (section 1.2), and h is
marked at d + 22.

3. Refill path
==============

3.1 Pipeline
------------

A refill starts at each decision (s = d) and at the post-grant event of a
deferred tenant's granted flow (s = v). The path is given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Work
   * - s + 22
     - V_t request. For s = d this is the decision path's charge. For the end
       of a deferral it is a read with no charge. The tenant is marked clamp
       pending, behind the requests of every input visible in s.
   * - s + 34
     - V_t' returned. Flow-list request issued in the order of section 8.2:
       PUSH_DEQ with the parked flow, or DEQ, key key(V_t'). A refill started
       by a decision carries the granted flow as the bound entry (rank key(F_h
       + 64 x w_h^-1), key key(F_h)) for the deferral test.
   * - s + 55
     - Flow-list answer with an idle parent: the head h', or the bound, or
       nothing. The clamp of the answer is written to V_t. Clamp pending
       clears.
   * - s + 56
     - Flow-table record and tag reads of h' (refill read port and tag port,
       phase 0).
   * - s + 58
     - Head length L' and finish tag F' of h'. Tenant record and head-length
       flop written. Product P = L' x w_t^-1 started.
   * - s + 60
     - P ready. The outcome is formed: listing pipeline start (section 6.2)
       when tokens are not negative or the release time is due in s + 64, a
       release-list push otherwise, a new refill when no head was chosen and
       the tenant counts a listed or parked flow, and the inactive state
       otherwise.
   * - s + 64
     - Outcome visible (N_REF): the tenant is in the pending set, in the
       release list, refilling again (s' = s + 64) or inactive.

When the bound wins, nothing is removed from the flow list, the tenant is
deferred from s + 56, and it keeps V_t without the clamp. Its granted flow
stays in service, and its post-grant event starts the next refill.

3.2 Deferral test
-----------------

The deferral test is made by the refill itself with the bound entry of
architecture section 4.3: the refill started by a decision carries the granted
flow as the bound (rank key(F_h + 64 x w_h^-1), key key(F_h)), which loses
every tie. When the bound wins, nothing is removed, V_t keeps no clamp and
the tenant defers. Every listed flow keeps its listing time (block
specification, section 6.5).

4. Event path
=============

4.1 Intake and classification
-----------------------------

An event accepted in cycle c is visible in v = c + N_VIS. Events leave the
event queue in acceptance order, one per cycle, so the event path holds them
in a pipeline of fixed depth. The front of the path is given in the following
table.

================ ===========================================================
Cycle            Work
================ ===========================================================
v - 23           Flow-table lookup (record read 0, every cycle)
v - 21           Status, tenant and head length. Range, flag and length
                 checks (block specification, section 3.2, checks 1 to 3)
v - 20           Tenant phase from the phase flops, projected to v
================ ===========================================================

The projected phase takes every change whose cycle is v or earlier and which
is already known: earlier events and releases in their own pipelines, refill
outcomes (known at s + 56 for s + 64) and commands (known at their start). An
inactive or waiting tenant takes branch A. A listed, refilling or deferred
tenant takes branch B. A tenant whose projected phase may still change before
v (a refill outcome due at v or earlier that is not yet formed) takes branch
B, and the decisions of its class are held from v until the event has been
applied (section 9), because the outcome may leave the tenant inactive.

4.2 Branch A, inactive or waiting tenant
----------------------------------------

Only a new backlog (an unflagged event for an idle flow) can reach branch A,
because a flow in service, listed or committed belongs to an active tenant. The
branch is given in the following table.

================ ===========================================================
Cycle            Work
================ ===========================================================
v - 20           Flow tag read (tag port) and tenant record read
v - 19           Product P = L x w_t^-1 started
v - 18           F and w^-1 of the flow, stored pacing time. New-backlog tag
                 request to ``nmt_vtime`` with the clamp of V_t to S
v - 6            S and F of the flow, V_t clamped
v - 4            Listing pipeline start, when the tenant is inactive and
                 its bucket flag says tokens are not negative
v - 2            Pacing check: the stored pacing time against the time base
                 of v, known from v - 2. A flow not due goes to the release
                 list instead, and the listing is withdrawn before v
v                Flow committed head, tenant listed and in the pending set,
                 or committed head of a waiting tenant, or pushed to the
                 release list. Flow state write (event status port)
v + 34           For a waiting tenant with a committed head, flow-list PUSH
                 in the order of section 8.2
================ ===========================================================

An inactive tenant whose bucket flag says tokens are negative needs its bucket
filled to the time of v before the choice between listing and release. The
fill is issued at v - 2, when that time is known, and answers at v + 23.
Decisions of the tenant's class and of the classes after it are held from v
until the answer, and each held cycle is counted (section 11).

4.3 Branch B, active tenant
---------------------------

Work for a flow of an active tenant is done behind the decisions, at v + R,
as given in the following table.

================ ===========================================================
Cycle            Work
================ ===========================================================
v + 20           Flow tag read
v + 21           Flow status read, after the grant write of the decision of
                 v - 2 at v + 20 and before that of the decision of v
v + 22           Tag request: S = max(F, V_t) for a new backlog, S = F for a
                 continued one. Pacing check and pacing advance request
v + 23           State check of the block specification, section 3.2, check
                 4. A dropped event sets its error bit and count and its tag
                 result is discarded. Flow status write
v + 34           Tags returned. Parking or flow-list request in the order of
                 section 8.2, or a release-list push
================ ===========================================================

A tenant marked clamp pending holds its branch B tag requests until the clamp
of its refill has been written, which is at most s + 55, because the clamp of
a refill started before v is part of V_t at v. The flow-list requests of the
tenant stay in order behind them. The next refill of the tenant starts no
earlier than s + 64 and issues at s + 98 or later, so the wait never reaches
a later refill.

The state check of a branch B event reads the status after every decision
issued before v has marked its flow in service. A post-grant event that comes
before its grant has left the block therefore finds the flow in service, and
the event table follows the same rule. The error bit and the dropped count of
a branch B event change at v + 23.

5. Release path
===============

The release list follows the clock. Its client cycle is the present cycle and
its time base the present time base, so an entry due in q is taken in q and
reaches the scheduler with its visibility cycle r by q + 2, which is r - 10
or earlier. The release path is given in the following table.

================ ===========================================================
Cycle            Work
================ ===========================================================
r - 10           Release taken from the release queue. Tenant phase
                 projected to r. Flow tag read for a flow release
r - 8            Flow release to an inactive or waiting tenant: new-backlog
                 tag request with the clamp of V_t
r - 4            Tenant release: listing pipeline start with the product
                 stored at its refill outcome
r + 4            Flow release: listing pipeline start for its inactive
                 tenant
r + 22           Flow release to an active tenant: branch B of the event
                 path from here, ending in the parking slot
================ ===========================================================

A released flow whose tenant is inactive lists the tenant eight cycles after
r with the present tag latency. Decisions of its class and the classes after
it are held from r until r + 8 and the held cycles are counted. With an idle,
unpaused class the decision after the release is then issued at q + 20 or
q + 21, which is 21 cycles (49.4 ns) after the due cycle and within the bound
of the block specification, section 6.11. A new-backlog tag of four cycles or
less, with the product L x w^-1 formed when the flow entered the release
list, removes the hold. A released tenant is listed in r without a hold.

6. Class pending set
====================

6.1 Entries
-----------

A tenant listed by a refill outcome, a release, a new backlog or a command
enters the pending set in its listing cycle x, with its keys, and is
visible to decisions from x. Each entry holds the tenant, its class, its
listing cycle, F_old (the tenant's stored finish tag), the product P of its
head length and w_t^-1, and the keys of section 6.2. The set holds PENDING =
16 entries shared by the eight classes. Entries leave the set in three ways:

- carried by a decision of their class as the pushed entry of its PUSH_DEQ,
  when they are the best pending tenant of the class,
- pushed by a plain PUSH in the decision slot of their class, when they are
  the oldest pending tenant of the class with the rank of the best one and
  are older than it,
- pushed by a plain PUSH in phase 1 of a slot, oldest first, when their class
  is not the class decided in that slot.

Each decision carries the best pending tenant of its class under the
decision's key V_c: the smallest rank among the eligible entries, or when
none is eligible, the smallest eligibility key and among equal keys the
smallest rank, with ties to the earlier listing. The rank breaks ties of the
eligibility key because the engine then clamps its key up to the carried
entry's key, which makes every pending entry with that key eligible. The
entries left behind cannot beat the carried one, so the engine's answer over
the list and the carried entry is exact and nothing is compared outside the
engine.

A carried tenant that loses is inserted after every listed tenant of equal
or smaller rank. It must therefore never be carried ahead of an older
pending tenant of the same rank, which would be pushed behind it later and
lose a tie that its earlier listing should win (block specification, section
6.6). An older tenant of equal rank can only be pending beside the best one
when it is not eligible and the best one is, or when neither is eligible and
the older one has the larger eligibility key. In that case the decision slot
is spent on a plain PUSH of the oldest pending tenant of the class with that
rank, and the best tenant is carried by a later decision of the class once
no older tenant of its rank is pending. The slot is counted in
CNT_DECISION_WAITS. Tenants of different ranks are ordered by rank in the
class list and need no guard.

6.2 Listing pipeline
--------------------

The keys of a tenant listed in x are S_t = max(F_old, V_c(x)) by the rule of
the block specification, section 6.3, and F_t = S_t + P, with V_c(x) the class
virtual time seen in x. Decisions of one class issue at most one per slot, so
at x - 4 the value V_c(x) is one of three entries of the class history, chosen
by whether decisions of the class issue in the even cycles of x - 4 to x - 1.
The listing pipeline is given in the following table.

================ ===========================================================
Cycle            Work
================ ===========================================================
x - 4            S_t against each of the three candidates, in three lanes
x - 3            F_t = S_t + P in each lane
x - 2            Lane picked by the decisions of x - 4 and x - 2.
                 Eligibility and rank compares with every entry of the set
                 under the class keys of the next decision
x - 1            Best entry of each class, priority encode
x                Entry in the set, best of each class registered
================ ===========================================================

The table is written for an even x. No decision is issued in an odd cycle, so
a tenant listed in an odd x is first seen by the decision of x + 1, and V_c(x)
equals V_c(x + 1), because the decision of x - 1 counts for both. Its pipeline
therefore runs as for x + 1.

The three candidates must all be in the class history by x - 4. The newest is
the charge of the decision of the class issued 2 x (D_V + 1) = 34 cycles
before x at one decision per slot, so the charge must be in the class history
30 cycles after its decision, nine cycles after the tenant-list answer.
``nmt_vtime`` answers every request in VT_LATENCY = 12 cycles, six of them for
the product L x sigma_c, which puts the charge in the history 34 cycles after
its decision, four cycles late for the listings. The product depends only on
the committed head, so it can be formed when the head is set and kept beside
the head-length flops, and the charge is then a compare and a 64-bit add,
well within eight cycles. A change of CLASS_SIGMA forms the products of the
class's tenants again, and the decisions of that class wait meanwhile. With the present unit the listing pipeline of a tenant listed in a
class decided every slot finishes four cycles after x, and the decision of x
waits for it (section 9). That happens in the rate scenario, so one of the
following is needed before the paths can meet the rate target:

- a class charge of at most eight cycles in ``nmt_vtime`` that takes the
  product with the request, with D_V = 16 kept,
- D_V = 18 in the block specification, section 6.4, with the same constant
  in the reference model and in ``nmt_pkg``, and the unit reference of the
  ``nmt_vtime`` testbench, which then gives a margin of zero with the present
  unit.

The first keeps the specification and is preferred. Until the paths are built
D_V stays 16.

6.3 Sizing
----------

The rate scenario lists one tenant per decision, N_REF cycles after its
refill started or at the end of its deferral, and up to one release per slot.
The set takes up to two entries per slot and gives up one per decision and
one plain push per slot for the other classes. Sixteen entries hold eight
slots of double inflow into the class being decided. When the set is full, the
decision slot of the class with the oldest entry is spent on a plain PUSH of
that entry, and the slot is counted (section 11).

7. Command path
===============

7.1 Stand-in
------------

The command unit (``nmt_sched_cmd`` and ``nmt_sched_cmd_flush``) applies each
command on quiet tables. From a command's effect cycle E no decision is
issued, and no input visible at E or later is applied. Every path finishes
the work of the inputs visible before E: an event or release ends its last
request at v + K_LIST + L_LIST, and a refill started before E reaches its head
read by s + 58 and keeps its outcome, which is visible at s + 64, for after
the command. The quiet state is reached within N_REF cycles of E. The command
unit then applies the command with the ports of section 8.1, and the held
inputs are applied in visibility order, each with its own latency counted from
the cycle the command ends. No decision is issued while they catch up, so no
decision sees an input in another order than the block specification gives.
Each decision slot from E to the first decision after the catch-up is counted
in CNT_COMMAND_SLOTS.

The stand-in costs each command at least N_REF / 2 decision slots, and the
known issues list must name the command path as not built while it is used.

7.2 Target
----------

The target command path issues its EXTRACT, re-key and PUSH requests through
the same engine queues as the other paths, with the tenant rule of section
1.2, and a tenant command on a class being decided rides on that class's next
decision as its EXTRACT option. It cannot produce every effect in E while E is
A + N_VIS whenever the command queue is empty (block specification, section
5.1). The withdrawal of a listed tenant's committed head chooses the new head
with V_t at E and lists the tenant again at E, but the tenant can only be read
at E + R, and the choice needs a flow-list answer L_LIST cycles after that.
A withdrawal is a refill without a charge, so the pipeline needs the command
to reach the scheduler N_REF cycles before E, which the block specification
does not give today.

7.3 Moves
---------

The moves of a flow in service or waiting are rebased at its post-grant event
or its release, in branch B of the event path and in the release path, from
the record of the move.

7.4 Pacing rate of a flow in service
------------------------------------

The pacing advance of a grant is requested by the flow's post-grant event
(section 4.3), which can come after a new rate has been set. When a rate
command finds its flow in service, the command unit makes the advance itself:
it forms R + L x rho^-1 from the old rate and the granted length held in the
flow table, writes it with the new rate and sets the flow's
``release_advanced`` tag flag. A post-grant event that reads the flag
requests its pacing check with a length of zero, so R keeps the advance
already made, and clears the flag. A further rate command before that event
finds the flag set and writes the rate alone. An idle, listed, committed or
waiting flow owes no advance, so its new rate is written alone and first used
at its next grant.

The product L x rho^-1 is formed by the multiplier of the flow's weight
product, and the add is split over two cycles at the product width.

8. Ports and ordering
=====================

8.1 Table ports
---------------

Every table and unit behind the paths is used through a fixed port or a fixed
phase of the slot, never by arbitration that depends on load. The ports are
given in the following table. Phase 0 is the decision cycle. The command
stand-in of section 7 uses the ports only while every path is quiet, so it
takes the phase 1 share of any port.

.. list-table::
   :header-rows: 1
   :widths: 24 26 50

   * - Table or unit
     - Port
     - Path, cycle and phase
   * - Tenant-list engine
     - Decision
     - Decision PUSH_DEQ or DEQ at d (phase 0)
   * - Tenant-list engine
     - Maintenance
     - Plain PUSH from the pending set (phase 1), command EXTRACT and PUSH
   * - Flow-list engine
     - Decision and maintenance
     - Head of the flow-list queue, one request per cycle (section 8.2)
   * - Flow table
     - Record read 0
     - Event lookup at v - 23, every cycle
   * - Flow table
     - Record read 1
     - Refill head read at s + 56, in either phase
   * - Flow table
     - Tags read
     - Refill head tags at s + 56 (phase 0 for an even s), event tags at
       v - 20 (branch A) or v + 20 (branch B), release tags at r - 10
   * - Flow table
     - Record read 2
     - Event status at v + 21 (branch B)
   * - Flow table
     - Status write 0, 1, 2
     - Event (phase 0), grant at d + 22 (phase 0), refill (phase 0);
       release, push and command (phase 1)
   * - ``nmt_vtime``
     - Decision
     - Class charge at d + 21 (phase 1), tenant charge at d + 22 (phase 0)
   * - ``nmt_vtime``
     - Event
     - Flow tags at v - 18 (branch A), v + 22 (branch B) and r - 8, every
       cycle
   * - ``nmt_vtime``
     - Refill
     - V_t read at s + 22 and clamp at s + 55, in either phase
   * - ``nmt_shaper``
     - Decision
     - Bucket fill and charge at d + 22 (phase 0)
   * - ``nmt_shaper``
     - Event
     - Bucket fill of an activated tenant at v - 2, pacing check and advance
   * - Tenant table
     - Read copies
     - Decision at d + 21, event at v - 20 and v + 20, release at r - 10,
       refill at s + 56
   * - Tenant table
     - Writes
     - Decision at d + 22 (phase 0), listings (outcome, event, release) in
       phase 1
   * - Release list
     - Push
     - Refill outcome (phase 0), event and release paths (phase 1)

The tenant table is built from 1R1W RAMs as a live-value table with one read
copy per reading path and its writes in the phases shown. The phase, class,
head length, bucket flag and clamp-pending bit of every tenant are flops,
because the decision path and the projections read them in one cycle.

The event path needs a tags read only for a post-grant event of a flow that
the lookup shows as committed head or in service and for an unflagged event
of an idle flow, because every other event is coalesced whatever decisions in
flight do. In the rate scenario a slot therefore holds one refill tags read
and one event tags read.

8.2 Flow-list order
-------------------

Requests reach each list engine in visibility order, and within a cycle in
the order of the block specification, section 7.2. Every path issues its
flow-list request at its visibility cycle plus K_LIST = 34, which is the
refill's V_t' cycle and the event branch B tag cycle, so the requests of one
visibility cycle reach the flow-list queue in one cycle, in the order new
refill of a refill outcome, release, event and the refill it starts, refill
of the decision. The queue feeds the engine
one request per cycle, through the decision port for DEQ and PUSH_DEQ and the
maintenance port for PUSH and EXTRACT, and it does not offer a request while
the one before it has not been accepted, so acceptance order is queue order.

A returning flow (continued backlog, flow release) of an active tenant is
parked in its tenant's slot and carried by the tenant's next refill PUSH_DEQ.
When another flow-list request for the tenant reaches the queue while a flow
is parked, the parked flow is pushed first by a plain PUSH, so ties keep
listing order. A refill that finds the list empty takes the parked flow.

8.3 Hazards
-----------

The hazards between paths and the way each is ordered are given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Hazard
     - Ordering
   * - A path reads a tenant that a decision in flight has taken
     - Tenant rule, section 1.2.
   * - Event and decision in one cycle on one tenant
     - The event's requests at v + 22 go ahead of the decision's charges in
       the same cycle.
   * - Event during a refill, before its clamp
     - Clamp-pending hold, section 4.3.
   * - Event and refill outcome of one tenant close together
     - Projected phase, section 4.1, with a counted hold when unresolved.
   * - Pending tenant carried by one decision and compared by another
     - Entries are compared only inside the engine, section 6.1.
   * - Flow pushed while its tenant's refill DEQs
     - One flow-list issue offset, section 8.2.
   * - Post-grant event before the grant leaves the block
     - Branch B status read at v + 21, section 4.3.
   * - Release and decision of its class in one cycle
     - Listing pipeline from r - 4, section 5.
   * - Class charge and a later decision or listing of the class
     - D_V, section 6.2.
   * - Command and every other input
     - Stand-in drain, section 7.

9. Waits
========

A decision waits only when an input whose visibility cycle has come has not
been applied. The cases are the following, and each held cycle is counted:

- a refill outcome not formed by s + 60 (the flow-list parent was busy),
- a branch A event of a tenant with negative tokens (section 4.2),
- an event whose tenant phase was unresolved (section 4.1),
- a flow release to an inactive tenant (section 5),
- a listing whose keys are not ready at x,
- a class whose new CLASS_SIGMA is still being applied to the stored
  products of its tenants (section 6.2).

With a class charge of at most eight cycles (section 6.2), none of them occurs
in the rate scenario while the flow list answers an idle parent in L_LIST
cycles.

10. Latency budget
==================

10.1 Budget against the visibility numbers
------------------------------------------

The budget of each path, with the present unit latencies, is given in the
following table. The need is the cycle by which the path has its result, and
the margin is the deadline less the need.

=============================== ========== ========== ======= ================
Path                            Deadline   Need       Margin  Result
=============================== ========== ========== ======= ================
Class charge, next decisions    d + 34     d + 34     0       Met
Class charge, listings          d + 30     d + 34     -4      Counted hold
Class charge, listings, D_V 18  d + 34     d + 34     0       Met
Root charge (N_VIS)             d + 22     d + 22     0       Met
Refill outcome (N_REF)          s + 60     s + 60     0       Met, idle parent
Event, branch A (N_VIS)         v - 4      v - 6      2       Met
Event, negative tokens          v - 4      v + 23     -27     Counted hold
Release of a tenant (N_REL)     r - 4      r - 10     6       Met
Flow release, inactive tenant   r - 4      r + 4      -8      Counted hold
=============================== ========== ========== ======= ================

Every need is taken from the tables of sections 2 to 6. The decision path
needs the engine to accept its request in its decision cycle. The present
engine answers an idle parent in 21 cycles, and a later operation on the same
parent waits about 20 cycles for the one ahead (Normanton-TM Ordered-List
Engine, section 7.1), so decisions of one class are at best one every 22
cycles with it, and each refused cycle is counted as a hazard stall.

10.2 Release bound
------------------

In an idle, unpaused class with k = 0, a tenant due in q is visible and listed
in q + 12 and decided in q + 12 or q + 13. A flow whose tenant is inactive is
decided by q + 21. Both are within 60 ns of the release time rounded up, at
the reset time increment.

11. Counters
============

The scheduler drives four counter pulses of ``nmt_csr_if``, listed in the
following table. They are performance counters in the sense of the block
specification, section 9.3.

=================== ==========================================================
Counter             Pulse
=================== ==========================================================
CNT_DECISION_WAITS  Each cycle a decision is held by a wait of section 9
CNT_HAZARD_STALLS   Each phase 0 cycle a decision is offered to the tenant
                    list and not accepted
CNT_PENDING_FULL    Each decision slot given to a plain PUSH because the
                    pending set is full
CNT_COMMAND_SLOTS   Each decision slot lost to a command
=================== ==========================================================

12. Assertions
==============

The bound checker of the scheduler holds the following properties in every
test:

- a decision issues only in phase 0, and only while the grant FIFO has room,
- every grant carries the time base of its decision cycle,
- no tenant is granted while it is in the pending set or listed in its class
  list after the decision that took it,
- every path result lands exactly at its fixed offset, and a late result
  raises the decision wait of its class,
- the flow-list engine accepts requests in flow-list queue order,
- no tenant has two refills in flight, and no refill issues while its tenant
  is marked clamp pending by an earlier refill,
- the pending set holds no tenant twice and never overflows,
- no tenant or flow id is in the release list twice.

13. Needs from other units
==========================

The paths need the following of the units around them. Each need is stated
against the present unit, and none of them is met yet.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Unit
     - Need
   * - Ordered-list engine
     - One operation per slot on one parent (present: about 20 cycles
       between same-parent operations). A decision request accepted in its
       decision cycle. The bound entry and the EXTRACT option of DEQ and
       PUSH_DEQ (architecture section 3.2) are offered, the EXTRACT option by
       a second pass.
   * - ``nmt_vtime``
     - Three request ports with the present protocol (decision, event and
       refill), one parent's requests applied in issue order across ports,
       and within a cycle the decision port last. A class charge that takes
       its product with the request and lands within eight cycles (section
       6.2).
   * - ``nmt_shaper``
     - Two request ports with the present protocol (decision and event).
   * - ``nmt_flowtab``
     - An event status write, an event tags read and a third record read
       (branch B status) in both phases of the slot, and the refill record
       read in either phase while no command is applied.
   * - ``nmt_release``
     - Client cycle and time base of the present cycle, and each release
       handed over by r - 10 with its visibility cycle.
   * - Block specification
     - Section 3.2 sets a dropped event's error bit and count in its
       visibility cycle. Branch B can only do so at v + 23 (section 4.3),
       so that section must allow it.
   * - ``nmt_csr``
     - The four counter pulses of section 11 on ``nmt_csr_if``.

14. Present implementation
==========================

14.1 Built state
----------------

The side-by-side paths of sections 2 to 8 are not built. ``nmt_sched`` is
still a sequencer that applies commands, refill outcomes, releases, events and
decisions one at a time in the order of the block specification, section 7.2,
with an event lane (``nmt_sched_events``) and a refill unit
(``nmt_sched_refill``) beside it. A decision is issued only when every input
visible in its cycle has been applied and the decision before it has
finished, so each grant carries the time base of its real decision cycle.
Inputs are applied after their visibility cycles, which needs the time base of
past cycles from ``nmt_sched_release_time``. The release list follows the
oldest job still to be applied, rather than the clock: the jobs of the
sequencer and of the event lane, the head of each input queue, the oldest late
refill outcome and, while the release list holds an entry, the earliest cycle
of a release not yet queued. That cycle is the release horizon, or two cycles
after the last release when that is later (block specification, section 6.11). The time history holds the last 2,048 cycles,
and an older cycle is counted back from the first change of the time increment
after it. Every change is kept until the release list time has reached it, up
to 16, because the register file holds a TIME_INC write while 16 are kept
(block specification, section 4.3). The present state of each part of the
design is given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Part of the design
     - Present state
   * - Decision path (section 2)
     - One decision in flight. A DEQ, or a PUSH_DEQ carrying the pending
       tenant of the class (section 14.2). The decision waits for the
       tenant-list answer and the class charge before the next one.
   * - Tenant rule (section 1.2)
     - Not built. The sequencer order and the lane interlocks keep every
       tenant read behind the decisions before it.
   * - Class pending set (section 6)
     - Built and in the top. Every listing enters it, and each decision
       carries the best entry of its class with the rank tie guard of
       section 6.1 (section 14.2).
   * - Refill path (section 3)
     - One refill unit beside the sequencer. The deferral test is made with
       the bound entry (section 14.3). Returning flows are listed by plain
       PUSHes and never parked, so the refill issues no PUSH_DEQ.
   * - Event path, branches A and B (section 4)
     - Stand-in. The event lane applies each event after its visibility
       cycle in logical order.
   * - Release path (section 5)
     - Stand-in. The release list follows the sequencer's logical cycle,
       with the time history and every cycle at which the time increment
       changes.
   * - Command path (section 7)
     - Applied by the sequencer in its logical cycle, with the pending set
       drained first. No command rides on a decision as its EXTRACT option
       (section 14.5).
   * - Counters (section 11)
     - Driven as given in section 14.4.

14.2 Pending set carry rule
---------------------------

Every tenant listed by a refill outcome, a tenant release or a new backlog
enters the class pending set, one listing per cycle in the order of the
inputs. A decision of class c issues a PUSH_DEQ carrying the best pending
tenant of c under the class key of ``nmt_vtime``, or a DEQ when no tenant of
c is pending. That key is the decision's key V_c, because a decision issues
only after the class charge of the decision before has landed. The
decision waits until the set's results count every listing and the key has
been steady for the two cycles of the set's pipeline (Normanton-TM Class
Pending Set, section 4.3).

When the set flags class c as tied (section 6.1), the slot is spent on a
plain PUSH of the oldest pending tenant of c with the best tenant's rank and
counted in CNT_DECISION_WAITS. The set is also drained oldest first while it
is full and before a command. A drained tenant is held in one register until
the tenant list takes its push, and no decision issues meanwhile. Pending
tenants of other classes stay in the set until a decision of their class
carries them, because the sequencer has no spare tenant-list cycle that a
plain PUSH would use.

14.3 Bound entry
----------------

The refill of a decision issues its flow-list DEQ with the granted flow as
the bound entry (rank key(F_h + 64 x w_h^-1), key key(F_h)), and a refill at
the end of a deferral carries none. The bound wins exactly when the block
specification, section 6.5, defers the choice. Nothing is removed, V_t keeps
no clamp, and every listed flow keeps its place and listing time, so a
deferral costs one flow-list operation.

14.4 Counters
-------------

The counter pulses are driven as given in the following table. A decision
slot is a cycle of phase 0 in which a class may take part, the grant FIFO has
room and no decision issues.

=================== ==========================================================
Counter             Pulse
=================== ==========================================================
CNT_DECISION_WAITS  Each decision slot in which an input whose visibility
                    cycle has come is queued or still being applied, or a
                    tied pending tenant is pushed (section 14.2), and no
                    command is due
CNT_HAZARD_STALLS   Each cycle in which the flow list or the tenant list
                    reports a hazard wait (the release list has no
                    hazard-stall output)
CNT_PENDING_FULL    Each plain PUSH drained from a full pending set while a
                    class may take part and the grant FIFO has room
CNT_COMMAND_SLOTS   Each decision slot in which a command is due or in hand
=================== ==========================================================

Slots in which the decision before is still in hand (its tenant-list answer,
its grant and its class charge) are in none of the counters, so they remain
the unexplained part of test-top-one-per-slot.

14.5 Commands
-------------

Tenant commands take a listed tenant out of its class list with an EXTRACT
of their own, and none rides on a decision as its EXTRACT option, because
the sequencer's order does not allow it for either kind of command:

- A weight change, and a withdrawn head that leaves the tenant another head,
  list the tenant again in the same class. That PUSH must follow the EXTRACT
  and come before the next decision, and the engine requires the EXTRACT
  option to name an id other than the pushed one. The command of make
  rate-top is of this kind.
- A class change, a flush and a withdrawn head with no other flow leave the
  tenant out of its class. The command is applied before the decision of its
  effect cycle, a decision is issued only while the tenant list is idle, and
  no command starts while a decision is unanswered. A ride would keep the
  tenant in its old class list after the command has completed, until a
  decision of that class that need not come once the class count has fallen
  to zero, and every later PUSH of the tenant into that class would first
  have to issue the EXTRACT.

14.6 Rate
---------

make rate-top-model-command measures 0.0240 grants per slot against one grant
per slot, and make rate-top-model-nop 0.0252. make rate-top measures 0.0340,
0.0343 and 0.0338 grants per slot in its uniform, one-tenant and
weight-dominant variants. make test-top-one-per-slot still fails, because
decisions do not overlap and the counters do not explain every slot without
a decision. The release timing and the
other figures are given in Normanton-TM Known Issues, section 1.
