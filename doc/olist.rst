=====================================
Normanton-TM Ordered-List Engine
=====================================

1. Design
=========

nmt_olist keeps many independent ordered lists, one per parent, in SRAM.
Each list entry holds a 16-bit id, a 24-bit rank and a 24-bit eligibility
key. Within a parent the entries are kept in rank order, and entries of equal
rank are kept in arrival order. The engine returns the smallest-ranked entry
whose eligibility key has been reached, removes a named entry, and inserts
new entries, at up to one request per cycle.

Storage is organized as sublists of ``ENTRIES`` entries (64 in every shipped
build). Each parent owns a descriptor row of ``SLOTS`` slots (32 in every
shipped build) that list its sublists in chain order, each with a pointer,
an entry count, the minimum rank and the minimum eligibility key of the
sublist. Free sublists are held by nmt_pool. No two adjacent sublists of a
chain are both partly full, so a parent holds at most ``MAX_CHILDREN`` =
``ENTRIES`` x ``SLOTS`` / 2 entries (1,024 in shipped builds) and an instance
with N entries over P parents never needs more than 2N / ``ENTRIES`` + P
sublists. The storage layout is not visible at the ports. Section 4 defines
the behaviour that is.

The engine is used three times in Normanton-TM, as shown in the following
table.

=============== ================= ====== ======== ============ ============
Instance        Parents           HEAD_N Location Pool (full)  Pool
                                         table                 (reduced)
=============== ================= ====== ======== ============ ============
Flow list       One per tenant    1      Yes      3,072        192
Tenant list     One per class     1      Yes      40           10
Release list    One per group + 1 4      No       2,145        135
=============== ================= ====== ======== ============ ============

2. Parameters
=============

The module parameters are listed in the following table.

================ ============ ==============================================
Parameter        Shipped      Meaning
================ ============ ==============================================
PARENTS          see above    Number of parents
POOL_SIZE        see above    Number of sublists in the pool
BANKS            4            Sublist RAM banks
ENTRIES          64           Entries per sublist, a power of two
SLOTS            32           Sublists per parent, a power of two
LOC_EN           1 or 0       Location table present (EXTRACT supported)
LOC_DEPTH        ids          Number of ids the location table covers
DESC_FLOPS       0 or 1       Descriptor rows in flops instead of RAM
MNT_SHARE        4            Maintenance share, see section 3.2
HELD             12           Held descriptor entries, see section 6.2
LANES            3            Row compare lanes, see section 6.3
KEPT             6            Kept minimums per held entry, see section 6.6
================ ============ ==============================================

The interface parameters ``PARENT_W``, ``TAG_W`` and ``HEAD_N`` size the
parent number, the request tag and the head report. Formal and unit builds
may use ``ENTRIES`` and ``SLOTS`` as small as 4.

3. Ports and handshakes
=======================

3.1 Signals
-----------

The engine connects through ``nmt_olist_if`` (modport ``engine``) and has
its own clock and synchronous, active-low reset. The signals are listed in
the following table. The ``mnt_`` request signals match the ``dec_`` ones,
except that the option signals (``dec_bound_`` and ``dec_ext_``) have no
maintenance twin.

================== ====== =================================================
Signal             Dir    Meaning
================== ====== =================================================
dec_valid          in     Decision request valid
dec_ready          out    Decision request accepted when valid
dec_op             in     Operation (``olist_op_e``)
dec_parent         in     Parent number
dec_entry          in     Entry for PUSH and PUSH_DEQ, id for EXTRACT
dec_key            in     Key for DEQ and PUSH_DEQ
dec_tag            in     Caller tag, returned with the response
dec_bound_valid    in     DEQ or PUSH_DEQ carries a bound entry
dec_bound          in     Bound entry (id, rank, key)
dec_ext_valid      in     DEQ or PUSH_DEQ carries an EXTRACT on its parent
dec_ext_id         in     Id that the EXTRACT option removes
rsp_valid          out    Response valid, one per accepted request
rsp_op             out    Operation of the request
rsp_parent         out    Parent of the request
rsp_tag            out    Tag of the request
rsp_status         out    Status (``olist_status_e``)
rsp_entry          out    Removed entry, or the pushed entry for PUSH
rsp_key            out    Clamped key for DEQ and PUSH_DEQ
rsp_bound          out    The bound entry won and is in rsp_entry
rsp_ext_status     out    Status of the EXTRACT option
rsp_ext_entry      out    Entry removed by the EXTRACT option
head_valid         out    Head report valid
head_parent        out    Parent of the head report
head_count         out    Number of valid entries in ``head_entry``
head_entry[HEAD_N] out    First entries of the parent, in list order
init_done          out    Initialization walk finished
perf_op            out    Pulse per accepted request
perf_replay        out    Pulse per replayed pipeline operation
perf_bank_stall    out    Pulse per cycle lost to a RAM bank conflict
perf_hazard_stall  out    Pulse per cycle a valid request waits on a hazard
================== ====== =================================================

