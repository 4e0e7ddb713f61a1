// ============================================================================
// nmt_shaper_pkg.sv : shaper operations, formats and pipeline constants
// ============================================================================
package nmt_shaper_pkg;
  import nmt_pkg::*;

  typedef enum logic [1:0] {
    SH_FILL   = 2'd0,
    SH_CONFIG = 2'd1,
    SH_PACE   = 2'd2
  } shaper_op_e;

  // Release time UQ64.22 ns and tokens SQ26.26 bytes
  localparam int unsigned RELEASE_W = TIME_NS_W + RELEASE_FRAC_W;
  localparam int unsigned TOKENS_W = 52;
  localparam int unsigned TOKENS_FRAC_W = RATE_FRAC_W;

  typedef logic [RELEASE_W-1:0] release_t;
  typedef logic signed [TOKENS_W-1:0] tokens_t;

  // Cycles from request to response, and request ports of a full unit
  localparam int unsigned SH_LATENCY = 25;
  localparam int unsigned SH_PORTS = 2;

  // Ports of the scheduler paths, in the order of requests of one cycle
  localparam int unsigned SH_PORT_EVENT = 0;
  localparam int unsigned SH_PORT_DECISION = 1;

endpackage
