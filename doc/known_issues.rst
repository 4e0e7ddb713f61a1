===========================
Normanton-TM Known Issues
===========================

1. Open items
=============

The following table lists every feature not yet built, every test that
fails on the current design and every target not met. Each test named here
runs in make test and is reported there without failing the run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Decision rate
     - Missed. nmt_sched applies commands, refill outcomes, releases, event
       jobs and decisions one at a time in the order of specification section
       7.2, which makes it exact by construction but slow. make rate-top
       measures 0.0148 grants per slot in the uniform variant, 0.0147 with
       one tenant holding class 0 and 0.0147 with one weight-dominant tenant,
       against one grant per slot. The decision pipeline of architecture
       section 4.4 is not built: decisions do not overlap, the class pending
       set is not carried by the class PUSH_DEQ (refilled tenants are listed
       by plain PUSHes ahead of the decision), and a new backlog costs the
       sequencer about 22 cycles, so the initial burst of 4,096 first events
       of make rate-top lasts until about cycle 214,500.
   * - Release bound
     - Missed. A paced flow or shaped tenant is decided 20 to 330 cycles after
       the bound of specification section 6.11 (about 13 cycles after its
       visibility cycle with k = 0), because the serial sequencer takes about
       50 cycles from a release to the decision that grants it and more while
       other inputs wait. test-top-pace-alone, test-top-pace-idle,
       test-top-shape-range, test-top-shape-long, test-top-release-wrap,
       test-top-pace-random, test-top-reset-traffic-paced and rate-top-paced
       fail on this check alone, and their grants match the model. A tenant
       shaped at 400 Gb/s reaches about 96 Gb/s at the reset increment in
       test-top-shape-range, limited by the decision rate.
   * - test-top-visibility
     - Fails on one check. An event that starts a new backlog and becomes
       visible in the cycle of a decision or one cycle before it is never
       reached, because the block then issues the decision 50 to 56 cycles
       after the event's visibility cycle. Offsets 1, 2, 3 and 7 are reached,
       and the other parts (add flow against an event at -1, 0 and 1, an event
       during a refill, an event at a refill outcome, the post-grant event of a
       deferred tenant) pass. Every grant matches the model.
   * - Release times of lagging jobs
     - The sequencer may apply an input long after its logical cycle, and the
       release routes need the time base of that cycle. The last 2,048
       cycles are kept, and an older cycle's time is counted back from the
       present with the time increment, which is exact only while the
       increment has not changed since that cycle. A slew of the increment
       during a lag of more than 2,048 cycles can therefore place a release
       time wrongly. An assertion bounds the lag at 2^24 cycles.
   * - Commands not built
     - CMD_REMOVE_FLOW, CMD_MOVE_FLOW, CMD_SET_FLOW_WEIGHT, CMD_SET_FLOW_RATE,
       CMD_SET_TENANT_WEIGHT, CMD_SET_TENANT_RATE and CMD_FLUSH_TENANT run
       every check of specification section 5.3, and when they would pass
       them they complete with CMD_ERR_OPCODE and change nothing. A
       configure tenant that changes a configured tenant's class stops the
       simulation on an assertion, because the class rebase is not built.
       The withdrawal, move and flush cases of the design review (R12, R15,
       R16, R19, R27) are therefore not exercised, and test-top-equal-ranks-cmd
       fails on its reweight and move while its built part,
       test-top-equal-ranks, passes.
   * - test-top-cmd-states, test-top-withdraw, test-top-move, test-top-flush
     - Fail at their first remove, move or flush, which completes with
       CMD_ERR_OPCODE where the specification gives CMD_OK (commands not
       built). Their later parts, written from the specification, are not
       yet checked against the design.
   * - test-top-errors, test-top-starvation
     - Fail on the starvation alarm. The alarm of a class made eligible by an
       event rises 45 to 73 cycles late, because the alarm counts from the
       cycle in which the sequencer lists the tenant, which lags the event's
       visibility cycle. A class made eligible by the end of its pause
       alarms on time. The event error bits are on time.
   * - test-release-engine-group, test-release-engine-tenant
     - Fail. With the list engine RTL, releases of a burst of one group (1,024
       flows, or 64 tenants, due in one ns) fall behind their visibility
       cycles after the 16 buffered entries, because the engine accepts
       requests on one parent at about 0.03 to 0.05 per cycle and the unit
       needs a DEQ_HEAD answered within 26 cycles. The same bursts pass on the
       engine model (test-release-group, test-release-tenant). The release
       order is never wrong, only late.
   * - Release list timing and size
     - Not measured. make synth-unit-release (the unit without the list
       engine, reduced size) did not finish in this landing. The push path
       starts at the input ports and may not fit one 425 MHz cycle, and the
       group buffers are estimated at about 110,000 flops at the full size.
   * - List engine rate
     - Missed. Operations on one parent still run one at a time, about 21
       cycles apart (make rate-olist): 0.031 operations per cycle for the
       mixed-weight stream and 0.048 for the clamp-heavy stream on one parent
       against 0.5, and 0.383 over 64 parents against 1.0. The pipeline of
       the Normanton-TM Ordered-List Engine specification, section 6, with
       descriptor forwarding, dirty sublists, compare lanes, kept minimums,
       sorted key arrays and fix-up operations, is described but not built
       (section 7 lists it by mechanism). Three faults found by review of that
       description (an EXTRACT three slots after a move, the lane budget of
       the class stream and a third clean row in one PUSH_DEQ) are still
       open in it.
   * - List engine size
     - Missed after two attempts. The reduced flow-list instance synthesizes
       to 525,297 cells with 66,799 flip-flops and 352 RAM macros
       (synth-unit-olist, second attempt; its timing report did not finish)
       against 250,000 cells. The first attempt gave 656,890 cells with worst
       slack +62.8 ps, and the engine before this work 770,304 cells. The
       pushed-id bits that let EXTRACT answer ABSENT for an id never pushed
       are one flop per id, 65,536 in the full flow list.
   * - List engine latency and the root
     - The engine specification allows a response up to 256 cycles after
       its request, but the root takes a decision's length N_VIS - 2 cycles
       after the decision, and the tenant list answers in about 21 cycles.
       The margin is checked by an assertion in the root checker. The
       scheduler also relies on an idle engine accepting the class request
       in its decision cycle, which the engine specification does not
       promise; an assertion checks it.
   * - Fairness with intermittent queues
     - The model-only random test (test-model-random) found 2 of 40 seeds in
       which a flow led its fluid share by up to 675 bytes more than one
       maximum frame, with mixed weights and queues that empty and refill.
       The three seeds in make test pass. Whether the deferral rule of
       specification section 6.5 holds the bound in every case has not been
       settled.
   * - Scheduler file size
     - nmt_sched.sv holds about 1,200 lines and is not yet split.
   * - Class-key lag storage
     - nmt_vtime keeps D_V + 1 class virtual times of 64 bits per class in
       flops (about 8,700 flops at D_V = 16).
   * - Build time of the large testbenches
     - The engine and top-level testbenches are compiled at -O1, because the
       wide rows give generated functions that take several times longer to
       compile at -O2.
   * - Mutant table
     - The table holds 29 rows. Rows m002, m006, m036 and m038 left it because
       their lines are gone. The shares of nmt_sched, nmt_evt and nmt_ctl are
       not yet in the table, because their only tests are top-level tests,
       and a top-level mutant run rebuilds the whole top testbench.
       m011 and m017 are waived as equivalent, with reasons in
       dv/mutants/waivers.tsv, and m021 is proved equivalent by eqy in every
       make mutants run. The waiver of m011 was written for the engine before
       its stages were reworked, and its reason has not been checked again
       against the new stages.
   * - Gate-level test
     - Not written. The routed netlist of make pnr has not been simulated
       from unknown state in Icarus.
   * - Layout of the main path
     - make pnr has not been run on a build that holds the main path.
   * - Formal and coverage
     - Not yet in the flow. The list invariants are checked by concurrent
       assertions in simulation only, and no SymbiYosys proof or coverage
       target exists.
