// ============================================================================
// nmt_olist_types.svh : ordered-list engine sizes, stages and records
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
localparam int unsigned TREE_RADIX = 8;
localparam int unsigned TREE_RADIX_W = $clog2(TREE_RADIX);
localparam int unsigned SLOT_LEVELS = (SLOT_W + TREE_RADIX_W - 1) / TREE_RADIX_W;
localparam int unsigned ROW_LEVELS = (IDX_W + TREE_RADIX_W - 1) / TREE_RADIX_W;
// The choice and finish stages stay at least two stages behind the
// summary and write stages that feed their trees.
localparam int unsigned SLOT_TREE = (SLOT_LEVELS < 2) ? 2 : SLOT_LEVELS;
localparam int unsigned ROW_TREE = (ROW_LEVELS < 2) ? 2 : ROW_LEVELS;
localparam logic [CNT_W-1:0] FULL = CNT_W'(ENTRIES);
localparam int unsigned HELD_W = (HELD > 1) ? $clog2(HELD) : 1;
localparam int unsigned HIST = 16;
localparam int unsigned HIST_W = $clog2(HIST);

// --------------------------------------------------------------------------
// Stage numbers
// --------------------------------------------------------------------------
localparam int unsigned ST_DESC_READ = 0;
localparam int unsigned ST_DESC_LAND = ST_DESC_READ + 1;
localparam int unsigned ST_SUMMARY = ST_DESC_LAND + 1;
localparam int unsigned ST_ENCODE = ST_SUMMARY + 1;
localparam int unsigned ST_CHOOSE = ST_SUMMARY + SLOT_TREE;
localparam int unsigned ST_PLAN = ST_CHOOSE + 1;
localparam int unsigned ST_ROW_READ = ST_PLAN + 1;
localparam int unsigned ST_ROW_LAND = ST_ROW_READ + 1;
localparam int unsigned ST_ROW_CMP = ST_ROW_LAND;
localparam int unsigned ST_ROW_ENC = ST_ROW_CMP + 1;
// The row encode and the edit share one stage.
localparam int unsigned ST_EDIT = ST_ROW_ENC;
localparam int unsigned ST_WRITE = ST_EDIT + 1;
localparam int unsigned ST_FINISH = ST_WRITE + ROW_TREE;
localparam int unsigned STAGES = ST_FINISH + 1;

// --------------------------------------------------------------------------
// Types
// --------------------------------------------------------------------------
typedef logic [PTR_W-1:0] ptr_t;
typedef logic [CNT_W-1:0] count_t;
typedef logic [SLOT_W-1:0] slot_index_t;
typedef logic [HELD_W-1:0] held_index_t;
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
  KIND_INSERT   = 3'd5,
  KIND_BAD      = 3'd6
} kind_e;

// Source of a forwarded target row in the compare stage
localparam logic [1:0] FWD_NONE = 2'd0;
localparam logic [1:0] FWD_WRITE = 2'd1;
localparam logic [1:0] FWD_BUFFER = 2'd2;
localparam logic [1:0] FWD_RAM = 2'd3;

localparam logic [1:0] OTHER_LEFT = 2'd1;
localparam logic [1:0] OTHER_RIGHT = 2'd2;
localparam logic [1:0] OTHER_NEW = 2'd3;

typedef struct packed {
  logic                      valid;
  kind_e                     kind;
  olist_op_e                 op;
  logic [PARENT_W-1:0]       parent;
  logic [TAG_W-1:0]          tag;
  held_index_t               held;
  logic [HIST_W-1:0]         order_slot;
  olist_entry_t              entry;
  key_t                      key;
  // Decision options
  logic                      bound_valid;
  olist_entry_t              bound;
  logic                      ext_valid;
  entry_id_t                 ext_id;
  logic                      ext_part;
  logic                      bound_eligible;
  logic                      bound_first;
  logic                      bound_win;
  logic                      loc_known;
  // Hazards with older operations on the parent
  logic                      loc_risk;
  logic                      older_early;
  logic [SLOTS-1:0]          dirty_early;
  logic [SLOTS-1:0]          grow_early;
  logic                      push_early;
  logic                      push_any_early;
  logic                      barrier;
  logic                      mark_push;
  logic                      mark_push_right;
  ptr_t                      ptr_push;
  ptr_t                      ptr_push_right;
  logic [1:0]                fwd_source;
  // Pushed entry of a PUSH_DEQ edited in the same pass
  logic                      side_push;
  logic                      push_front;
  logic                      push_split_right;
  count_t                    count_push;
  count_t                    count_push_right;
  logic [ENTRIES-1:0]        push_rank_gt;
  logic [CNT_W-1:0]          push_position;
  logic [1:0]                spill_kind;
  ptr_t                      spill_ptr;
  count_t                    spill_count;
  logic                      spill_write;
  olist_entry_t              spill;
  // Request summary compares
  logic [SLOTS-1:0]          rank_le;
  logic [SLOTS-1:0]          eligible;
  logic [SLOTS-1:0]          located;
  logic                      entry_le_key;
  // Encoded slots
  slot_index_t               push_slot;
  logic                      any_eligible;
  slot_index_t               eligible_slot;
  logic                      any_located;
  slot_index_t               located_slot;
  // Chosen slot
  olist_status_e             status;
  key_t                      key_eff;
  logic                      has_winner;
  logic                      swap;
  slot_index_t               slot;
  slot_index_t               clamp_slot;
  // Plan
  logic                      insert;
  logic                      remove;
  logic                      list_empty;
  logic                      has_right;
  logic                      entry_eligible;
  logic                      read_left;
  logic                      read_target;
  logic                      read_right;
  logic                      split_right;
  logic                      borrow_left;
  logic                      borrow_right;
  logic                      slot_first;
  logic                      slot_second;
  count_t                    first_count;
  count_t                    count_left;
  count_t                    count_target;
  count_t                    count_right;
  ptr_t                      ptr_left;
  ptr_t                      ptr_target;
  ptr_t                      ptr_right;
  // Row compares
  logic [ENTRIES-1:0]        rank_gt;
  logic [ENTRIES-1:0]        bound_rank_gt;
  logic [ENTRIES-1:0]        key_le_row;
  logic [ENTRIES-1:0]        id_eq;
  // Row positions
  logic [CNT_W-1:0]          position;
  logic [CNT_W-1:0]          insert_position;
  // Edit results
  olist_entry_t              result;
  logic                      again;
  logic                      head_changed;
  count_t                    target_count_new;
  logic                      target_write;
  logic                      target_freed;
  key_t                      target_min_rank;
  logic [1:0]                other_kind;
  ptr_t                      other_ptr;
  count_t                    other_count;
  logic                      other_write;
  logic                      other_freed;
  key_t                      other_min_rank;
  logic                      loc_entry_valid;
  ptr_t                      loc_entry_ptr;
  logic                      loc_shift_valid;
  entry_id_t                 loc_shift_id;
  ptr_t                      loc_shift_ptr;
  olist_entry_t [HEAD_N-1:0] head;
} op_t;
/* verilator lint_on UNUSEDPARAM */
