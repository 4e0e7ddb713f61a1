// ============================================================================
// nmt_pkg.sv : Normanton-TM shared widths, types and constants
// ============================================================================
package nmt_pkg;

  // --------------------------------------------------------------------------
  // Build size
  // --------------------------------------------------------------------------
  // NMT_REDUCED selects the 4,096-flow, 64-tenant build used by make pnr and
  // most tests. Port widths do not change with the build.
`ifdef NMT_REDUCED
  localparam int unsigned FLOWS = 4096;
  localparam int unsigned TENANTS = 64;
`else
  localparam int unsigned FLOWS = 65536;
  localparam int unsigned TENANTS = 1024;
`endif
  localparam int unsigned CLASSES = 8;

  // --------------------------------------------------------------------------
  // Identifiers and lengths
  // --------------------------------------------------------------------------
  localparam int unsigned FLOW_ID_W = 16;
  localparam int unsigned TENANT_ID_W = 10;
  localparam int unsigned CLASS_ID_W = 3;
  localparam int unsigned LEN_W = 14;
  localparam int unsigned LEN_MIN = 64;
  localparam int unsigned LEN_MAX = 9216;
  localparam int unsigned CPL_BYTES_W = 16;
  localparam int unsigned INFLIGHT_W = 24;

  typedef logic [FLOW_ID_W-1:0] flow_id_t;
  typedef logic [TENANT_ID_W-1:0] tenant_id_t;
  typedef logic [CLASS_ID_W-1:0] class_id_t;
  typedef logic [LEN_W-1:0] len_t;

  // --------------------------------------------------------------------------
  // Ordered-list entries
  // --------------------------------------------------------------------------
  localparam int unsigned ENTRY_ID_W = 16;
  localparam int unsigned KEY_W = 24;
  localparam int unsigned KEY_HALF = 1 << (KEY_W - 1);
  localparam int unsigned SUBLIST_ENTRIES = 64;
  localparam int unsigned PARENT_SLOTS = 32;
  localparam int unsigned MAX_CHILDREN = SUBLIST_ENTRIES * PARENT_SLOTS / 2;
  localparam int unsigned CHILDREN_PER_GROUP = 1024;
  localparam int unsigned RELEASE_GROUPS = FLOWS / CHILDREN_PER_GROUP;

  typedef logic [ENTRY_ID_W-1:0] entry_id_t;
  typedef logic [KEY_W-1:0] key_t;

  typedef struct packed {
    entry_id_t id;
    key_t      rank;
    key_t      key;
  } olist_entry_t;

  typedef enum logic [2:0] {
    OL_PUSH     = 3'd0,
    OL_DEQ      = 3'd1,
    OL_PUSH_DEQ = 3'd2,
    OL_EXTRACT  = 3'd3,
    OL_DEQ_HEAD = 3'd4
  } olist_op_e;

  typedef enum logic [2:0] {
    OLS_OK     = 3'd0,
    OLS_EMPTY  = 3'd1,
    OLS_ABSENT = 3'd2,
    OLS_FULL   = 3'd3,
    OLS_BADOP  = 3'd4
  } olist_status_e;

  // --------------------------------------------------------------------------
  // Time base, tags and rates
  // --------------------------------------------------------------------------
  // Time is 64-bit ns with a 16-bit fraction. Stored tags and virtual times
  // are 64 bits with a 16-bit fraction, and a list key is tag bits [39:16].
  localparam int unsigned TIME_NS_W = 64;
  localparam int unsigned TIME_FRAC_W = 16;
  localparam int unsigned TIME_W = TIME_NS_W + TIME_FRAC_W;
  localparam int unsigned TIME_INC_W = 32;
  localparam int unsigned TAG_W = 64;
  localparam int unsigned TAG_FRAC_W = 16;
  localparam int unsigned TAG_SPREAD_MAX = 1 << 22;
  localparam int unsigned INV_WEIGHT_W = 32;
  localparam int unsigned INV_WEIGHT_FRAC_W = 16;
  localparam int unsigned SIGMA_W = 32;
  localparam int unsigned SIGMA_FRAC_W = 24;
  localparam int unsigned INV_RATE_W = 32;
  localparam int unsigned INV_RATE_FRAC_W = 22;
  localparam int unsigned RATE_W = 32;
  localparam int unsigned RATE_FRAC_W = 26;
  localparam int unsigned BURST_W = 24;
  localparam int unsigned RELEASE_FRAC_W = INV_RATE_FRAC_W;

  // Tenant virtual time advances by L x sigma_t with sigma_t = floor(2^K / W_t),
  // where W_t sums the ready flows' weights w = ceil(2^32 / w^-1). Weights are
  // raw UQ16.16 and sigma_t is raw UQ9.24, so K is 40. One ready flow at the
  // largest w^-1 gives sigma_t near 452, one bit wider than a class sigma.
  localparam int unsigned FLOW_WEIGHT_W = INV_WEIGHT_W + 1;
  localparam int unsigned READY_WEIGHT_W = FLOW_WEIGHT_W + $clog2(MAX_CHILDREN);
  localparam int unsigned READY_SIGMA_W = 33;
  localparam int unsigned READY_SIGMA_FRAC_W = 24;
  localparam int unsigned READY_SIGMA_K = 40;
  localparam int unsigned READY_WEIGHT_LATENCY = 4;
  localparam int unsigned READY_SIGMA_LATENCY = 19;

  typedef logic [TIME_W-1:0] time_t;
  typedef logic [TIME_NS_W-1:0] time_ns_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [INV_WEIGHT_W-1:0] inv_weight_t;
  typedef logic [SIGMA_W-1:0] sigma_t;
  typedef logic [INV_RATE_W-1:0] inv_rate_t;
  typedef logic [RATE_W-1:0] rate_t;
  typedef logic [FLOW_WEIGHT_W-1:0] flow_weight_t;
  typedef logic [READY_WEIGHT_W-1:0] ready_weight_t;
  typedef logic signed [READY_WEIGHT_W:0] weight_delta_t;
  typedef logic [READY_SIGMA_W-1:0] ready_sigma_t;

  // --------------------------------------------------------------------------
  // Visibility and decision timing (cycles)
  // --------------------------------------------------------------------------
  localparam int unsigned N_VIS = 24;
  localparam int unsigned N_REL = 12;
  localparam int unsigned D_V = 16;
  localparam int unsigned N_XOFF = 3;
  localparam int unsigned SLOT_CYCLES = 2;

  // --------------------------------------------------------------------------
  // Backlog events
  // --------------------------------------------------------------------------
  localparam int unsigned EVT_FLAGS_W = 2;
  localparam int unsigned EVT_FLAG_POST_GRANT = 0;
  localparam int unsigned EVT_FLAG_EMPTY = 1;

  typedef struct packed {
    flow_id_t flow;
    len_t                   len;
    logic [EVT_FLAGS_W-1:0] flags;
  } event_t;

  typedef struct packed {
    flow_id_t flow;
    class_id_t      cls;
    len_t           len;
    time_ns_t       time_ns;
  } grant_t;

  typedef struct packed {
    class_id_t              cls;
    logic [CPL_BYTES_W-1:0] bytes;
  } completion_t;

  // --------------------------------------------------------------------------
  // Flow and tenant states
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    FS_IDLE       = 3'd0,
    FS_LISTED     = 3'd1,
    FS_PARKED     = 3'd2,
    FS_HEAD       = 3'd3,
    FS_IN_SERVICE = 3'd4,
    FS_WAITING    = 3'd5
  } flow_state_e;

  typedef enum logic [1:0] {
    TS_INACTIVE  = 2'd0,
    TS_LISTED    = 2'd1,
    TS_REFILLING = 2'd2,
    TS_WAITING   = 2'd3
  } tenant_state_e;

  // --------------------------------------------------------------------------
  // Control commands
  // --------------------------------------------------------------------------
  localparam int unsigned CMD_OP_W = 4;
  localparam int unsigned CMD_ARGS = 6;

  typedef enum logic [CMD_OP_W-1:0] {
    CMD_NOP               = 4'h0,
    CMD_CFG_TENANT        = 4'h1,
    CMD_ADD_FLOW          = 4'h2,
    CMD_REMOVE_FLOW       = 4'h3,
    CMD_MOVE_FLOW         = 4'h4,
    CMD_SET_FLOW_WEIGHT   = 4'h5,
    CMD_SET_FLOW_RATE     = 4'h6,
    CMD_SET_TENANT_WEIGHT = 4'h7,
    CMD_SET_TENANT_RATE   = 4'h8,
    CMD_FLUSH_TENANT      = 4'h9
  } cmd_op_e;

  typedef enum logic [3:0] {
    CMD_OK            = 4'h0,
    CMD_ERR_OPCODE    = 4'h1,
    CMD_ERR_FLOW_ID   = 4'h2,
    CMD_ERR_TENANT_ID = 4'h3,
    CMD_ERR_CLASS     = 4'h4,
    CMD_ERR_WEIGHT    = 4'h5,
    CMD_ERR_SIGMA     = 4'h6,
    CMD_ERR_RATE      = 4'h7,
    CMD_ERR_NOT_IDLE  = 4'h8,
    CMD_ERR_IDLE      = 4'h9,
    CMD_ERR_NOT_READY = 4'hA
  } cmd_status_e;

  typedef struct packed {
    cmd_op_e                opcode;
    logic [CMD_ARGS*32-1:0] args;
  } command_t;

  typedef struct packed {
    cmd_op_e     opcode;
    cmd_status_e status;
  } cmd_result_t;

  // --------------------------------------------------------------------------
  // Error status bits
  // --------------------------------------------------------------------------
  localparam int unsigned ERR_W = 8;
  localparam int unsigned ERR_EVT_FLOW = 0;
  localparam int unsigned ERR_EVT_LEN = 1;
  localparam int unsigned ERR_EVT_UNEXPECTED = 2;
  localparam int unsigned ERR_CPL_UNDERFLOW = 3;
  localparam int unsigned ERR_CMD_REFUSED = 4;
  localparam int unsigned ERR_CMD_OVERFLOW = 5;
  localparam int unsigned ERR_STARVATION = 6;

  // --------------------------------------------------------------------------
  // AXI4-Lite
  // --------------------------------------------------------------------------
  localparam int unsigned AXI_ADDR_W = 12;
  localparam int unsigned AXI_DATA_W = 32;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;

  // --------------------------------------------------------------------------
  // Wrap-safe key compares
  // --------------------------------------------------------------------------
  // a precedes or equals b when (b - a) mod 2^24 is below 2^23
  function automatic logic key_le(input key_t a, input key_t b);
    key_t diff;
    diff = b - a;
    return !diff[KEY_W-1];
  endfunction

  function automatic logic key_lt(input key_t a, input key_t b);
    return key_le(a, b) && (a != b);
  endfunction

endpackage
