=============================
Normanton-TM Design Review
=============================

1. Review
=========

The architecture plan of Normanton-TM was reviewed before design work by
working concrete cases through it step by step: operations that meet on the
same state, full queues, errors and resets in mid-operation, and a
recomputation of its rate and memory budgets. Only faults that could be shown
with a failing case were kept. Cases R1 to R12 were found first, R13 to R17 by
working further cases through the fixed plan, and R18 to R21 while the
specification was written from it. R22 to R27 were found when the list
engine's hazard handling and the tenant-head scheme were revised, by a
reviewer who saw only the requirements and the revised plan, R28 while the
tests of the revised plan were written, and R29 to R32 by a verifier who
worked cases through the cycle-by-cycle pipeline of the Normanton-TM
Ordered-List Engine specification, section 6, before it was built. R33 was
found by the engine's unit tests while the first step of that pipeline was
built, R34 while the top-level shaping tests were written, and R35 and R36
while PUSH_DEQ in one pass was built, and R37 to R40 while the event lane
of the scheduler was built, in both cases by their designer. R41 to R45 were
found when the decision pipeline was rewritten as real-time paths of fixed
latency, by a reviewer who saw only the requirements and the revised plan.
The fixes of R1 to R40 are part of the Normanton-TM Block Specification or
the Normanton-TM Ordered-List Engine specification, and those of R41 to R45
are part of the Normanton-TM Scheduler Design, whose paths are not built
yet.

The following table lists each fault, its severity, its fix and the test that
covers it, as named in the Normanton-TM Test Plan, and the present status of
that test.

