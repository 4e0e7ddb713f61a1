// ============================================================================
// nmt_tb_types.svh : testbench constants and transaction records
// ============================================================================
localparam int unsigned CLK_PERIOD_PS = 2353;
localparam int unsigned CLK_HIGH_PS = CLK_PERIOD_PS / 2;

// Rising edges of clk so far. Taken from the simulation time rather than a
// counter, so that it never depends on the order in which processes wake at
// an edge.
function automatic longint unsigned tb_cycle();
  return ($time + 64'(CLK_PERIOD_PS) - 64'(CLK_HIGH_PS)) / 64'(CLK_PERIOD_PS);
endfunction

typedef struct {
  longint unsigned cycle;
  int unsigned     flow;
  int unsigned     cls;
  int unsigned     len;
  longint unsigned time_ns;
} grant_rec_t;

typedef struct {
  longint unsigned cycle;
  int unsigned     flow;
  int unsigned     len;
  logic [EVT_FLAGS_W-1:0] flags;
} event_rec_t;

typedef struct {
  longint unsigned due;
  int unsigned     cls;
  int unsigned     bytes;
} completion_rec_t;
