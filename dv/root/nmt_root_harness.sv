// ============================================================================
// nmt_root_harness.sv : nmt_root with flat ports for unit lint and test
// ============================================================================
module nmt_root_harness
  import nmt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register values as written
    input logic                   enable,
    input logic  [   CLASSES-1:0] class_enable,
    input logic  [   CLASSES-1:0] class_shape,
    input rate_t                  class_rate          [CLASSES],
    input logic  [   BURST_W-1:0] class_burst         [CLASSES],
    input logic  [INFLIGHT_W-1:0] class_inflight_limit[CLASSES],
    input logic  [TIME_INC_W-1:0] time_inc,

    // Pause after the synchronizer and as seen
    input  logic [CLASSES-1:0] xoff_sync,
    output logic [CLASSES-1:0] xoff_seen,
    output logic               cpl_underflow,

    // Scheduler side
    input  logic      [CLASSES-1:0] class_listed,
    output logic      [CLASSES-1:0] class_open,
    output logic      [CLASSES-1:0] class_ready,
    output logic                    take_valid,
    output class_id_t               take_class,
    input  logic                    dec_valid,
    input  logic                    charge_valid,
    input  len_t                    charge_len,

    // Completions
    input logic                        cpl_valid,
    input class_id_t                   cpl_class,
    input logic      [CPL_BYTES_W-1:0] cpl_bytes
);

  nmt_root_if root_bus ();

  assign root_bus.enable               = enable;
  assign root_bus.class_enable         = class_enable;
  assign root_bus.class_shape          = class_shape;
  assign root_bus.class_rate           = class_rate;
  assign root_bus.class_burst          = class_burst;
  assign root_bus.class_inflight_limit = class_inflight_limit;
  assign root_bus.time_inc             = time_inc;
  assign root_bus.xoff_sync            = xoff_sync;
  assign root_bus.class_listed         = class_listed;
  assign root_bus.dec_valid            = dec_valid;
  assign root_bus.charge_valid         = charge_valid;
  assign root_bus.charge_len           = charge_len;
  assign root_bus.cpl_valid            = cpl_valid;
  assign root_bus.cpl_class            = cpl_class;
  assign root_bus.cpl_bytes            = cpl_bytes;
  assign xoff_seen                     = root_bus.xoff_seen;
  assign cpl_underflow                 = root_bus.cpl_underflow;
  assign class_open                    = root_bus.class_open;
  assign class_ready                   = root_bus.class_ready;
  assign take_valid                    = root_bus.take_valid;
  assign take_class                    = root_bus.take_class;

  nmt_root u_root (
      .clk  (clk),
      .rst_n(rst_n),
      .root (root_bus.root)
  );

endmodule
