// ============================================================================
// nmt_top_tb.sv : top-level testbench around nmt_top
// ============================================================================
module nmt_top_tb;
  import nmt_pkg::*;
  import nmt_tb_pkg::*;

  // --------------------------------------------------------------------------
  // Clock
  // --------------------------------------------------------------------------
  logic clk;

  initial clk = 1'b0;
  always begin
    #(CLK_HIGH_PS) clk = 1'b1;
    #(CLK_PERIOD_PS - CLK_HIGH_PS) clk = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Interfaces
  // --------------------------------------------------------------------------
  nmt_tb_sys_if sys (.clk(clk));

  nmt_tb_axil_if axil (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );

  nmt_tb_evt_if evt (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );

  nmt_tb_gnt_if gnt (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );

  nmt_tb_cpl_if cpl (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  nmt_top u_dut (
      .clk           (clk),
      .rst_n         (sys.rst_n),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_awaddr (axil.awaddr),
      .s_axil_awprot (axil.awprot),
      .s_axil_wvalid (axil.wvalid),
      .s_axil_wready (axil.wready),
      .s_axil_wdata  (axil.wdata),
      .s_axil_wstrb  (axil.wstrb),
      .s_axil_bvalid (axil.bvalid),
      .s_axil_bready (axil.bready),
      .s_axil_bresp  (axil.bresp),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_araddr (axil.araddr),
      .s_axil_arprot (axil.arprot),
      .s_axil_rvalid (axil.rvalid),
      .s_axil_rready (axil.rready),
      .s_axil_rdata  (axil.rdata),
      .s_axil_rresp  (axil.rresp),
      .evt_valid     (evt.valid),
      .evt_ready     (evt.ready),
      .evt_flow      (evt.flow),
      .evt_len       (evt.len),
      .evt_flags     (evt.flags),
      .gnt_valid     (gnt.valid),
      .gnt_ready     (gnt.ready),
      .gnt_flow      (gnt.flow),
      .gnt_class     (gnt.cls),
      .gnt_len       (gnt.len),
      .gnt_time      (gnt.time_ns),
      .cpl_valid     (cpl.valid),
      .cpl_ready     (cpl.ready),
      .cpl_class     (cpl.cls),
      .cpl_bytes     (cpl.bytes),
      .xoff          (sys.xoff),
      .irq           (sys.irq)
  );

  bind nmt_top nmt_top_port_chk u_port_chk (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .evt_valid     (evt_valid),
      .evt_ready     (evt_ready),
      .evt_flow      (evt_flow),
      .evt_len       (evt_len),
      .evt_flags     (evt_flags),
      .gnt_valid     (gnt_valid),
      .gnt_ready     (gnt_ready),
      .gnt_flow      (gnt_flow),
      .gnt_class     (gnt_class),
      .gnt_len       (gnt_len),
      .gnt_time      (gnt_time),
      .cpl_valid     (cpl_valid),
      .cpl_ready     (cpl_ready),
      .cpl_class     (cpl_class),
      .cpl_bytes     (cpl_bytes),
      .irq           (irq)
  );

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  initial begin
    nmt_tb_env       env;
    nmt_test_base    test;
    string           test_name;
    string           seed_name;
    longint unsigned max_cycles;

    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "default";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    nmt_tb_log::test_name = test_name;
    nmt_tb_log::seed_name = seed_name;

    env                   = new(sys, axil, evt, gnt, cpl, seed_name, max_cycles);
    env.idle();
    test = nmt_test_create(test_name, env);
    if (test == null) nmt_tb_log::abort($sformatf("unknown test '%s'", test_name));

    nmt_tb_log::info(
        $sformatf("test %s, seed %s, %0d flows, %0d tenants", test_name, seed_name, FLOWS, TENANTS
        ));
    env.start();
    test.body();
    env.scoreboard.bound_report();
    nmt_tb_log::finish();
  end

endmodule
