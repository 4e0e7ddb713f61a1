// ============================================================================
// nmt_olist_stages.sv : summary and row compare stages
// ============================================================================
module nmt_olist_stages
  import nmt_pkg::*;
#(
    parameter int unsigned PARENTS   = 64,
    parameter int unsigned POOL_SIZE = 192,
    parameter int unsigned BANKS     = 4,
    parameter int unsigned ENTRIES   = 64,
    parameter int unsigned SLOTS     = 32,
    parameter int unsigned LOC_DEPTH = 4096,
    parameter int unsigned HELD      = 16,
    parameter int unsigned PARENT_W  = 10,
    // The tag width shares its name with the package's tag width.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned TAG_W     = 8,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned HEAD_N    = 1
) (
    clk,
    advance,
    summary_in,
    summary_desc,
    located_ptr,
    summary_out,
    encode_in,
    encode_out,
    choose_in,
    choose_desc,
    choose_out,
    plan_in,
    plan_desc,
    plan_out,
    compare_in,
    compare_count,
    compare_row,
    compare_push_row,
    compare_out,
    encode_row_in,
    encode_row_out
);

  // Ports are declared here because their types come from the shared record
  // definitions, which depend on the parameters.
  `include "nmt_olist_types.svh"

  input logic clk;
  input logic advance;

  // Summary compares
  input op_t summary_in;
  input desc_t summary_desc;
  input ptr_t located_ptr;
  output op_t summary_out;

  // Slot encodes
  input op_t encode_in;
  output op_t encode_out;

  // Slot choice and clamp
  input op_t choose_in;
  input desc_t choose_desc;
  output op_t choose_out;

  // Neighbour plan
  input op_t plan_in;
  input desc_t plan_desc;
  output op_t plan_out;

  // Row compares and encodes
  input op_t compare_in;
  input count_t compare_count;
  input row_t compare_row;
  input row_t compare_push_row;
  output op_t compare_out;
  input op_t encode_row_in;
  output op_t encode_row_out;

  // --------------------------------------------------------------------------
  // Smallest eligibility key of the parent
  // --------------------------------------------------------------------------
  logic                    tree_valid;
  key_t                    tree_key;
  slot_index_t             tree_index;
  logic        [SLOTS-1:0] summary_valid;
  key_t                    summary_key   [SLOTS];

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      summary_valid[slot] = USED_W'(slot) < summary_desc.used;
      summary_key[slot]   = summary_desc.slot[slot].min_key;
    end
  end

  nmt_olist_min_tree #(
      .N     (SLOTS),
      .RADIX (TREE_RADIX),
      .STAGES(SLOT_TREE)
  ) u_summary_tree (
      .clk      (clk),
      .en       (advance),
      .in_valid (summary_valid),
      .in_key   (summary_key),
      .out_valid(tree_valid),
      .out_key  (tree_key),
      .out_index(tree_index)
  );

  // Each stage reads only its own fields of the record.
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    // Summary compares
    begin
      op_t   op;
      desc_t desc;
      op   = summary_in;
      desc = summary_desc;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        op.rank_le[slot] = summary_valid[slot] && key_le(desc.slot[slot].min_rank, op.entry.rank);
        op.eligible[slot] = summary_valid[slot] && key_le(desc.slot[slot].min_key, op.key);
        op.located[slot]  = summary_valid[slot] && op.loc_known && (desc.slot[slot].ptr == located_ptr);
      end
      op.entry_le_key = key_le(op.entry.key, op.key);
      summary_out     = op;
    end

    // Priority encodes
    begin
      op_t op;
      op               = encode_in;
      op.push_slot     = '0;
      op.eligible_slot = '0;
      op.located_slot  = '0;
      for (int slot = SLOTS - 1; slot >= 0; slot--) begin
        if (op.eligible[slot]) begin
          op.eligible_slot = SLOT_W'(slot);
        end
        if (op.located[slot]) begin
          op.located_slot = SLOT_W'(slot);
        end
      end
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (op.rank_le[slot]) begin
          op.push_slot = SLOT_W'(slot);
        end
      end
      op.any_eligible = op.eligible != '0;
      op.any_located  = op.located != '0;
      encode_out      = op;
    end

    // Slot choice and clamp
    begin
      op_t   op;
      desc_t desc;
      logic  list_full;
      logic  list_empty;
      logic  bound_le_key;
      logic  bound_below_list;
      logic  entry_eligible;
      op               = choose_in;
      desc             = choose_desc;
      list_full        = desc.total == TOTAL_W'(LIST_MAX);
      list_empty       = desc.used == '0;
      bound_le_key     = op.bound_valid && key_le(op.bound.key, op.key);
      bound_below_list = op.bound_valid && key_lt(op.bound.key, tree_key);
      op.status        = OLS_OK;
      op.key_eff       = op.key;
      op.has_winner    = 1'b0;
      op.swap          = 1'b0;
      op.slot          = '0;
      op.clamp_slot    = tree_index;
      case (op.kind)
        KIND_PUSH, KIND_INSERT: begin
          op.slot = op.push_slot;
          if (op.kind == KIND_PUSH && list_full) begin
            op.status = OLS_FULL;
          end
        end
        KIND_DEQ: begin
          if (op.any_eligible) begin
            op.slot       = op.eligible_slot;
            op.has_winner = 1'b1;
          end else if (!list_empty && !bound_le_key && !bound_below_list) begin
            op.slot       = tree_index;
            op.key_eff    = tree_key;
            op.has_winner = 1'b1;
          end else begin
            // Nothing listed can win. A bound that wins here removes
            // nothing, so the record keeps EMPTY and the response reports
            // the bound.
            op.status = OLS_EMPTY;
            if (op.bound_valid && !bound_le_key) begin
              op.key_eff = op.bound.key;
            end
          end
        end
        KIND_PUSH_DEQ: begin
          if (list_full) begin
            op.status = OLS_FULL;
          end else if (op.any_eligible || op.entry_le_key || bound_le_key) begin
            op.slot       = op.eligible_slot;
            op.has_winner = op.any_eligible;
          end else if (!list_empty && tree_valid && !key_lt(
                  op.entry.key, tree_key
              ) && !bound_below_list) begin
            op.slot       = tree_index;
            op.key_eff    = tree_key;
            op.has_winner = 1'b1;
          end else if (op.bound_valid && key_lt(op.bound.key, op.entry.key)) begin
            op.key_eff = op.bound.key;
          end else begin
            op.key_eff = op.entry.key;
          end
        end
        KIND_EXTRACT: begin
          op.slot = op.located_slot;
          if (!op.any_located) begin
            op.status = OLS_ABSENT;
          end
        end
        KIND_DEQ_HEAD: begin
          if (list_empty) begin
            op.status = OLS_EMPTY;
          end
        end
        default: begin
          op.status = OLS_BADOP;
        end
      endcase

      // Bound entry, which loses every rank tie. A second pass keeps the
      // outcome of its first.
      entry_eligible = op.kind == KIND_PUSH_DEQ && key_le(op.entry.key, op.key_eff);
      op.bound_eligible = op.bound_valid && key_le(op.bound.key, op.key_eff) &&
          (op.kind == KIND_DEQ || (op.kind == KIND_PUSH_DEQ && op.status == OLS_OK));
      op.bound_first = key_lt(op.bound.rank, op.entry.rank);
      if (op.kind != KIND_INSERT) begin
        op.bound_win = op.bound_eligible && !op.has_winner &&
            (op.kind == KIND_DEQ || !entry_eligible || op.bound_first);
      end

      // A PUSH_DEQ whose bound wins without a listed rival is a plain push.
      if (op.kind == KIND_PUSH_DEQ && op.bound_win) begin
        op.kind = KIND_PUSH;
        op.slot = op.push_slot;
      end

      // The pushed entry takes the place of the winner in one pass when
      // both belong to the same sublist. A bound that may still win in the
      // edit stage rules this out, because the pushed entry must then go in.
      op.swap = op.kind == KIND_PUSH_DEQ && op.has_winner && !op.bound_eligible &&
          (op.push_slot == op.slot);
      choose_out = op;
    end

    // Neighbour plan
    begin
      op_t   op;
      desc_t desc;
      logic  has_left;
      logic  has_right;
      logic  left_partial;
      logic  right_partial;
      logic  target_full;
      slot_t left;
      slot_t target;
      slot_t right;
      op = plan_in;
      desc = plan_desc;
      left = desc.slot[op.slot-SLOT_W'(1)];
      target = desc.slot[op.slot];
      right = desc.slot[op.slot+SLOT_W'(1)];
      has_left = op.slot != '0;
      has_right = USED_W'(op.slot) + USED_W'(1) < desc.used;

      op.list_empty = desc.used == '0;
      op.has_right = has_right;
      op.insert = (op.kind == KIND_PUSH || op.kind == KIND_INSERT) && op.status == OLS_OK;
      op.remove         = op.status == OLS_OK && (op.kind == KIND_DEQ ||
          op.kind == KIND_EXTRACT || op.kind == KIND_DEQ_HEAD ||
          (op.kind == KIND_PUSH_DEQ && op.has_winner));
      op.entry_eligible = key_le(op.entry.key, op.key_eff);

      left_partial = has_left && left.count != FULL;
      right_partial = has_right && right.count != FULL;
      target_full = target.count == FULL;

      // A full sublist of the pushed entry just before the winner's passes
      // its tail to the front of the winner's sublist in the same pass. The
      // winner's sublist then keeps its count and borrows nothing.
      op.push_front = op.kind == KIND_PUSH_DEQ && op.status == OLS_OK && op.has_winner &&
          !op.swap && !op.bound_eligible && desc.slot[op.push_slot].count == FULL &&
          USED_W'(op.push_slot) + USED_W'(1) == USED_W'(op.slot) && op.push_slot != '0 &&
          !(op.push_slot == SLOT_W'(1) && desc.slot[0].count <= CNT_W'(HEAD_N + 1));

      op.borrow_left = op.remove && !op.swap && !op.push_front && target_full && left_partial;
      op.borrow_right = op.remove && !op.swap && !op.push_front && target_full && !left_partial &&
          right_partial;
      op.split_right = op.insert && !op.list_empty && target_full && right_partial;
      op.slot_first = op.slot == '0;
      op.slot_second = op.slot == SLOT_W'(1);
      op.first_count = desc.slot[0].count;
      op.read_target = op.remove || (op.insert && !op.list_empty);
      op.read_left    = op.read_target && has_left &&
          (op.borrow_left || (op.slot_second && desc.slot[0].count < CNT_W'(HEAD_N)));
      op.read_right   = op.read_target && has_right &&
          (op.borrow_right || op.split_right ||
           (op.slot_first && target.count <= CNT_W'(HEAD_N)));
      op.count_left = left.count;
      op.count_target = target.count;
      op.count_right = right.count;
      op.ptr_left = left.ptr;
      op.ptr_target = target.ptr;
      op.ptr_right = right.ptr;

      // Sublists a later second pass inserts into, held dirty until it ends.
      // It spills into the next sublist only when its own is full. Later
      // operations on the parent wait for the whole second pass when it may
      // change the first entries, or when the removal may borrow from the
      // sublist of the push or from its neighbours.
      if (op.kind != KIND_INSERT) begin
        op.mark_push = op.kind == KIND_PUSH_DEQ && op.status == OLS_OK && op.has_winner && !op.swap;
        op.count_push = desc.slot[op.push_slot].count;
        op.count_push_right = desc.slot[op.push_slot+SLOT_W'(1)].count;

        // The pushed entry goes in with the removal when the removal needs
        // no neighbour row and neither edit can reach the first entries
        // through the other sublist. A full sublist of the push spills its
        // tail into a partly full next sublist or a new one, which must not
        // become the left neighbour of the removal.
        op.side_push = op.mark_push && !op.bound_eligible && !op.borrow_left && !op.borrow_right &&
            !op.read_left && !op.read_right && op.push_slot != '0 &&
            !(op.push_slot == SLOT_W'(1) && desc.slot[0].count <= CNT_W'(HEAD_N + 1)) &&
            (op.push_front || !(op.count_push == FULL && op.push_slot + SLOT_W'(1) == op.slot));
        op.push_split_right = op.count_push == FULL && !op.push_front &&
            USED_W'(op.push_slot) + USED_W'(1) < desc.used && op.count_push_right != FULL;

        // The sublist after a full push sublist takes its tail. With the
        // tail going to the winner's sublist that is the removal's own mark.
        op.mark_push_right = op.mark_push && !op.push_front &&
            USED_W'(op.push_slot) + USED_W'(1) < desc.used &&
            desc.slot[op.push_slot].count == FULL;
        op.ptr_push = desc.slot[op.push_slot].ptr;
        op.ptr_push_right = desc.slot[op.push_slot+SLOT_W'(1)].ptr;
        op.barrier = op.mark_push && !op.side_push && (op.push_slot == '0 ||
            (op.push_slot == SLOT_W'(1) && desc.slot[0].count <= CNT_W'(HEAD_N + 1)) ||
            (target_full && USED_W'(op.push_slot) + USED_W'(2) >= USED_W'(op.slot) &&
             USED_W'(op.push_slot) <= USED_W'(op.slot) + USED_W'(2)));
      end
      plan_out = op;
    end

    // Row compares
    begin
      op_t op;
      op              = compare_in;
      op.count_target = compare_count;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        logic live;
        live                    = CNT_W'(entry) < op.count_target;
        op.rank_gt[entry]       = live && !key_le(compare_row[entry].rank, op.entry.rank);
        op.bound_rank_gt[entry] = live && !key_le(compare_row[entry].rank, op.bound.rank);
        op.key_le_row[entry]    = live && key_le(compare_row[entry].key, op.key_eff);
        op.id_eq[entry]         = live && (compare_row[entry].id == op.entry.id);
      end
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        op.push_rank_gt[entry] = CNT_W'(entry) < op.count_push &&
            !key_le(compare_push_row[entry].rank, op.entry.rank);
      end
      compare_out = op;
    end

    // Row encodes
    begin
      op_t    op;
      logic   found;
      count_t insert_at;
      count_t eligible_at;
      count_t located_at;
      op          = encode_row_in;
      insert_at   = op.count_target;
      eligible_at = '0;
      located_at  = '0;
      found       = 1'b0;
      for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
        if (op.rank_gt[entry]) begin
          insert_at = CNT_W'(entry);
        end
        if (op.key_le_row[entry]) begin
          eligible_at = CNT_W'(entry);
        end
        if (op.id_eq[entry]) begin
          located_at = CNT_W'(entry);
        end
      end
      op.insert_position = insert_at;

      // Place of a pushed entry in its own sublist
      op.push_position   = op.count_push;
      for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
        if (op.push_rank_gt[entry]) begin
          op.push_position = CNT_W'(entry);
        end
      end

      case (op.kind)
        KIND_PUSH, KIND_INSERT: op.position = insert_at;
        KIND_EXTRACT: begin
          op.position = located_at;
          found       = op.id_eq != '0;
          if (op.status == OLS_OK && !found) begin
            op.status = OLS_ABSENT;
            op.remove = 1'b0;
          end
        end
        KIND_DEQ_HEAD:          op.position = '0;
        default:                op.position = eligible_at;
      endcase
      encode_row_out = op;
    end

  end
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
