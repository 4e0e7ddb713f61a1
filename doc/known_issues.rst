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
