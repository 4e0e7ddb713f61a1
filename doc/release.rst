=====================================
Normanton-TM Release List
=====================================

1. Design
=========

nmt_release holds every flow that waits for its pacing time and every tenant
that waits for tokens, and releases them in list order, one per slot, in the
cycles fixed by the block specification, section 6.11. The list order is the
release key (the release time rounded up to a whole ns, modulo 2^24) and then
the arrival stamp, which is the order in which entries were pushed.

The unit works in the logical time of its client. The scheduler applies its
inputs in visibility order and may lag the clock by many cycles, so it gives
the unit the cycle it has reached and the time base of that cycle. The unit
keeps its own list time, which follows that cycle and stops in every cycle in
which the head of the list is first due. Each release leaves with its
visibility cycle and waits in a queue until the scheduler applies it.

The entries are kept in one instance of the ordered-list engine (Normanton-TM
Ordered-List Engine, sections 3 and 4). The rank of an entry is its release
key and the eligibility field carries its 24-bit arrival stamp. Flows are
grouped by flow id modulo G, with G the number of flows divided by 1,024, and
all tenants form one more group, so no group holds more than 1,024 entries.
Each group is one parent of the engine.

An accepted push is registered at the intake with its key and stamp, and is
placed from there in the next cycle. Every pushed entry goes to the engine in
stamp order, so the engine keeps each group in exact list order and is never
asked to reorder an entry. Next to the
engine, each group keeps its first entries in a flop buffer. A push that
belongs among the buffered entries is inserted there at once, and the engine's
head reports extend the buffer as entries leave it. A release always takes the
first entry of a group buffer, and a DEQ_HEAD then removes the same entry from
the engine.

A selector of two stages finds the earliest group head. Its first stage takes
the earliest head of each block of eight groups and its second stage the
earliest of the blocks, comparing key and then stamp, both wrap-safe. The
second stage also compares the push of the cycle before, when that push became
the first entry of its group, so that an entry due one cycle after its push is
not passed over. The earliest head is taken when it is due, at most once per
slot, and any group can be taken in consecutive slots. A final stage computes
the visibility cycle of each release and places it in the release queue.

2. Parameters
=============

The module parameters and the package constants that size the unit are listed
in the following table.

================== ============= ===============================================
Name               Value         Meaning
================== ============= ===============================================
NUM_FLOWS          4,096, 65,536 Flows, a power of two of at least 2,048
NUM_TENANTS        64, 1,024     Tenants, at most 1,024
FRONT_HISTORY      16            Client cycles kept with their exact time
STRIDES            12            Longest list time step, 2^11 cycles
BUFFER_DEPTH       16            Entries in each group buffer
RELEASE_HEAD_N     16            Entries in each head report of the engine
SELECT_BLOCK       8             Groups in each first-stage block
OUTSIDE_SLOTS      4             Pushes tracked per group outside its buffer
REQUEST_DEPTH      32            Engine request queue depth
OUTPUT_DEPTH       8             Queue of releases waiting for the client
================== ============= ===============================================

The engine instance has G + 1 parents and a pool of 2 (NUM_FLOWS +
NUM_TENANTS) / 64 + G + 1 sublists (2,145 in the full build and 135 in the
reduced build). It has no location table.

3. Ports
========

3.1 Signals
-----------

The unit connects through ``nmt_release_if`` (modport ``unit``), which also
carries the clock and the synchronous, active-low reset. The signals are
listed in the following table.

================== ===== ===== ===============================================
Signal             Dir   Width Meaning
================== ===== ===== ===============================================
push_valid         in    1     Push valid
push_ready         out   1     Push accepted when valid
push_kind          in    1     Flow (0) or tenant (1)
push_id            in    16    Flow id, or tenant id
push_time          in    86    Release time, UQ64.22 ns
rel_valid          out   1     A release waits in the queue
rel_ready          in    1     The client takes the release
rel_kind           out   1     Flow (0) or tenant (1)
rel_id             out   16    Flow id, or tenant id
rel_cycle          out   32    Visibility cycle of the release
horizon            out   32    No release outside the queue is visible earlier
front_cycle        in    32    Logical cycle reached by the client
front_time         in    80    Time base of that cycle, UQ64.16 ns
time_inc           in    32    Increment after that cycle, UQ16.16 ns
init_done          out   1     Engine initialization walk finished
perf_push          out   1     Pulse per accepted push, one cycle later
perf_release       out   1     Pulse per release taken by the client
perf_blocked       out   1     Due entry held because a group head is unknown
perf_engine_stall  out   1     Engine replay, bank or hazard stall
perf_replay        out   1     Engine replay
perf_bank_stall    out   1     Engine RAM bank stall
================== ===== ===== ===============================================

