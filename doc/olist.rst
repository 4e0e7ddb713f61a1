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

The RTL implements the ports and the behaviour of sections 3 and 4 with a
first step of the pipeline of section 6: held descriptors updated in place,
dirty sublists, a single compare lane, the lower bound on the minimum key
of dirty sublists, PUSH_DEQ in one pass in most cases, and the row encode
and the edit in one stage. It forwards the row of an operation's own
sublist from the older operation that last targeted it in the restricted
case given below, and an operation that meets any other dirty sublist is
sent back to issue and waits for the older operation to finish. Its stages
differ from those of section 6.1 and are listed in the following table,
counted from the cycle in which an operation issues.

===== ======= ================================================================
Cycle Stage   Work
===== ======= ================================================================
0     Issue   Descriptor RAM read for a parent not held, location table read
1     Land    Descriptor lands in the held entry
2     Summary Summary compares, first level of the descriptor minimum tree
3     Encode  Priority encodes, second level of the descriptor minimum tree
4     Choose  Slot choice and clamp
5     Plan    Neighbour plan, dirty check, send-back
6     Read    Row reads
7     Compare Rows land, row compares
8     Edit    Row encodes and edit
9     Write   Row and location writes, first level of the row minimum trees
10    Tree    Second level of the row minimum trees
11    Finish  Held descriptor update by pointer, response, head report
===== ======= ================================================================

The minimum key of the parent for the clamp and the minimum keys of the
edited rows still come from minimum trees. Each level of a tree compares
every member of a group of eight with every other in parallel and takes
the member that none precedes, so 64 row keys and 32 slot minimums each
take two stages. Builds with smaller sublists or fewer slots keep two
stages per tree. An idle engine accepts a request in the cycle it is
offered and answers 13 cycles later. The row encode feeds the edit through
encoded positions, not through the masks of section 6.1, and that stage
has not been timed.

The descriptor of a parent is read from the RAM when the first operation on
it issues and lands in a free entry of the held table (``HELD`` entries, 16
in every build, which covers every operation the pipeline holds). Later
operations on the parent read the entry. Each operation changes the entry in
its last stage and finds its sublist there by pointer, so slot shifts by
older operations do not spoil it. The entry is written back when its last
operation leaves, and a request that issues in that cycle keeps it.

An operation past its plan stage marks dirty the sublists it may change:
its target, a borrow source and a spill target. A PUSH_DEQ whose pushed
entry lands in another sublist than the winner also marks that sublist, and
its right neighbour when the sublist is full, until the operation ends, or
until its second pass ends when it takes one. Marks are compared by
pointer with the slots of the descriptor that the operation saw in its
summary stage. Marks seen in the summary stage are kept with the operation,
because their operations may finish before its plan stage.

In its plan stage an operation checks that its single lane is clean. It
waits when any of the following holds:

* its target, or a neighbour that a borrow or spill of it would use, is
  dirty, unless the target is forwarded as described below;
* for DEQ and PUSH_DEQ, a sublist before the first eligible one is dirty
  and an older operation in flight pushes an entry whose key precedes or
  equals the request key;
* for DEQ and PUSH_DEQ with no eligible sublist (the clamp and the bound
  entry), a sublist is dirty and either the sublist holding the smallest stale
  minimum key is dirty or an older operation in flight pushes an entry whose
  key precedes or equals the clamped key;
* for a push, the sublist after its target is dirty;
* for the head report, its target is the second sublist and the first one
  is dirty, or its target is the first sublist, holds at most ``HEAD_N`` + 1
  entries and one of the first three sublists is dirty, or the pushed entry
  of a PUSH_DEQ goes into one of the first two sublists and one of the first
  three is dirty;
* the list is empty or within the pipeline depth of full while older
  operations on the parent are in flight;
* an EXTRACT read the location table while an older operation on its
  parent was in flight;
* an older PUSH_DEQ's second pass may change the first entries or the
  sublists of its removal.

A first sublist that keeps more than ``HEAD_N`` + 1 entries gives the head
report alone, and a change to the second sublist needs only the first one,
which must then be clean because no in-flight operation may free it or put
a new sublist after it.

