// ============================================================================
// nmt_tb_pkg.sv : top-level testbench classes and tests
// ============================================================================
package nmt_tb_pkg;
  import nmt_pkg::*;

  // --------------------------------------------------------------------------
  // Harness
  // --------------------------------------------------------------------------
  `include "nmt_tb_types.svh"
  `include "nmt_tb_log.svh"
  `include "nmt_tb_rng.svh"
  `include "nmt_tb_regs.svh"
  `include "nmt_tb_watchdog.svh"
  `include "nmt_tb_scoreboard.svh"
  `include "nmt_tb_axil_master.svh"
  `include "nmt_tb_qm_model.svh"
  `include "nmt_tb_dma_model.svh"
  `include "nmt_tb_grant_monitor.svh"
  `include "nmt_tb_pause_driver.svh"
  `include "nmt_tb_env.svh"

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  `include "nmt_test_base.svh"
  `include "nmt_test_list.svh"

endpackage