3.2 Pushes
----------

A push is transferred in a cycle where ``push_valid`` and ``push_ready`` are
both high, and the entry belongs to the list from that cycle on. Pushes are
stamped in the order of transfer. Fields must stay stable while
``push_valid`` is high and ``push_ready`` is low. ``push_ready`` does not
depend on ``push_valid``. It is low from reset until ``init_done`` rises,
while the engine request queue has fewer than two free places, and while the
push held at the intake waits because a head report of its group is being
applied.

The client pushes an entry in the logical cycle p of the input that sends it
to the list, and only when its release time is after the time base of p, that
is ceil(``push_time``) is above the whole ns of T(p). An entry that is
already due bypasses the list in the client. Each flow id and each tenant id
is in the list at most once.

3.3 Releases
------------

Releases leave the list in list order and wait in a queue of OUTPUT_DEPTH
entries, each with its visibility cycle. Release i of the specification,
section 6.11, whose entry is first due in cycle q(i), carries

   r(i) = max(q(i) + N_REL, r(i - 1) + 2)

in ``rel_cycle``. An entry is due in a cycle when ceil(``push_time``) is at
most the whole ns of the time base of that cycle. The first release after a
reset has no r(i - 1). The client takes the head of the queue with
``rel_ready`` when it applies the release, and the unit takes no entry from
the list while the queue has no room, so no release is lost however far the
client lags.

Every release that is not yet in the queue is visible in cycle ``horizon`` or
later. The client may therefore apply an input of a cycle c once c is before
the visibility cycle of the queue head, or, with the queue empty, before
``horizon``. ``horizon`` is at most N_REL + 1 cycles after the list time
(section 3.4), so the list time has reached every client cycle up to
``horizon`` - N_REL - 1.

3.4 List time
-------------

The client drives ``front_cycle`` with the logical cycle it has reached and
``front_time`` with the time base T of that cycle. Both must not decrease,
and no push may come from a cycle before ``front_cycle``. The list time
follows them and stops in each cycle in which the list head is first due, so
q(i) is exact. It compares whole ns modulo 2^24, which is exact while every
release time lies within 2^23 ns of the time base, as the specification keeps
it.

With each cycle c the client also drives ``time_inc`` with T(c + 1) - T(c),
the increment that the time base adds after c, and it presents every cycle at
which that increment changes. Cycles between two client cycles that are more
than one apart have no time base at the port. The list time steps across
them in powers of two of the increment of the older client cycle, which is
constant up to the newer one, so the time base of every cycle is exact.
The unit keeps at most FRONT_HISTORY presented changes ahead of the list
time (section 5.4), and the client presents no change while that many may be
ahead.

4. Behaviour
============

4.1 Order
---------

The unit releases the entries in list order. Key a precedes key b when
(b - a) mod 2^24 is below 2^23, and stamps compare in the same way. Because
every pushed entry is ahead of the time base of its cycle, the due entries
are always the first entries of the list, and a new push never passes an
entry that is already due.

4.2 Reset and initialization
----------------------------

Reset empties the list, the group buffers, the queues and the release
schedule, and sets the list time to cycle zero with time base zero, so after
reset the client's ``front_time`` starts at zero, as the block's time base
does. ``rel_valid`` and
``push_ready`` are low from the first cycle of reset. ``init_done`` rises when the engine's initialization walk has ended,
and a push offered in that cycle or later is accepted normally.

5. Structure
============

5.1 Group buffers
-----------------

