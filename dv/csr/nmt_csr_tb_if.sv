// ============================================================================
// nmt_csr_tb_if.sv : register file testbench signals
// ============================================================================
interface nmt_csr_tb_if #(
    parameter int unsigned PERF_SOURCES = 3,
    parameter int unsigned ARG_WORDS    = 6,
    parameter int unsigned WEIGHT_SUM_W = 43
) (
    input logic clk
);
  import nmt_pkg::*;

  logic            rst_n;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // AXI4-Lite
  logic                           s_awvalid;
  logic                           s_awready;
  logic        [  AXI_ADDR_W-1:0] s_awaddr;
  logic                           s_wvalid;
  logic                           s_wready;
  logic        [  AXI_DATA_W-1:0] s_wdata;
  logic        [AXI_DATA_W/8-1:0] s_wstrb;
  logic                           s_bvalid;
  logic                           s_bready;
  logic        [             1:0] s_bresp;
  logic                           s_arvalid;
  logic                           s_arready;
  logic        [  AXI_ADDR_W-1:0] s_araddr;
  logic                           s_rvalid;
  logic                           s_rready;
  logic        [  AXI_DATA_W-1:0] s_rdata;
  logic        [             1:0] s_rresp;

  // Unit side
  logic                           enable;
  time_t                          time_now;
  logic        [  TIME_INC_W-1:0] time_inc;
  logic                           time_inc_room;
  logic        [     CLASSES-1:0] class_enable;
  logic        [     CLASSES-1:0] class_shape;
  rate_t                          class_rate          [CLASSES];
  logic        [     BURST_W-1:0] class_burst         [CLASSES];
  logic        [  INFLIGHT_W-1:0] class_inflight_limit[CLASSES];
  logic        [            31:0] class_age_limit     [CLASSES];
  sigma_t                         class_sigma         [CLASSES];
  logic                           cmd_valid;
  logic                           cmd_ready;
  cmd_op_e                        cmd_opcode;
  logic        [ARG_WORDS*32-1:0] cmd_args;
  logic                           result_valid;
  cmd_result_t                    result;
  logic        [            31:0] result_time;
  logic                           init_done;
  logic        [     CLASSES-1:0] class_xoff;
  logic        [     CLASSES-1:0] class_alarm;
  logic        [WEIGHT_SUM_W-1:0] class_weight_sum    [CLASSES];
  logic        [       ERR_W-1:0] error_event;
  logic                           grant;
  class_id_t                      grant_class;
  len_t                           grant_len;
  logic        [PERF_SOURCES-1:0] replay;
  logic        [PERF_SOURCES-1:0] bank_stall;
  logic                           event_dropped;
  logic                           command_refused;
  logic                           hazard_stall;
  logic                           decision_wait;
  logic                           pending_full;
  logic                           command_slot;
  logic                           irq;

endinterface
