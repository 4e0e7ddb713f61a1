// ============================================================================
// nmt_csr_tb.sv : register file unit testbench
// ============================================================================
`timescale 1ns / 1ps

module nmt_csr_tb
  import nmt_pkg::*;
#(
    parameter int unsigned PERF_SOURCES = 3
);

  localparam int unsigned ARG_WORDS = 6;
  localparam int unsigned WEIGHT_SUM_W = 43;

  // --------------------------------------------------------------------------
  // Register map, as given in the register section of the block datasheet
  // --------------------------------------------------------------------------
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_VERSION = 12'h004;
  localparam logic [11:0] A_BUILD = 12'h008;
  localparam logic [11:0] A_CTRL = 12'h010;
  localparam logic [11:0] A_STATUS = 12'h014;
  localparam logic [11:0] A_TIME_INC = 12'h020;
  localparam logic [11:0] A_TIME_LO = 12'h024;
  localparam logic [11:0] A_TIME_MID = 12'h028;
  localparam logic [11:0] A_TIME_HI = 12'h02C;
  localparam logic [11:0] A_ERR_STATUS = 12'h030;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h034;
  localparam logic [11:0] A_CMD_ARG0 = 12'h040;
  localparam logic [11:0] A_CMD_DOORBELL = 12'h058;
  localparam logic [11:0] A_CMD_RESULT = 12'h05C;
  localparam logic [11:0] A_CMD_RESULT_TIME = 12'h060;
  localparam logic [11:0] A_CLASS_BASE = 12'h100;
  localparam logic [11:0] A_CLASS_STRIDE = 12'h020;
  localparam logic [11:0] O_CLASS_CTRL = 12'h000;
  localparam logic [11:0] O_CLASS_RATE = 12'h004;
  localparam logic [11:0] O_CLASS_BURST = 12'h008;
  localparam logic [11:0] O_CLASS_INFLIGHT = 12'h00C;
  localparam logic [11:0] O_CLASS_AGE = 12'h010;
  localparam logic [11:0] O_CLASS_SIGMA = 12'h014;
  localparam logic [11:0] O_CLASS_STATUS = 12'h018;
  localparam logic [11:0] A_CNT_GRANTS = 12'h200;
  localparam logic [11:0] A_CNT_REPLAYS = 12'h204;
  localparam logic [11:0] A_CNT_BANK_STALLS = 12'h208;
  localparam logic [11:0] A_CNT_DROPPED = 12'h20C;
  localparam logic [11:0] A_CNT_REFUSED = 12'h210;
  localparam logic [11:0] A_CNT_HAZARD_STALLS = 12'h214;
  localparam logic [11:0] A_CNT_DECISION_WAITS = 12'h218;
  localparam logic [11:0] A_CNT_PENDING_FULL = 12'h21C;
  localparam logic [11:0] A_CNT_COMMAND_SLOTS = 12'h240;
  localparam logic [11:0] A_CNT_BYTES = 12'h220;

  localparam logic [31:0] ID_VALUE = 32'h4E4D_5400;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
`ifdef NMT_REDUCED
  localparam logic [31:0] BUILD_VALUE = 32'h0008_060C;
