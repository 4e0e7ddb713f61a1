=============================
Normanton-TM Test Plan
=============================

1. Approach
===========

Normanton-TM is verified at two levels. The top-level testbench drives
``nmt_top`` through its ports and checks it against a C transaction-level
reference model over DPI-C, written from the Normanton-TM Block Specification
alone. The ordered-list engine, the hardest unit, also has its own testbench
against a plain sorted-list model, and the register file, the RAM wrapper and
the conformance checkers have small unit tests.

The top-level testbench holds SystemVerilog models of the queue manager, the
transmit path and the pause inputs. The queue manager keeps a packet queue per
flow, sends unflagged events on arrivals and exactly one post-grant event per
grant, after a random delay. The transmit path accepts grants with random
back-pressure and returns completions in random pieces. The scoreboard feeds
the model every accepted event, completion, register write, command effect
cycle and pause edge with its cycle, recovers each grant's decision cycle
from ``gnt_time`` and each command's effect cycle from its result, and checks
every grant's flow, class, length and time against the model. A C fluid-share
checker and a C token-bucket checker, independent of the tag code, check the
fairness and shaping bounds of the requirements on the grant stream.
Assertions sit in bound checker modules and are on in every test.

Every test is a make target, runs on fixed seeds, and fails on any mismatch,
assertion, watchdog time-out, missing tool or missing file. Tests run on the
reduced build (4,096 flows, 64 tenants) unless the table says otherwise. Every
top-level test starts from random initial register and RAM contents
(Verilator ``--x-initial unique`` with a fixed ``+verilator+seed``), so that
anything that relies on an initial value instead of reset fails.

Expected values come from the model or from the checkers, never from the
design. Where the model and the RTL disagree, the specification decides which
is fixed.

2. Status
=========

The status of each group of tests is given in the following table. Results
of single tests are given in the Normanton-TM Known Issues wherever a test
fails.

=========================== ===================================================
Group                       Status
=========================== ===================================================
``test-olist-*``            Every test of section 3.1 runs in make test, except
                            test-olist-small-seeds-long
``test-release-*``          Every test of section 3.3 runs in make test.
                            test-release-engine-group fails (known issues)
``test-common-*``, units    Run in make test
``test-model-*``            Run in make test (fluid, bucket, ref, random, dpi,
                            fair-lead). test-model-fair-lead fails (known
                            issues)
``test-top-*``              The tests of sections 4 and 7 that are named with a
                            make target run in make test against the reference
                            model. Those that fail are listed in the known
                            issues
``formal-*``                formal-pool passes outside make test, and
                            formal-olist-dec and formal-olist reach their time
                            limit and fail (section 11.3). formal-sim runs in
                            make test, and formal-sim-push-early, outside the
                            engine's caller rule, passes outside make test
rate-olist                  Runs outside make test and prints its four figures
                            with their stall counts
rate-top                    Runs in make test at the reduced size with its
                            three variants, and rate-top-paced beside it, and
                            prints the figures. They fail only when the run
                            fails
Reference model             Linked into the top-level testbench, with its
                            self-tests test-model-ref and test-model-random
Token-bucket checker        Fed every shaped tenant, every paced flow and every
                            confirmed grant of every top-level test, with its
                            self-test test-model-bucket. The model checks the
                            release bound after every release
=========================== ===================================================

3. Unit tests
=============

3.1 Ordered-list engine
-----------------------

