===========================
Normanton-TM Known Issues
===========================

1. Open items
=============

The following table lists every feature not yet built, every test that
fails on the current design and every target not met. Each test named here
runs in make test, which reports it without failing the run only while it
fails for the reason given here and on nothing else.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Decision rate
     - Missed. nmt_sched applies commands, refill outcomes and decisions one
       at a time in the order of specification section 7.2. Event and flow
       release jobs run beside it in an event lane of their own
       (nmt_sched_events.sv), dispatched in the same logical order, with jobs
       on one tenant never overlapping, and refills run in nmt_sched_refill.sv.
       make rate-top measures 0.0340, 0.0343 and 0.0338 grants per slot in
       the uniform, one-tenant and weight-dominant variants with a class-0
       tenant re-keyed by a command every 1,000 cycles, and make
       rate-top-paced 0.0300, against one grant per slot. make
       rate-top-model-command and make rate-top-model-nop, the uniform
       variant with the engine model (answers after 16 cycles) in place of
       the list engines, measure 0.0240 and 0.0252, so the rate is set by
       the scheduler's wait for each answer and not by the engines' issue
       rate. The decision pipeline of architecture section 4.4 is not
       otherwise built: decisions do not overlap.
       The sequencer's cycle profile
       (+sched_profile on make rate-top-uniform), measured before the pending
       set was used, gave 88.1 cycles a grant:
       waiting for the event lane 20.2, for the tenant list's answer 19.5,
       for a refill outcome's class tag 12.0, for another tenant-list
       request 8.7 and for the class charge 5.5. The lane is busy 29.2 of
       those cycles, 14.4 of them waiting for the tag unit. The cause of the
       sequencer's wait for the lane has not been split further. The initial
       burst of 4,096 first events of make rate-top lasts until about cycle
       214,500, and no decision is issued during it. Coalesced events do not reach the scheduler: make
       rate-evt-coalesced, where every later event is coalesced, issues 346
       grants in its window with evt_ready low in 324 cycles. The real-time paths
       that replace the sequencer are designed in the Normanton-TM Scheduler
       Design and not built. Its section 13 lists what they need from the
       list engine, the tag unit, the shaper, the flow table and the release
       list, and its section 6.2 a class charge of at most eight cycles, or
       D_V = 18, for tenants listed in a class decided every slot.
   * - Scheduler counters
     - CNT_DECISION_WAITS, CNT_PENDING_FULL and CNT_COMMAND_SLOTS are
       driven by the sequencer as the Normanton-TM Scheduler Design, section
       14.4, gives them, counting decision slots rather than held cycles.
       Slots in which the decision before is still in hand are in none of
       them, so test-top-one-per-slot finds 3,885 of its 9,792 empty
       slots unexplained in the class variant. CNT_HAZARD_STALLS counts
       the flow and tenant lists once a cycle and not the release list, whose
       interface has no hazard-stall output, while CNT_BANK_STALLS adds the
       stalls of every engine in a cycle.
   * - Commands on a decided class
     - Tenant commands take a tenant out of its class list with an EXTRACT
       of their own, and none rides on a decision as its EXTRACT option. The
       reasons are given in the Normanton-TM Scheduler Design, section 14.
   * - Tag and shaper ports
     - nmt_vtime has the three request ports of the scheduler design
       (event, refill, decision) and a class charge that takes its product
       with the request and lands eight cycles after it, nmt_shaper has its
       event and decision ports, and nmt_flowtab has the ports of
       Normanton-TM Scheduler Design, section 8.1 (record read 2 behind the
       RECORD_READ_2 parameter). The top still uses one tag port and one
       shaper port and leaves record read 2 off, because the sequencer
       issues one request at a time. make synth-unit-vtime and make
       synth-unit-shaper time the units with the one port of the top, and
       the three-port tag unit and the two-port shaper have not been
       synthesized.
   * - Class pending set carry rule
     - Built. Each class decision carries the best pending tenant of its
       class under its key, and a decision slot whose best tenant has an
       older pending tenant of the same rank is spent on a plain PUSH of
       that tenant first, counted in CNT_DECISION_WAITS (Normanton-TM
       Scheduler Design, sections 6.1 and 14.2). Pending tenants of other
       classes are not pushed in phase 1 of the slot, because the sequencer
       has no spare tenant-list cycle. The set has not been synthesized or
       timed.
   * - Shared port order
     - The sequencer takes the tenant table, the tag unit, the shaper, the
       tenant list and the release push first, the event lane second and
       refills last, where the design calls for the oldest job first. Every
       cycle a lane job waits for a port is counted in the profile.
   * - Release bound
     - Missed. The sequencer decides a released flow or tenant after the bound
       of specification section 6.11, which at the reset increment with k = 0
       falls about 13 cycles after its visibility cycle, and later still while
       other inputs wait. The tests listed for this miss run in make test
       with +bound_measure, under which the model counts each late decision
       instead of failing it, and they pass every other check, so their
       grants match the model. test-top-pending-twice also fails for the
       reason in its own row. The decisions checked against the bound, the
       late ones and the largest lateness past the bound in make test are
       given in the following table.

       ============================ ======= ===== ==============
       Test                         Checked Late  Worst (cycles)
       ============================ ======= ===== ==============
       test-top-pace-alone          24      24    43
       test-top-pace-slew           24      24    55
       test-top-pace-idle           8       8     43
       test-top-shape-range         100     100   125
       test-top-release-wrap        52      52    228
       test-top-pace-random         40      40    146
       test-top-reset-traffic-paced 3       3     372
       test-top-reset-short-release 1       1     42
       test-top-withdraw            4       4     9
       test-top-flush               1       1     43
       test-top-cmd-states          1       1     43
       test-top-move-back           4       4     48
       test-top-defer-paced         24      24    52
       test-top-pending-twice       7       7     154
       test-top-rate-paced-release  3       3     42
       test-top-release-lag-push    2       2     3,367
       test-top-release-lag-slew    2       2     458
       test-top-release-event-load  2       2     144,654
       rate-top-paced               1       1     111,789
       ============================ ======= ===== ==============

       test-top-pace-slew runs the flow of test-top-pace-alone with TIME_INC
       at 0x44924, the largest increment for which the bound is given.
       Under event load the lateness has no bound. While new backlogs arrive
       faster than the sequencer applies them no decision is issued, and a
       release due then is decided after the last of them, so the lateness
       grows with the burst. With 4,032 new backlogs offered at one per
       cycle, a paced flow of another class released during them is decided
       144,654 cycles past the bound (make
       known-test-top-release-event-load). In rate-top-paced, which offers one
       event per cycle as the rate target does, the bound applies to one
       release, 111,789 cycles late. test-top-release-lag-push and
       test-top-release-lag-slew are late for the same reason, with bursts
       of paced new backlogs placed ahead of the release on purpose.
   * - test-top-release-event-load
     - Fails on the release bound, and on the number of decisions that the
       bound is applied to. Four flows of tenant 63 in class 0, paced at
       0.05 to 0.08 bytes/ns, wait in the release list and fall due in
       cycles 108,204 to 109,992, while the 4,032 new backlogs of class 1
       are offered one a cycle from cycle 107,274. The block takes the last
       of them in cycle 251,706, and the slow flows are decided only after
       that. Over the whole run, including the 6,000 cycles that class 1
       runs on after the slow flows, the model applies the bound to two
       decisions, both late, the worst by 144,654 cycles, and the test's
       check that the bound was applied to at least four decisions fails as
       well (make known-test-top-release-event-load). The run issues 79
       grants in all.
   * - test-top-visibility
     - Fails on one check. An event that starts a new backlog and becomes
       visible in the cycle of a decision or one cycle before it is never
       reached, because the block then issues the decision 50 to 56 cycles
       after the event's visibility cycle. Offsets 1, 2, 3 and 7 are reached,
       and the other parts (add flow against an event at -1, 0 and 1, an event
       during a refill, an event at a refill outcome, the post-grant event of a
       deferred tenant) pass. Every grant matches the model.
   * - test-top-defer-paced
     - Fails on the release bound only, like the other pacing tests. A flow
       paced at 10 Gb/s is decided up to 90 cycles past the bound while the
       other tenant of its class is deferred. Its grants match the model.
   * - test-top-rate-paced-release
     - Fails on the release bound only, like the other pacing tests. The
       third frame of flow 200 and both frames of flow 202 come from the
       release list and are decided up to 42 cycles past the bound. Its
       grants match the model, and each frame that waits for a rate set in
       service is decided between its R and the R that the new rate would
       have given.
   * - test-top-refill-exact, test-top-meet-cycle
     - Fail because their case is never reached. With decisions about 100
       cycles apart, no decision takes a tenant in the exact cycle that its
       refill outcome lists it one slot after the class's previous decision,
       and none meets an event, a refill outcome and a release in its own
       cycle. They need overlapping decisions. Every grant matches the model.
   * - test-top-effect-decision
     - Fails because its case is never reached. The sequencer applies a
       command on quiet tables over many cycles from its effect cycle E and
       issues no decision in E itself, so no round of the sweep (class
       resumed 6 cycles before to 6 cycles after E) meets a decision in the
       effect cycle of its remove, flush, move or class change. When the
       class resumes at or before E, the first decision comes 50 to 95
       cycles after E. Every grant matches the model, and no removed,
       flushed or moved head and no reconfigured tenant is granted against
       its command.
   * - test-top-one-per-slot
     - Fails, because decisions do not issue at one per slot yet. On the
       model build (the reduced top with the behavioural engine model) the
       class variant, 64 backlogged tenants in class 0, issues 239 decisions
       in 10,031 slots (0.0238 per slot) and the spread variant, the same
       tenants over classes 0 to 3, 241 (0.0240 per slot). Of the 9,792 and
       9,790 slots of the two windows without a decision, the counters
       explain 5,907 and 5,892 (Normanton-TM Scheduler Design,
       section 14.4). The rest are slots in which the decision before is
       still in hand.
       Every grant matches the model. The test accepts any number of empty
       slots that the counters explain, so a scheduler whose decisions wait
       for counted reasons in nearly every slot would pass it (a build of
       the real-time scheduler under development passed the class variant
       with 11 decisions in 10,031 slots). The figure of one decision per
       slot is checked only by make rate-top.
   * - Engine model latency and ready
     - The model build runs its engine model with answers 16 cycles after
       each request and its ready always high. With the model's defaults (24
       cycles, ready low in 5% of cycles), both allowed by the Normanton-TM
       Ordered-List Engine specification, the root checker fails because a
       decision's length arrives later than N_VIS - 2 cycles after the
       decision, and the scheduler checker fails because the tenant list does
       not take a class request in its decision cycle.
   * - Engine model maintenance share
     - The behavioural engine model of the model build never accepts a
       maintenance request while a decision request is offered, so it does
       not give the maintenance port its share of the Normanton-TM
       Ordered-List Engine specification, section 3.2. The engine unit
       testbench built with the model in place of the engine reports 11,997
       share errors with both ports busy on two parents. Top-level runs on
       the model build therefore see no PUSH or EXTRACT accepted while
       decisions are offered back to back.
   * - test-top-model-slow-engine
     - Fails. With the engine model answering 256 cycles after each request,
       the longest answer that the engine specification allows, and its ready
       low in 5% of cycles, the root checker's a_length_in_time fires and the
       run stops (make test-top-model-slow-engine). The root takes a
       decision's length N_VIS - 2 cycles after the decision, and nmt_sched
       has it only from the tenant-list answer, so a late answer must hold
       the decisions as a counted wait instead.
   * - test-top-pending-twice
     - Fails because its case is not reached. With decisions about 88 cycles
       apart, none of the 32 event activations and none of the 32 release
       activations falls in the cycle of a class-0 decision with class-0
       decisions one slot before and after it, where eight of each are
       needed. It also misses the release bound for the paced flow (7
       decisions up to 154 cycles late), like the other pacing tests. No
       tenant is decided twice within N_REF cycles, and every grant matches
       the model.
   * - test-top-tenant-cmd-slots
     - Fails, because decisions of class 0 stop around each tenant command.
       Each of the 61 commands in its window (reweights and re-rates of
       class-0 tenants) has 46 to 48 of the 48 slots from 16 slots before
       its effect cycle to N_REF after it without a class-0 decision, and
       CNT_COMMAND_SLOTS, which the test needs to stay still, counts the
       slots that the commands cost (1,371 over 62 commands).
       The sequencer applies each command alone, no decision carries the
       EXTRACT option, and the class is decided about once every 38 slots
       (392 grants in 30,000 cycles), so the check needs both the command
       path and the decision rate of the Normanton-TM Scheduler Design.
       test-top-tenant-cmd, the same traffic on another seed, passes, and
       every grant of both matches the model.
   * - Post-grant event before the grant is pushed
     - The event table of nmt_evt marks a flow in service when the sequencer
       pushes its grant, about 24 cycles after the decision. A post-grant
       event visible in between would be dropped with ERR_EVT_UNEXPECTED,
       where the specification counts the flow as in service from the
       decision. Only a queue manager that sends the post-grant event before
       the grant transfer, against specification section 3.2, can do this.
       Not tested. For the same reason a flow removed or flushed in that
       time reads as free rather than removal-pending until the push, so an
       unflagged event for it is dropped with ERR_EVT_FLOW instead of being
       coalesced. This needs a command effect within about 24 cycles after
       the flow's decision. Not tested.
   * - Event table and commands
     - The command unit learns that a flow became free when the sequencer
       applies the remove or flush, and for a pending removal at its
       post-grant event or release. Under load this can be well after the
       logical cycle. A remove posts its result only once the sequencer has
       applied it, so the next command sees a flow that the remove made free
       as free. A removal that waits for a post-grant event or a release is
       seen as ended by commands only when the sequencer applies that input,
       so a command in between still finds the removal pending. The event
       checks take a remove or flush at its effect cycle and the end of a
       pending removal at the post-grant event, but only the sequencer knows
       whether a flow waits in the release list. A paced flow that is listed
       or committed head when it is removed or flushed therefore reads as
       removal-pending until the sequencer applies the remove or the flush
       walk reaches it, and a waiting flow whose removal is pending reads as
       pending until the sequencer applies its release. An unflagged event in
       that time is coalesced and a post-grant event gives
       ERR_EVT_UNEXPECTED, where the specification gives ERR_EVT_FLOW.
   * - test-top-paced-removed-listed, test-top-paced-removed-head,
       test-top-paced-flushed
     - Fail, because the event checks learn that a paced flow is free only
       when the sequencer applies the remove or the flush (row above). A
       flow paced at 40 bytes/ns that is listed, or the committed head, when
       a remove or a flush frees it at E reads as removal-pending after E,
       so an unflagged event for it visible one or two cycles after E is
       coalesced with no error and no count, and a post-grant event with a
       length or with EMPTY is dropped with ERR_EVT_UNEXPECTED, where
       specification section 3.2 gives ERR_EVT_FLOW and a count in
       CNT_DROPPED. The second event of each phase, offered once the first
       has been checked, is dropped with ERR_EVT_FLOW as specified, and only
       the running CNT_DROPPED checks after it fail, by the counts missed
       before. Every grant and command result matches the model.
   * - test-top-stress-cmd-lag
     - Fails, because a remove posts its result more than 256 cycles after
       its effect cycle, against specification section 5.1. The remove
       waits for the sequencer's report of the flow (row above), and on
       this seed of the command stress test (moraine) the sequencer applies
       a remove more than 256 cycles after its effect cycle, so the checker
       stops the run. Every grant up to the stop matches the model. A
       remove that posts its result after a fixed wait instead was tried
       and not kept, because on another seed of the same test (primrose7)
       it granted out of the model's order.
   * - test-top-lag-remove
     - Fails, because the remove of idle flow 500, taken in with the command
       queue empty while 400 new backlogs of paced flows of a paused class
       are applied, posts no result within 256 cycles of its effect cycle
       (specification section 5.1), so the checker assertion
       a_remove_result_in_time stops the run at that first remove. The
       removes of flows 501 to 515, each rung once the result before it has
       been read and each due exactly N_VIS cycles after its doorbell, are
       not reached. The command unit learns a flow's state only when the
       lagging sequencer applies it (row Event table and commands), and the
       sequencer reaches the remove only after the backlogs ahead of it.
   * - test-top-lag-effect
     - Fails, because commands taken in one at a time, each with the command
       queue empty and every earlier result read, take effect up to 1,534
       cycles later than N_VIS cycles after their doorbells while 160 new
       backlogs of paced flows of a paused class are applied, against
       specification section 5.1 (18 commands late in make
       test-top-lag-effect). A command waits for the lagging sequencer
       before it takes effect.
   * - test-top-pending-end
     - Fails, because a move or an add of flow 5 whose pending removal has
       ended at its post-grant event, visible in cycle v, still finds the
       removal pending when it takes effect in cycles v + 1 to v + 10. The
       move answers CMD_ERR_NOT_READY and the add CMD_ERR_NOT_IDLE, where
       specification sections 5.3 and 5.4, and the model, give CMD_ERR_IDLE
       and CMD_OK. Each wrongly refused add is followed by a remove that
       brings the block and the model to the same state, and that remove
       answers CMD_ERR_IDLE where the model gives CMD_OK. Every offset from
       v - 2 to v + 10 is reached by both commands, the answers at v - 2 to
       v are as specified, and the random commands between the rounds match
       the model. The command unit learns that the removal has ended only
       when the sequencer applies the post-grant event.
   * - Starvation alarm limits
     - The age count follows the decision timeline, and the tenant taken by
       a decision leaves its class's count at the decision. The sequencer
       applies a class's first listing some cycles after the listing's
       logical cycle and issues no decision in between, so the count is
       made up when the listing is applied. When the limit falls inside
       that lag, the alarm rises in the cycle in which the listing is
       applied, late by the rest of the lag. A remove, move, flush or class
       change can take a class's last tenant out at E, which the sequencer
       also applies later, so an alarm of that class that falls due in
       between waits until the command has been applied and rises only if
       the class still waits.
   * - test-top-alarm-passed-over, test-top-alarm-alone
     - Fail, because the alarm comes late by the lag of the row above. In
       both, the class is listed by a refill outcome that the sequencer
       applies well after its cycle, behind a burst of class-3 new backlogs
       or a full grant FIFO, and the alarm rises only when the listing is
       applied. The expected alarm cycle comes from the grants, the listing
       rules and the pause inputs. CLASS_STATUS and ERR_STATUS are read in
       turn, every read from the due cycle on that still shows the alarm
       clear fails, and so does irq, which must rise one cycle after
       ERR_STARVATION is set. In make test-top-alarm-alone and make
       test-top-alarm-passed-over the alarm has not risen when the watch
       ends, 343 and 200 cycles after it was due.
   * - test-top-alarm-new-backlog
     - Fails, because the alarm learns a class's listing only when the
       sequencer applies it (row "Starvation alarm limits"). Class 1 is
       listed by the first backlog of its only flow, which becomes visible
       behind 32 new backlogs of class 3 while eight tenants of class 0
       are served, and the alarm that is due 60 cycles after the listing
       rises about 650 cycles late, so the reads of ALARM and ERR_STARVATION
       in between fail, and so does irq.
   * - Reference model, buckets of tenants that are not shaped
     - The model neither fills nor charges the bucket of a tenant whose rate
       is zero, and keeps tenant and class tokens wider than the RTL, so they
       never wrap. The block specification, section 6.9, charges every grant
       and wraps the tokens at their width. A tenant granted while not
       shaped and given a rate later starts from other tokens in the model
       than in the block. Found by reading, not tested.
   * - Release times of lagging jobs
     - The sequencer may apply an input long after its logical cycle, and the
       release routes need the time base of that cycle. The last 2,048
       cycles are kept, and an older cycle's time is counted back from the
       first change of the time increment after it, or from the present,
       with the increment in force up to there. The release list follows
       the oldest job still to be applied, and every increment change is
       kept until the release list time has reached it. The register file
       holds a TIME_INC write while 16 changes are kept (block
       specification, section 4.3), so a due cycle or a release time is
       exact however often the increment is written, and the write waits
       for as long as the sequencer lags. The lag itself is bounded only by
       the 2^24 cycles that an assertion allows. The real-time paths of the
       Normanton-TM Scheduler Design keep no lag.

       While the release list holds an entry, its list time is held at the
       next release not yet taken, so it gains at most N_REL + 1 cycles per
       round trip through the release list, and a lagging sequencer may take
       longer to catch up than before. The count of entries in the list that
       sets this hold is kept by the scheduler from pushes and releases, and
       no assertion compares it with the release list. The testbench's
       AXI4-Lite master gives up on a response after 2,000 cycles, so a test
       that writes TIME_INC while the sequencer lags by more than that fails
       on the master's limit.
   * - Command unit file size
     - nmt_sched_cmd.sv holds about 700 lines of logic after the flush walk
       was split off (nmt_sched_cmd_flush.sv), and nmt_ctl.sv about 910
       lines. Neither is split further.
   * - test-olist-slot-stream, test-olist-narrow-slot-stream
     - Fail, because operations on one parent do not overlap yet. Each
       PUSH, EXTRACT and DEQ_HEAD of these streams fits in one partly full
       sublist, so section 6.8 of the Normanton-TM Ordered-List Engine
       specification allows a request to wait only in the cycle after the
       acceptance of the one before on its parent. The engine holds it
       until that operation's last write, about 9 cycles per operation, and
       the runs see 21,587 (reduced, 3,214 operations) and 21,012 (narrow,
       3,012 operations) waits beyond that cycle. Every response matches the
       model, every wait raises perf_hazard_stall, and perf_replay stays at
       zero.
   * - test-olist-bound-slot, test-olist-narrow-bound-slot,
       test-olist-extract-option-slot, test-olist-narrow-extract-option-slot,
       test-olist-freed-slot, test-olist-narrow-freed-slot,
       test-olist-two-winners-slot, test-olist-narrow-two-winners-slot
     - Fail, because operations on one parent do not overlap yet. Each case
       of these tests is a pair of requests on one parent offered one slot
       apart, and it is reached only when the second request answers within
       four cycles of the first. The engine starts the second request after
       the last write of the first, so the pairs answer 9 to 29 cycles apart
       and no case is reached (0 of 108, 40, 24 and 30 at the shipped
       sublist size, 0 of 108, 60, 48 and 40 in the narrow build). Every
       response matches the model, every wait raises a stall counter, and
       perf_replay stays at zero.
   * - test-olist-pushed-split-slot, test-olist-narrow-pushed-split-slot,
       test-olist-fixup-slot, test-olist-narrow-fixup-slot,
       test-olist-moved-extract-slot, test-olist-narrow-moved-extract-slot,
       test-olist-dirty-stream-slot, test-olist-narrow-dirty-stream-slot
     - Fail, because operations on one parent do not overlap yet. Their
       cases are a split and the decision one slot later that takes the
       pushed entry, the requests before and after a removal that needs a
       fix-up, a move and the EXTRACT of the moved entry one slot later, and
       every two consecutive requests of the dirty-sublist stream. No case
       is reached. The second request of a pair answers 6 or 7 cycles after
       the first for the split (24 cases in each build), 6 to 22 cycles for
       the fix-up (6 to 30 in the narrow build, 120 cases each) and 6 to 14
       cycles for the moved entry (36 and 72 cases). In the stream 2,627
       pairs (2,407 narrow) answer 6 to 32 cycles apart (6 to 33 narrow),
       and the other 372 (592) of the 2,999 fall only within the allowance
       for bank waits. Every response matches the model, every wait raises
       a stall counter, and perf_replay stays at zero. The same scenarios
       pass without the reach check (test-olist-pushed-split,
       test-olist-fixup, test-olist-moved-extract, test-olist-dirty-stream
       and their narrow builds).
   * - test-olist-narrow-emptied-slot, test-olist-narrow-emptied-orders-slot,
       test-olist-narrow-emptied-stream-slot
     - Fail, because an operation on a one-sublist parent does not start
       one slot after removals that can empty the sublist, and operations on
       a parent of several sublists do not overlap. Their
       cases are the last removal that empties a one-sublist parent and the
       PUSH one slot behind it, that PUSH and the EXTRACT of the pushed entry,
       every two consecutive requests of an order of pushes and removals, and
       every two consecutive requests of a run of the random stream. The
       pairs of the directed test answer 6 cycles apart (none of 64 cases
       reached), 113 of the 352 pairs of the orders answer 2 cycles apart
       and the rest 6 to 14, and 495 of the 3,100 pairs of the stream answer
       2 cycles apart, as make known-test-olist-narrow-emptied-slot
       and its two companions measure. Every response matches the model,
       every wait raises a stall counter, and perf_replay stays at zero. The
       same scenarios pass without the reach check
       (test-olist-narrow-emptied, test-olist-narrow-emptied-orders and
       test-olist-narrow-emptied-stream).
   * - test-release-engine-group
     - Fails. With the list engine RTL the unit takes only part of a
       one-group burst (1,024 flows due in one ns) before its due time,
       because operations on a parent of several sublists of the list
       engine take six cycles each, so the testbench reports the entries it
       could not offer in time (612 of 1,024, make
       known-test-release-engine-group) and the releases that follow
       from them. The same burst passes on the engine model
       (test-release-group) and at the top (test-top-release-flows). The
       releases that are made come in order.
   * - List engine rate
     - Missed. make rate-olist measures 0.166 operations per cycle for
       the mixed-weight stream and 0.500 for the clamp-heavy stream on
       one parent against 0.5, 0.982 over 64 parents against 1.0, and
       0.111 for the one-parent stream with both decision options,
       with perf_hazard_stall at 40,325, 7,998, 144 and 63,880,
       perf_bank_stall at 61, 0, 0 and 4,361, and
       perf_replay at zero over the 8,000 operations of each stream.
       Operations on one parent start one slot apart only while the parent
       holds one sublist that none of the operations in flight can fill or
       empty (section 7 of the Normanton-TM Ordered-List Engine
       specification). Otherwise one of them is in the stages D to W at a
       time, so one parent takes six cycles per operation and more when a
       repair follows. Over 64 parents a second request that meets a busy
       parent while the one parking register is taken holds the port. The
       dirty sublists, kept minimums, freed-sublist hold and moved ids of
       section 6 that let operations on a parent of several sublists run
       one slot apart are not built.
   * - List engine borrows by repair
     - A removal that leaves a full sublist partly full next to a partly
       full one does not borrow in its own pass. A repair operation on the
       parent follows it (section 7.1 of the list engine specification),
       which costs the parent one more pass through the pipeline.
   * - Descriptor write-back sequence not tested
     - A PUSH_DEQ, a plain PUSH and a second PUSH_DEQ on one parent, each
       accepted in the cycle in which the one ahead writes its descriptor,
       answered the same tenant twice on an earlier build of the engine that
       read descriptor writes through a bypass, so the first removal was
       lost. The sequence came from the scheduler paths under development
       driving the tenant list. The present engine holds the descriptor of
       a parent with operations in flight in flops and has no such bypass,
       which was read in the RTL but not run. No directed unit test of the
       sequence exists, and no checker assertion holds that an id answered
       by a removal is gone from its parent after it.
   * - List engine timing and size
     - Not timed and not synthesized. The two smallest minimum keys of D,
       the smallest key of each lane in R, the minimum key of each edited
       row and the slot update in W are chains of compares in one stage,
       not the pipelined searches or the sorted key arrays of the
       specification. make synth-unit-olist (16-entry sublists) was stopped
       after 90 minutes, most of it in technology mapping, and make
       stat-unit-olist was not run on this engine. Each of the four row-buffer entries holds
       six rows and W holds seven edited rows, so an operation in flight
       holds more rows in flops than the three of section 6.1.
   * - List engine latency and the root
     - The engine specification allows a response up to 256 cycles after
       its request, but the root takes a decision's length N_VIS - 2 cycles
       after the decision, and an idle tenant list answers in 7 cycles.
       The margin is checked by an assertion in the root checker. The
       scheduler also relies on an idle engine accepting the class request
       in its decision cycle, which the engine specification does not
       promise; an assertion checks it.
   * - Fairness with intermittent queues, test-model-fair-lead
     - Missed. A flow can lead its fluid fair share by more than one maximum
       frame when other flows of its tenant return from idle with finish tags
       far beyond V_t. V_t advances by L x sigma_t, and sigma_t covers every
       flow's weight, idle or not, so flows served alone leave finish tags that
       V_t reaches only much later. On their return they wait for V_t while a
       flow that starts at V_t takes every grant, and the fluid shares from
       their return. test-model-fair-lead holds the hand-worked case of the
       Normanton-TM Test Plan, section 3.4 (a lead of 12,288 bytes, 3,072 past
       the bound) and seeds 18 and 27 of test-model-random (317 and 334 bytes
       past it), the only two of seeds 1 to 40 that break the bound (make
       test-model-random with MODEL_SEEDS set to 1 to 40). The case needs no
       refill delay or deferral, so the rules of specification section 6.5 are
       not the cause, and the fluid reference counts correctly. WF2Q+ with this
       virtual time does not hold the requirement's bound for queues that empty
       and refill, and the specification's claim in section 6.14 does not hold
       for them either.
   * - Tenant virtual time over the ready weight
     - Not built. The architecture of the block now charges V_t with
       sigma_t = 1 / W_t over the weight W_t of the tenant's ready flows,
       raises V_t to the largest finish tag assigned when the tenant goes
       inactive, and clamps a refill's key over its bound entry too. The
       block specification, the reference model and the scheduler still use
       the programmed tenant sigma. nmt_ready_weight (W_t, the flow weights
       and a pipelined reciprocal) and the 33-bit tenant sigma input of
       nmt_vtime are built and tested, but the unit is not instantiated, and
       the top drives the tenant sigma input with the programmed sigma. A
       model of the new rule in which each charge sees every readiness change
       visible in its decision's cycle held the bound in the case of
       test-model-fair-lead and on seeds 1 to 40 of test-model-random. The
       same model broke the bound with a queue manager slower than N_REF and
       with paced flows entering and leaving the release list. A flow whose
       queue empties at its grant stays in W_t until its post-grant event,
       so V_t lags the fluid while its tenant stays active, and a flow that
       returns meanwhile leads its share. That model is not part of the
       project, so the rule needs a further architecture change before it
       goes into the specification.
   * - Scheduler Design port plan
     - Three faults of the Normanton-TM Scheduler Design were found by
       reasoning while its paths were written, and the paths are not built.
       Section 8.1 places the branch A tag request (v - 18), the branch B tag
       request (v + 22) and the flow release tag request (r - 8) on the one
       event port of nmt_vtime, where requests of different inputs meet in
       one cycle. Section 4.3 asks for a pacing check at v + 22 whose answer
       is used at v + 34, but nmt_shaper answers in SH_LATENCY = 25 cycles.
       The decision path needs the tenant list to accept a request in its
       decision cycle and answer within L_LIST = 21 cycles, which the present
       engine does only on a parent with no operation in flight.
   * - Scheduler file size
     - nmt_sched.sv holds about 1,500 lines after its request multiplexer
       (nmt_sched_requests.sv), its sequencer steps (nmt_sched_steps.sv) and
       the event lane (nmt_sched_events.sv, about 740 lines) were split off.
       The dispatch and lane interlocks are the next cut.
   * - Class-key lag storage
     - nmt_vtime keeps D_V + 1 class virtual times of 64 bits per class in
       flops (about 8,700 flops at D_V = 16).
   * - Elaboration time
     - make elab takes about 7 minutes and 10 GB of memory for the reduced
       build and 10 minutes and 11 GB for the full build, measured with the
       machine's eight cores busy with other builds. The loop search of the
       Yosys check pass costs the square of a cell's port width, so the
       row-wide cells of the list engines are cut into 64-bit slices first
       (syn/elab_split.v), and the two builds run one after the other to
       stay within memory. Together with lint and test this is still well
       over the ten minutes aimed at.
   * - Build time of the large testbenches
     - The engine and top-level testbenches are compiled at -O1, because the
       wide rows give generated functions that take several times longer to
       compile at -O2. The pending-set unit testbench is compiled at -O0,
       because its initial block becomes one function of about 650,000 lines
       that took over 20 minutes to compile at -O2 (about 4 minutes at -O0,
       both under load).
   * - Mutant table
     - The table holds 45 rows. The rows whose lines are gone left it and
       their ids are retired (the list heads dv/mutants/mutants.tsv). The
       rebuild of the list engine removed the lines of 18 engine rows, and
       m079 to m085 were drawn once, one per file (seed olist-lanes), over
       the seven new engine files. m080 left the table when the engine's
       stage L was merged into R. m017 and m060 are waived as equivalent,
       with their reasons in dv/mutants/waivers.tsv (neither has an eqy
       proof), and m021 is proved equivalent by eqy in every make mutants
       run. The rows of nmt_ctl and nmt_sched are checked by top-level
       tests. They share one copy of the design, each behind a run-time
       number, so that one top testbench build serves them, and that build
       runs beside the rows with copies of their own. m055 (a remove or
       move that does not take the flow out of its tenant) survived
       test-top-stress-cmd for a cause not looked into, and is checked by
       test-top-move. The drawing script leaves out lines that are evaluated
       only at elaboration (generate conditions and the bodies of functions
       called only from parameters or generate conditions), because a fault
       there changes only a structure's shape. nmt_olist_flat.sv and
       nmt_release_flat.sv are synthesis tops that no testbench builds, and
       no operator applies to a line of nmt_release.sv, so none of the
       three is drawn over. m078 is killed only by
       test-olist-one-sublist-flops, m063 only by the unit test
       test-sched-flush-walk, and m065 only by test-release-front-slew.
   * - Gate-level test
     - Not written. The routed netlist of make pnr has not been simulated
       from unknown state in Icarus.
   * - Full-size synthesis (make synth)
     - Not completed. The flow's synthesis of the whole block at full size
       was stopped after 20 minutes in its check pass on one run, was
       killed out of memory after 17 minutes (10.6 GB) on another while
       unit layouts ran beside it, and was stopped in its coarse
       optimization at 10.1 GB on a third to free memory for other runs,
       so the full-size timing and cell count are not known (Normanton-TM Synthesis and Timing, section 5). The
       target fails until it completes with no negative slack.
   * - Unit layouts (make pnr)
     - Not met. Of the eleven unit layouts, pnr-unit-csr and
       pnr-unit-shaper pass (every net routed, no router DRC violation, no
       negative slack at either corner). pnr-unit-root fails: its 3,741
       input bits need up to 349 ps of hold delay after the clock tree,
       and after 14,651 hold buffers met hold the detailed placement
       failed (DPL-0036). pnr-unit-flowtab fails: the power grid finds no
       channel between the 224 macros with a 2 um halo (PDN-0179), and a
       5 um halo leaves no room for the cells (MPL-0065), and with a 3 um
       halo 3,093 hold violations of up to -834.3 ps remain after the clock
       tree on the flops that take the macros' read data. The detailed
       routing of pnr-unit-weight was killed out of memory at 12.3 GB beside
       other layouts. pnr-unit-olist, -release, -sched, -vtime, -evt and
       -ctl were not run, because their synthesis did not complete or
       failed its timing when the layouts were started, or their size did not fit the machine's memory
       and time beside the others. Figures in Normanton-TM Synthesis and
       Timing, sections 4 and 5.
   * - Scheduler and release list timing margin
     - Met at synthesis with too little margin for a layout. make
       synth-unit-sched gives +132.0 ps from the refill head pointer to the
       flow-list request (38 cells in the cycle the request leaves), and
       make synth-unit-release (the unit without its list engine, 4,096
       flows and 16 tenants) +56.1 ps from the list time of the front to the
       head of the group buffer (58 cells). Neither has been laid out.
       nmt_release synthesizes to 186,298 cells and 13,906 flops, set by
       the package constants of its buffers, history and selector rather
       than by a unit parameter, so a layout of it does not fit the
       machine.
   * - Interface outputs passed to units that do not drive them
     - With the hierarchy kept, as the flow reads the design, nmt_sched
       passes whole client modports of its event, release and root
       interfaces to nmt_sched_requests, which drives none of evq.now,
       evq.event_pop, rel.front_time, rel.front_cycle, rel.time_inc,
       rel.rel_ready and root.class_listed, so the flow's synthesis warns of
       a second driver on each (186 bits). Flattening leaves the one real
       driver, but the warnings hide new ones. make elab reads the design
       flattened and does not see them, nor the port tied to other drivers
       that stopped the flow's synthesis before (the scheduler's tenant
       sigma).
   * - Formal proofs outside CI
     - make formal proves the pool's conservation (unbounded) and the list
       engine's results, loss, order and progress at depths 35 (decision
       port) and 32 (both ports), and runs outside CI. On the rebuilt list
       engine formal-pool passes, and both bounded proofs reached their
       1,800-second limit with no counterexample, formal-olist-dec through
       step 29 of 35 and formal-olist through step 29 of 32, so both are
       undecided and count as failed. Their SVA run on a random stream
       (formal-sim) is in make test and passes. The bounded depths check
       most same-parent request pairs only up to the first response, and
       reach no full parent, split or merge (Normanton-TM Test Plan, section
       11.3).
   * - Coverage
     - Missed, and outside CI. make coverage measures 94.9% of lines and
       88.5% of branches against 90%. Of the 174 branches missed, 137 are
       the remove, move, reweight and flush paths of nmt_sched_cmd.sv, which
       only tests listed above reach, and a failing run writes no coverage
       data. The cover point c_replay_counted is not hit, because no passing
       top-level test makes the list engine replay. The cover points of the
       Normanton-TM Test Plan, section 9, that need cover properties in the
       bound checkers are not collected (section 10 of the test plan lists
       them). The common, event and model unit tests are not measured.
