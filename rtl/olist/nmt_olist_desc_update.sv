// ============================================================================
// nmt_olist_desc_update.sv : descriptor row update after an edit
// ============================================================================
module nmt_olist_desc_update
  import nmt_pkg::*;
#(
    parameter int unsigned POOL_SIZE = 192,
    parameter int unsigned ENTRIES   = 64,
    parameter int unsigned SLOTS     = 32,
    parameter int unsigned DESC_W    = 64
) (
    input  logic [                                 DESC_W-1:0] desc_in,
    input  logic [                          $clog2(SLOTS)-1:0] slot,
    input  logic                                               insert,
    input  logic                                               remove,
    input  logic                                               list_empty,
    // Target sublist
    input  logic [                      $clog2(ENTRIES+1)-1:0] target_count,
    input  logic                                               target_freed,
    input  key_t                                               target_min_rank,
    input  key_t                                               target_min_key,
    // Neighbour or new sublist
    input  logic [                                        1:0] other_kind,
    input  logic [$clog2((POOL_SIZE > 1) ? POOL_SIZE : 2)-1:0] other_ptr,
    input  logic [                      $clog2(ENTRIES+1)-1:0] other_count,
    input  logic                                               other_freed,
    input  key_t                                               other_min_rank,
    input  key_t                                               other_min_key,
    // Sublist of a pushed entry, which takes the other sublist's summary,
    // and the next or new sublist that takes its tail
    input  logic                                               push_valid,
    input  logic [                          $clog2(SLOTS)-1:0] push_slot,
    input  logic [                                        1:0] spill_kind,
    input  logic [$clog2((POOL_SIZE > 1) ? POOL_SIZE : 2)-1:0] spill_ptr,
    input  logic [                      $clog2(ENTRIES+1)-1:0] spill_count,
    input  key_t                                               spill_min_rank,
    input  key_t                                               spill_min_key,
    output logic [                                 DESC_W-1:0] desc_out
);

  localparam int unsigned LIST_MAX = ENTRIES * SLOTS / 2;
  localparam int unsigned PTR_W = (POOL_SIZE > 1) ? $clog2(POOL_SIZE) : 1;
  localparam int unsigned CNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned USED_W = $clog2(SLOTS + 1);
  localparam int unsigned TOTAL_W = $clog2(LIST_MAX + 1);

  localparam logic [1:0] OTHER_LEFT = 2'd1;
  localparam logic [1:0] OTHER_RIGHT = 2'd2;
  localparam logic [1:0] OTHER_NEW = 2'd3;

  typedef struct packed {
    logic [PTR_W-1:0] ptr;
    logic [CNT_W-1:0] count;
    key_t             min_rank;
    key_t             min_key;
  } slot_t;

  typedef struct packed {
    logic [TOTAL_W-1:0] total;
    logic [USED_W-1:0]  used;
    slot_t [SLOTS-1:0]  slot;
  } desc_t;

  if ($bits(desc_t) != DESC_W) begin : g_layout_check
    $error("nmt_olist_desc_update: descriptor layout differs from the engine");
  end

  desc_t              patched;
  desc_t              grown;
  desc_t              result;
  slot_t              fresh;
  slot_t              spilled;
  logic  [SLOT_W-1:0] spill_slot;
  logic  [SLOT_W-1:0] gone_after;
  logic  [SLOT_W-1:0] other_slot;
  logic  [SLOT_W-1:0] gone;
  logic  [SLOT_W-1:0] place;
  logic               neighbour;

  assign fresh = '{
          ptr: other_ptr,
          count: other_count,
          min_rank: other_min_rank,
          min_key: other_min_key
      };
  assign other_slot = (other_kind == OTHER_LEFT) ? slot - SLOT_W'(1) : slot + SLOT_W'(1);
  assign neighbour = (other_kind == OTHER_LEFT || other_kind == OTHER_RIGHT) && !other_freed;
  assign gone = target_freed ? slot : other_slot;
  assign place = list_empty ? '0 : slot + SLOT_W'(1);
  assign spilled = '{
          ptr: spill_ptr,
          count: spill_count,
          min_rank: spill_min_rank,
          min_key: spill_min_key
      };
  assign spill_slot = push_slot + SLOT_W'(1);
  assign gone_after = (spill_kind == OTHER_NEW && gone > push_slot) ? gone + SLOT_W'(1) : gone;

  // --------------------------------------------------------------------------
  // Summaries of the sublists that stay
  // --------------------------------------------------------------------------
  always_comb begin
    patched = desc_t'(desc_in);
    if (!target_freed && !(insert && list_empty)) begin
      patched.slot[slot].count    = target_count;
      patched.slot[slot].min_rank = target_min_rank;
      patched.slot[slot].min_key  = target_min_key;
    end
    if (neighbour) begin
      patched.slot[other_slot].count    = other_count;
      patched.slot[other_slot].min_rank = other_min_rank;
      patched.slot[other_slot].min_key  = other_min_key;
    end
    if (push_valid) begin
      patched.slot[push_slot].count    = other_count;
      patched.slot[push_slot].min_rank = other_min_rank;
      patched.slot[push_slot].min_key  = other_min_key;
    end
    if (spill_kind == OTHER_RIGHT) begin
      patched.slot[spill_slot].count    = spill_count;
      patched.slot[spill_slot].min_rank = spill_min_rank;
      patched.slot[spill_slot].min_key  = spill_min_key;
    end
  end

  // --------------------------------------------------------------------------
  // New sublist after the pushed entry's sublist
  // --------------------------------------------------------------------------
  // It goes in before a freed sublist of the removal is taken out, so that
  // the chain never holds more than SLOTS sublists.
  always_comb begin
    grown = patched;
    if (spill_kind == OTHER_NEW) begin
      for (int unsigned index = 0; index < SLOTS; index++) begin
        if (SLOT_W'(index) == spill_slot) begin
          grown.slot[index] = spilled;
        end else if (SLOT_W'(index) > spill_slot) begin
          grown.slot[index] = patched.slot[index-1];
        end
      end
      grown.used = patched.used + USED_W'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Chain change and count
  // --------------------------------------------------------------------------
  always_comb begin
    result = grown;
    if (target_freed || other_freed) begin
      for (int unsigned index = 0; index + 1 < SLOTS; index++) begin
        if (SLOT_W'(index) >= gone_after) begin
          result.slot[index] = grown.slot[index+1];
        end
      end
      result.used = grown.used - USED_W'(1);
    end else if (other_kind == OTHER_NEW) begin
      for (int unsigned index = 0; index < SLOTS; index++) begin
        if (SLOT_W'(index) == place) begin
          result.slot[index] = fresh;
        end else if (SLOT_W'(index) > place) begin
          result.slot[index] = patched.slot[index-1];
        end
      end
      result.used = patched.used + USED_W'(1);
    end

    if (insert) begin
      result.total = patched.total + TOTAL_W'(1);
    end else if (remove && !push_valid) begin
      result.total = patched.total - TOTAL_W'(1);
    end
  end

  assign desc_out = result;

endmodule
