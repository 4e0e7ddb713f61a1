=====================================
Normanton-TM Class Pending Set
=====================================

1. Design
=========

nmt_sched_pending holds the tenants that have been listed in their class but
not yet placed in the tenant list, and offers the best of each class to the
decision of that class (Normanton-TM Scheduler Design, section 6). A
decision carries the offered entry in its PUSH_DEQ, so the engine compares it
with the class list and nothing is compared outside the engine. When an
older entry of the class has the same rank as the offered one, the unit
flags the class, and the decision slot goes to a plain PUSH of that older
entry first. Every other entry leaves by a plain PUSH in the other cycle of
the slot.

The set holds PENDING entries shared by the eight classes. Each entry holds
the tenant, its class, its eligibility key S and its rank F, which are 24-bit
list keys compared wrap-safe, and its place in the listing order. Listings
come in on three ports, one for each kind of listing that can occur in a
cycle, and in one cycle the ports are ordered as the block specification,
section 7.2, orders the inputs: refill outcome, release, event. A listing in
an earlier cycle always comes before one in a later cycle.

The unit is a two-stage pipeline over the entries:

- Compare. The keys of each new listing are compared with those of every
  entry held and of the other new listings, and the S of every entry is
  compared with the key of its class, selected by the class held in the
  entry. The order of two entries by F and listing order, and by S, F and
  listing order, does not change while both are held, so it is computed
  once, when the later entry is listed, and kept in two order matrices
  beside an age matrix. Only eligibility is recomputed every cycle.
- Select. For every entry the order bits and the eligibility bits of its
  class give whether it beats each other live entry of its class, and a
  16-way AND and a one-hot encode give the best entry of each class. The same
  stage finds the oldest entry of the set, the oldest entry outside each
  class and the oldest entry of each class with the rank of its best entry,
  from a rank equality matrix written at listing like the order matrices.
  The result is registered with the best entry's fields.

Free entries are allocated from the registered valid bits by counting the
free entries below each one, so the three ports are placed in one cycle with
no encoder chain.

2. Parameters
=============

The parameter and the fixed numbers of the unit are listed in the following
table.

============ ======= ========================================================
Name         Value   Meaning
============ ======= ========================================================
PENDING      16      Entries shared by the eight classes
LISTINGS     3       Listing ports (refill outcome, release, event)
CLASSES      8       Classes, from the package
KEY_W        24      List key width, from the package
============ ======= ========================================================

3. Ports
========

The clock is ``clk`` and the reset ``rst_n`` is synchronous and active low.
Reset clears every entry and every registered result. The ports are listed
in the following table. The release and event listing ports have the same
fields as the refill outcome port, with the prefixes ``release_`` and
``event_``.

================== ===== ======== ============================================
Signal             Dir   Width    Meaning
================== ===== ======== ============================================
outcome_valid      in    1        Listing by a refill outcome
outcome_tenant     in    10       Tenant
outcome_class      in    3        Class
outcome_start      in    24       Eligibility key S
outcome_finish     in    24       Rank F
class_key[c]       in    8 x 24   Key K_c of the decision of class c two
                                  cycles later
best_valid[c]      out   8        Class c has a best entry
best_tenant[c]     out   8 x 10   Best entry of class c
best_start[c]      out   8 x 24   S of that entry
best_finish[c]     out   8 x 24   F of that entry
best_tied[c]       out   8        An older entry of class c has the rank of
                                  its best entry
take_valid         in    1        A decision takes the best entry of a class
take_class         in    3        Class of the decision
drain_valid        in    1        Plain PUSH request
drain_any          in    1        Oldest entry of any class (full set)
drain_skip_class   in    3        Class left out when ``drain_any`` is low
drain_tie          in    1        Oldest entry of the best entry's rank in
                                  ``drain_tie_class``, ahead of ``drain_any``
drain_tie_class    in    3        Class of a tie drain
drain_found        out   1        An entry is drained
drain_tenant       out   10       Tenant drained
drain_class        out   3        Its class
drain_start        out   24       Its S
drain_finish       out   24       Its F
full               out   1        Every entry is held
level              out   5        Entries held
================== ===== ======== ============================================

4. Rules
========

4.1 Best entry
--------------

The best entry of class c in cycle t is chosen among the entries of class c
listed in t - 2 or earlier and not taken or drained before t, under the key
K_c given on ``class_key[c]`` in t - 2. An entry is eligible when its S
precedes or equals K_c. The best entry is the eligible entry with the
smallest F, or, when no entry of the class is eligible, the entry with the
smallest S and, among equal S, the smallest F. Equal keys go to the earlier
listing. The entries left behind cannot beat the best entry under the same
key. The rank breaks ties of S because the engine clamps the decision's key
up to the carried S when nothing is eligible, which makes every pending
entry of that S eligible together with the carried one.

4.2 Rank ties
-------------

``best_tied[c]`` is high in cycle t when an entry of class c that counts for
the results of t, listed before the best entry, has the same F. The older
entry can be ineligible while the best one is eligible, or have the larger S
when neither is. A decision must not carry the best entry then. If it lost,
the engine would place it after every listed entry of equal or smaller rank,
and the older entry would be pushed behind it later and lose a tie that its
earlier listing should win (block specification, section 6.6). The decision
slot is given instead to a plain PUSH of the oldest entry of class c with
that rank, which ``drain_tie`` answers. Once every older entry of the rank
has been pushed, the flag falls and the best entry is carried by a later
decision. Entries of different ranks are ordered by rank in the class list
and need no guard.