Each group buffer holds the first entries of its group in list order, at most
BUFFER_DEPTH of them, and the group keeps its entry count. The buffer is
complete when it holds every entry of the group. A push into a group is
handled as follows.

- Into a complete buffer with room, the entry is inserted in order.
- An entry earlier than the last buffered entry is inserted in order. When
  the buffer is full, its last entry is dropped from the buffer. It is still
  in the engine.
- Any other entry stays outside the buffer. It is in the engine only once the
  engine has answered its push.

An entry outside the buffer that comes before the last entry of the group may
lie between entries that a head report shows. The group keeps each such
entry, with the stamp of the push whose answer brings it into the engine, in
one of OUTSIDE_SLOTS slots, and past those in one shared lower bound. An
answer to a push frees every slot whose stamp it reaches.

The depth is set by the engine's answer time L to a DEQ_HEAD, in cycles. A
group released in consecutive slots loses one buffered entry every two cycles
while the head report that refills it is on its way, and three entries cover
the issue, response and merge cycles, so BUFFER_DEPTH must be at least
L / 2 + 3. The engine model answers in 24 cycles and needs 15 entries. The
engine specification bounds an answer only at 256 cycles, which would need
131, so the depth is not reduced below 16.

5.2 Head reports
----------------

Each head report gives the first RELEASE_HEAD_N entries of a group as the
engine holds them after one request. The entries of the report that follow
the last buffered entry (or the last released entry when the buffer is
empty), and that do not follow any kept outside entry, are exactly the next
entries of the group and are appended to the buffer. A group whose buffer is
empty while it still holds entries has an unknown first entry, and the unit
then holds every release until a head report fills that buffer
(``perf_blocked``).

5.3 Engine requests
-------------------

Pushes and DEQ_HEAD requests wait in two queues and are issued on the
decision port. A DEQ_HEAD is issued only after every push accepted up to its
release, so that it removes exactly the released entry. Responses are not
held back, and head reports are applied in the cycle after they arrive.

5.4 List time and visibility
----------------------------

The list time keeps FRONT_HISTORY client cycles with their time base and the
increment that follows them. A kept cycle whose increment differs from that
of the kept cycle before it is a change, and a change ahead of the list time
is never dropped, because a step across it would take the wrong increment.
A new client cycle drops the oldest kept cycle that is passed or no change.
When every kept cycle is a change ahead of the list time, a new cycle that is
no change is not kept, and the client presents it again in the next cycle.
A new change then drops the oldest kept cycle, and an assertion of the bound
checker fails. In each cycle the list time moves to the latest kept cycle at which neither the list head
nor the push of that cycle is due. When the kept cycle after that one is the
next cycle, the head is first due there, so the list time moves to it and the
head is taken in the same cycle with that cycle as q. Below the oldest kept
cycle the list time takes the longest power-of-two step of the increment of
the kept cycle it last moved to at which the head is not due, or a single
step into the cycle where it is. The list time leaves reset one cycle before
the client's first cycle, so that it moves to that cycle and takes its
increment.

The list time holds while a due head waits to be taken, while a group head is
unknown, while the push held at the intake is due, and in the cycle after a
removal, because the selector still shows the removed entry then. A push at
the intake is not yet seen by the selector, so the list time never moves past
a cycle at which it is due, and a head is taken at such a cycle only when it
precedes the push. A head that is due at a kept cycle no later than
r(i - 1) + 2 - N_REL is taken at once without moving the list time, because
its release takes the next slot whatever its exact due cycle. This keeps the
unit at one release per slot when heads are due faster than that.

The visibility stage adds N_REL to q and takes the later of that and the slot
after the previous release. The horizon is the list time plus N_REL, plus one
more cycle when no due entry is waiting or on its way to the queue.

5.5 Pipeline
------------

Every stage holds at most one 24-bit wrap-safe compare or one priority
encode, as the requirements set for the 425 MHz clock. Where a result used to
need a second compare, the candidates are compared side by side and the
result is picked afterwards. The stages are listed in the following table.

=================== ===========================================================
Stage               Compares in parallel, then the selection that follows
=================== ===========================================================
Push intake         No compare. The key is rounded up at 24 bits and
                    registered with the stamp.
