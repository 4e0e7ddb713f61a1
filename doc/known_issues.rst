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