.. list-table::
   :header-rows: 1
   :widths: 5 33 9 33 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test, status
   * - R1
     - The class list holds X (rank 500) and the pending set holds P1 (rank
       900, oldest) and P2 (rank 10). Decision D0 carries P1 and D1 carries
       P2. D0 never sees P2 and grants X, or grants P2 while D1 also lists it.
     - Serious
     - An entry carried by a PUSH_DEQ stays visible to every decision until
       its insert has written back, an earlier decision that takes it cancels
       the later push, and a list candidate is removed only at write-back.
     - test-olist-race and test-top-pending-race pass.
   * - R2
     - A one-flow tenant's flow is granted and its refill runs on an empty
       list. A second flow's first event arrives during the refill and is
       parked. The refill returns empty, the tenant goes inactive, and the
       second flow is never granted.
     - Serious
     - Each tenant counts its listed and parked flows. An empty refill takes
       the parked flow, and a tenant goes inactive only with a count of zero
       and no head.
     - test-top-refill-park passes.
   * - R3
     - 1,024 entries of one release group, or 1,024 tenants, are due in the
       same ns. Each next head needs a DEQ_HEAD and a 65-way minimum, so entry
       k leaves near 10k cycles against a bound of 25 + 2k.
     - Serious
     - Each group keeps its first entries in a flop buffer kept coherent with
       pushes, and a two-stage selector picks the earliest group head, so any
       group releases in consecutive slots (specification section 6.11).
     - test-top-release-flows and test-top-release-tenants pass.
       test-release-group and test-release-tenant pass on the engine model,
       and the engine builds of the same bursts fail (known issues).
   * - R4
     - A flow stays idle while its tenant serves more than 2^23 tag units, or
       a 10 Mb/s flow stays idle for 20 ms. Its stored 24-bit finish tag or
       release time wraps, and it is listed half a range ahead or held 4 ms.
     - Serious
     - Tags, virtual times and release times are stored and compared at 64
       bits and cut to 24-bit keys only inside lists. A return from idle or
       from the release list is a new backlog, and a release time already due
       bypasses the list (specification sections 6.1, 6.3 and 6.8).
     - test-olist-wrap and test-top-tag-wrap pass. test-top-pace-idle and
       test-top-release-wrap fail on the release bound only (known issues).
   * - R5
     - 1,024 equal-weight flows share one rank over 16 sublists. EXTRACT of
       one of them must search up to 16 rows, or reports it absent and
       duplicates it on re-push.
     - Serious
     - A location table holds each listed entry's sublist, written on push,
       split and borrow, so EXTRACT reads one row.
     - test-olist-equal, test-top-equal-ranks and test-top-equal-ranks-cmd
       pass.
   * - R6
     - The grant FIFO is empty, the queue manager answers in the next cycle,
       and a stalled refill delays the in-service mark. The post-grant event
       finds the flow still marked head, is coalesced, and the flow is never
       scheduled again.
     - Serious
     - The flow is in service from its decision cycle, before the grant can
       leave (specification section 3.3).
     - test-top-inservice passes. test-top-early-event passes, with all
       1,178 post-grant events taken in the cycle after their grant and
       visible within N_REF of its decision while new backlogs and other
       refills load the flow list.
   * - R7
     - Class 0 holds one tenant with 1,024 flows. Each decision waits for that
       tenant's refill of 13 cycles or more, about 33 M grants/s against
       212.5 M. A tenant with most of its class's weight does the same.
     - Serious
     - No class decision waits for a refill. A refilled tenant becomes
       visible N_REF cycles after its grant's decision, so one tenant is
       granted at most once every N_REF cycles. The speculative head queue
       of the first plan was dropped after R25, because each further head
       depends on the charged V_t of the one before it. The one-tenant rate
       is a reported figure, not a target (specification sections 6.5 and
       6.13).
     - rate-top-one-tenant and rate-top-dominant run and miss the rate
       (known issues).
   * - R8
     - Decisions issue at exactly one per slot, so every replay (about one per
       64 grants) or bank stall is a slot lost for good, at most 209 M
       grants/s.
     - Serious
     - The list engine accepts one operation per cycle and decisions may
       start one per cycle, so spare cycles recover replays and stalls. Counts
       and next minimum keys are forwarded from the row stage.
     - rate-olist and rate-top run and miss the rate (known issues).
   * - R9
     - The flow state needs 3 reads and 4 writes per slot against 2 and 2 of a
       1R1W RAM. Replication adds no write port, and banking fails when
       events hit one bank.
     - Serious
     - Flow state and location sit in a multi-write memory built from 1R1W
       RAMs, with tenant and head length split off and replicated.
     - The RAM port-use assertion runs in every test, and test-flowtab-full and
       test-top-full-random pass with it at the full size. The rate at the full
       size is not measured.
   * - R10
     - A tenant's flow a is granted and the refill returns b. a comes back with
       S = 6,000 and is parked. b is granted with V_t = 3,000. The refill
       PUSH_DEQ(a, 3,000) finds nothing eligible, b goes empty and the tenant
       is stranded.
     - Serious
     - DEQ and PUSH_DEQ clamp the key inside the engine over the list and the
       pushed entry and return the clamped key, so a DEQ on a non-empty parent
       always returns an entry (specification section 6.3).
     - test-olist-clamp and test-top-clamp-park pass.
   * - R11
     - 1,024 equal flows at the largest legal w^-1 (455). V_t advancing by raw
       bytes outruns every start tag by 853,500 a round, a late flow waits
       10,700 grants, 15.7 KB behind its fluid share, and V_t - S passes 2^23.
     - Serious
     - V_p advances by L x sigma_p, and a command that would let sigma_p exceed
       the reciprocal of the children's weight sum is refused with
       CMD_ERR_SIGMA (specification sections 5.3 and 6.3).
     - test-top-fairness and test-top-commands pass.
   * - R12
     - A parked flow is moved. EXTRACT on the old tenant finds nothing, and the
       flow is listed twice once the old tenant's refill merges it. A
       committed head removed and re-added to another tenant is granted by
       both.
     - Serious
     - Commands act on the flow where it is: a parked flow is taken out of
       its slot in order with the refill, and add refuses a flow that is not
       free (specification section 5.4).
     - test-top-move's move of a parked flow, its committed head removed
       and added again to another tenant, and its move of a flow in service
       match the model.
   * - R13
     - The queue manager reports an arrival for a flow whose grant is still in
       the grant FIFO. Treated as the end of service, the unflagged event
       lists the flow with the length of the frame already granted, which can
       then be granted twice, and the real post-grant event finds the flow
       listed.
     - Serious
     - Only an event with POST_GRANT ends service. An unflagged event for a
       flow in service is coalesced without an error, and a POST_GRANT event
       for a flow not in service sets ERR_EVT_UNEXPECTED (specification
       section 3.2).
     - test-top-crossing and test-top-events pass.
   * - R14
     - A flow paced at 10 Mb/s is idle for one second. Its next release time
       lies one second in the past, so it is sent at line rate until the
       release time catches up with the time base.
     - Moderate
     - When an idle flow becomes backlogged, its release time becomes the
       later of the stored value and the time base, and pacing advances from
       there (specification section 6.8).
     - test-top-pace-idle's checks of banked credit pass, and the test fails
       on the release bound only (known issues).
   * - R15
     - The committed head of a tenant in a paused class, or of a tenant waiting
       for tokens, is removed or flushed. It moves only at its post-grant
       event, which never comes while it cannot be granted, so the removal
       never completes and the flow cannot be added again.
     - Serious
     - An ungranted committed head is withdrawn at once. The tenant commits
       its next flow or goes inactive and is re-keyed. Only a flow already
       granted waits for its post-grant event, which then ends the flow
       (specification section 5.4).
     - test-top-withdraw's removes, moves and flushes of committed heads
       match the model, and the test fails on a tenant released late and a
       tenant waiting at its end. test-top-flush posts its result in time
       and fails on a release bound and the same end check (known issues,
       not analysed).
   * - R16
     - A flow is moved from a tenant whose V_t is far ahead of the new
       tenant's. It keeps its old finish tag, so it waits until the new V_t
       catches up, or its key lands more than 2^23 from the new V_t and breaks
       the list order.
     - Serious
     - A moved flow is rebased as F_new = V_new + max(0, F_old - V_old) before
       its start tag is computed. A tenant that changes class is rebased the
       same way against V_c, and an added flow starts at its tenant's V_t
       (specification section 6.12).
     - test-top-move matches the model, with its rebase, class-change and
       in-flight parts. test-top-inflight-cmd moves a flow in service one
       cycle before, in and one cycle after the visibility cycle of its
       post-grant event, and matches the model.
   * - R17
     - Successive winners of one class lie in different sublists of one parent
       with mixed weights. Each class decision depends on the previous one's
       write-back, and the plan did not show that one grant per slot holds.
     - Moderate
     - No change of behaviour. The case is stated as part of the rate target
       (specification section 6.13) and measured as its own variant.
     - rate-olist (one parent) runs and misses the rate (known issues).
   * - R18
     - A tenant has two flows of equal w^-1, so sigma_t is half of w^-1, and
       only one of them is backlogged. The flow becomes the committed head of
       the inactive tenant after every post-grant event, with no list choice
       and so no clamp. Its finish tag gains L x w^-1 per frame and V_t only
       L x sigma_t, and after about 17,000 frames of 1,000 bytes at w^-1 = 1
       its keys are more than 2^23 ahead of V_t. The second flow then joins
       at V_t and the list order breaks.
     - Serious
     - A flow that becomes the committed head without a choice clamps V_t to
       its start tag, as a choice would (specification sections 6.3 and 6.7).
     - test-top-head-clamp passes, shortened to run in make test.
   * - R19
     - A waiting paced flow is removed. Its release-list entry stays, because
       the release list has no location table. The flow is added again and
       gets a new backlog with a later release time, so its id is in the
       release list twice, and the old entry releases the new backlog early.
       The same happens to a waiting tenant whose last flow is withdrawn.
     - Serious
     - A waiting flow's removal is pending until its release, and add refuses
       it until then. A waiting tenant that loses its last flow stays waiting
       with no head, and its release makes it inactive (specification sections
       5.4 and 6.10).
     - Built, but not reached: test-top-cmd-states stops after its moves,
       before its waiting-flow part, and test-top-flush fails on the time of
       the flush result (known issues).
   * - R20
     - A tenant already holds 1,024 flows and one more is added or moved to
       it. The PUSH into its flow list returns FULL and the flow is lost
       while its weight still counts in the tenant.
     - Serious
     - Add and move refuse a tenant that holds 1,024 flows with
       CMD_ERR_TENANT_ID (specification section 5.3).
     - test-top-commands passes.
   * - R21
     - A tenant holds two flows at the weight limit, so sigma_t may be 226
       tag units per byte. One flow stays idle while the other is served at
       50 bytes per ns for about 25 s. V_t passes the 2^48 wrap of the tag's
       integer part, the idle flow's old F compares above it at full width,
       and the flow starts up to 2^24 ahead of V_t.
     - Serious
     - F counts as ahead of V_p only when it leads by less than 2^22 + 1 tag
       units, modulo the tag width, and otherwise S = V_p. The same rule
       limits the lead kept by a rebase (specification sections 6.3 and
       6.11).
     - test-vtime-random-1 and test-vtime-random-2 pass with tags across the
       wrap. test-top-tag-wrap not yet written.
   * - R22
     - A class chain holds W (64 entries), X (64) and Y (20). Decision A
       pushes tenant e (rank 150) into full X, which moves X's tail into Y,
       and removes W's head. Decision B, one slot later, must take e. B's row
       compare falls in A's edit cycle, so B never sees e, and cancelling A's
       insert would leave e listed after the split or three partial
       sublists in a row.
     - Critical
     - A pushed entry is part of its target sublist's forwarded row as soon
       as its position is known. A later decision that takes it extracts it
       normally, with borrow and merge. Inserts are never cancelled.
     - test-olist-pushed-split and test-top-heavy-tenant pass, but the engine
       still serializes each parent, so the forwarding they aim at is not
       exercised (known issues). test-olist-pushed-split-options and
       test-olist-narrow-pushed-split-options repeat the case with an
       EXTRACT option on the first decision and a bound on the second, and
       pass.
   * - R23
     - A chain holds V (64), X (64) and Y (1). A refill borrows Y's entry,
       empties Y and frees it at write-back. A PUSH one slot later targets Y
       from the stale descriptor and writes it after another parent's split
       has taken Y from the pool, so two chains share one row.
     - Critical
     - A freed sublist stays out of the free lists until every operation
       that started before the free has finished, and a later push on the
       same parent into a sublist being emptied keeps it.
     - test-olist-freed passes, with the same limit as R22.
   * - R24
     - A class has just left pause with V_c = 1,000. Listed are T1 (S
       1,200, F 1,300) and T2 (S 1,500), pending are Q (S 1,400), carried by
       the PUSH_DEQ, and P (S 900, F 1,900), compared in the final stage.
       The engine clamps to 1,200 and grants T1, although P was eligible and
       should win.
     - High
     - The caller passes the pending entries' eligibility and smallest key
       with the request. The engine clamps over the list, the pushed entry
       and the pending set, and not at all when a pending entry is eligible.
     - test-top-pending-race passes. The scheduler lists refilled tenants by
       plain pushes ahead of the decision instead of passing a pending set
       (known issues). The engine's pending-set inputs were later replaced by
       the bound entry, and test-olist-pending left the suite with them. The
       clamp over the list, the pushed entry and a bound is tested by
       test-olist-bound and test-olist-narrow-bound, which pass.
   * - R25
     - All 64 tenants are in class 0 and tenant 0 has weight 64. Nearly every
       decision would wait about five slots for tenant 0's refill, a third of
       the rate, and a tenant waiting for the queue manager would hold a paced
       flow of another tenant past its release bound.
     - High
     - No class decision waits for a refill or an event. A refill takes
       effect N_REF = 64 cycles after its start, and a tenant whose granted
       flow could win again is deferred to that flow's post-grant event and
       is absent from its class meanwhile (specification section 6.5).
     - test-top-deferral, test-top-dominant-2of3 and test-top-dominant-10of11
       pass. rate-top-dominant runs and misses the rate, and
       test-top-defer-paced fails on the release bound only, test-top-refill-exact
       because decisions do not yet overlap (known issues).
   * - R26
     - 64 equal tenants are in class 0. At each round boundary the lagged
       class key is below every start tag, so D_V decisions a round take the
       clamp path, each about three slots longer, for 82 to 88% of the rate.
     - High
     - Each parent keeps its smallest sublist minimums and the sublist that
       holds the minimum, exact while operations are in flight, and a
       decision reads the eligible and the clamp sublist in one pass.
     - rate-olist (clamp-heavy stream) and rate-top run and miss the rate
       (known issues).
   * - R27
     - A tenant's choice is deferred to its granted flow's post-grant event
       while a remove or flush meets the tenant. The candidate found by the
       refill could stay held out of the list, or the flow could be listed
       or granted after the command completed.
     - Moderate
     - The candidate never leaves the list: the refill's DEQ carries the
       granted flow as a bound entry and removes nothing when the bound
       wins, and no clamp is kept. The granted flow of a deferred tenant is in
       service for every command, and the deferral ends at its post-grant
       event in every case (specification sections 5.4 and 6.5).
     - test-top-deferral passes, and test-top-inflight-cmd moves and
       reweights the granted flow of a deferred tenant against the model.
       test-top-cmd-states fails on the release bound alone (known
       issues).
   * - R28
     - Eight tenants share class 0 and one holds 90% of its weight. The
       refill delay lets it take at most one grant every N_REF cycles, fewer
       than its share calls for. Kept backlogged with S_t = F_t, its finish
       tag falls behind V_c by about a tenth of a frame every N_REF cycles,
       passes 2^22 after about 12 M cycles at 236-byte frames, and its keys
       then compare as later than V_c.
     - Serious
     - Every refill outcome tags the tenant as a new backlog, S_t = max(F_t,
       V_c), so a tenant capped by the refill delay gives up the service it
       could not take (specification section 6.5).
     - test-top-heavy-tenant passes. rate-top-dominant runs and misses the
       rate (known issues).
   * - R29
     - A push splits S1 into a new sublist, moving S1's tail t, and an
       EXTRACT(t) accepted two slots later reads t's location before the
       split has written it, looks in S1 and reports ABSENT while t stays
       listed. The same follows for an entry moved by a borrow.
     - Critical
     - EXTRACT matches its id against a table of the ids moved by
       operations in flight (engine specification, section 6.4).
     - test-olist-split-borrow and test-olist-narrow-split-borrow pass on the
       present engine, whose EXTRACT
       waits for the older operations on its parent. The variant of an
       EXTRACT three slots after the move is fixed in the description, where
       moved ids are kept three cycles past the location write.
   * - R30
     - A push spills its tail into a partly full right neighbour that was not
       marked dirty, and the next operation, which borrows from that
       neighbour, writes back its stale row over the spill, losing the
       entry.
     - Critical
     - The spill and borrow neighbours are marked dirty and read from their
       last writer, like the lanes (engine specification, section 6.3).
     - test-olist-split-borrow passes, with the same limit as R29.
   * - R31
     - A clamped decision picks its clamp sublist from kept minimums that do
       not yet hold the removal made by the decision one slot ahead, or
       from minimums still being refilled, and returns a wrong entry and
       key, so V_c diverges.
     - Critical
     - Six kept minimums ordered by key and chain position, refilled every
       cycle, and every dirty sublist taken as a clamp candidate (engine
       specification, section 6.6).
     - test-olist-clamp-dirty, test-olist-narrow-clamp-dirty and
       test-olist-clamp-round pass, with the same limit as R29. The present
       engine makes a clamped decision wait only when the sublist of the
       smallest stale minimum is dirty or an older operation pushes under the
       clamped key, and the kept set is not built. The lane budget of the class
       stream is fixed in the description: a dirty sublist is a clamp lane
       only when its lowest possible minimum can reach the clean kept
       minimum.
   * - R32
     - Further cases of the same review: the pre-edit row of the operation
       one slot ahead, fix-up operations one cycle apart or leaving a pair
       partly full, too few held descriptor entries for one operation per
       cycle over 64 parents, one operation needing one bank twice and
       waiting for ever, a spill target freed by the operation ahead, row
       sources stated in slots, and ties of the minimum key.
     - Serious
     - Each is fixed in the description (engine specification, sections 6.2
       to 6.7).
     - test-olist-alternate, test-olist-freed and rate-olist, with the same
       limit as R29. test-olist-two-winners and test-olist-narrow-two-winners
       place the winners of two decisions one slot apart in different
       sublists, and pass.
   * - R33
     - EXTRACT(x) on parent A is sent back to issue because a sublist it
       needs is dirty. A later PUSH(x) on parent B, legal because x left A
       in request order, writes x's location first, and the retried
       EXTRACT reads it, answers ABSENT and leaves x listed in A.
     - Critical
     - A push of an id waits while an older EXTRACT of the same id has not
       passed the plan stage (engine specification, section 7).
     - test-olist-full, test-olist-reset and test-olist_smoke-small pass.
   * - R34
     - A shaped tenant with negative tokens was tagged as a new backlog at
       its refill outcome and again at its release, so its head frame was
       charged twice to F_t whenever V_c had not passed F_t.
     - Serious
     - A tenant is tagged only when it is listed. A tenant sent to the
       release list is tagged at its release from the finish tag of its last
       granted frame (specification sections 6.5, 6.7 and 6.11).
     - test-top-pace-random compares every grant with the model and fails
       on the release bound only (known issues). A hand-worked case of
       test-model-ref covers the rule.
   * - R35
     - A PUSH_DEQ in one pass pushes into a full sublist X whose right
       neighbour W holds the winner. The spill of X's tail would go into W
       while W's removal is being edited, or into a new sublist that becomes
       the partly full left neighbour of a partly full W.
     - Critical
     - Such a PUSH_DEQ takes a second pass (engine specification, section
       7.1).
     - test-olist-side-push and test-olist-narrow-side-push pass.
   * - R36
     - A PUSH_DEQ in one pass empties the winner's sublist while its push
       makes a new sublist before it. Removing the freed slot by its old
       number would drop the sublist after the push target.
     - Critical
     - The new sublist is inserted first, and the freed slot number is
       raised when it lies after the push target.
     - test-olist-side-push passes.
   * - R37
     - The post-grant event of a deferred tenant's flow is visible in cycle
       v, and a decision in a later cycle reserves its refill entry before
       the event job does. The refill outcomes then leave out of order.
     - Serious
     - A post-grant event takes its refill entry in logical order when its
       flow is looked up, and fills it or marks it void later.
     - test-top-deferral, test-top-dominant-2of3 and
       test-top-dominant-10of11 pass, with the assertions on the held entry.
   * - R38
     - An activation in the event lane is tagged against V_c while the
       previous decision's class charge has not yet left the sequencer, so
       its start tag misses that charge.
     - Serious
     - The lane is held while a decision is in flight up to its class
       charge.
     - test-top-dv-lag and test-top-class pass.
   * - R39
     - A decision chooses tenant T while an older lane job is still tagging
       or pushing a flow of T, so T's refill charges V_t or chooses its head
       without that flow.
     - Serious
     - T's refill charges V_t only after the job's flow tag and chooses only
       after the job's flow push.
     - test-top-stress and test-top-random-mixed pass, with assertions on
       the order.
   * - R40
     - A younger sequencer job pushes into the tenant list or the release
       list ahead of an older lane job, so equal ranks leave in the wrong
       order.
     - Serious
     - A lane job that may list a tenant or push into the release list
       holds the sequencer, and younger lane pushes wait for older ones.
     - Assertions on the lane order, in every top-level test.
   * - R41
     - Class c is decided in every slot. An event in cycle d activates
       tenant T of c, and decision d compares T in its final stage while
       decision d + 2, issued first, carries T in its PUSH_DEQ. T is granted
       and also pushed, or granted twice. Comparing only what is still
       pending in the final stage makes d grant a worse tenant.
     - Critical
     - Pending tenants enter the class pending set with their keys, each
       decision carries the best pending tenant of its class (the smallest
       eligible rank, or the smallest key when none is eligible) into its
       PUSH_DEQ, and nothing is compared outside the engine (Scheduler
       Design, section 6).
     - test-top-pending-twice fails because its case is not reached
       (known issues).
   * - R42
     - Decision d takes tenant T, which is known R cycles later, and V_t is
       charged about three cycles after that. An event for an idle flow of T
       visible in d + 2 reads V_t in d + 3 without the charge, so the flow's
       start tag is too small and T's next refill differs from the model.
     - High
     - Every path reads the state and V_t of a listed, refilling or deferred
       tenant, and issues its requests for it, at its visibility cycle plus
       R. An inactive or waiting tenant is read at once (Scheduler Design,
       section 1.2).
     - test-top-read-before-charge passes (340 of 523 events visible 1 to
       24 cycles after a decision of the tenant).
   * - R43
     - Each slot needs a refill and a post-grant PUSH on the flow list, one
       operation per cycle, which is the engine's whole rate. The command
       every 1,000 cycles, bank conflicts, and a refill and a push of one
       tenant in one slot make the request queue outgrow the N_REF slack,
       and decisions wait.
     - High
     - A returning flow is parked and carried by its tenant's next refill
       PUSH_DEQ, and pushed first by a plain PUSH only when another request
       for that tenant comes, so the flow list takes one operation per slot
       in the rate scenario (Scheduler Design, section 8.2).
     - rate-top prints CNT_HAZARD_STALLS, CNT_BANK_STALLS and CNT_REPLAYS
       beside its figure and misses the rate (known issues).
       test-top-one-per-slot fails (known issues).
   * - R44
     - Tenant T's heavy flow f1 is granted from the head with f2 listed. The
       refill DEQ removes f2, then the deferral test finds that f1 could win
       and defers. f2 is in no list and is never granted.
     - High
     - The refill carries the granted flow as a bound entry (rank F + 64 x
       w^-1, key F, losing ties). When the bound wins nothing is removed and
       the tenant defers, so the best listed candidate stays listed
       (Scheduler Design, section 3.2). The sequencer's refill uses the
       bound, and every listed flow keeps its listing time (block
       specification, section 6.5).
     - test-top-defer-bound passes on the sequencer (27 deferrals with f2
       listed, 8 of them ending empty).
   * - R45
     - Class 0 is decided in every slot, and a tenant command must EXTRACT
       a tenant of class 0 from its parent, which takes one operation per
       slot. One decision gives way, 499 grants in 500 slots at one command
       per 1,000 cycles.
     - Medium
     - A DEQ or PUSH_DEQ can take one EXTRACT by id on its parent in the
       same pass, and a command on a class being decided rides on that
       class's next decision (Scheduler Design, section 7.2).
     - test-olist-extract-option (known issues). rate-top prints
       CNT_COMMAND_SLOTS with a command every 1,000 cycles, and
       test-top-one-per-slot re-keys a class-0 tenant every 1,000 cycles
       and fails on any slot the counters do not explain (known issues).
       test-top-tenant-cmd passes, with 31 reweights and 31 re-rates of
       tenants in a class of 48 backlogged tenants and every grant matching
       the model. test-top-tenant-cmd-slots, which needs a class-0 decision
       in every slot around each command and CNT_COMMAND_SLOTS unchanged,
       fails (known issues).
