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
   * - Main path (nmt_flowtab, nmt_vtime, nmt_shaper, nmt_release, nmt_root,
       nmt_sched, nmt_evt, nmt_ctl)
     - Not built yet. Until these units exist, evt_ready and cpl_ready stay
       low, gnt_valid stays low and commands are not executed.
   * - Fairness bound for a dominant flow
     - A flow in service cannot be chosen as its tenant's next committed head
       (specification section 6.13). A flow that holds more than half of the
       weight of its tenant's backlogged flows therefore falls behind its
       fluid fair share without bound, against the requirement of one
       maximum frame. The reference model fed to the fluid-share checker
       shows this for weights 1:2 in a run outside the test suite. Meeting
       the bound needs the next head length before the post-grant event, or
       a tenant that waits for that event, and neither is in the
       architecture.
   * - test-top-walk-end
     - Fails. An event and a completion offered from inside reset must be
       taken in the first cycle after the initialization walk and set their
       errors. The event and completion ports stay closed until the main
       path is built.
   * - test-top-cmdq
     - Fails. No command result is ever posted, because commands are queued
       but not executed until nmt_ctl is built. The queue levels, sequence
       numbers and doorbell strobes pass.
   * - Initialization walk
     - The walk of the flow and tenant state belongs to units not yet in the
       top, so the top reports the walk finished in the first cycle after
       reset. The rule that commands queued during the walk start only after
       it is therefore not exercised.
   * - List engine rate on one parent
     - Missed. Requests on a parent with an operation in flight wait for its
       write-back, so back-to-back requests on one parent are accepted at
       0.045 per cycle and requests spread over 64 parents at 0.39 per cycle
       (rate-olist), against one per cycle in the engine specification and
       one decision per slot in the block specification. Descriptor and
       sublist forwarding with speculative choice and replay are not built,
       so perf_replay stays zero.
   * - List engine timing
     - Not yet measured. The edit stage (a 64-way row mux and shift), the
       plan stage (32-way slot muxes) and the 1,024-way parent interlock
       lookup may not fit one 425 MHz cycle.
   * - List engine build time
     - The unit testbench of the engine is compiled at -O1, because its wide
       rows give generated functions that take several times longer to
       compile at -O2.
   * - Location table after reset
     - The location table of the engine is not cleared by the
       initialization walk. A stale location still gives ABSENT after the
       row check, but in a four-state or gate-level simulation an EXTRACT of
       an id not pushed since reset reads an unknown location.
   * - Release list in the decision path
     - nmt_release is built with its group buffers and two-stage selector and
       passes its unit tests on a model of the list engine that keeps the
       engine specification (test-release-*), but it is not yet instanced in
       nmt_top. Paced flows and shaped tenants are therefore not scheduled,
       and the top-level tests run with pacing and shaping off.
   * - test-release-engine-group, test-release-engine-tenant
     - Fail. With the list engine RTL, releases of a burst of one group (1,024
       flows, or 64 tenants, due in one ns) fall behind their visibility
       cycles after the 16 buffered entries, because the engine accepts
       requests on one parent at about 0.045 per cycle and the unit needs a
       DEQ_HEAD answered within 26 cycles. The same bursts pass on the engine
       model (test-release-group, test-release-tenant). The release order is
       never wrong, only late.
   * - Class-key lag storage
     - nmt_vtime keeps D_V + 1 class virtual times of 64 bits per class in
       flops (about 8,700 flops at D_V = 16).
   * - List engine size
     - The reduced flow-list instance synthesizes to 770,304 cells with
       122,964 flip-flops (synth-unit-olist), mostly pipeline copies of whole
       descriptor and sublist rows. With three instances the reduced build
       would pass a million cells, so pnr-unit-olist is not run and make pnr
       cannot yet hold the engine.
   * - List engine ready outputs
     - dec_ready, mnt_ready and the performance outputs are combinational
       from the request parent through about 20 cells (synth-unit-olist).
       They meet timing in the unit build but will add to the requester's
       path at the top.
   * - Gate-level test
     - Not written. The routed netlist of make pnr has not been simulated
       from unknown state in Icarus.
   * - Formal and coverage
     - Not yet in the flow. The list invariants are checked by concurrent
       assertions in simulation only, and no SymbiYosys proof or coverage
       target exists.
   * - Mutant m011 and m017
     - Waived as equivalent, with reasons in dv/mutants/waivers.tsv. m021 is
       proved equivalent by eqy in every make mutants run.
