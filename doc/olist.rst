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
the following table. The ``mnt_`` request signals match the ``dec_`` ones.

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
rsp_valid          out    Response valid, one per accepted request
rsp_op             out    Operation of the request
rsp_parent         out    Parent of the request
rsp_tag            out    Tag of the request
rsp_status         out    Status (``olist_status_e``)
rsp_entry          out    Removed entry, or the pushed entry for PUSH
rsp_key            out    Clamped key for DEQ and PUSH_DEQ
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
are consistent. An id is listed at most once in an instance at any time.
Results under a broken precondition are undefined.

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

4.3 Sequential consistency and hazards
--------------------------------------

Each request sees every earlier accepted request, including those still in
the pipeline. Requests on the same parent may arrive back to back in every
cycle. When a pipeline stage finds that data it used has been changed by an
earlier request still in flight, the operation replays, and each replay
raises ``perf_replay``. A replay is never visible at the ports other than as
latency.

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