The olist testbench runs ``nmt_olist`` at small and shipped sizes against a
sorted-list model that applies requests one at a time in acceptance order. It
checks every response (status, entry, clamped key, the bound flag and the
EXTRACT option's status and entry), every head report, the
one-response-per-request rule, the response latency bound and the ready rules
of the Normanton-TM Ordered-List Engine specification, section 3. The hazard
tests hold valid on the decision port in every cycle, so operations on one
parent meet in flight wherever the engine accepts them. Decision streams
push each winner back a few decisions later, as the class path does, and an
id that a request removes is pushed again only after that request's
response. A stream flow whose start tag lags the virtual time by more than
2^21 comes back as newly backlogged, so the ranks and keys of a parent stay
within 2^23 of each other, and the model stops the run when a request would
leave that window. The tests are listed in the following table.

======================================= =====================================================
Target                                  Drives and checks
======================================= =====================================================
test-olist-mixed-few                    Random PUSH, DEQ, PUSH_DEQ, EXTRACT and DEQ_HEAD on
                                        two parents, both request ports, random ready
                                        back-pressure
test-olist-mixed-many                   The same on 64 parents
test-olist-wrap                         Random traffic with keys on both sides of the 24-bit
                                        wrap (fails unless keys cross it)
test-olist-split                        Push into a full sublist and extract from its
                                        neighbour back to back on one parent
test-olist-equal                        1,024 equal ranks, EXTRACT of middle entries after
                                        splits and borrows
test-olist-full                         Parent at 1,024 entries, PUSH and PUSH_DEQ give FULL
                                        and change nothing
test-olist-clamp                        DEQ and PUSH_DEQ with keys below every eligibility
                                        key, the pushed entry holding the minimum, empty
                                        parent
test-olist-race                         Two PUSH_DEQs in flight on one parent, the later
                                        carrying a better entry than the earlier one's list
                                        candidate
test-olist-reset                        Reset with requests in flight, walk length, first
                                        request in the cycle ``init_done`` rises
test-olist-release                      DEQ_HEAD bursts on one group with pushes in between
test-olist-alternate                    PUSH_DEQ stream on one parent with mixed weights whose
                                        winners alternate between the first sublist and one
                                        at least a sublist further on (fails unless three
                                        quarters of the winners change block), then a WF2Q+
                                        stream of mixed weights
test-olist-split-borrow                 A split into a new or a partly full sublist followed
                                        at once by a borrow on one parent, and EXTRACT of an
                                        entry that a split or borrow moved one to three
                                        slots earlier
test-olist-pushed-split                 PUSH_DEQ into a full sublist, then a decision one
                                        slot later that must take the pushed entry, with and
                                        without a clamp
test-olist-freed                        A sublist emptied by a borrow or an EXTRACT, a split
                                        on another parent, then pushes past the emptied
                                        sublist
test-olist-clamp-round                  Equal weights and frame lengths with the decision
                                        key four decisions late, so decisions clamp at every
                                        round boundary (fails unless some clamp)
test-olist-clamp-dirty                  Decisions below every key on one and on four
                                        parents, half of the pushes carrying a new smallest
                                        key (fails unless a third clamp and some take the
                                        entry pushed by the decision before)
test-olist-bound                        Decisions carrying a bound entry that wins on rank,
                                        loses on rank, loses a rank tie against a listed and
                                        against the pushed entry, wins and loses the clamp,
                                        on an empty list and after the EXTRACT option has
                                        emptied it; then random traffic with both options on
                                        half of the decisions, a clamp stream with bounds,
                                        and a WF2Q+ stream carrying the last winner as bound
test-olist-bound-listed                 PUSH_DEQ with a bound under a key that only one
                                        listed entry w meets: the bound wins, loses on rank
                                        and loses a tie against w with the pushed entry in
                                        another full sublist (a split), and beside w the
                                        bound, w and the pushed entry tie, the pushed entry
                                        wins, or the bound wins and the pushed entry stays;
                                        decisions in the next slots must take what was left
                                        listed
test-olist-extract-option               PUSH_DEQ with the EXTRACT option where the pushed,
                                        extracted and removed entries fall in one, two and
                                        three sublists, with a split of the push target into
                                        the next or a new sublist, a borrow, a freed tail,
                                        the pushed entry winning and an absent id, each
                                        followed one slot later by decisions and EXTRACTs of
                                        the moved entries; FULL judged after the option
test-olist-two-winners                  Two decisions one slot apart on one parent whose
                                        winners lie in different sublists, in either chain
                                        order, plain, clamped, as PUSH_DEQs, with losing
                                        bounds and with EXTRACT options
test-olist-pushed-split-options         PUSH_DEQ with an EXTRACT option into a full
                                        sublist, then a decision one slot later that must
                                        take the pushed entry over its bound (tie, later
                                        rank, not eligible, with an EXTRACT of the entry
                                        the split moved)
test-olist-side-push                    PUSH_DEQs whose pushed entry lands in another sublist
                                        than the winner (room, a split into the next or a
                                        new sublist, a freed winner sublist beside a new
                                        one, a push before the winner's full neighbour),
                                        each followed one slot later by a decision that
                                        must take the pushed entry; also at ``ENTRIES`` = 4
test-olist-small-one                    Random traffic at ``ENTRIES`` = ``SLOTS`` = 4 on one
                                        parent
test-olist-small-many                   The same on four parents
test-olist-small-options                The same on one parent with back-to-back requests,
                                        both options on 40% of the decisions, then a WF2Q+
                                        stream with the last winner as bound and EXTRACT
                                        options
test-olist-narrow-one                   Random traffic at ``ENTRIES`` = 4 and ``SLOTS`` = 8 on
                                        one parent, without options
test-olist-narrow-options               test-olist-small-options at the same size
test-olist-narrow-directed              The directed hazard tests above at ``ENTRIES`` = 4
                                        and ``SLOTS`` = 8
test-olist-narrow-bound                 test-olist-bound at ``ENTRIES`` = 4 and ``SLOTS`` = 8
test-olist-narrow-bound-listed          test-olist-bound-listed at the same size
test-olist-narrow-extract-option        test-olist-extract-option at the same size
test-olist-narrow-two-winners           test-olist-two-winners at the same size
test-olist-narrow-pushed-split-options  test-olist-pushed-split-options at the same size
test-olist-small-seeds                  Random traffic on one parent at ``ENTRIES`` = 4 and
                                        ``SLOTS`` = 4 and 8, four seeds of 3,000 requests at
                                        each size, both options on the even seeds. Every
                                        seed runs, and any failure fails the target
test-olist-small-seeds-long             The same over 24 seeds of 40,000 requests at each
                                        size, outside make test
test-olist-deq-entry                    Random traffic at ``ENTRIES`` = ``SLOTS`` = 4 with
                                        every request repeated on a twin parent under twin
                                        ids. The twin's DEQ and DEQ_HEAD carry a random
                                        entry (often a listed id, a rank ahead of the list
                                        and an early key) where the original's carry zero.
                                        Every twin response and head report must match the
                                        original's, on the decision port with both options
                                        and on the maintenance port
test-olist-deq-entry-reduced            The same at the shipped sublist size
test-olist-one-sublist                  Random traffic on parents that never fill a sublist,
                                        with descriptor rows in RAM. Results against the
                                        model, and no operation may wait for a bank
test-olist-one-sublist-flops            The same with descriptor rows in flops
test-olist-fwd-narrow-alternate         The alternating stream at ``ENTRIES`` = 4, which
                                        reaches the one-pass tail move
test-olist-slot-stream                  PUSH, EXTRACT and DEQ_HEAD back to back on one parent
                                        whose entries fit in one partly full sublist (fails
                                        on any wait other than the cycle after an acceptance
                                        on the parent)
test-olist-narrow-slot-stream           The same at ``ENTRIES`` = 4 and ``SLOTS`` = 8
test-olist-dirty-stream                 PUSH_DEQ stream on one parent over groups of at least
                                        ``ENTRIES`` + 1 entries, one decision per slot walking
                                        the groups forward and backward, each taking the first
                                        entry of its group and pushing into its own group, the
                                        next, the previous or the one two on, with DEQ, PUSH
                                        and EXTRACT between, so every decision meets the
                                        sublists of the two before it (fails on a clamp,
                                        unless three quarters of the winners lie a sublist or
                                        more from the one before, or unless some requests
                                        meet two and some three groups edited by the two
                                        requests before them)
test-olist-narrow-dirty-stream          The same at ``ENTRIES`` = 4 and ``SLOTS`` = 8
test-olist-fixup                        A request that edits only the partly full first
                                        sublist, then one slot later a decision's winner, an
                                        EXTRACT or a decision's EXTRACT option that leaves a
                                        full sublist partly full beside a partly full
                                        neighbour that is not next to the first sublist, then
                                        a decision, EXTRACT, DEQ_HEAD or PUSH in the next
                                        slot and EXTRACTs of the neighbour's moved entry
test-olist-narrow-fixup                 The same at ``ENTRIES`` = 4 and ``SLOTS`` = 8
test-olist-moved-extract                EXTRACT, or a decision's EXTRACT option, one slot
                                        after a split into the next or a new sublist, a
                                        pushed entry at the end of a full sublist, a borrow
                                        from either side, a merge or a one-pass tail move
                                        (the pushed entry inside or last, the winner's
                                        sublist partly full or full) moved the named entry
test-olist-narrow-moved-extract         The same at ``ENTRIES`` = 4 and ``SLOTS`` = 8
test-olist-freed-decision               A DEQ, a DEQ's EXTRACT option or a PUSH_DEQ that
                                        empties the last sublist, a split on another parent in
                                        the next cycle, then a PUSH or PUSH_DEQ one slot later
                                        into the emptied sublist's place
test-olist-narrow-freed-decision        The same at ``ENTRIES`` = 4 and ``SLOTS`` = 8
test-olist-narrow-emptied               A one-sublist parent of one to ``ENTRIES`` entries,
                                        emptied by as many back-to-back removals (DEQ_HEAD,
                                        EXTRACT and DEQ in turn), then a PUSH, an EXTRACT of
                                        the pushed entry and a DEQ_HEAD, each one slot behind
                                        the request before it, at ``ENTRIES`` = 4 and
                                        ``SLOTS`` = 8
test-olist-narrow-emptied-orders        Every order of pushes and removals over three and four
                                        back-to-back requests on a one-sublist parent that
                                        starts with one or two entries, the removals being
                                        DEQ_HEAD, EXTRACT, DEQ and PUSH_DEQ in turn, each order
                                        followed one slot later by an EXTRACT of the entry
                                        pushed last or a DEQ_HEAD, at ``ENTRIES`` = 4 and
                                        ``SLOTS`` = 8
test-olist-narrow-emptied-stream        Runs of one to eight back-to-back requests on one
                                        parent of at most 2 x ``ENTRIES`` entries, so one to
                                        three sublists: PUSH, DEQ_HEAD, EXTRACT, DEQ, PUSH_DEQ
                                        and EXTRACTs of the entry pushed last, leaning toward
                                        emptying the parent within a run, at ``ENTRIES`` = 4
                                        and ``SLOTS`` = 8
``test-olist-*-waits``                  test-olist-freed, -two-winners, -pushed-split,
                                        -pushed-split-options, -split-borrow, -bound,
                                        -bound-listed and -extract-option on new seeds with
                                        the wait checks, and the narrow builds of
                                        -two-winners, -pushed-split, -bound-listed and
                                        -extract-option
test-olist-bound-slot                   A decision with a bound entry one slot behind a request
                                        that makes w the only eligible entry: a PUSH of w (a
                                        split where its sublist is full), a PUSH_DEQ that
                                        pushes w and takes an earlier entry, or a DEQ of that
                                        entry with w listed. The bound wins, ties and loses
                                        against w, with no pushed entry, a pushed entry beside
                                        w or one two sublists away, and a decision one slot
                                        later takes what was left
test-olist-narrow-bound-slot            The same at ``ENTRIES`` = 4 and ``SLOTS`` = 8
``test-olist-*-slot``                   test-olist-extract-option, -freed-decision,
                                        -two-winners, -pushed-split, -fixup, -moved-extract
                                        and -dirty-stream on new seeds at both sizes, with
                                        the reach check on the option request and the
                                        decision after it, on the request that frees a
                                        sublist and the push into its place, on the two
                                        decisions, on the split and the decision that takes
                                        the pushed entry, on the requests before and after
                                        the removal that needs a fix-up, on the move and the
                                        EXTRACT of the moved entry, and on every two
                                        consecutive requests of the stream
``test-olist-narrow-emptied*-slot``     test-olist-narrow-emptied, -emptied-orders and
                                        -emptied-stream on new seeds with the reach check on
                                        the last removal and the PUSH, on the PUSH and the
                                        EXTRACT behind it, and on every two consecutive
                                        requests of an order or of a run
rate-olist                              Operations per cycle, each with its perf_hazard_stall,
                                        perf_bank_stall and perf_replay counts, for one
                                        parent under the alternating mixed-weight stream,
                                        one parent under a clamp-heavy stream, every parent
                                        under mixed weights, and one parent under
                                        back-to-back refills carrying the last winner as
                                        bound and an EXTRACT option on one decision in
                                        eight. A low rate is reported, not failed. The run
                                        fails on a wrong response and when a stream gives no
                                        figure
======================================= =====================================================

The tests from test-olist-slot-stream to ``test-olist-*-waits`` also check
the waits of section 6.8 of the Normanton-TM Ordered-List Engine
specification (plusarg ``+waits``). A cycle in which a request is offered
and none is accepted is a wait, and perf_hazard_stall or perf_bank_stall
must be high in that cycle or the next one, in at least as many cycles as
there are waits. perf_replay must not pulse. Each run prints its waits, with
those that follow an acceptance on the same parent by one cycle counted
apart, beside the stall counts.

The tests from test-olist-bound-slot to ``test-olist-*-slot`` check the
waits in the same way and also check that each case is reached (plusarg
``+reach``). A case is a pair of requests on one parent offered one slot
apart. Both pass P to W without a stop, so their responses leave as far
apart as their P stages. At two cycles the second request compares the
first one's edited rows from the X registers, and at three or four cycles
from the write buffer (Normanton-TM Ordered-List Engine specification,
section 6.3). A case is reached when its responses are at most four cycles
apart, which leaves room for a fix-up or a lane wait in P, and a run fails
when any case is further apart or when no case is two cycles apart. Each
run prints both counts and the number of cases at each distance. The
dirty-sublist stream makes a case of every two consecutive requests, and
over thousands of requests an operation may also wait for a bank port
(section 6.7 of the same specification). A pair of the stream is therefore
allowed one cycle beyond four for each cycle in which perf_bank_stall was
high between the first acceptance and the second response, and the run
prints how many pairs needed that allowance. The same scenarios run without ``+reach`` in
the targets above, where the distances are printed but not checked.
tbcheck-olist runs these tests on the testbench mock with ``+mock_steady``,
which answers every request after the same latency.

test-olist-pending and test-olist-small-pending were retired with the
pending-set inputs of the decision port (``dec_pend_valid``,
``dec_pend_eligible`` and ``dec_pend_key``), which the engine no longer has,
because the caller now reduces its pending set to the entry that its
PUSH_DEQ carries. The bound entry took over their clamp cases, and
test-olist-bound and test-olist-small-options replace them.

3.2 Other units
---------------

The other unit tests are listed in the following table.

===================== =========================================================
Target                Drives and checks
===================== =========================================================
test-common-ram       RAM wrapper read-during-write behaviour and the port-use
                      assertion
test-common-ram-macro The same through the macro mapping of the wrapper
test-common-fifo      FIFO wrapper in traffic, with resets in mid-traffic
test-common-sync      Synchronizer wrapper latency and reset value
test-model-fluid      Fluid-share checker against hand-worked grant sequences,
                      including one that breaks the bound
test-model-bucket     Token-bucket and pacing checker against hand-worked grant
                      sequences, including ones that break the bounds
test-model-ref        Reference model self-test on hand-worked cases of the
                      specification, sections 5 to 7
test-model-random     Reference model under random closed-loop traffic, seeds 1
                      to 3: 8 tenants of 6 flows in two classes, mixed
                      weights, queues that empty and refill, every grant fed to
                      the fluid-share checker
test-model-fair-lead  The returning-flow case of section 3.4 and seeds 18 and
                      27 of the random traffic above
test-vtime-wrap       nmt_vtime with virtual times and tags preset near the
                      2^48 wrap: old tags behind by more than 2^22 + 1 units
                      give S = V_p, leads below it give S = F, and rebase leads
                      follow the same rule. Not yet written
test-ctl-alarm        nmt_ctl_alarm over 200,000 cycles of eight classes
                      against the age count of the block specification,
                      section 9.2, with pauses, decisions, first listings that
                      the scheduler applies up to 90 cycles late and commands
                      that can take a class's last tenant out. Each pulse is
                      expected in the cycle in which the count reaches the
                      limit, or, when the scheduler has not yet applied that
                      listing or command, in the first cycle after it in
                      which the class still waits
test-evt-classify     Event classification of nmt_evt against a flow-state
                      model. Directed cases first: a listed flow removed and
                      added twice before its next event, the same through two
                      flushes, events of idle flows from the effect cycle of
                      their tenant's flush on, and the events of a paced flow
                      whose removal is pending. Then 30,000 cycles of random
                      traffic on 256 flows: events in 80% of cycles on hot
                      flows across the table rows, bad ids, lengths and
                      flags, adds, removes, moves and rate changes of paced
                      and unpaced flows, flows added again after a removal in
                      every state, flushes with the notes of their walk and
                      the flows' events during it, grants in 30% of cycles
                      (also in the cycle of the flow's post-grant event), a
                      reset in mid-traffic. Every error bit, job kind, due
                      cycle and time base, and the one-cycle notice of every
                      job
===================== =========================================================

3.3 Release list
----------------

The release-list testbench runs nmt_release against a reference of the
release order and cycles written from the Normanton-TM Block Specification,
section 6.11, and checks every release's id, kind and presentation cycle. The
model builds replace the list engine by a behavioural model that keeps the
engine specification and answers in 24 cycles, and the engine builds use the
engine RTL. The tests are listed in the following table.

========================== =====================================================
Target                     Drives and checks
========================== =====================================================
test-release-random        20,000 random pushes of flows and tenants (model)
test-release-group         1,024 flows of one group due in one ns, with other
                           traffic mixed in (model)
test-release-tenant        64 tenants due in one ns (model)
test-release-wrap          Keys on both sides of the 24-bit wrap while the time
                           base crosses it (model)
test-release-reset         Two resets in mid-traffic (model)
test-release-front-slew    The release list's time when cycles arrive in jumps
                           and the increment in force differs from the one
                           they ran at (front unit alone)
test-sched-flush-walk      The flush walk against flow-table and list models
                           (walk unit alone)
``test-release-full-*``    Tenant burst, group burst and random traffic at the
                           full size (model)
``test-release-engine-*``  Random, wrap, reset, group burst and tenant burst
                           with the engine RTL
========================== =====================================================

3.4 Fluid-share checker
-----------------------

The fairness target is checked against a fluid reference that shares no
code with the tag rules. Each tenant is a GPS server whose time axis is the
tenant's own granted bytes. A frame arrives in the fluid when its flow
becomes ready with it as the head, at the visibility cycle of its event or at
its release. Each grant of L bytes shares L among the flows that the fluid
has not yet served to their arrivals, in proportion to their weights. A flow
that the fluid has served to the end of its arrivals leaves the fluid, and
when it is also even with the grants, its account starts again at zero with
its next frame. After every grant each flow with reported bytes not yet
granted must be within 9,216 bytes of its fluid service, ahead or behind.
Because the queue manager reports only a flow's head frame, a flow trails
the fluid by at most that frame, and the leads and lags of a tenant sum to
zero. A fault therefore shows as a lead, and a lead past the bound needs at
least two other flows behind. The scenario tests that mark flows as
permanently backlogged (test-top-fairness and the dominant-flow tests) check
the lag side as well.

Seeds 18 and 27 of seeds 1 to 40 of the random model traffic break the bound
with a flow ahead of the fluid by 317 and 334 bytes past it. The case
reduces to the one of test-model-fair-lead. Two flows of weight 0.25 are
served alone, one frame each, while the tenant's other weights stay idle, so
V_t gains only 4,608 tag units while their finish tags reach 36,864. They go
empty, even with the fluid. A flow of weight 1 then joins and the two return.
They restart at S = max(F, V_t) = 36,864, far beyond V_t (Normanton-TM Block Specification, section 6.3), and the new
flow, which starts at V_t, takes four frames in a row before either is
eligible. The fluid shares from the return and gives the new
flow two thirds, so after its fourth grant it leads by 12,288 bytes. Every
choice in the case is the one that WF2Q+ makes with the next frame of the
granted flow known, because the tenant defers at each grant, so the refill
delay and the deferral rule of section 6.5 are not the cause. The fluid
counts correctly by the requirement's definition. In seeds 18 and 27 the
same divergence shows as listed flows that are behind in the fluid but not
yet eligible under V_t. The lead is a property of the WF2Q+ virtual time,
which advances by L x sigma_t over all of the tenant's weight, idle or not,
so the target is missed for queues that empty and refill, as the
Normanton-TM Known Issues state.

4. Top-level tests
==================

4.1 Directed tests
------------------

The directed top-level tests are listed in the following table. Each one
compares every grant with the model and ends by draining all traffic and
checking that every backlogged flow was granted.

=========================== ====================================================
Target                      Drives and checks
=========================== ====================================================
test-top-deferral           Section 6.5: the granted flow wins again after its
                            post-grant event, the granted flow goes empty, an
                            arrival during the deferral
test-top-heavy-tenant       A heavy tenant among 31 light ones in one class, the
                            heavy tenant winning the first decision after each
                            refill
test-top-dominant-2of3      One flow with two thirds of its tenant's weight,
                            every grant fed to the fluid-share checker. Also
                            10of11 with ten elevenths
test-top-smoke-full         test-top-smoke at the full build
test-top-smoke              One tenant, one flow: event, grant, post-grant
                            event, idle. Grant fields, decision cycle,
                            in-service state
test-top-events             Every row and column of the event table (section
                            3.2): each flow state with unflagged, POST_GRANT and
                            EMPTY events, bad ids, bad lengths, EMPTY alone.
                            Error bits and counters
test-top-crossing           Unflagged events for a flow whose grant is still in
                            the grant FIFO, with gnt_ready held low. Flagged
                            event ends service, unflagged one is coalesced,
                            flagged event for a flow not in service sets
                            ERR_EVT_UNEXPECTED
test-top-inservice          Queue manager answering in the cycle after each
                            grant with an empty grant FIFO while refills stall
test-top-pending-race       Two class decisions in flight on one class, a better
                            pending tenant in the later one
test-top-refill-park        Event for a second flow during the refill of a
                            one-flow tenant, which must then be granted
test-top-clamp-park         Parked flow with a start tag beyond the tenant's
                            virtual time while the tenant's other flow is
                            granted and goes empty
test-top-head-clamp         Tenant with two flows of equal w^-1 and sigma_t at
                            half of it, only one flow backlogged for 20,000
                            frames, then the second joins. Both must be served
                            as the model says, and the list-engine key-range
                            assertion holds
test-top-equal-ranks        1,024 equal-weight flows of one tenant, backlogged
                            at one V_t with one frame length, so that all share
                            one F key across 16 sublists. Every grant follows
                            the listing order
test-top-tag-wrap           Flow idle while its tenant serves past 2^23 tag
                            units, and two backlogged flows whose F keys lie on
                            both sides of the 24-bit wrap, all at the weight
                            limit, with the tenant and class virtual times past
                            two wraps (fails unless the keys meet across the
                            wrap). The paced flow idle for 20 ms and the time
                            base crossing the wrap are in test-top-pace-idle and
                            test-top-release-wrap
test-top-fairness           1,023 equal flows of one tenant at the largest legal
                            w^-1 and a 1,024th flow that joins after 64 grants,
                            fluid-share checker on every grant until 200 grants
                            after the late flow's first
test-top-class              Strict priority, class enable, class bucket,
                            in-flight limit, completions with underflow,
                            per-class byte counters
test-top-xoff               Pause edges at every offset from a decision, N_XOFF,
                            grants in the FIFO delivered, pause during a release
                            burst
test-top-dv-lag             Back-to-back decisions of one class with mixed
                            lengths and weights, so that the lagged V_c changes
                            the choice
test-top-ties               Equal F keys settled by listing time against the id
                            order: four flows of one tenant, two tenants of one
                            class, a parked flow against a flow listed after the
                            refill outcome, and the flow left listed by a
                            deferral against one listed before it
test-top-commands           Every status code but CMD_ERR_NOT_READY, the order
                            of the checks, the weight limit (29,826,161
                            accepted, 29,826,162 and zero refused), the sigma
                            rule at exactly 2^40 and at 2^40 + 1 for tenants and
                            classes on configure, add, reweight and move, the
                            rate ranges and the rate product (2^48 - 1, 2^48,
                            2^48 + 2^36 and 2^48 + 2^36 + 5, the nearest product
                            above the limit with both factors in range), an add
                            and a move into a tenant that holds 1,024 flows.
                            Refused flows stay free, refused tenants stay
                            unconfigured, and traffic through the touched
                            tenants matches the model
test-top-cmd-states         Every flow command in every flow state (section
                            5.4), every tenant command in every tenant state,
                            with the state reached at the exact effect cycle.
                            Remove of a waiting flow followed by an add of the
                            same id before and after its release, and withdrawal
                            of the last flow of a waiting tenant
test-top-withdraw           Remove, move and flush of an ungranted committed
                            head whose class is paused, whose class is disabled,
                            and whose tenant waits for tokens
test-top-move               Move of a parked flow, remove and re-add of a
                            committed head to another tenant, move and reweight
                            while the grant is in flight, rebase of tags, tenant
                            class change
test-top-move-back          Flow moved away and back while in service and while
                            waiting, and moved then reweighted while in
                            service, both effects before the post-grant event
                            or the release, with a refilling and a deferred
                            tenant. The next grant comes in the right class
                            (fails unless every case is reached)
test-top-flush              Flush of a 1,024-flow tenant with flows in every
                            state, add of a flushed flow before and after its
                            post-grant event or its release, flush of a waiting
                            tenant
test-top-visibility         Every row of the requests-that-meet table (section
                            7.3) at exact cycles, and inputs at N_VIS - 1 and
                            N_VIS before a decision
test-top-regs               Every register: reset value, read-write bits,
                            strobes, read-only and write-one-to-clear fields
test-top-cmdq               Command queue fill, doorbell with the queue full,
                            result order and effect times, commands queued
                            during the walk
test-top-axil               OKAY and SLVERR causes, byte strobes, address before
                            data, data before address and both together,
                            back-pressure on B and R, one outstanding access per
                            direction, read and write of one register in one
                            cycle
test-top-errors             Every error bit, write-one-to-clear, interrupt
                            enable, irq level
test-top-starvation         Age limit reached with class 0 flooding, alarm
                            cleared, limit zero
test-top-timebase           Time base T(n) against the formula of the
                            specification, section 6.1, increment slew during
                            traffic, gnt_time to cycle mapping, release due
                            cycles after a slew
test-top-equal-ranks-cmd    The same, with a reweight and a move of flows in the
                            middle of the rank while the tenant is served
test-top-pace-alone         One flow paced at 1 Gb/s, alone in its class, with
                            24 frames backlogged. Pacing checker and release
                            bound on every grant
test-top-pace-multi         Flows of one tenant paced at 100 Mb/s, 1, 10, 100
                            and 400 Gb/s beside an unpaced flow
test-top-pace-idle          An idle paced flow banks no credit, and a backlog
                            that arrives before its release time keeps that time
test-top-shape-range        Six tenants from 10 Mb/s to 400 Gb/s, one per class,
                            with the token-bucket bound on every grant, and a
                            tenant going inactive with negative tokens
test-top-shape-long         A 400 Gb/s tenant at a 1.0 ns increment, long-run
                            rate within 0.1% over 2,040 frames of 9,216 bytes
test-top-release-flows      1,024 flows of one tenant due in the same ns while
                            their class is paused, then resumed
test-top-release-tenants    All 64 tenants due in one cycle after a time-base
                            jump (their release times follow decision times, so
                            the same ns cannot be forced)
test-top-release-wrap       Paced flows and a shaped tenant while the time base
                            crosses 2^24 ns
test-top-cmd-pacing         Flows added at both ends of the pacing range,
                            refused pacing changes, traffic on an unpaced flow
                            of the tenant
test-top-inflight-cmd       Move and reweight of a granted flow whose post-grant
                            event is held back, with its tenant refilling and
                            deferred. The effect cycle falls well before the
                            event's visibility, one cycle before it, in the same
                            cycle and one cycle after it (fails unless every
                            case is reached)
test-top-effect-decision    Remove, flush and move of a committed head, and a
                            configure that moves a listed tenant into a higher
                            class, with the tenant's class paused and resumed
                            so that its first decision may fall from six
                            cycles before to six cycles after the command's
                            effect cycle. No grant decided in or after the
                            effect cycle may go against the command (fails
                            unless each kind meets a decision in its effect
                            cycle)
test-top-pending-readd      A flow granted alone, its post-grant event held
                            300 cycles and its removal pending, then an idle
                            flow of the tenant removed and added again 0 to 40
                            cycles after that event's visibility. Both
                            commands must complete with CMD_OK (fails unless
                            three removes fall 10 to 20 cycles after the
                            event)
test-top-release-slew       A waiting flow paced at 800 ns a byte moved to an
                            inactive tenant, TIME_INC raised for about three
                            cycles from 12 cycles after the move, and an event
                            for another flow of that tenant visible from 2
                            cycles before to 14 cycles after the release. The
                            released flow must be granted first whenever its
                            release is visible no later than the event (fails
                            unless eight events fall 0 to 15 cycles after the
                            release)
test-top-defer-paced        A tenant deferred 150 to 250 cycles at each grant
                            beside a flow paced at 10 Gb/s in another tenant of
                            the same class, with the release bound on every
                            decision after a release (fails unless four paced
                            grants fall inside a deferral)
test-top-refill-exact       A heavy tenant among 24 tenants of one class, taken
                            by a decision in the exact cycle its refill outcome
                            lists it, one or two cycles after the class's
                            previous decision (fails unless the model counts
                            eight)
test-top-meet-cycle         The same class with six paced flows, so that an
                            event, a refill outcome and a release are applied in
                            the cycle of a decision (fails unless the model
                            counts eight)
test-top-refill-restart     A heavy one-flow tenant of class 7 whose post-grant
                            event, held up to 300 cycles, reports EMPTY and is
                            followed within N_REF by a new backlog, so that its
                            headless refill restarts. 18 other tenants of the
                            class see grants answered 40 to 400 cycles late and
                            bursts of new backlogs. The class decision after
                            the restart's outcome must see the tenant listed
                            (fails unless eight restarts have a post-grant
                            event of another tenant of the class in the refill
                            before the restart and a class decision less than
                            N_REF after the outcome)
test-top-pending-twice      48 backlogged tenants in class 0, and two one-flow
                            tenants of the class activated in 32 rounds, one by
                            an event and one by the release of its paced flow.
                            Fails unless eight activations of each kind fall in
                            the cycle of a class-0 decision with class-0
                            decisions one slot before and after it, or when a
                            tenant is decided twice within N_REF cycles
test-top-read-before-charge A backlogged flow and 32 flows with single frames in
                            one tenant for 60,000 cycles. Each event for an idle
                            flow is aimed at 1 to N_VIS cycles after the
                            tenant's next decision, predicted from the mean gap
                            between its decisions. Fails unless every offset
                            from 1 to N_VIS between a decision of the tenant
                            and a new backlog's visibility is reached
test-top-defer-bound        Heavy flow f1 heading its tenant with light flow f2
                            listed, post-grant events 400 cycles late, ten
                            rounds ending with f1 empty. f2 must be the next
                            grant after a deferral that ends empty, and every
                            frame must be granted. Fails unless five deferrals
                            with f2 listed, two of them ending empty, are seen
                            from the grant times
test-top-grant-time         Four classes of eight tenants, mixed lengths and
                            weights, events in every cycle, the grant channel
                            always ready. Every gnt_time must be the whole ns
                            of one cycle, at most 46 cycles before the
                            grant's transfer: 22 cycles from the decision to
                            the grant FIFO and 12 slots of FIFO, room for
                            every decision in flight and one more
                            (Normanton-TM Scheduler Design, sections 2.1 and
                            2.2)
test-top-early-event        24 tenants of class 0, each with a heavy flow and
                            three light flows that go idle after every frame.
                            The queue manager answers every grant in the cycle
                            after its transfer while new backlogs and other
                            refills load the flow list. Every frame of every
                            flow must be granted, 95% of the answers must come
                            in the next cycle, and 25% must be visible within
                            N_REF of their decision
test-top-tenant-cmd         48 backlogged tenants of class 0 for 30,000
                            cycles from the end of the first events, with a
                            reweight or a re-rate of one of them 375 to 500
                            cycles after each command's result. Every
                            command must complete with CMD_OK and every grant
                            must match the model
test-top-tenant-cmd-slots   The same on another seed. CNT_COMMAND_SLOTS must
                            not move over the commands, and every slot from
                            16 slots before each effect cycle to N_REF after
                            it must hold a class-0 decision
test-top-busy-events        One tenant with one flow and one frame, and the
                            queue manager offering a repeated unflagged event
                            for that flow in every free cycle. The frame must
                            be granted and match the model. On failure the log
                            lists the flows left with their model state and
                            the status and counter registers. Plusargs set the
                            number of classes, tenants, flows and frames and
                            the share of free cycles with a repeated event
test-top-move-rebase        A runner flow takes its tenant's virtual time far
                            ahead. A flow in service and a paced flow waiting
                            for its release are then moved from that tenant to
                            one that serves two flows of 9,000-byte frames.
                            Each must be granted after at most eight grants of
                            those two flows, counted from its post-grant event
                            or, for the waiting flow, from the resume of its
                            new class (paused over the release). Rebasing at
                            the post-grant event or the release (block
                            specification, section 6.12) puts its start tag
                            within one frame of the new tenant's virtual time
test-top-lag-remove         400 flows of tenant 9, paced at 40 bytes/ns in
                            paused class 2, get one frame each as fast as
                            evt_ready takes them. 255 cycles after the first
                            is accepted, idle flow 500 of tenant 10 is removed
                            with the command queue empty, and flows 501 to
                            515 follow one at a time, each rung once the
                            result before it has been read. Each result must
                            be posted within 256 cycles of its effect cycle,
                            and each remove must take effect N_VIS cycles
                            after its doorbell (fails unless 200 of the new
                            backlogs are visible by the first effect cycle)
test-top-lag-effect         The same with 160 paced flows, while flow weights,
                            adds and tenant weights of tenant 10 are rung one
                            at a time, each after the result of the one before
                            has been read. Each must take effect N_VIS cycles
                            after its doorbell (fails unless 20 of them fall
                            from the first new backlog's visibility to 2,000
                            cycles after the last)
test-top-pending-end        Flow 5 of tenant 1 granted a 100-byte frame alone
                            and removed while its post-grant event is held,
                            then one to three random commands on idle flows
                            of tenant 2 and on flow 5. The event, with EMPTY,
                            is let go, and a move or an add of the flow is
                            aimed so that its effect cycle falls from 2
                            cycles before to 10 cycles after the event's
                            visibility cycle v. Up to v the move must answer
                            CMD_ERR_NOT_READY and the add CMD_ERR_NOT_IDLE,
                            and from v + 1 CMD_ERR_IDLE and CMD_OK, and every
                            status must match the model. An add answered
                            otherwise is followed by a remove, so that every
                            round starts alike (fails unless each offset is
                            reached by both commands)
test-top-rate-in-service    Unpaced flow 200 of tenant 20 granted 1,724 bytes
                            with its post-grant event held 600 cycles, then
                            given a pacing rate of 2 ns a byte (16 ns a byte
                            in test-top-rate-in-service-slow) while flow 201
                            is backlogged.
                            Flow 200 is due at its post-grant event, and its
                            1,954-byte frame must be granted within 456
                            cycles of it (fails unless the rate takes effect
                            between the decision and the post-grant event)
=========================== ====================================================

The tests of a rate set on a flow that was already paced at its grant are
listed in the following table. Each compares every grant with the model.

============================== ================================================
Target                         Drives and checks
============================== ================================================
test-top-rate-paced-in-service Flow 200 of tenant 20 paced at 0.5 ns a byte and
                               granted 1,724 bytes, its post-grant event held
                               600 cycles, and set to 16 ns a byte in service
                               while flow 201 is backlogged. R advances at the
                               old rate, so the flow is due at its post-grant
                               event and its 1,954-byte frame must be granted
                               within 456 cycles of it. That frame advances R
                               at 16 ns a byte. The next post-grant event is
                               held until this R is due, and the 64-byte frame
                               must then be granted within 456 cycles (fails
                               unless the rate takes effect between the
                               decision and the post-grant event and R is past
                               at that event)
test-top-rate-paced-release    The same, with the second post-grant event let
                               go at once, so that the 64-byte frame waits in
                               the release list and must be decided from
                               ceil(R) on and before the R that the new rate
                               would have given the first frame. Flow 202 at
                               1 ns a byte is then set to 2 ns a byte in
                               service, with its post-grant event held 400
                               cycles, and its 1,954-byte frame must be
                               decided in the same window (fails unless R is
                               still ahead at its post-grant event)
============================== ================================================

The starvation tests (test-top-errors, test-top-starvation and
test-top-alarm-class-change) flood class 0 with 48 tenants of two flows each,
more than the N_REF / 2 tenants that a decision in every slot needs while the
tenants decided in the last N_REF cycles refill. Each flood flow is topped up
to two frames in every cycle while the flood runs and the grant channel is
always ready, so class 0 stays backlogged at any decision rate and only class
priority holds the victims back.

test-top-alarm-class-change checks the starvation alarm of a class that a
class change fills. A listed tenant is moved into an empty class with an age
limit while class 0 floods. Into a paused class, the alarm must rise the limit
after the resume is seen, and into a class that may take part at once, the
limit after the command's effect cycle (Normanton-TM Block Specification,
section 9.2).

The tests of the event checks after removes and flushes, of the alarm cycle
and of the release order across an idle gap are listed in the following
table. Each compares every grant with the model.

=============================== ================================================
Target                          Drives and checks
=============================== ================================================
test-top-readd-listed           A listed flow removed, added, removed while
                                idle and added again, with 300 cycles between
                                the commands. Its next unflagged event starts a
                                new backlog and its frame is granted
test-top-readd-head             The same for a committed head
test-top-readd-pending          The same for a flow freed by the post-grant
                                event with a length of a flow whose removal is
                                pending
test-top-flush-readd            24 flows flushed with one head and seven listed,
                                added to a second tenant, flushed again and
                                added back. Every frame is granted
test-top-flush-event-sweep      Unflagged events for two idle flows of a
                                flushed tenant, visible 0 to 60 cycles after
                                the flush's effect cycle. Each is dropped with
                                ERR_EVT_FLOW and counted in CNT_DROPPED, and no
                                flushed flow is granted (fails unless every
                                offset is reached)
test-top-waiting-removal-events A paced flow removed while waiting. Unflagged
                                events are coalesced with no error and no count,
                                post-grant events with a length and with EMPTY
                                give ERR_EVT_UNEXPECTED, and the release frees
                                the flow
test-top-alarm-passed-over      Class 1 listed by a refill outcome while class
                                0 floods, class 2 is backlogged and 32 new
                                backlogs in class 3 become visible. CLASS_AGE
                                50
test-top-alarm-alone            Class 1 alone, listed by a refill outcome while
                                the held grant channel has filled the grant
                                FIFO, with 32 new backlogs in paused class 3.
                                CLASS_AGE 30
test-top-release-idle-gap       At TIME_INC 0x10000000, two releases of one
                                paced flow with the release list empty for
                                2,100 cycles between them, so that their keys
                                lie 2^23 to 2^24 ns apart (fails unless they
                                do). No assertion may stop the run
test-top-paced-removed-listed   A flow paced at 40 bytes/ns, listed by its
                                release behind an unpaced committed head in
                                paused class 0, is removed. An unflagged event
                                for it, visible 0 to 4 cycles after E, is
                                dropped with ERR_EVT_FLOW and counted, and so
                                is a second one once the first is checked.
                                Further phases on fresh tenants do the same
                                with post-grant events with a length and with
                                EMPTY
test-top-paced-removed-head     The same for a paced committed head made head by
                                its release, with an unpaced flow listed behind
                                it
test-top-paced-flushed          The same for a flush of a tenant with a paced
                                committed head and a paced listed flow, with
                                one event for each of the two
test-top-alarm-new-backlog      Class 1 listed by the first backlog of its only
                                flow while eight tenants of class 0 stay
                                backlogged and 32 new backlogs in paused class 3
                                come just before it. CLASS_AGE 60
=============================== ================================================

In the two alarm tests the expected cycle is derived from the listings of
class 1 (the visibility cycle of the input that lists a tenant up to its
decision), the decision cycles of the grants and the pause inputs, and each
fails unless the count that reaches the limit starts at the refill outcome.
CLASS_STATUS and ERR_STATUS are read in turn, back to back, and every value
read must match the alarm state of the cycle that it returns, so ALARM and
ERR_STARVATION are each checked to within about 6 cycles, and irq checks
ERR_STARVATION to the cycle. The limit is written only after the class's
last decision before the outcome.

In the three tests of paced flows freed while backlogged, each phase first
aims a NOP with an unflagged event for the unpaced flow, which must be
coalesced, to place the command's events against E. A phase counts only when
every paced flow was released before E, by the release times of
specification section 6.8 at the reset increment, and every event is visible
0 to 4 cycles after E. Each phase is tried up to three times on a fresh
tenant, and the test fails unless both phases are reached. The events are
checked against the state at their own visibility cycles, so a try that
misses still checks its events. test-top-alarm-new-backlog derives and
checks the alarm cycle as the other alarm tests do, and fails unless the
count that reaches the limit starts at the victim's first backlog and class
0 is decided while class 1 waits.

The tests of release times while the scheduler applies its inputs behind the
clock are listed in the following table. Each compares every grant with the
model. A decision waits until every input visible before it has been
applied, so how far the block stands behind shows as the wait of a decision
that could have been made earlier.

============================== =================================================
Target                         Drives and checks
============================== =================================================
test-top-release-lag-burst     Tenant 9 with 400 flows paced at 40 bytes/ns and
                               tenant 10 with 8 flows paced at 2 bytes/ns in
                               paused class 2, one new backlog a cycle for
                               each flow (64 to 263 bytes, 1,000 for tenant
                               10), then the class resumed and drained (fails
                               unless the first decision after the resume
                               waits at least 1,000 cycles for the burst)
test-top-release-lag-push      A flow P paced at 10 ns a byte in class 0 goes
                               idle after one grant, and its next new backlog
                               comes inside a burst of 64 paced new backlogs
                               of paused class 2 that fills the event queue,
                               so that P waits in the release list. Classes 0
                               and 1 are paused meanwhile, with an unpaced
                               flow listed in class 1 and class 3 backlogged,
                               and resume in the cycle in which P's release is
                               visible, so the first decision of either must
                               take P (fails unless P is due 1 to 120 cycles
                               after its new backlog is visible and at least
                               32 events of the burst come in the 1,000
                               cycles before it)
test-top-release-lag-slew      Eight tenants of classes 0 to 3, each with a
                               flow paced at 800 ns a byte waiting in the
                               release list and an unpaced sibling, 60 new
                               backlogs of flows paced at 50 bytes/ns in class
                               7, then 24 writes of TIME_INC alternating
                               0x30000 and 0x25A5A and an event for each
                               sibling. The waiting flows are released after
                               the writes, whose responses may come at any
                               time (fails unless the first decision of class
                               7, possible before the first write, waits until
                               after the 17th is offered)
test-top-release-event-load    Tenants 0 to 62 of class 1 with 64 flows each,
                               every fourth paced at 2, 4 or 8 bytes/ns, and
                               tenant 63 of class 0 with four flows paced at
                               0.05 to 0.08 bytes/ns, each granted once and
                               left waiting in the release list. Two frames of
                               1,500 bytes are then queued for every class-1
                               flow, and their 4,032 unflagged events are
                               offered one a cycle, with the post-grant events
                               of class 1 held until the last is taken, and
                               class 1 runs on for 6,000 cycles after the slow
                               flows are decided. Every release is checked
                               against the release bound, and the bound must
                               be applied to at least four decisions (fails
                               unless every slow flow falls due while the
                               burst is taken)
============================== =================================================

4.2 Random tests
----------------

The random tests run mixed traffic on fixed seeds: several classes and
tenants, mixed flow weights, events at up to one per cycle with random
post-grant delays, random back-pressure on grants, completions after a delay,
pause edges, configure and add commands, and a few bad events. Every grant is
checked against the model and fed to the fluid-share checker. Moves, removes
and flushes are not yet in the mix, because those commands are not built.
test-top-pace-random adds paced flows and shaped tenants. The
tests are listed in the following table.

====================== ========================================================
Target                 Drives and checks
====================== ========================================================
test-top-random-mixed  Seed amber, reduced build. Seed birch runs alone as
                       test-top-random-mixed-birch
test-top-random-bursts Two seeds with bursts of arrivals, reduced build
test-top-full-random   One seed at the full build
test-top-pace-random   Two seeds with 30% paced flows and 25% shaped tenants,
                       grant back-pressure, late and split completions and
                       pause edges
test-top-stress        Two seeds. 40 tenants in two classes, 34 of them in the
                       busy class, mixed weights, arrivals in 60% of cycles,
                       repeated unflagged events, post-grant events from the
                       next cycle with spells of late answers, grant
                       back-pressure, pause toggled on the busy class,
                       configure, add and refused commands
test-top-stress-cmd    One seed. The same with remove, move, reweight, re-rate
                       and flush under traffic. Seed moraine runs alone as
                       test-top-stress-cmd-lag, listed as a known failure
====================== ========================================================

5. Design-review cases
======================

Each case of the design review has a test, as shown in the following table.
The cases are described in the Normanton-TM Design Review.

==== ============================================== =============================
Case Failing case in brief                          Test
==== ============================================== =============================
R1   Pending tenant lost between two PUSH_DEQs      test-top-pending-race,
                                                    test-olist-race
R2   Flow parked during an empty refill stranded    test-top-refill-park
R3   Release burst of one group too slow            test-top-release-flows,
                                                    test-top-release-tenants
R4   Stored 24-bit tags wrap while idle             test-top-tag-wrap,
                                                    test-olist-wrap
R5   EXTRACT among 1,024 equal ranks                test-top-equal-ranks-cmd,
                                                    test-olist-equal
R6   Post-grant event before the in-service mark    test-top-inservice,
                                                    test-top-early-event
R7   One tenant holding a class                     rate-top (one-tenant,
                                                    dominant)
R8   Replays lose slots                             rate-top, rate-olist
R9   Flow state RAM ports over budget               rate-top (full build),
                                                    RAM port assertion
R10  Parked flow outside the clamp                  test-top-clamp-park,
                                                    test-olist-clamp
R11  Virtual time outruns tags at the weight limit  test-top-fairness,
                                                    test-top-commands
R12  Parked flow moved, committed head re-added     test-top-move
R13  Unflagged event crosses a grant                test-top-crossing,
                                                    test-top-events
R14  Idle paced flow banks credit                   test-top-pace-idle
R15  Remove or flush of an ungrantable head         test-top-withdraw,
                                                    test-top-flush
R16  Moved flow keeps its old tags                  test-top-move
R17  Mixed-weight decisions in one class            rate-top (mixed)
R18  Head placed without a choice skips the clamp   test-top-head-clamp
R19  Removed waiting flow listed twice for release  test-top-cmd-states,
                                                    test-top-flush
R20  Add or move into a tenant with 1,024 flows     test-top-commands
R21  Idle flow's tag aliases across the 2^48 wrap   test-vtime-wrap,
                                                    test-top-tag-wrap
R41  Pending tenant taken twice                     test-top-pending-twice
R42  Tenant read before the decision that names it  test-top-read-before-charge
R43  Flow list without a spare issue cycle          rate-top, test-top-one-per-slot
R44  Deferral test removes the best candidate       test-top-defer-bound
R45  Command EXTRACT costs a decision slot          rate-top, test-top-one-per-slot,
                                                    test-top-tenant-cmd,
                                                    test-top-tenant-cmd-slots
==== ============================================== =============================

6. Corner cases of the requirements
===================================

The corner cases named in the requirements are covered as shown in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 64 36

   * - Corner case
     - Test
   * - Keys on both sides of the 24-bit wrap while the time base crosses it
     - test-top-tag-wrap, test-top-release-wrap, test-olist-wrap
   * - All 1,024 flows of a tenant due in the same ns while the class is
       paused, then resumed
     - test-top-release-flows
   * - Push into a full sublist and extract from its neighbour back to back
       on one parent
     - test-olist-split
   * - Flow moved or reweighted while its grant is in flight
     - test-top-move, test-top-inflight-cmd, test-top-move-back,
       test-top-crossing
   * - Reset under traffic with flows in every state
     - test-top-reset-traffic

7. Reset tests
==============

The block has one clock domain and one reset, so "each reset alone" is the
block reset. The reset tests are listed in the following table. After each
reset the model is restarted, the queue manager model forgets every grant, and
traffic is run again and checked.

============================== ================================================
Target                         Drives and checks
============================== ================================================
test-top-reset                 Reset of an idle, configured block. Every output
                               low during reset and in cycle 0, every register
                               at its reset value, walk length within NUM_FLOWS
                               + 4,096 cycles
test-top-full-reset            The same on the full build
test-top-walk-end              An event and a completion offered in the first
                               cycle of walk-done are accepted there, and a
                               command written during the walk takes effect no
                               earlier than W + N_VIS
test-top-reset-traffic         Two resets in mid-traffic, each with flows idle,
                               listed and as committed heads, a paused class, a
                               deferred tenant, a granted flow whose post-grant
                               event is held back, a grant in the FIFO and four
                               commands queued, one of them a flush. Nothing
                               survives the reset
test-top-reset-walk            Reset again during the walk, and reset held for
                               one cycle only. Not yet written
test-top-first-access          AXI4-Lite read and write offered in cycle 0
                               (accepted in cycle 1), and a grant in the first
                               cycle it can be issued after the walk. Not
                               written as a test of its own:
                               test-top-reset-traffic offers a write and a read
                               in cycle 0 after each reset and an event and a
                               completion in the first cycle after the walk
test-top-reset-traffic-paced   The same with a flow paced at 10 Mb/s waiting in
                               the release list at each reset
test-top-reset-short-release   Reset of one cycle after 6,000 idle cycles, then
                               a paced flow whose first frame passes through
                               the release list and an unpaced rival of the
                               same class backlogged 300 cycles later. The
                               paced flow must be granted first, so a release
                               list held at the cycle count of before the reset
                               fails it
============================== ================================================

8. Rate scenario
================

The rate target is one grant per slot (212.5 M grants/s) with every flow
backlogged, events at one per cycle and one command per 1,000 cycles.
``make rate-top`` measures it at the reduced build, in make test, over a
window of 20,000 cycles, with a command every 1,000 cycles that sets the
weight of a class-0 tenant to its own value, so that a listed tenant is
taken out of its class list and listed again. The window opens once the
first event of every flow is visible, so that the model holds every flow
backlogged. The test prints grants per slot on RATE lines beside the
list-engine counters (CNT_REPLAYS, CNT_BANK_STALLS, CNT_HAZARD_STALLS) and
the decision counters (CNT_DECISION_WAITS, CNT_PENDING_FULL,
CNT_COMMAND_SLOTS), each read just before and after the window. A counter
that answers SLVERR is printed as not present. A RATE line also gives the
grants issued and the flows granted before the window. It fails only when
the run itself fails (a scoreboard mismatch, an assertion or the watchdog),
never on the figure, and a missed figure stands in the known issues. The
variants are listed in the following table, each also runnable as
``rate-top-<variant>``.

The command doorbells follow a fixed grid of 1,000 cycles from the enable,
so that the time a command takes to complete does not stretch the interval.
A RATE line gives the number of commands whose effect cycle falls in the
window (20 for the 20,000-cycle window) and the number of doorbells written
late because the previous result came after the next grid point.

=========== ====================================================================
Variant     Traffic
=========== ====================================================================
uniform     64 tenants spread over 8 classes with all 4,096 flows backlogged
one-tenant  Class 0 holds one tenant, every other flow in lower classes
dominant    One tenant holds most of class 0's weight
paced       The uniform layout with every fourth flow paced at 10 Gb/s
            (rate-top-paced)
=========== ====================================================================

``rate-top-full`` runs the uniform variant at the full build, outside make
test.

Three targets run on the model build, the reduced top in which the three
list engines are replaced by the behavioural engine model of the Normanton-TM
Ordered-List Engine specification. That model applies each request at once
and answers a fixed number of cycles later (plusarg ``engine_latency``), and
holds its ready low in a given percentage of cycles (plusarg
``engine_stall``). test-top-one-per-slot and rate-top-model run it at 16
cycles with ready never low, so they measure the decision path alone.
The build takes the reduced file list without the engine's files and their
checkers, and is made only by these targets.

========================== =====================================================
Target                     Drives and checks
========================== =====================================================
test-top-one-per-slot      1,024 flows over 64 tenants, all in class 0 and then
                           spread over classes 0 to 3, events every cycle, the
                           grant channel always ready, and every 1,000 cycles a
                           tenant weight command that re-keys a class-0 tenant,
                           with no engine stalls. Over the counter window every
                           slot without a decision must be explained by one
                           increment of CNT_DECISION_WAITS, CNT_PENDING_FULL or
                           CNT_COMMAND_SLOTS, and no tenant may be decided
                           twice within N_REF cycles
rate-top-model             The uniform variant of rate-top, printing the same
                           figure and counters, run twice on the same seed: with
                           a class-0 tenant re-keyed every 1,000 cycles
                           (rate-top-model-command) and with a NOP in place of
                           each command (rate-top-model-nop)
test-top-model-slow-engine The traffic of test-top-one-per-slot (class variant)
                           with the engine model answering after 256 cycles,
                           the longest answer of the Normanton-TM Ordered-List
                           Engine specification, section 3.3, and its ready low
                           in 5% of cycles, over a 10,000-cycle window. Every
                           grant must match the model, CNT_DECISION_WAITS and
                           CNT_HAZARD_STALLS together must rise, and every slot
                           without a decision must be explained by
                           CNT_DECISION_WAITS, CNT_HAZARD_STALLS,
                           CNT_PENDING_FULL or CNT_COMMAND_SLOTS
========================== =====================================================

``test-top-one-per-slot-reduced`` runs the same two variants on the engine
RTL, outside make test. The test-top-busy-events and test-top-move-rebase
cases also run on the model build as ``test-top-busy-events-model`` and
``test-top-move-rebase-model``, outside make test. ``rate-evt-coalesced`` runs the uniform variant with 64 flows, so that
every event after the first of each flow is coalesced, and fails when its
window holds no grant.

9. Cover points
===============

The cover points are collected in the top-level testbench and in the bound
checkers, and each must be hit by make test. They are listed in the following
table.

================================ ===============================================
Cover point                      Bins
================================ ===============================================
Event by flow state and flags    5 states plus pending removal in service and
                                 waiting, x 3 flag forms, x accepted,
                                 coalesced or each error
Command by flow state and status Every flow command x every flow state,
                                 including parked and speculative head, x
                                 every status it can return
Tenant transitions               Every arc between inactive, listed and
                                 waiting, and a waiting tenant released with
                                 no head

Class gate                       Each gate closing a class that has a listed
                                 tenant
Clamp                            Raised V at class level and at tenant level
D_V lag                          A decision whose choice differs from the one
                                 the unlagged V_c would give
Key wrap                         A decision comparing keys on both sides of the
                                 24-bit wrap
Release                          Same-ns ties, 1,000 or more waiting entries,
                                 a stale entry released, bypass of the list
Speculative head                 Returned to the list, by an arrival and by a
                                 command
Parking                          Parked flow merged by a refill, empty refill
                                 taking the parked flow
List engine                      Split, borrow, merge, replay, bank stall
Back-pressure                    Grant FIFO full, evt_ready low, B and R held
AXI4-Lite                        Each SLVERR cause, each byte strobe pattern
Reset                            Reset with a flow in each state
================================ ===============================================

10. Later checks
================

The mutant table runs in CI (``make mutants``). The formal proofs of the
list invariants and of no loss (``make formal``, section 11) run outside it,
because they take about 19 minutes of CPU time, and their SVA run on a random
stream (formal-sim) is part of make test.

``make coverage`` builds the top-level testbench at the reduced size and the
unit testbenches of the list engine, release list, flow table, virtual time,
shaper, root and register file with Verilator line and user coverage. It runs
every passing test of make test at the reduced size on these builds, with the
same seeds, merges the data with verilator_coverage and prints the lines and
branches hit per RTL folder and in total. A branch is one arm of an if or
case statement. The code listed in dv/coverage/exclusions.txt, each entry
with its reason, is left out of the figures. The target fails below 90% of
lines or branches, when a cover point that it lists is not hit, when a run
writes no data and on any tool error. It runs outside CI, because a run from
a clean build took about 45 minutes (make -j2 coverage, on an 8-core machine
shared with other builds). The cover points of section 9 that can be seen at
the ports are collected in the port checker of the top-level testbench. The
others (the event and command state crosses, tenant transitions, clamp, D_V
lag, key wrap, release, speculative head, parking, list-engine split, borrow
and merge, grant FIFO full, reset with a flow in each state) need cover
properties in the bound checkers and are not collected yet. The gate-level
test of the reduced build after ``make pnr`` does not exist yet.

11. Formal proofs
=================

11.1 Harnesses
--------------

SymbiYosys proves the list invariants and the absence of loss on nmt_olist
and nmt_pool at small sizes. Each harness drives its unit through the ports
only, so the proofs hold for any internal structure that keeps the port
behaviour of the Normanton-TM Ordered-List Engine, sections 3 and 4. The
engine is built with the parameters in the following table.

=============== ===== ==================================================
Parameter       Value Reason
=============== ===== ==================================================
PARENTS         2     Operations on one parent overlap with another's
ENTRIES         4     Smallest sublist the RTL accepts
SLOTS           4     Smallest chain the RTL accepts, 8 entries a parent
POOL_SIZE       10    2N / ENTRIES + PARENTS for N = 16
BANKS           2     Smallest bank count
HELD            4     Held descriptors
LOC_DEPTH       8     Ids 0 to 7
TAG_W           5     32 requests in flight
=============== ===== ==================================================

The inputs of the list harness are free in every cycle. A request register
per port loads a new request only when the port is idle or its request is
accepted, so that a request stays stable until its transfer (section 3.2).
Ranks and keys are a common base, chosen freely in the reset cycle, plus a
3-bit offset, so every compare of one parent stays within half the key range
while the base lets keys wrap through zero. A loaded request is dropped when
it would break a caller rule:

* an id is pushed only when it is not listed and no earlier request that
  removes it is still waiting for its response (the parameter
  ``PUSH_EARLY`` relaxes this to request order);
* a tag is used only when no request with that tag is in flight;
* a bound entry is dropped from a PUSH_DEQ that pushes the same id, and an
  EXTRACT option is dropped when it names the pushed or the bound id, or
  rides on an operation other than DEQ and PUSH_DEQ.

The reference lists apply each accepted request at once, in request order,
as section 4.2 defines them, and keep the expected status, entry and
clamped key by tag until the response. One id, chosen freely in the reset
cycle, is tracked on its own for the loss and order properties. Reset is
asserted in the first cycle only.

The pool harness takes a sublist only when ``alloc_ready`` is high and frees
only sublists that it holds, with a free choice of avoided banks. It runs
with ``POOL_SIZE`` = 8 and two banks.

11.2 Properties
---------------

Each property is written twice: as an immediate assertion for sby, and as
concurrent SVA in nmt_olist_fv_sva, which make formal-sim binds to the same
harness in Verilator. The properties are listed in the following table.
Every one of them is checked only after ``init_done``.

==================== ===========================================================
Property             Holds in every cycle
==================== ===========================================================
a_response_known     A response carries the tag, operation and parent of a
                     request in flight
a_one_accept         The two ports never accept in the same cycle
a_result             Status, entry and clamped key equal the reference
a_chosen_once        The tracked id is returned only by the request that
                     removes it in the reference, so never twice and never when
                     it was not pushed
a_chosen_kept        The request that removes the tracked id returns it, with
                     its rank and key
a_order              No OK decision returns an entry while the tracked id is
                     listed on the parent, ranks strictly before it and is
                     eligible under the returned clamped key
a_progress           A DEQ or PUSH_DEQ on a parent holding an entry (the pushed
                     one included) returns one
a_offered_in_range   The pool offers only pointers below POOL_SIZE
a_offered_free       The pool never offers a sublist that is in use
a_counts_conserved   ``free_count`` plus the sublists in use equals POOL_SIZE
a_ready_when_free    ``alloc_ready`` is high only while ``free_count`` is not zero
==================== ===========================================================

11.3 Runs
---------

The runs are listed in the following table. A run passes only when sby
reports PASS. A time-out (30 minutes a run), an error or an undecided result
fails the target. Memories are mapped to flops before the list proofs,
because the solvers handle the unrolled flops faster than the array theory.

===================== ================== ========== ========================== ==========
Target                Engine             Depth      Harness                    CPU time
===================== ================== ========== ========================== ==========
formal-pool           abc pdr            Unbounded  Pool, POOL_SIZE 8, 2 banks 306 s
formal-olist-dec      abc bmc3           35 steps   Decision port only, ids 0  375 s
                                                    to 3, 2-bit key offsets
formal-olist          abc bmc3           32 steps   Both ports, ids 0 to 7,    439 s
                                                    3-bit key offsets
formal-sim            Verilator, 3 seeds 40,000     Both ports, SVA checker    1 s a seed
                                         cycles
formal-sim-push-early Verilator, 3 seeds 40,000     As formal-sim, with an id  1 s a seed
                                         cycles     pushed again once its
                                                    removal is accepted
===================== ================== ========== ========================== ==========

The CPU times above are those of the last runs in which the three proofs
passed, on an earlier engine. The runs on the present engine gave the results
in the following table, with the machine shared with other builds.

================ ====== ============================================ =========
Target           Result Reached                                      Wall time
================ ====== ============================================ =========
formal-pool      Pass   Unbounded                                    823 s
formal-olist-dec Fail   Time limit, no counterexample through step   1,800 s
                        29 of 35
formal-olist     Fail   Time limit, no counterexample through step   1,800 s
                        29 of 32
================ ====== ============================================ =========

Each bounded step beyond the response of the first request costs more than
the one before (2 to 3 minutes a step from step 28 in the runs above), so
deeper runs are left out of make formal.

In the list proofs ``init_done`` rises in step 11, the first request is
accepted in step 12, and an idle engine answers it 8 cycles later. A request
on the same parent starts only after the one before it has left W, so the
depths reach the responses of at most two requests on one parent, and a
longer sequence on one parent is checked only up to those two responses.
No cover run measures which pairs are reached. The depths do
not reach a full parent (status FULL needs nine pushes on one parent) or a
response after a split or a merge. The random runs reach them.

formal-sim-push-early pushes an id again once its removal is accepted,
before the removal's response, which the Normanton-TM Ordered-List Engine
specification, section 4.1, does not allow callers to do. It passes on the
present engine, whose operations on one parent do not overlap, and no
caller in the design relies on it. The run is kept outside make test.

Not covered by these proofs: head reports, the 256-cycle response limit,
the maintenance share, reset in mid-traffic, and the release-list
instance (``LOC_EN`` = 0).