The target of a DEQ or PUSH_DEQ with an eligible sublist, of a DEQ_HEAD or
of a PUSH is forwarded instead of waiting when all of the following hold:

* every older operation in flight that marked the target marked it as its
  own target, and none of them is a second pass;
* the newest of them is two, three or four cycles ahead, so that it is in
  the compare, edit or write stage while the younger one plans;
* the stale count of the target is at least 12 + ``HEAD_N``, and it is
  below ``ENTRIES`` - 10 or the operation is a removal whose target can
  only have lost entries since the summary stage (no push targets it and
  no push, spill, split or borrow of an older operation marks it) and,
  when full, has no partly full neighbour;
* for DEQ and PUSH_DEQ, the newest older operation's row holds at least
  two entries eligible under the request key before that operation's edit,
  or one after it, because the edit removes at most one;
* for PUSH, the sublist before the target is clean, because entries may
  have left the front of the target.

The margin of 10 is the number of operations on the parent that can change
the sublist between the summary and the plan stage, each by one entry, so
the plan made from the stale count stays right and the target is never
emptied, split or borrowed into. The compare stage then takes the row from
the edited row register of the write stage (two cycles ahead), from a
one-row write buffer (three cycles ahead, because the RAM read of that
cycle returned the old contents) or from the RAM (four cycles ahead), and
the count from that operation's record. Builds with four-entry sublists
never forward.

The two checks on dirty sublists use the lower bound of section 6.6. A
removal only raises the minimum key of a sublist and entries move only
between neighbours, so the stale minimum key of a dirty sublist bounds its
present one from below unless an older operation pushes a smaller key. The
pushes of the operations that were past their plan stage in the summary
stage are kept with the operation as two bits, one for a push under the
request key and one for any push, because the clamp only moves the key
later.

A PUSH_DEQ whose pushed entry belongs in another sublist than the winner
edits both sublists in one pass, unless one of the following holds:

* the removal borrows from a neighbour or reads one for the head report;
* the pushed entry goes into the first sublist, or into the second one
  while the first holds at most ``HEAD_N`` + 1 entries.

The pushed entry's sublist is read into the left row and the sublist after
it into the right row, which the removal does not use in this case. The row
compare stage compares the entry's rank with the left row, and a second
copy of the edit logic inserts the entry there. A full sublist moves its
tail to the front of the next sublist when that one is partly full, and
otherwise into a new sublist. When the full sublist lies just before the
winner's, its tail goes to the front of the winner's sublist in the same
edit as the removal, in the way that a borrow from the left takes the left
tail. The winner's sublist then keeps its count, so the removal borrows
nothing and no new sublist is taken, and the right row is not read. The
write stage writes up to three rows, and the last stage places the
summaries of the pushed entry's sublist and of the sublist that took the
tail by pointer. The minimum key of the latter is the earlier of its held
minimum and the tail's key, because no other operation can have changed it
since this one's plan, except for the winner's sublist, whose summary comes
from its written row like any removal's. A PUSH_DEQ in any of the cases listed inserts its
entry by a second pass.

A waiting operation cannot keep its summary vectors over the three cycles
to its plan stage, so it does not hold there. It and the younger operations on
its parent in the front stages are sent back to issue, oldest first, from a
table of the 16 operations that have not passed the plan stage. They issue
again in the cycle before the youngest older operation on the parent
reaches the last stage, so that their descriptor lands in the held entry
in the cycle of that operation's update and takes it, because a summary
made earlier would not see that operation's changes and would meet the
same wait. Requests on other parents
issue in the meantime. Each cycle of such a wait raises
``perf_hazard_stall``. A PUSH_DEQ whose entry goes in by a second pass
answers at the end of the first pass unless later operations wait for the
second pass, and then it answers at its end.

The engine accepts a request while fewer than 12 operations wait to pass
the plan stage and fewer than three of them fall in the bucket of the
request's parent (its four low bits). The counts are registered, so ready
depends on a 16-way selection of the parent's low bits only. This keeps a
same-parent chain of waits within the response time limit. A push of an id
waits to issue while an older EXTRACT of that id has not passed the plan
stage, because the EXTRACT may still read the location table.

