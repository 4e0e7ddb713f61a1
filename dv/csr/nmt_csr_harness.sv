// ============================================================================
// nmt_csr_harness.sv : nmt_csr with flat ports for unit lint and test
// ============================================================================
module nmt_csr_harness
  import nmt_pkg::*;
#(
    parameter int unsigned PERF_SOURCES = 3,
    parameter int unsigned ARG_WORDS    = 6,
    parameter int unsigned WEIGHT_SUM_W = 43
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite
    input  logic                    s_axil_awvalid,
    output logic                    s_axil_awready,
    input  logic [  AXI_ADDR_W-1:0] s_axil_awaddr,
    input  logic [             2:0] s_axil_awprot,
    input  logic                    s_axil_wvalid,
    output logic                    s_axil_wready,
    input  logic [  AXI_DATA_W-1:0] s_axil_wdata,
    input  logic [AXI_DATA_W/8-1:0] s_axil_wstrb,
    output logic                    s_axil_bvalid,
    input  logic                    s_axil_bready,
    output logic [             1:0] s_axil_bresp,
    input  logic                    s_axil_arvalid,
    output logic                    s_axil_arready,
    input  logic [  AXI_ADDR_W-1:0] s_axil_araddr,
    input  logic [             2:0] s_axil_arprot,
    output logic                    s_axil_rvalid,
    input  logic                    s_axil_rready,
    output logic [  AXI_DATA_W-1:0] s_axil_rdata,
    output logic [             1:0] s_axil_rresp,

    // Configuration
    output logic                    enable,
    output time_t                   time_now,
    output logic   [TIME_INC_W-1:0] time_inc,
    input  logic                    time_inc_room,
    output logic   [   CLASSES-1:0] class_enable,
    output logic   [   CLASSES-1:0] class_shape,
    output rate_t                   class_rate          [CLASSES],
    output logic   [   BURST_W-1:0] class_burst         [CLASSES],
    output logic   [INFLIGHT_W-1:0] class_inflight_limit[CLASSES],
    output logic   [          31:0] class_age_limit     [CLASSES],
    output sigma_t                  class_sigma         [CLASSES],

    // Commands and results
    output logic                           cmd_valid,
    input  logic                           cmd_ready,
    output cmd_op_e                        cmd_opcode,
    output logic        [ARG_WORDS*32-1:0] cmd_args,
    input  logic                           result_valid,
    input  cmd_result_t                    result,
    input  logic        [            31:0] result_time,

    // Status, errors and counter events
    input logic                         init_done,
    input logic      [     CLASSES-1:0] class_xoff,
    input logic      [     CLASSES-1:0] class_alarm,
    input logic      [WEIGHT_SUM_W-1:0] class_weight_sum[CLASSES],
    input logic      [       ERR_W-1:0] error_event,
    input logic                         grant,
    input class_id_t                    grant_class,
    input len_t                         grant_len,
    input logic      [PERF_SOURCES-1:0] replay,
    input logic      [PERF_SOURCES-1:0] bank_stall,
    input logic                         event_dropped,
    input logic                         command_refused,
    input logic                         hazard_stall,
    input logic                         decision_wait,
    input logic                         pending_full,
    input logic                         command_slot,

    output logic irq
);

  nmt_axil_if axil ();

  nmt_csr_if #(
      .PERF_SOURCES(PERF_SOURCES),
      .ARG_WORDS   (ARG_WORDS),
      .WEIGHT_SUM_W(WEIGHT_SUM_W)
  ) csr ();

  // --------------------------------------------------------------------------
  // AXI4-Lite
  // --------------------------------------------------------------------------
  assign axil.awvalid         = s_axil_awvalid;
  assign axil.awaddr          = s_axil_awaddr;
  assign axil.awprot          = s_axil_awprot;
  assign axil.wvalid          = s_axil_wvalid;
  assign axil.wdata           = s_axil_wdata;
  assign axil.wstrb           = s_axil_wstrb;
  assign axil.bready          = s_axil_bready;
  assign axil.arvalid         = s_axil_arvalid;
  assign axil.araddr          = s_axil_araddr;
  assign axil.arprot          = s_axil_arprot;
  assign axil.rready          = s_axil_rready;
  assign s_axil_awready       = axil.awready;
  assign s_axil_wready        = axil.wready;
  assign s_axil_bvalid        = axil.bvalid;
  assign s_axil_bresp         = axil.bresp;
  assign s_axil_arready       = axil.arready;
  assign s_axil_rvalid        = axil.rvalid;
  assign s_axil_rdata         = axil.rdata;
  assign s_axil_rresp         = axil.rresp;

  // --------------------------------------------------------------------------
  // Unit side
  // --------------------------------------------------------------------------
  assign enable               = csr.enable;
  assign time_now             = csr.time_now;
  assign time_inc             = csr.time_inc;
  assign csr.time_inc_room    = time_inc_room;
  assign class_enable         = csr.class_enable;
  assign class_shape          = csr.class_shape;
  assign class_rate           = csr.class_rate;
  assign class_burst          = csr.class_burst;
  assign class_inflight_limit = csr.class_inflight_limit;
  assign class_age_limit      = csr.class_age_limit;
  assign class_sigma          = csr.class_sigma;
  assign cmd_valid            = csr.cmd_valid;
  assign cmd_opcode           = csr.cmd_opcode;
  assign cmd_args             = csr.cmd_args;
  assign csr.cmd_ready        = cmd_ready;
  assign csr.result_valid     = result_valid;
  assign csr.result           = result;
  assign csr.result_time      = result_time;
  assign csr.class_weight_sum = class_weight_sum;
  assign csr.init_done        = init_done;
  assign csr.class_xoff       = class_xoff;
  assign csr.class_alarm      = class_alarm;
  assign csr.error_event      = error_event;
  assign csr.grant            = grant;
  assign csr.grant_class      = grant_class;
  assign csr.grant_len        = grant_len;
  assign csr.replay           = replay;
  assign csr.bank_stall       = bank_stall;
  assign csr.event_dropped    = event_dropped;
  assign csr.command_refused  = command_refused;
  assign csr.hazard_stall     = hazard_stall;
  assign csr.decision_wait    = decision_wait;
  assign csr.pending_full     = pending_full;
  assign csr.command_slot     = command_slot;

  nmt_csr #(
      .PERF_SOURCES(PERF_SOURCES),
      .ARG_WORDS   (ARG_WORDS),
      .WEIGHT_SUM_W(WEIGHT_SUM_W)
  ) u_csr (
      .clk  (clk),
      .rst_n(rst_n),
      .axil (axil),
      .csr  (csr),
      .irq  (irq)
  );

endmodule