3.2 Requests
------------

A request is transferred in a cycle where its valid and ready are both
high. Request fields must stay stable while valid is high and ready is low,
and valid must not fall until the transfer. Ready may depend on valid. At
most one request is accepted per cycle, so ``dec_ready`` and ``mnt_ready``
are never high together while both requests are valid. The decision port is
served first, except that a maintenance request that has been valid for
``MNT_SHARE`` cycles without transfer is accepted ahead of a decision
request in the next cycle in which the engine accepts a request.

The order of acceptance defines the request order. Both ready outputs stay
low from reset until ``init_done`` rises.

3.3 Responses
-------------

Every accepted request produces exactly one response, and responses cannot
be held back by the caller. Responses of requests on one parent leave in
request order. Responses on different parents may leave in any order, so
callers match them by tag. ``rsp_op``, ``rsp_parent`` and ``rsp_tag`` repeat
the request. A response leaves no more than 256 cycles after its request is
accepted.

3.4 Head reports
----------------

When an accepted request changes the first ``min(HEAD_N, n)`` entries of its
parent (where n is the parent's entry count after the request), including
when the parent becomes empty, the engine asserts ``head_valid`` in the cycle
of that request's response, with ``head_parent`` equal to ``rsp_parent``,
``head_count`` equal to ``min(HEAD_N, n)`` and the entries in list order in
``head_entry[0]`` upward. Entries at and above ``head_count`` are undefined.
A request that leaves those first entries as they were produces no report.

4. Behaviour
============

4.1 Key order
-------------

Ranks and keys compare wrap-safe. Key a precedes or equals key b when
(b - a) mod 2^24 is below 2^23 (``nmt_pkg::key_le``), and a precedes b when
that holds and a differs from b. The later of a and b is b when a precedes
or equals b, and a otherwise. Callers keep the ranks and keys of one parent,
and the key of a request on it, within 2^23 of each other, so these compares
are consistent. An id is listed at most once in an instance at any time,
and an id that an operation removes is pushed again only after that
operation's response. Results under a broken precondition are undefined.

4.2 Operations
--------------

The engine behaves as if it applied the accepted requests one at a time, in
request order, to a list per parent. Each list is a sequence of entries in
non-decreasing rank order. The operations are defined in the following
table. ``n`` is the parent's entry count before the request.

============== ================================================================
Operation      Result
============== ================================================================
PUSH(e)        If n equals MAX_CHILDREN, status FULL and nothing changes.
               Otherwise e is inserted after every entry whose rank precedes
               or equals e.rank, status OK, and rsp_entry is e.
DEQ(k)         If n is 0, status EMPTY and rsp_key is k. Otherwise let m be
               the smallest eligibility key in the list and k' the later of k
               and m. The first entry in list order whose key precedes or
               equals k' is removed and returned in rsp_entry, rsp_key is k',
               and status is OK.
PUSH_DEQ(e,k)  If n equals MAX_CHILDREN, status FULL and nothing changes.
               Otherwise the result is that of PUSH(e) followed at once by
               DEQ(k), reported as one response. When the entry removed is e
               itself, the list is left as it was.
EXTRACT(id)    If an entry with this id is in the parent's list, it is removed
               and returned with status OK. Otherwise status is ABSENT and
               nothing changes. With LOC_EN = 0 the status is BADOP.
DEQ_HEAD       If n is 0, status EMPTY. Otherwise the first entry in list
               order is removed and returned with status OK.
============== ================================================================

An operation code outside the table gives status BADOP and changes nothing.
The first entry in list order among entries of equal rank is the earliest
arrival, so DEQ gives ties to the earlier arrival and a pushed entry loses a
tie against every listed entry.

Note that DEQ and PUSH_DEQ on a parent with at least one entry (counting the
pushed one) always return an entry, because the entry holding the smallest
key is eligible under the clamped key.

DEQ and PUSH_DEQ may carry two options on the decision port. They are
ignored on every other operation, and the maintenance port has none.

* A bound entry (``dec_bound_valid``, ``dec_bound``) takes part in the DEQ
  as if it had been pushed after the pushed entry of a PUSH_DEQ, but it is
  never inserted. It therefore loses every rank tie, including one against
  the pushed entry.
* An EXTRACT option (``dec_ext_valid``, ``dec_ext_id``) removes one id from
  the request's parent in the same request.

A request with options acts as if it did EXTRACT(``dec_ext_id``) first,
then the PUSH of a PUSH_DEQ, then the DEQ, all on the request's parent and
answered in one response. FULL is judged on the list after the extract,
and a PUSH_DEQ that returns FULL does no DEQ but keeps its extract. In
the DEQ, m is the smallest eligibility key over the list after the extract
and the push and the key of the bound, and k' is the later of k and m. The
bound wins when its key precedes or equals k' and its rank precedes the rank
of every entry that the DEQ alone would find eligible, the pushed one
included. When it wins, nothing is removed (the entry of a PUSH_DEQ stays
pushed), status is OK, ``rsp_bound`` is high, rsp_entry is the bound entry
and rsp_key is k'. When the list after the extract and the push is empty, a
DEQ with a bound returns the bound in the same way, and a DEQ without one
returns EMPTY. ``rsp_bound`` is low in every other response.

The EXTRACT option answers in ``rsp_ext_status`` and ``rsp_ext_entry``. The
status is OK when the id was listed on the parent, and the entry is the one
removed. The status is ABSENT when the id was not listed, and nothing is
removed. With LOC_EN = 0 the status is BADOP and nothing changes. Both
signals are undefined when ``dec_ext_valid`` was low or the operation was
neither DEQ nor PUSH_DEQ. The extracted id must differ from the pushed id
and from the bound id. A head report (section 3.4) covers the changes of
the option too, so a request whose EXTRACT option empties the parent
reports the empty parent although its own status is EMPTY.

4.3 Sequential consistency and hazards
--------------------------------------

Each request sees every earlier accepted request, including those still in
the pipeline. Requests may be offered back to back in every cycle, on one
parent or on many. The engine holds a request off while it cannot start it
without a hazard. ``perf_hazard_stall`` is high in each cycle in which a
request, offered at a port or already accepted, waits for an earlier
operation or for engine resources other than a RAM bank, and it counts such
a cycle once however many requests wait in it. An operation that makes a
second pass through the pipeline raises ``perf_replay`` once. Waits and
second passes are visible at the ports only as latency and a lower ready
rate. Section 6 describes the pipeline, and section 7 says how much of it
the present RTL implements.

4.4 Reset and initialization
----------------------------

Reset is synchronous and active low. It empties every list, abandons every
request in flight without a response, and starts the initialization walk,
which clears the descriptors and fills the free lists. The walk takes at
most ``PARENTS`` + ``POOL_SIZE`` + 16 cycles. ``init_done`` rises when it
ends, and a request offered in that cycle or later is accepted normally.

5. Storage
==========

Sublist rows hold ``ENTRIES`` entries of 64 bits, and the minimum
eligibility key of each sublist is kept exact after every operation.
Sublist rows and, where ``DESC_FLOPS`` is 0, descriptor rows are held in
``nmt_ram_1r1w`` instances. Sublist rows are split across ``BANKS`` banks,
and nmt_pool gives a new sublist a bank other than those of its chain
neighbours where one has a free sublist. A push into a full sublist moves
its tail entry into the right neighbour when that neighbour is partly full,
or into a new sublist inserted after it. An extract that leaves a full
sublist partly full next to a partly full neighbour borrows one entry from
that neighbour, and a sublist left empty returns to the pool.

Each row also holds its ``ENTRIES`` eligibility keys sorted by key, as in
Fast, Scalable, and Programmable Packet Scheduler in Hardware, section 5.2,
so that a row is 5,632 bits wide at 64 entries. The stage after the row
edit removes from this array the key of every entry that left the row and
inserts the key of every entry that joined it (a removed, pushed, spilled or
borrowed entry). Any one copy of an equal key may go, so the removal mask
comes from an equality compare against the array and the insert mask from
an order compare, each made into a mask by a prefix OR. The first key of
the edited array is the sublist's new minimum eligibility key, known one
stage after the edit without a minimum tree.

The location table holds one sublist pointer per id. A flop bit per id
records whether the id has been pushed since reset, so EXTRACT of an id
that was never pushed returns ABSENT without using the table entry.

6. Pipeline
===========

6.1 Stages
----------

An operation passes the stages in the following table in consecutive
cycles and never stops between P and W. Cycle 0 is the cycle in which the
request is accepted at its port. Operations on different parents may occupy
neighbouring stages, and operations on one parent are at least two stages
apart.

===== ===== ==================================================== ======================================
Stage Cycle Work                                                 Registered at the end
===== ===== ==================================================== ======================================
A     0     Port choice, held entry for the parent               Request record, held entry number
H     1     Held entry match, descriptor RAM read for a parent   Request record, location pointer
            not held, location table read
D     2     Summary compares on every slot: minimum rank against Slot vectors (SLOTS bits each)
            the entry rank, minimum key against the request key,
            pointer against the location; dirty mask
E     3     Priority encodes of the push, eligible and located   Slot numbers, dirty slot list
            vectors; marks of the operation one slot ahead
            merged into the dirty mask; clamp candidates
P     4     Candidate lanes in chain order, their pointers and   Lane pointers and sources, dirty marks
            sources, moved-id lookup, bank reservation, dirty
            marks, first row reads
R     5     Row reads of clean lanes and neighbours              (RAM)
L     6     Rows land or are forwarded; row compares per lane;   Row buffer entry, compare vectors,
            exact counts of the lanes and neighbours             counts
X     7     Removal and insert masks per lane; pick across lanes Edited rows, removed and inserted
            in chain order; clamp pick; split, borrow, merge,    keys, structural change
            new and freed sublists; edit of the rows
W     8     Row writes, write buffer, sorted key array edit,     Write buffer, new summaries, freed
            held descriptor update by pointer, location writes,  sublist hold
            response, head report
===== ===== ==================================================== ======================================

The row encode and the edit share stage X, so the same-parent loop is one
slot long. The removal mask of a lane is the prefix OR of its eligible
vector (or of its id match for EXTRACT), and its insert mask is the rank
compare vector itself, so X needs no encoded position before it edits. X
edits every lane under its own masks and keeps the edit of the lane that
the pick selects. The positions that the response, the head report and the
location writes need are encoded from the same masks in W.

With same-parent operations one slot apart, the operation one slot ahead
is in W when the younger one compares in L, so its edited rows sit in the
X output registers. Every row that a younger operation compares is current:
it comes from the RAM, from an edited-row register or from the write
buffer, and no operation applies an older operation's positions to a
pre-edit row.

Rows are registered only in three places: in the row buffer where they
land (read in place by L and X), in the edited row registers at the end of
X, and in the write buffer. No stage copies a row or a descriptor row to
the next stage. From D to P a stage carries slot vectors and slot numbers,
and from P on it carries pointers, masks, counts and the few entries that
it moves (the pushed entry, the removed entry and a moved tail or head).

6.2 Held descriptors
--------------------

The descriptor rows of the parents with operations in flight are held in a
table of ``HELD`` flop entries. Each entry holds the parent number, the
descriptor row, a dirty mark per slot with the number of the operation that
set it, the kept minimums of section 6.6 and a count of operations in
flight. An operation on a parent that is not held takes the free entry
named by a register in A, and the descriptor lands in it from the RAM at the
end of H. An operation on a held parent uses the entry in place. The entry
is written back to the descriptor RAM when its in-flight count returns to
zero, and then becomes free. A request that reaches A in the cycle in which
its parent's entry is being freed joins that entry, which then stays held,
so the descriptor RAM is never read for a parent in the cycle of its
write-back. A request is not accepted while no entry is
free and its parent may not be held, which is decided from registered
state only (a free entry exists, or the request parent equals the parent
of one of the last two acceptances), so ready does not depend on a lookup
of all held parents.

Every change is made in the entry in place at the end of W. Counts and
minimum ranks come from the edited rows, minimum keys from the first key
of the sorted key arrays edited in W, and structural changes are applied by
pointer. A split inserts the new sublist after the slot holding the split
pointer, and a freed sublist removes the slot holding its pointer. Slot
vectors of younger operations on the parent in D and E are shifted at the
same slot in the same cycle (one bit inserted as dirty, or one bit
removed), so that their slot numbers stay aligned with the entry. From P on
an operation works by pointer, so a later shift cannot spoil it.

With same-parent operations one slot apart, the entry read in D by
operation n + 1 already holds the changes of every operation up to n - 3.
Operations n - 2 and n - 1 have marked their sublists dirty in P, and the
marks of operation n, made in the same cycle, are merged in E. In X the
entry holds every change of every older operation on the parent, and the
lanes carry their exact counts from L, so the structural plan of X uses
exact counts.

6.3 Dirty sublists and compare lanes
------------------------------------

A sublist is dirty from the P stage of the operation that may change it
until the end of that operation's W stage. P marks the operation's lanes
dirty, and also the sublists it may change through the structure step: the
right neighbour of a push target that is or may become full (the spill
target) and both neighbours of a full sublist that loses an entry (the
borrow sources). An operation treats every dirty sublist as a candidate
whatever its stale summary says. Its lanes are, in chain order:

* for DEQ and PUSH_DEQ, every dirty sublist before the first clean sublist
  whose minimum key precedes or equals the key, then that clean sublist,
  and the clamp candidates of section 6.6 that are not already lanes;
* for PUSH and the push of PUSH_DEQ, the clean sublist chosen by rank and
  every dirty sublist between it and the next clean sublist;
* for EXTRACT, the sublist of section 6.4 that holds the id;
* for DEQ_HEAD, the first sublist of the chain.

The engine has ``LANES`` row compare lanes. The source of every row an
operation uses, lanes and neighbours alike, is fixed in the last cycle the
operation spends in P, from the cycle distance to the operation that last
marked the sublist, as listed in the following table.

================= ==========================================================
Distance          Row compared in L
================= ==========================================================
None (clean)      Row read from the RAM
2 cycles          That operation's edited row, from its X output registers
3 or 4 cycles     That operation's edited row, from the write buffer
5 or more cycles  Row read from the RAM (written back in time)
================= ==========================================================

Every lane therefore holds the current contents of its sublist when it is
compared, with its exact count. An entry that an older operation moved into
the lane (a spilled tail or a borrowed entry) is part of the edited row, and
an entry that it moved out is part of the row that took it. The pick in X
takes the first entry in chain order over all lanes, so one row compare
over the dirty candidates and the first clean one gives the exact result.

An operation waits in P only when its lanes exceed ``LANES``, and each cycle
of the wait raises ``perf_hazard_stall``. The wait holds the stages A to P
of the engine, and the stages from R on keep moving.

Besides its lanes, P reads the left and right neighbours of the first lane,
which is the winner's sublist in the common case. When X picks a winner in
another lane and its borrow needs a neighbour that was not read, X removes
the winner and leaves the repair to a fix-up operation on the same parent.
The fix-up takes the P slot of the next operation on the parent, which is
held for one slot (two cycles, counted as a wait), so that operations on
the parent stay an even number of cycles apart. The fix-up marks the pair
and its neighbours dirty and plans in its own X from exact counts. It
borrows one entry, or merges the pair when the two fit in one sublist, and
when the pair is still partly full after its X another fix-up follows.
Until then the chain may hold two adjacent partial sublists, and every
younger operation on the parent treats both as dirty.

6.4 Entries pushed or moved in flight
-------------------------------------

The held entry keeps the ids that operations in flight move between
sublists (the pushed entry, a spilled tail and a borrowed entry, at most two
per operation) with their new pointers, from the end of the mover's X
stage until three cycles after its location writes in W. The location
table is read in H, three cycles before P, so an EXTRACT that read the
table just before the write still finds the id in the held entry in its P
stage. EXTRACT looks its id up there in P and takes the newest pointer
found, and otherwise the location table. A held entry therefore keeps the
moved ids of at most three operations, six ids. A mover
one slot ahead ends its X after that P, so an EXTRACT whose sublist is
dirty by that operation also takes the mover's other row as a lane and
compares its id against both, which costs only the id compares. EXTRACT never writes the location
table, so it cannot undo a later move.


An entry pushed by an older operation is part of its target sublist's
forwarded row from the end of that operation's X stage, where its
position is known. A younger decision that takes it extracts it from that row like
any other entry, with the normal borrow and merge. An insert is never
cancelled. A PUSH_DEQ whose pushed entry loses its compare and lands in a
sublist other than the winner's edits both rows in the same pass, so no
operation makes a second pass.

6.5 Freed sublists
------------------

A sublist emptied in X is removed from its chain in the held entry in W and
placed in a hold list with the number of the newest operation accepted at
that time. It goes to nmt_pool only when every operation up to that number
has passed W. P reserves a new sublist from nmt_pool for a push whose
target or spill target is dirty, and returns it at W when it was not used.
A younger operation on the same parent that planned a push or a spill into
the freed pointer finds the pointer in the hold list in X. It then
keeps the sublist, inserts it back in the chain at the place it had and
clears the hold, so the free is dropped. A freed pointer is therefore never
live in two chains, and a row is never written after it has been given to
another parent.

6.6 Clamp in the same pass
--------------------------

Each held entry keeps the ``KEPT`` (6) smallest sublist minimum keys of its
parent with their pointers, ordered by key and then by chain position. A
pipelined minimum tree over the held descriptor runs in every cycle and
breaks ties toward the earlier slot, and its result refills the kept set
five cycles later. At the end of W the operation updates the kept set from
the exact new minimums of the sublists it changed, so a sublist whose
minimum rises is placed again by its new key when that stays below the
largest kept key. The kept set therefore loses at most one valid entry per
slot and is refilled within three slots.

The clamp candidates of a decision are the first clean sublist of the
kept set and the dirty sublists that can hold the parent's minimum. A
removal only raises a sublist's minimum, so P bounds the minimum of a
dirty sublist from below by the smallest of the stale minimums of every
sublist that the marking operation changes and the key that it pushes. A
dirty sublist whose bound follows the first clean kept key is not a clamp
candidate. Only a sublist that receives an entry from an operation in
flight (a push, a spill or a borrow) can pass this test, which keeps the
clamp lanes of the class stream within ``LANES`` in the common case, and
a decision with more candidates waits in P like any other. A dirty clamp
candidate contributes the first key of its forwarded sorted key array.

No clamp lane is read when a clean sublist is eligible under the request
key, because the parent's minimum then precedes the key and the clamped
key equals it. A PUSH_DEQ therefore reads at most two clean rows from the
RAM besides neighbours: its push target, and either its first clean
eligible sublist or its clean clamp candidate.

The clamp key m is the smallest of the candidates' minimums, the pushed entry's key and the pending key, with
ties to the earlier chain position. Every decision compares its first
eligible sublist and the clamp candidates in L and chooses in X: the
eligible winner when it exists or when a pending entry is eligible, and
otherwise the first entry in chain order holding m. A clamped decision
whose kept set holds no clean valid entry waits in P, counted as a hazard
wait.

6.7 Row banks and writes
------------------------

Rows are read in P and R and written in W. At most two lanes of an
operation are read from the RAM (section 6.6), and at most two
neighbours. P reserves for the operation one
read port per bank in its own cycle and one in R, and the bank write ports
of W, so that reads and writes of different operations never conflict. A
third row of one operation in one bank is not read: a neighbour is then
dropped and a borrow it would serve falls to the fix-up of section 6.3. An
operation whose rows would take a port that an older operation has
reserved waits in P, and that wait raises ``perf_bank_stall``. Rows written
in W stay in the write buffer for two more cycles because a read of the
same row in the same cycle returns the old contents.

6.8 Wait conditions
-------------------

An operation waits only in the cases listed in the following table, and
every wait is counted.

=============================================== ============= ===================
Condition                                       Where         Counter
=============================================== ============= ===================
Request on the parent accepted one cycle before Port          perf_hazard_stall
No free held entry for a parent not held        Port          perf_hazard_stall
More candidate sublists than ``LANES``          P             perf_hazard_stall
Fix-up takes the slot of the next operation     P             perf_hazard_stall
Clamp with no clean kept minimum                P             perf_hazard_stall
Bank read or write port taken                   P             perf_bank_stall
No free sublist for a split or a new sublist    P             perf_bank_stall
=============================================== ============= ===================

7. Present implementation
=========================

7.1 Pipeline
------------

The RTL implements the ports and the behaviour of sections 3 and 4 with the
stages A, H, D, E, P, R, X and W, each with its own valid and hold. Stage L
of section 6.1 is merged into R, where the rows read in the last P cycle
are compared straight from the RAM output and the rows read before them
from the row buffer. Operations on different parents overlap in every
stage. Operations on one parent overlap in every stage only while the
parent holds a single sublist that none of them can fill or empty (section
7.1.1). Otherwise only one of them is in the stages D to W at a time, except
that the next one enters D in the last W cycle of the one ahead.

The descriptor of a parent with operations in flight stays in a held entry
(section 6.2). A request on a parent that is not held takes a free entry and
reads the descriptor RAM in A, and the row lands in the entry at the end of
H. A request on a held parent joins its entry and reads nothing. Each
operation updates the entry in place at the end of W. The entry is written
back to the descriptor RAM and freed in the cycle after its last operation
leaves W, unless a request on the same parent joins it in that cycle.

A request marks its parent busy from A until it enters X. A request on a
busy parent starts at once when it may overlap (section 7.1.1) and no request
on the parent started in the cycle before. Otherwise it is accepted into
one parking register, so that requests on other parents behind it are
accepted, and it starts when the mark clears or when it may overlap. A
later request on the parked request's parent, or any request while the
register is taken and the request cannot start, waits at the port. An
operation that may overlap leaves H for D at once. Any other operation
leaves H when no older operation of its parent is in D to W, or when the
only one is in its last W cycle and needs no repair, and no repair is
waiting. W updates the held entry at the end of that cycle, so D
reads an entry holding every change made before it, and every row that the
operation reads from the RAM in P has been written. The location read of A
is completed in A and H with the location writes made since, up to the
cycle in which the operation leaves H, so an EXTRACT finds an id that the
operation ahead of it has just pushed or moved. The request in H leaves in
the last W cycle of the operation ahead without A seeing it, so that
``dec_ready`` does not depend on the W update, and H then stays empty for
one cycle. Each cycle in which a request waits at the port, in the parking
register or in H raises ``perf_hazard_stall``.

7.1.1 Overlap on one parent
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each held entry counts the entries that its operations from A to W push
and the entries that they may remove (one for DEQ, DEQ_HEAD and EXTRACT,
one more for the EXTRACT option), together with a mark that every one of
them was admitted as overlapping. A request may overlap when the mark is
set or no operation of the parent is in flight, the held descriptor has one
sublist with count c, and, counting the request itself,

* c plus the pushes is at most ``ENTRIES``, and
* c exceeds the possible removals.

Pushes are not counted against removals, because every removal ahead may
land before any push and empty the sublist, which returns it to the pool
while later operations still edit it.

A push then always lands, because the list is far below ``MAX_CHILDREN``,
so no operation in flight can split, free or borrow, and every slot number
of the stale descriptor that D and E read stays valid. Each of these
operations takes slot 0 as its only lane. An EXTRACT that overlaps takes
slot 0 whatever its location read gave, because the id may have been pushed
by an operation ahead of it whose location write is still to come. An
operation that waited in H sets the mark from the exact descriptor when it
leaves H, so a stream on the parent can start overlapping again.

Rows of the operation in W are forwarded by pointer. They replace the rows
that the younger operations hold in the row buffer in every W cycle, they
replace a row landing from the RAM, and so does a write of the cycle in
which the landing row was read. The count of a lane comes from W when its
row does, and from the held descriptor otherwise. An operation in R whose
parent has an operation in X waits one cycle, so that it compares the rows
of that operation from the W registers. W computes the list count from the
held descriptor and the entries the operation inserted and removed, so the
count that the operation read in P is used only for the FULL test.

Nothing is sent back to an earlier stage and nothing makes a second pass,
so ``perf_replay`` is never raised. An idle engine accepts a request in the
cycle it is offered and answers 7 cycles later.

The work of each stage is given in the following table.

===== ===================================================================
Stage Work
===== ===================================================================
A     Port choice, busy parent, held entry of the parent or a free one,
      descriptor read for a parent not held, location read
H     Descriptor lands in a new held entry, location writes taken, wait
      for the operation ahead on the parent
D     Summary compares on every slot, the two smallest minimum keys
E     Priority encodes of the push, eligible, located and repair vectors
P     Lanes in chain order, reservation of a new sublist, row reads of one
      row per bank in each cycle
R     Rows land in the row buffer entry of the operation, row compares
      per lane, smallest key of each lane without the extracted entry
X     Extract, decision key, pick across lanes in chain order, bound
      entry, spill, row edits by masks
W     Row, location and pool writes of one row per bank in each cycle,
      held entry update by slot, response and head report
===== ===================================================================

An operation compares up to six sublists, in chain order: the sublist of
the extracted id, the pushed entry's sublist and the next one when the
former is full, the first eligible sublist and the second one when the
EXTRACT option takes from the first, the sublists with the two smallest
minimum keys when the clamp needs them, and the first two sublists of the
chain when any of these is among them, for the head report. The EXTRACT
option, the push of a PUSH_DEQ, the DEQ and the bound entry are decided
together in X. Each lane edit removes up to two entries (the extracted one
and the winner), inserts the pushed entry and takes one entry in front or
behind, all under masks made from the row compares.

A push into a full sublist moves its tail into the next sublist when that
one has room after the operation's own removals, and otherwise into a new
sublist after it. A removal never borrows in its own pass. When the held
entry after an operation holds two adjacent partly full sublists, a repair
operation on the parent enters D ahead of the request waiting in H (the
fix-up of section 6.3). It moves one entry from the first such pair's
emptier sublist into the fuller one, frees a sublist left empty, and is
followed by another repair while a pair remains. The next request on the
parent enters D after the last repair, so it sees the invariant of section
1 again. A repair sends no response and no head report.

P holds while two rows of the operation share a bank (one more cycle per
extra row), and W holds while more than one row of the operation goes to
one bank or more than one location write or freed sublist remains. Each
such cycle raises ``perf_bank_stall``. P also holds, with the same
counter, while the pool has no sublist for an operation that may need a
new one.

7.2 Mechanisms
--------------

The mechanisms of sections 5 and 6 are listed in the following table with
their state in the RTL.

================================== ==========================================
Mechanism                          Present RTL
================================== ==========================================
Stage-by-stage valid and hold      Built. Waits happen only at the port, in
(6.1, 6.8)                         H, in P and in W, and every one is
                                   counted.
Same-parent operations one slot    Partly built. Operations on a parent
apart (6.1)                        with one sublist that none of them can
                                   fill or empty start one slot apart
                                   (7.1.1). Any other operation enters D in
                                   the last W cycle of the one ahead of it,
                                   six cycles after that one entered D.
Row encode and edit in one stage   Built.
by masks (6.1)
Held descriptors (6.2)             Partly built. The operations of one
                                   parent share its held entry (``HELD``, 16
                                   by default), which each one updates by
                                   slot at the end of W. There are no dirty
                                   marks or kept minimums.
Dirty sublists, distance table,    Partly built. Rows of W are forwarded
write buffer (6.3)                 by pointer and the writes of the last
                                   cycle are kept for rows landing from the
                                   RAM (7.1.1). There are no dirty marks, so
                                   only the one-sublist case overlaps.
Compare lanes and the pick in      Built, with six lanes. ``LANES`` is a
chain order (6.3)                  fixed value of six, not a parameter.
Fix-up operations (6.3)            Built as the repairs of 7.1, for every
                                   borrow.
Moved ids for EXTRACT (6.4)        Not built. An EXTRACT that waits takes
                                   the location writes of the operations
                                   ahead of it from the write port in A and
                                   H, and one that overlaps takes the only
                                   sublist as its lane.
PUSH_DEQ and the EXTRACT option in Built.
one pass (4.2, 6.4)
Freed-sublist hold (6.5)           Not needed. A sublist is freed in W
                                   before the next operation of its parent
                                   enters D.
Kept minimums (6.6)                Not built. D finds the two smallest
                                   minimum keys of the held descriptor, and
                                   R the smallest key of each lane.
Sorted key arrays (5)              Not built. The minimum key of an edited
                                   row is found in W, and rows are 4,096
                                   bits at 64 entries.
Pushed-id bits for EXTRACT (5)     Built.
================================== ==========================================

The minimum searches of D, R and W and the slot update of W are chains of
compares in one stage and have not been timed. The pair check of W also
decides whether the next operation on the parent leaves H in that cycle.

7.3 Measured rate
-----------------

make rate-olist gives the operation rates and stall counts in the
following table. The counts are totals over the 8,000 operations of each
stream.

=================== ====== ===== ================= =============== ===========
Stream              Target Rate  perf_hazard_stall perf_bank_stall perf_replay
=================== ====== ===== ================= =============== ===========
One parent, mixed   0.5    0.166 40,325            61              0
One parent, clamp   0.5    0.500 7,998             0               0
64 parents          1.0    0.982 144               0               0
One parent, options 0.5    0.111 63,880            4,361           0
=================== ====== ===== ================= =============== ===========

The clamp stream keeps its parent in one sublist, so its operations
overlap (section 7.1.1) and a request waits only in the cycle after the
acceptance of the one ahead. The mixed and options streams spread their
parent over several sublists. There the rate is set by the six cycles from
the D stage of one operation to the D stage of the next (the stages D to
W), and by the repairs. The hazard waits are the cycles in which a request
waits for its busy parent or in H. The bank waits come from operations
whose rows share a bank, in P for the reads and in W for the writes. Over
64 parents a second request that meets a busy parent while the parking
register is taken holds the port.

Note that test-olist-slot-stream and test-olist-narrow-slot-stream still
fail. A push is admitted to overlap only when the sublist cannot fill even
if no removal ahead of it happens, so a stream near ``ENTRIES`` entries (and
every stream at ``ENTRIES`` = 4) still waits for the operations ahead.