7.2 Mechanisms
--------------

The mechanisms of sections 5 and 6 are listed in the following table with
their state in the RTL.

================================== ==========================================
Mechanism                          Present RTL
================================== ==========================================
Same-parent operations one slot    Not built. Operations on one parent
apart (6.1)                        overlap only while each one's lane is
                                   clean or its target is forwarded (7.1).
                                   An operation that meets another dirty
                                   sublist is sent back to issue and starts
                                   again a cycle before the older operation
                                   finishes, about 11 cycles per operation.
Row encode and edit in one stage   Partly built. They share one stage, but
(6.1)                              the edit works from encoded positions,
                                   not from masks, and is not timed.
Held descriptors, updated in place Built, with ``HELD`` = 16, in the last
by pointer (6.2)                   stage, two stages after the row write.
                                   Slot vectors of younger operations are
                                   not shifted; they use the descriptor of
                                   their summary stage and the dirty marks
                                   cover every change.
Dirty sublists (6.3)               Built, from the plan stage to the end of
                                   the operation.
Compare lanes, forwarded rows and  Partly built. One lane. The target of
write buffer (6.3)                 a DEQ or PUSH_DEQ with an eligible
                                   sublist, a DEQ_HEAD or a PUSH is
                                   forwarded in the case of 7.1, from the
                                   edited row register of the write stage,
                                   a one-row write buffer or the RAM. Any
                                   other dirty lane or neighbour sends the
                                   operation back to issue.
Fix-up operations (6.3)            Not built, and not needed with one lane.
Moved ids for EXTRACT (6.4)        Not built. EXTRACT waits for the older
                                   operations on its parent.
PUSH_DEQ in one pass (6.4)         Partly built, with the split of the
                                   pushed entry's sublist and its tail
                                   passed to the winner's sublist. The cases
                                   listed in 7.1 take a second pass
                                   (``perf_replay``).
Freed sublist hold (6.5)           Not built. A sublist is freed at its
                                   write, which is safe because a dirty
                                   sublist is never a lane.
Kept minimums and clamp in the     Not built. The lower bound of dirty
same pass (6.6)                    sublists by stale minimums and pushed
                                   keys is built, so a clamp waits only when
                                   the sublist of the smallest stale minimum
                                   is dirty or an older operation pushes
                                   under the clamped key. There is no kept
                                   set, and the clamp takes a two-stage
                                   minimum tree over the descriptor.
Bound entry (4.2)                  Built. The bound is compared in the
                                   slot choice when no listed entry can win,
                                   and otherwise in the edit stage against
                                   the winner's rank. A PUSH_DEQ whose bound
                                   may still win in the edit stage inserts
                                   its entry by a second pass
                                   (``perf_replay``).
EXTRACT option (4.2)               Not built in one pass. The request
                                   issues twice from the request queue, as
                                   an EXTRACT and then as the decision, and
                                   the second issue raises ``perf_replay``.
                                   The EXTRACT part sends no response. Its
                                   result and head report are kept by held
                                   entry and leave with the decision's
                                   response, and the pair counts as one
                                   operation of the held entry. The EXTRACT
                                   part waits like a plain EXTRACT while an
                                   older operation on the parent is in
                                   flight.
Sorted key arrays (5)              Not built. The minimum key of an edited
                                   row comes from a two-stage minimum tree
                                   after the write, and rows are 4,096 bits.
Rows registered only where they    Partly built. Three rows per operation
land, are edited and wait (6.1)    are kept in hold registers for a stall of
                                   the read stage, in hold registers for a
                                   stall of the compare stage and in one
                                   pipeline copy that the edit reads, and
                                   three edited rows wait for the write,
                                   and one edited row waits in the write
                                   buffer, so thirteen rows sit in flops.
                                   One stall signal holds every stage.
Ready without a parent lookup      Built, with the bucket counts above.
(6.2)
Pushed-id bits for EXTRACT (5)     Built.
Parameters ``LANES`` and ``KEPT``  Not present.
================================== ==========================================

7.3 Measured rate
-----------------