`else
  localparam logic [31:0] BUILD_VALUE = 32'h0008_0A10;
`endif
  localparam logic [31:0] TIME_INC_RESET = 32'h0002_5A5A;
  localparam logic [31:0] ERR_MASK = 32'h0000_007F;
  localparam int QUEUE_DEPTH = 8;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;

  // --------------------------------------------------------------------------
  // Clock and device
  // --------------------------------------------------------------------------
  logic clk;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  nmt_csr_tb_if #(
      .PERF_SOURCES(PERF_SOURCES),
      .ARG_WORDS   (ARG_WORDS),
      .WEIGHT_SUM_W(WEIGHT_SUM_W)
  ) tb (
      .clk(clk)
  );

  nmt_csr_harness #(
      .PERF_SOURCES(PERF_SOURCES),
      .ARG_WORDS   (ARG_WORDS),
      .WEIGHT_SUM_W(WEIGHT_SUM_W)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (tb.rst_n),
      .s_axil_awvalid      (tb.s_awvalid),
      .s_axil_awready      (tb.s_awready),
      .s_axil_awaddr       (tb.s_awaddr),
      .s_axil_awprot       (3'b000),
      .s_axil_wvalid       (tb.s_wvalid),
      .s_axil_wready       (tb.s_wready),
      .s_axil_wdata        (tb.s_wdata),
      .s_axil_wstrb        (tb.s_wstrb),
      .s_axil_bvalid       (tb.s_bvalid),
      .s_axil_bready       (tb.s_bready),
      .s_axil_bresp        (tb.s_bresp),
      .s_axil_arvalid      (tb.s_arvalid),
      .s_axil_arready      (tb.s_arready),
      .s_axil_araddr       (tb.s_araddr),
      .s_axil_arprot       (3'b000),
      .s_axil_rvalid       (tb.s_rvalid),
      .s_axil_rready       (tb.s_rready),
      .s_axil_rdata        (tb.s_rdata),
      .s_axil_rresp        (tb.s_rresp),
      .enable              (tb.enable),
      .time_now            (tb.time_now),
      .time_inc            (tb.time_inc),
      .time_inc_room       (tb.time_inc_room),
      .class_enable        (tb.class_enable),
      .class_shape         (tb.class_shape),
      .class_rate          (tb.class_rate),
      .class_burst         (tb.class_burst),
      .class_inflight_limit(tb.class_inflight_limit),
      .class_age_limit     (tb.class_age_limit),
      .class_sigma         (tb.class_sigma),
      .cmd_valid           (tb.cmd_valid),
      .cmd_ready           (tb.cmd_ready),
      .cmd_opcode          (tb.cmd_opcode),
      .cmd_args            (tb.cmd_args),
      .result_valid        (tb.result_valid),
      .result              (tb.result),
      .result_time         (tb.result_time),
      .init_done           (tb.init_done),
      .class_xoff          (tb.class_xoff),
      .class_alarm         (tb.class_alarm),
      .class_weight_sum    (tb.class_weight_sum),
      .error_event         (tb.error_event),
      .grant               (tb.grant),
      .grant_class         (tb.grant_class),
      .grant_len           (tb.grant_len),
      .replay              (tb.replay),
      .bank_stall          (tb.bank_stall),
      .event_dropped       (tb.event_dropped),
      .command_refused     (tb.command_refused),
      .hazard_stall        (tb.hazard_stall),
      .decision_wait       (tb.decision_wait),
      .pending_full        (tb.pending_full),
      .command_slot        (tb.command_slot),
      .irq                 (tb.irq)
  );


  // --------------------------------------------------------------------------
  // Environment and tests
  // --------------------------------------------------------------------------
  `include "nmt_csr_tb_env.svh"

  initial begin
    wait (tb.cycle == WATCHDOG_CYCLES);
    $fatal(1, "watchdog: %0d cycles without finishing", WATCHDOG_CYCLES);
  end

  initial begin
    nmt_csr_env env;
    int         seed;
    string      only;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", only)) begin
      only = "all";
    end

    tb.s_awvalid       = 1'b0;
    tb.s_wvalid        = 1'b0;
    tb.s_bready        = 1'b0;
    tb.s_arvalid       = 1'b0;
    tb.s_rready        = 1'b0;
    tb.init_done       = 1'b0;
    tb.class_xoff      = '0;
    tb.class_alarm     = '0;
    tb.error_event     = '0;
    tb.grant           = 1'b0;
    tb.grant_class     = '0;
    tb.grant_len       = '0;
    tb.replay          = '0;
    tb.bank_stall      = '0;
    tb.event_dropped   = 1'b0;
    tb.command_refused = 1'b0;
    tb.hazard_stall    = 1'b0;
    tb.decision_wait   = 1'b0;
    tb.pending_full    = 1'b0;
    tb.command_slot    = 1'b0;
    tb.time_inc_room   = 1'b1;
    tb.cmd_ready       = 1'b0;
    tb.result_valid    = 1'b0;
    foreach (tb.class_weight_sum[c]) tb.class_weight_sum[c] = '0;
    tb.rst_n = 1'b0;

    env      = new(tb);
    env.start();
    env.wait_cycles(4);
    tb.rst_n = 1'b1;

    env.run_all(only);

    $display("nmt_csr_tb seed %0d: %0d of %0d tests passed, %0d checks", seed, env.passed_tests,
             env.TEST_COUNT, env.checks);
    if (env.failures != 0) begin
      $fatal(1, "nmt_csr_tb seed %0d: FAIL, %0d errors", seed, env.failures);
    end
    $display("nmt_csr_tb seed %0d: PASS", seed);
    $finish;
  end

endmodule
