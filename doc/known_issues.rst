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
     - Missed. nmt_sched applies the inputs and decisions one at a time in
       the order of specification section 7.2, which makes it exact by
       construction but issues about one decision every 126 cycles (0.016
       grants per slot, measured by test-top-heavy-tenant with 32 backlogged
       tenants in one class) against one per slot. The decision pipeline of
       architecture section 4.4 is not built: decisions do not overlap, a
       refill does not run beside later decisions, the class pending set is
       not carried by the class PUSH_DEQ (refilled tenants are listed by
       plain PUSHes ahead of the decision), and events are not classified
       ahead of their visibility cycle. One attempt at overlapping refills
       was written but not verified and did not land.
   * - Event bursts hold decisions
     - A decision is issued only when every input visible before it has been
       applied. A new backlog costs the sequencer 12 to 20 cycles, so a burst
       of one event per cycle for hundreds of flows fills the event queue,
       holds evt_ready low and holds every decision until the burst is
       applied (about 50,000 to 80,000 cycles for 4,096 flows). rate-top
       therefore issues no grant in its 20,000-cycle window in any of its
       three variants, and each variant fails on its own check that the
       window holds a grant.
   * - Event errors after the visibility cycle
     - The error bit and CNT_DROPPED of a dropped event change when the
       sequencer applies the event, which is later than its visibility cycle
       (specification section 3.2) whenever a decision or refill is in
       progress. test-top-events shows it for a post-grant event with a bad
       length.
   * - test-top-reset-traffic
     - Fails on checks of its own: it expects CMD_OK for flow adds that break
       the sigma rule (the block answers CMD_ERR_SIGMA), a full 32-bit read
       back of a register with reserved bits, and a granted flow still
       waiting for its post-grant event at the reset, which the slow decision
       rate does not produce. The scoreboard found no grant that differs from
       the model. The test's configuration and expectations are to be
       corrected.
   * - test-top-visibility
     - Fails. The serial scheduler never issued a decision in the cycles
       needed to place an event one cycle before, in and after a decision, or
       an add-flow effect just after an event, so the test's required offsets
       are not reached, and one of its own expectations of a refill outcome
       differs from the observed grant while the scoreboard, checking every
       grant against the model, found no mismatch. Not yet reduced.
   * - Release list in the decision path
     - nmt_release is built with its group buffers and two-stage selector and
       passes its unit tests on a model of the list engine that keeps the
       engine specification (the test-release targets), but it is not yet instanced in
       nmt_top. Paced flows and shaped tenants are therefore not scheduled:
       the pacing time is not advanced at a grant, the token bucket is not
       filled at a tenant activation, and a paced flow that is not due or a
       tenant with negative tokens stops the simulation on an assertion. The
       top-level tests run with pacing and shaping off.
   * - Commands not built
     - CMD_REMOVE_FLOW, CMD_MOVE_FLOW, CMD_SET_FLOW_WEIGHT, CMD_SET_FLOW_RATE,
       CMD_SET_TENANT_WEIGHT, CMD_SET_TENANT_RATE and CMD_FLUSH_TENANT run
       every check of specification section 5.3, and when they would pass
       them they complete with CMD_ERR_OPCODE and change nothing. A
       configure tenant that changes a configured tenant's class stops the
       simulation on an assertion, because the class rebase is not built.
       The withdrawal, move and flush cases of the design review (R12, R15,
       R16, R19, R27) are therefore not exercised.
   * - test-top-cmd-states, test-top-withdraw, test-top-move, test-top-flush
     - Fail at their first remove, move or flush, which completes with
       CMD_ERR_OPCODE where the specification gives CMD_OK (commands not
       built). Their later parts, written from the specification, are not
       yet checked against the design.
   * - test-top-cmd-pacing
     - Fails. Adding a paced flow stops the simulation on the scheduler
       checker's assertion, because pacing needs the release list.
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