Push insert         Held push key with every buffered key of its group, and
                    the push and the last buffered entry with the group's last
                    entry. The entries ahead of the push form a prefix, so the
                    insert position needs no count. The keys, fill and last
                    entry of the held push's group are registered one cycle
                    ahead from the buffer's next state.
Head-report merge   Every reported entry with the fence and with every kept
                    outside entry, and every kept entry's stamp with the
                    answered push. The first entry after the fence selects the
                    entries appended to the buffer. The fence, kept entries
                    and fill of the answered group are registered one cycle
                    ahead from the buffer's next state, and so is the clash
                    of the held push with the head report.
Selector, stage 1   All pairs of heads in a block of eight groups
Selector, stage 2   All pairs of block winners and the late push, and every
                    candidate with the time base, with each kept target, with
                    each stride of the increment and with the held push
Removal and list    No compare. One-hot picks of the stage 2 flags for the
time                winner, a 16-way priority encode of the clear targets,
                    and the removal, which arrives late in the cycle. The push
                    and merge paths and every group's next state are built
                    for both outcomes, and the removal picks one at the flops.
Visibility cycle    First-due cycle with the slot floor, kept as a register,
                    and the sums of both outcomes formed beside it
=================== ===========================================================

The stride checks compare a key with the list time plus a power of two of the
increment. The sum is not formed ahead of the compare. The list time, the
step and the negated key are added in carry-save form, so the check costs one
compare after registers. The increment of the strides is the one kept with
the cycle that the list time last moved to.

6. Limits
=========

The unit meets the cycles of section 3.3 only while the engine keeps pace. The
limits are listed in the following table.

================================== ============================================
Condition                          Effect when broken
================================== ============================================
Engine answers a DEQ_HEAD within   Releases of one group in consecutive slots
the time of section 5.1 (26        fall behind their cycles
cycles)
Engine takes one request per push  Request queue fills, ``push_ready`` falls
and one per release, which is one  and head reports come late
per cycle when both run at one
per slot
================================== ============================================

The order of releases and their visibility cycles never depend on the
engine's timing. A slow engine only holds back the horizon, and with it the
client. The visibility cycle of every entry is exact while no more than
FRONT_HISTORY increment changes lie ahead of the list time.

7. Verification
===============

The unit testbench drives pushes and the time base directly, as a client that
never lags, and checks every release's id, kind and cycle against a C
reference of section 3.3, called over DPI-C. Its harness takes each release
from the queue four cycles before its visibility cycle and presents it then,
which the reference expects. The reference keeps the list sorted at full width and
knows nothing of groups or buffers. The bound checker asserts the handshake
rules, list order of removals, sorted group buffers, that each DEQ_HEAD
removes the released entry, and that no group head stays unknown for 1,024
cycles.

The builds named model replace the engine with a model that keeps the engine
specification, sections 3 and 4, answers each request 24 cycles later and
withholds ready in 5% of cycles. The builds named engine use the engine RTL.
The tests are listed in the following table.

=========================== ====== =============================================
Target                      Build  Scenario
=========================== ====== =============================================
test-release-random         model  20,000 random pushes, mixed horizons, ties
test-release-group          model  1,024 flows of one group due in one ns,
                                   random pushes of all groups around them
test-release-tenant         model  64 tenants due in one ns
test-release-wrap           model  Keys on both sides of 2^24, time crossing it
test-release-reset          model  Two resets in mid-traffic
test-release-full-tenant    model  1,024 tenants due in one ns, full size
test-release-full-group     model  1,024 flows of one group, full size
test-release-full-random    model  6,000 random pushes, full size
test-release-engine-random  engine 2,000 random pushes at a light load, some
                                   up to 60 us ahead
test-release-engine-wrap    engine Wrap test at a light load
test-release-engine-reset   engine Reset test at a light load
test-release-engine-group   engine 1,024 flows of one group due in one ns
test-release-engine-tenant  engine 64 tenants due in one ns
=========================== ====== =============================================

The two burst tests of the engine build fail, because the engine RTL accepts
requests on one parent at far less than one per cycle, and the releases of a
burst fall behind their cycles. They pass on the model builds.
