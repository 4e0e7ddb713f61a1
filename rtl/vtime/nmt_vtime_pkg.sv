// ============================================================================
// nmt_vtime_pkg.sv : virtual-time operations and pipeline constants
// ============================================================================
package nmt_vtime_pkg;
  import nmt_pkg::*;

  typedef enum logic [2:0] {
    VT_READ           = 3'd0,
    VT_TAG            = 3'd1,
    VT_CHARGE         = 3'd2,
    VT_CLAMP          = 3'd3,
    VT_REBASE         = 3'd4,
    VT_CHARGE_PRODUCT = 3'd5
  } vtime_op_e;

  // Parent level of an operation
  typedef enum logic {
    VT_TENANT = 1'b0,
    VT_CLASS  = 1'b1
  } vtime_level_e;

  // Increment L x sigma at tag resolution, wide enough for a tenant sigma
  localparam int unsigned VT_PRODUCT_W = LEN_W + READY_SIGMA_W - (SIGMA_FRAC_W - TAG_FRAC_W);
  typedef logic [VT_PRODUCT_W-1:0] vtime_product_t;

  // Cycles from request to response, and request ports of a full unit
  localparam int unsigned VT_LATENCY = 12;
  localparam int unsigned VT_PORTS = 3;

  // Ports of the scheduler paths, in the order of requests of one cycle
  localparam int unsigned VT_PORT_EVENT = 0;
  localparam int unsigned VT_PORT_REFILL = 1;
  localparam int unsigned VT_PORT_DECISION = 2;

  // Cycles from a class charge to its entry in the class history, and the
  // history entries shown ahead of the class value
  localparam int unsigned VT_CLASS_LANDING = 8;
  localparam int unsigned VT_WINDOW = 3;

endpackage