make rate-olist gives the operation rates in the following table for the
engine that serializes each parent, for the engine with held descriptors
and one clean lane, for that engine with the stale-minimum bound and the
hold of operations sent back to issue, for that engine with PUSH_DEQ in one
pass, for that engine with the eight-way minimum trees, the row encode and
edit in one stage and the issue of operations sent back one cycle before
the older operation's last stage (short loop), and for the present RTL,
which adds the forwarded target row, the head-report rule of 7.1 and the
tail of a full push sublist passed to the winner's sublist in one pass.

=================== ====== ========== ======== =========== ======== ===== =======
Stream              Target Serialized One lane Stale bound One pass Short Present
                                                                    loop
=================== ====== ========== ======== =========== ======== ===== =======
One parent, mixed   0.5    0.031      0.031    0.032       0.048    0.056 0.056
One parent, clamp   0.5    0.048      0.048    0.050       0.050    0.091 0.091
64 parents          1.0    0.383      0.614    0.631       0.631    0.791 0.791
One parent, options 0.5                                             0.061 0.061
=================== ====== ========== ======== =========== ======== ===== =======

The stall counters of the same runs are given in the following table as
totals over the 8,000 operations of each stream.

=================== ========== ================= =============== ===========
Stream              Engine     perf_hazard_stall perf_bank_stall perf_replay
=================== ========== ================= =============== ===========
One parent, mixed   One pass   166,523           3,779           188
One parent, mixed   Short loop 143,463           62              3,963
One parent, mixed   Present    141,865           108             3,882
One parent, clamp   One pass   159,958           0               0
One parent, clamp   Short loop 87,963            0               0
One parent, clamp   Present    87,963            0               0
64 parents          One pass   6,241             0               0
64 parents          Short loop 2,919             0               0
64 parents          Present    2,919             0               0
One parent, options Short loop 130,743           3,354           2,983
One parent, options Target row 130,400           3,223           2,985
One parent, options Present    130,120           3,223           2,964
=================== ========== ================= =============== ===========

The rows marked target row were measured before the tail of a full push
sublist was passed to the winner's sublist in one pass. That change lowers
perf_replay of the options stream by 21 and its hazard waits by 280, leaves
the counts of the other streams as they were, and changes no rate in its
third decimal. The forwarded target row also leaves the rates as they were.
It removes only the wait on a dirty target, and the operations of these
streams are still sent back by the other conditions of 7.1, chiefly a dirty
neighbour of a full target and the barrier of an older PUSH_DEQ's second
pass in the mixed stream and the clamp in the clamp-heavy stream, which the
forwarded row does not cover.

Before the decision options and the testbench's hold-back of ids whose
removal is in flight were added, the same RTL pipeline gave 0.085 for the
mixed stream with 188 second passes and 93,771 hazard waits. With both, the
mixed stream takes 3,963 second passes and runs at 0.056. The rise comes
from the hold-back, which turns seven of the stream's first 20 requests into
DEQs and plain PUSHes and leaves five flows out of the list instead of three,
so the sublist layout differs for the rest of the run. With the hold-back
switched off on a testbench copy the engine gives 0.085 with 188 second
passes again. The stream with both
options on every refill (one-parent-options) runs at 0.061 with 2,983 second
passes, most of them the second issue of the EXTRACT option. In the mixed
stream half of the decisions are PUSH_DEQs whose pushed entry lands in
another sublist than the winner, and before the options the 188 second
passes were the cases listed in 7.1. Successive decisions take or push entries in the
sublists at the boundaries of the same rank groups, and in the clamp-heavy
stream a clamped decision follows a push under its key or a removal from
the sublist holding the smallest key. In both streams nearly every
operation therefore meets a dirty sublist, is sent back and waits for the
older operation to finish, so the rate is set by the time from the summary
stage to the last stage. The minimum trees, the shared encode and edit
stage and the earlier issue cut that loop from about 20 cycles to about
11, which is where the gain comes from. Both streams need the forwarded rows and kept minimums of
section 6 to reach their targets. Over 64 parents the same loop sets how
long a parent stays busy, so fewer requests meet an operation on their own
parent.
