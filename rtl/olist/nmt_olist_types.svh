// ============================================================================
// nmt_olist_types.svh : ordered-list engine sizes and records
// ============================================================================
// Each includer uses only part of these definitions.
/* verilator lint_off UNUSEDPARAM */

// --------------------------------------------------------------------------
// Sizes
// --------------------------------------------------------------------------
localparam int unsigned LIST_MAX = ENTRIES * SLOTS / 2;
localparam int unsigned PTR_W = (POOL_SIZE > 1) ? $clog2(POOL_SIZE) : 1;
localparam int unsigned CNT_W = $clog2(ENTRIES + 1);
localparam int unsigned IDX_W = $clog2(ENTRIES);
localparam int unsigned SLOT_W = $clog2(SLOTS);
localparam int unsigned USED_W = $clog2(SLOTS + 1);
localparam int unsigned TOTAL_W = $clog2(LIST_MAX + 1);
localparam int unsigned BANK_W = $clog2(BANKS);
localparam int unsigned ROW_DEPTH_RAW = (POOL_SIZE + BANKS - 1) / BANKS;
localparam int unsigned ROW_DEPTH = (ROW_DEPTH_RAW < 2) ? 2 : ROW_DEPTH_RAW;
localparam int unsigned ROW_ADDR_W = $clog2(ROW_DEPTH);
localparam int unsigned DESC_DEPTH = (PARENTS < 2) ? 2 : PARENTS;
localparam int unsigned DESC_ADDR_W = $clog2(DESC_DEPTH);
localparam int unsigned LOC_RAM_DEPTH = (LOC_DEPTH < 2) ? 2 : LOC_DEPTH;
localparam int unsigned LOC_ADDR_W = $clog2(LOC_RAM_DEPTH);
localparam int unsigned COUNT_W = $clog2(POOL_SIZE + 1);
localparam int unsigned HEAD_CNT_W = $clog2(HEAD_N + 1);
localparam logic [CNT_W-1:0] FULL = CNT_W'(ENTRIES);
localparam int unsigned HELD_W = (HELD > 1) ? $clog2(HELD) : 1;

// Rows an operation compares, in chain order
localparam int unsigned LANES = 6;
localparam int unsigned LANE_W = $clog2(LANES);

// Row buffer entries, one per operation from P to X
localparam int unsigned BUFFERS = 4;
localparam int unsigned BUFFER_W = $clog2(BUFFERS);

// Rows that the operation in W writes: its lanes and a new sublist
localparam int unsigned ITEMS = LANES + 1;

// Stages from A to W, for the outstanding-request bound of the checker
localparam int unsigned STAGES = 8;

// --------------------------------------------------------------------------
// Types
// --------------------------------------------------------------------------
typedef logic [PTR_W-1:0] ptr_t;
typedef logic [CNT_W-1:0] count_t;
typedef logic [SLOT_W-1:0] slot_index_t;
typedef logic [HELD_W-1:0] held_index_t;
typedef logic [LANE_W-1:0] lane_index_t;
typedef olist_entry_t [ENTRIES-1:0] row_t;

typedef struct packed {
  ptr_t   ptr;
  count_t count;
  key_t   min_rank;
  key_t   min_key;
} slot_t;

typedef struct packed {
  logic [TOTAL_W-1:0] total;
  logic [USED_W-1:0]  used;
  slot_t [SLOTS-1:0]  slot;
} desc_t;

typedef enum logic [2:0] {
  KIND_PUSH     = 3'd0,
  KIND_DEQ      = 3'd1,
  KIND_PUSH_DEQ = 3'd2,
  KIND_EXTRACT  = 3'd3,
  KIND_DEQ_HEAD = 3'd4,
  KIND_REPAIR   = 3'd5,
  KIND_BAD      = 3'd6
} kind_e;

// Lane roles
typedef struct packed {
  logic extract;
  logic push;
  logic spill;
  logic deq;
  logic head_first;
  logic head_second;
  logic repair_left;
  logic repair_right;
} role_t;

// Operation record from A to W
typedef struct packed {
  kind_e               kind;
  olist_op_e           op;
  logic [PARENT_W-1:0] parent;
  logic [TAG_W-1:0]    tag;
  held_index_t         held;
  logic                fresh;
  olist_entry_t        entry;
  key_t                key;
  logic                bound_valid;
  olist_entry_t        bound;
  logic                ext_valid;
  logic                ext_bad;
  entry_id_t           ext_id;
  logic                loc_known;
  logic                reserved;
  logic                overlap;
} request_t;

// Summary results of D and E
typedef struct packed {
  logic        any_eligible;
  slot_index_t eligible_first;
  logic        second_valid;
  slot_index_t eligible_second;
  logic        min_valid;
  slot_index_t min_first;
  logic        min_second_valid;
  slot_index_t min_second;
  slot_index_t push_slot;
  logic        located_valid;
  slot_index_t located;
  logic        repair_valid;
  slot_index_t repair;
} summary_t;

// Lanes of P
typedef struct packed {
  logic        valid;
  slot_index_t slot;
  ptr_t        ptr;
  count_t      count;
  role_t       role;
} lane_t;
// Stage X results for W
typedef struct packed {
  request_t                  req;
  lane_t [LANES-1:0]         lanes;
  logic [LANES-1:0]          lane_write;
  logic [LANES-1:0]          lane_freed;
  count_t [LANES-1:0]        lane_count;
  logic                      new_valid;
  logic                      new_first;
  slot_index_t               new_after;
  ptr_t                      new_ptr;
  logic                      respond;
  olist_status_e             status;
  olist_entry_t              entry;
  key_t                      key;
  logic                      bound_won;
  olist_status_e             ext_status;
  olist_entry_t              ext_entry;
  logic                      inserted;
  logic [1:0]                removed;
  logic [1:0]                loc_valid;
  entry_id_t [1:0]           loc_id;
  ptr_t [1:0]                loc_ptr;
  logic                      head_check;
  olist_entry_t [HEAD_N-1:0] old_head;
} w_record_t;
/* verilator lint_on UNUSEDPARAM */