4.3 Timing
----------

A listing offered on its port in cycle x - 2 is compared in x - 2, is held
and selected in x - 1 and first counts in the results registered for cycle
x, which are the best entries, the tie flags and the drain answer. These are the compare,
priority encode and register steps of Normanton-TM Scheduler Design, section
6.2, so a listing pipeline that has its keys at x - 2 offers them on the port
in that cycle, and the tenant counts for a decision in x. Decisions issue in
even cycles, so a listing offered in an odd cycle p first counts for the
decision in p + 3.

A new value on ``class_key[c]`` in cycle t is seen by the results of t + 2
and later, and the results of t and t + 1 still use the values of t - 2 and
t - 1. The caller gives the key of a decision of class c in d on
``class_key[c]`` in d - 2.

``level`` and ``full`` are decoded from the registered valid bits and count
every entry held, including a listing of the cycle before that does not count
yet for the results.

4.4 Take and drain
------------------

A take in cycle d removes the registered best entry of ``take_class`` at
once. The results of d + 1 and later never name it, and the next best entry
of the class is ready in d + 1, one cycle ahead of the next decision of the
class in d + 2. A tie drain removes its entry in the same way, so the flag
and the best entry of d + 1 already leave it out.

A drain request in cycle t is answered in the same cycle from the registered
results. With ``drain_any`` low it gives the oldest entry whose class is not
``drain_skip_class``, which is the class decided in that slot. With
``drain_any`` high it gives the oldest entry of the set, which is the plain
PUSH made in a decision slot while ``full`` is high. The caller counts that
slot in CNT_PENDING_FULL (Normanton-TM Scheduler Design, section 11). With
``drain_tie`` high it gives the oldest entry of ``drain_tie_class`` with the
rank of that class's best entry, which is the plain PUSH of section 4.2, and
the caller counts the slot in CNT_DECISION_WAITS. The entry answered leaves
the set in t, and ``drain_found`` is low when no entry qualifies.

4.5 Caller obligations
----------------------

The caller must keep the following rules, which the bound checker holds:

- a tenant is listed only while it is not held, and at most once in a cycle,
- the listings of a cycle are no more than PENDING - ``level``; a listing
  beyond the free entries is not placed,
- a take names a class whose ``best_valid`` is high and whose
  ``best_tied`` is low,
- a take and a drain never come in the same cycle, because decisions use
  phase 0 of the slot and plain pushes phase 1,
- every key held and every class key stays within 2^23 of the others, which
  the tag spread limit of 2^22 of the block specification gives.

5. Checks
=========

The bound checker ``nmt_sched_pending_chk`` asserts that no tenant is held
twice, that no listing is of a tenant already held, that no listing overflows
the set and every listing is placed, that ``full`` agrees with ``level``, that
a take is only of a valid best entry that is not tied, that a tie flag comes
only with a best entry, that take and drain are never in one cycle, and that
at most one held entry leaves in a cycle.

6. Verification
===============

The unit testbench (dv/pending) drives random streams of listings on the
three ports, class key changes, takes in even cycles and drains in odd
cycles, with a plain PUSH of the oldest entry in every decision slot that
finds the set full, a tie drain in every decision slot whose class is tied,
and resets in mid-traffic. A reference model written from section 4 checks
every best entry, tie flag, the level and the full flag in every cycle and
every drain answer. The tests are listed in the following table.

======================== =====================================================
Target                   Stimulus
======================== =====================================================
test-pending-random      Random streams on two seeds, 40,000 cycles each,
                         with a reset in mid-traffic
test-pending-directed    Scripted cases with written expectations (equal
                         keys in listing order, no entry eligible, a key
                         change, keys across the 24-bit wrap, a full set
                         drained oldest first, and the rank ties of
                         section 4.2: one entry eligible and one not in
                         both orders of age, neither eligible in both
                         orders, both eligible, different ranks, and three
                         of one rank in one cycle), neither eligible with one
                         S and two ranks, then random phases of the same
                         kinds and one class taken in every slot
======================== =====================================================

The unit has not been synthesized or timed.

7. Use in the present scheduler
===============================

The present ``nmt_sched`` lists every tenant through the set: refill outcomes
on the outcome port, tenant releases on the release port and new backlogs of
the event lane on the event port, one listing per cycle in the order of the
inputs. ``class_key[c]`` is the class key of ``nmt_vtime``, which is the key
of the next decision of class c because the sequencer issues a decision
only after the class charge of the one before has landed. A decision of
class c issues a PUSH_DEQ carrying the best entry of c, or a DEQ when the
set holds none, and it waits while ``best_tied`` of c is high, while a
listing of the cycle before does not count yet, and while the class key has
changed in the two cycles before, so that the best entry is chosen under
the decision's own key.

A decision slot of a tied class is spent on a plain PUSH of the tie
(section 4.2) and counted in CNT_DECISION_WAITS. The set is also drained
oldest first while it is full and before a command, which applies its
effects to the class list with the set empty. A drained entry is held in one
register until the tenant list takes its push, and no decision issues
meanwhile. Entries of the other classes stay in the set until a decision of
their class carries them.
