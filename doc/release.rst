=====================================
Normanton-TM Release List
=====================================

1. Design
=========

nmt_release holds every flow that waits for its pacing time and every tenant
that waits for tokens, and releases them in list order, one per slot, in the
cycles fixed by the block specification, section 6.10. The list order is the
release key (the release time rounded up to a whole ns, modulo 2^24) and then
the arrival stamp, which is the order in which entries were pushed.

The entries are kept in one instance of the ordered-list engine (Normanton-TM
Ordered-List Engine, sections 3 and 4). The rank of an entry is its release
key and the eligibility field carries its 24-bit arrival stamp. Flows are
grouped by flow id modulo G, with G the number of flows divided by 1,024, and
all tenants form one more group, so no group holds more than 1,024 entries.
Each group is one parent of the engine.

Every pushed entry goes to the engine in stamp order, so the engine keeps each
group in exact list order and is never asked to reorder an entry. Next to the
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
the visibility cycle of each release and presents it RELEASE_LEAD cycles ahead
of that cycle.

2. Parameters
=============

The module parameters and the package constants that size the unit are listed
in the following table.

================== ============= ===============================================
Name               Value         Meaning
================== ============= ===============================================
NUM_FLOWS          4,096, 65,536 Flows, a power of two of at least 2,048
NUM_TENANTS        64, 1,024     Tenants, at most 1,024
RELEASE_LEAD       4             Cycles between presentation and visibility
BUFFER_DEPTH       16            Entries in each group buffer
RELEASE_HEAD_N     16            Entries in each head report of the engine
SELECT_BLOCK       8             Groups in each first-stage block
OUTSIDE_SLOTS      4             Pushes tracked per group outside its buffer
REQUEST_DEPTH      32            Engine request queue depth
OUTPUT_DEPTH       8             Queue of releases waiting for their cycle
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
rel_valid          out   1     Release presented in this cycle
rel_kind           out   1     Flow (0) or tenant (1)
rel_id             out   16    Flow id, or tenant id
time_ns            in    64    Whole ns of the time base in this cycle
init_done          out   1     Engine initialization walk finished
perf_push          out   1     Pulse per accepted push
perf_release       out   1     Pulse per release
perf_late          out   1     Release presented after its cycle
perf_blocked       out   1     Due entry held because a group head is unknown
perf_engine_stall  out   1     Engine replay, bank or hazard stall
================== ===== ===== ===============================================

3.2 Pushes
----------

A push is transferred in a cycle where ``push_valid`` and ``push_ready`` are
both high, and the entry is placed in the list in that cycle. Pushes are
stamped in the order of transfer. Fields must stay stable while
``push_valid`` is high and ``push_ready`` is low. ``push_ready`` does not
depend on ``push_valid``. It is low from reset until ``init_done`` rises,
while the engine request queue is full, and for one cycle when a head report
of the push's group is being applied.

The client pushes only an entry whose release time is after the time base of
the transfer cycle, that is ceil(``push_time``) is above ``time_ns``. An
entry that is already due bypasses the list in the client. Each flow id and
each tenant id is in the list at most once.

3.3 Releases
------------

Releases cannot be back-pressured. Release i of the specification, section
6.10, whose entry is first due in cycle q(i), is visible in cycle

   r(i) = max(q(i) + N_REL, r(i - 1) + 2)

and is presented with ``rel_valid`` high in cycle r(i) - RELEASE_LEAD, that is
r(i) - 4. An entry is due in a cycle when ceil(``push_time``) is at most
``time_ns`` of that cycle. Releases are therefore at least two cycles apart.
The first release after a reset has no r(i - 1).

3.4 Time base
-------------

``time_ns`` must not decrease and must advance by at least 1 ns per cycle, as
the time base does. Entries are compared with the time base modulo 2^24,
which is exact while every release time lies within 2^23 ns of the time base.
The specification keeps release horizons below 2^23 ns, and a due entry waits
far less than that for its slot.

4. Behaviour
============

4.1 Order
---------

The unit releases the entries in list order. Key a precedes key b when
(b - a) mod 2^24 is below 2^23, and stamps compare in the same way. Because
every pushed entry is ahead of the time base, the due entries are always the
first entries of the list, and a new push never passes an entry that is
already due.

4.2 Reset and initialization
----------------------------

Reset empties the list, the group buffers, the queues and the release
schedule. ``rel_valid`` and ``push_ready`` are low from the first cycle of
reset. ``init_done`` rises when the engine's initialization walk has ended,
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

5.4 Visibility stage
--------------------

A taken entry's first due cycle is found from the time base of the last
DUE_HISTORY (16) cycles. The time base never decreases, so the cycles in which
the entry was already due form an unbroken run ending at the cycle that took
it. Its visibility cycle follows the rule of section 3.3, and the release
waits in a queue of OUTPUT_DEPTH entries for its presentation cycle. An entry
is taken only while that queue has room, which keeps the scheduled releases
less than 2 x OUTPUT_DEPTH cycles ahead.

5.5 Pipeline
------------

Every stage holds at most one 24-bit wrap-safe compare, as the requirements
set for the 425 MHz clock. Where a result used to need a second compare, the
candidates are compared side by side and the result is picked afterwards. The
stages are listed in the following table.

=================== ===========================================================
Stage               Compares in parallel, then the selection that follows
=================== ===========================================================
Push insert         Push key with every buffered key of its group, and the
                    push and the last buffered entry with the group's last
                    entry. The entries ahead of the push form a prefix, so the
                    insert position needs no count.
Head-report merge   Every reported entry with the fence and with every kept
                    outside entry, and every kept entry's stamp with the
                    answered push. The first entry after the fence selects the
                    entries appended to the buffer.
Selector, stage 1   All pairs of heads in a block of eight groups
Selector, stage 2   All pairs of block winners and the late push, and every
                    candidate's key with the time base
Removal             No compare. A removal arrives late in the cycle, so the
                    push and merge paths build their result on the buffer
                    before it and shift by one entry at the end.
Due cycle           Taken key with each of the DUE_HISTORY time bases, with
                    the visibility cycle of every run length computed beside
                    them
Visibility cycle    Earliest visibility cycle with the next free slot, both
                    kept ready as presentation cycles
Presentation        Queued presentation cycle with the next cycle
=================== ===========================================================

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

A release that cannot be presented in its cycle is presented as soon as
possible and raises ``perf_late``, and the bound checker reports it as an
error. The order of releases never depends on the engine's timing.

7. Verification
===============

The unit testbench drives pushes and the time base directly and checks every
release's id, kind and presentation cycle against a C reference of section
3.3, called over DPI-C. The reference keeps the list sorted at full width and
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
