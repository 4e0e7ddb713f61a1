// ============================================================================
// nmt_olist_pick.sv : pick across lanes, structure and row edits
// ============================================================================
module nmt_olist_pick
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
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned TAG_W     = 8,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned HEAD_N    = 1
) (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_req,
    in_lanes,
    in_buffer,
    in_filled,
    in_rank_after,
    in_eligible,
    in_id_match,
    in_bound_before,
    in_lane_min,
    in_lane_min_valid,
    in_total,
    in_used,
    in_push_slot,
    row_buffer,
    alloc_ready,
    alloc_ptr,
    alloc_take,
    alloc_avoid,
    reserve_release,
    out_valid,
    out_ready,
    out_rec,
    out_rows,
    out_new_row
);

  // Ports are declared here because their types come from the shared record
  // definitions, which depend on the parameters.
  `include "nmt_olist_types.svh"

  input logic clk;
  input logic rst_n;

  // Stage X inputs
  input logic in_valid;
  output logic in_ready;
  input request_t in_req;
  input lane_t [LANES-1:0] in_lanes;
  input logic [BUFFER_W-1:0] in_buffer;
  input logic [LANES-1:0][ENTRIES-1:0] in_filled;
  input logic [LANES-1:0][ENTRIES-1:0] in_rank_after;
  input logic [LANES-1:0][ENTRIES-1:0] in_eligible;
  input logic [LANES-1:0][ENTRIES-1:0] in_id_match;
  input logic [LANES-1:0][ENTRIES-1:0] in_bound_before;
  input key_t [LANES-1:0] in_lane_min;
  input logic [LANES-1:0] in_lane_min_valid;
  input logic [TOTAL_W-1:0] in_total;
  input logic [USED_W-1:0] in_used;
  input slot_index_t in_push_slot;
  input row_t row_buffer[BUFFERS][LANES];

  // New sublists
  input logic alloc_ready;
  input ptr_t alloc_ptr;
  output logic alloc_take;
  output logic [BANKS-1:0] alloc_avoid;
  output logic reserve_release;

  // Stage W
  output logic out_valid;
  input logic out_ready;
  output w_record_t out_rec;
  output row_t out_rows[LANES];
  output row_t out_new_row;

  // --------------------------------------------------------------------------
  // Operation
  // --------------------------------------------------------------------------
  row_t     rows     [LANES];
  request_t r;
  logic     pushes;
  logic     decides;
  logic     extracts;
  logic     leave;

  assign r        = in_req;
  assign pushes   = r.kind == KIND_PUSH || r.kind == KIND_PUSH_DEQ;
  assign decides  = r.kind == KIND_DEQ || r.kind == KIND_PUSH_DEQ;
  assign extracts = r.kind == KIND_EXTRACT || (decides && r.ext_valid);
  assign leave    = in_valid && in_ready;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      rows[lane] = row_buffer[in_buffer][lane];
    end
  end

  function automatic logic [ENTRIES-1:0] first_of(input logic [ENTRIES-1:0] bits);
    logic [ENTRIES-1:0] result;
    logic               seen;
    seen = 1'b0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      result[i] = bits[i] && !seen;
      seen      = seen || bits[i];
    end
    return result;
  endfunction

  function automatic olist_entry_t entry_at(input row_t row, input logic [ENTRIES-1:0] onehot);
    olist_entry_t result;
    result = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      result = result | (onehot[i] ? row[i] : '0);
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Extract
  // --------------------------------------------------------------------------
  logic         [LANES-1:0][ENTRIES-1:0] ext_hit;
  logic                                  ext_found;
  olist_entry_t                          ext_entry;

  always_comb begin
    ext_found = 1'b0;
    ext_entry = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      ext_hit[lane] = (extracts && in_lanes[lane].role.extract) ? in_id_match[lane] : '0;
      if (ext_hit[lane] != '0) begin
        ext_found = 1'b1;
        ext_entry = entry_at(rows[lane], first_of(ext_hit[lane]));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Full list and pushed entry
  // --------------------------------------------------------------------------
  logic        full;
  logic        push_active;
  logic        deq_active;
  logic        push_lane_valid;
  lane_index_t push_lane;
  logic        spill_lane_valid;
  lane_index_t spill_lane;

  assign full        = pushes && (in_total - TOTAL_W'(ext_found) == TOTAL_W'(LIST_MAX));
  assign push_active = pushes && !full;
  assign deq_active  = decides && !full;

  always_comb begin
    push_lane_valid  = 1'b0;
    push_lane        = '0;
    spill_lane_valid = 1'b0;
    spill_lane       = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (in_lanes[lane].valid && in_lanes[lane].role.push) begin
        push_lane_valid = 1'b1;
        push_lane       = LANE_W'(lane);
      end
      if (in_lanes[lane].valid && in_lanes[lane].role.spill) begin
        spill_lane_valid = 1'b1;
        spill_lane       = LANE_W'(lane);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Decision key
  // --------------------------------------------------------------------------
  // The request key serves when any entry left after the extract, or the
  // pushed one, is eligible under it. Otherwise the key is clamped to the
  // smallest key of the list and the bound.
  logic [LANES-1:0][ENTRIES-1:0] eligible_left;
  logic                          any_eligible;
  logic                          min_valid;
  key_t                          min_key;
  key_t                          key_eff;

  always_comb begin
    any_eligible = push_active && key_le(r.entry.key, r.key);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      eligible_left[lane] = in_eligible[lane] & ~ext_hit[lane];
      if (eligible_left[lane] != '0) begin
        any_eligible = 1'b1;
      end
    end
  end

  always_comb begin
    min_valid = 1'b0;
    min_key   = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (in_lanes[lane].valid && in_lane_min_valid[lane] && (!min_valid || key_lt(
              in_lane_min[lane], min_key
          ))) begin
        min_valid = 1'b1;
        min_key   = in_lane_min[lane];
      end
    end
    if (push_active && (!min_valid || key_lt(r.entry.key, min_key))) begin
      min_valid = 1'b1;
      min_key   = r.entry.key;
    end
    if (r.bound_valid && (!min_valid || key_lt(r.bound.key, min_key))) begin
      min_valid = 1'b1;
      min_key   = r.bound.key;
    end
    if (any_eligible || !min_valid || key_le(min_key, r.key)) begin
      key_eff = r.key;
    end else begin
      key_eff = min_key;
    end
  end

  // --------------------------------------------------------------------------
  // Pick in chain order
  // --------------------------------------------------------------------------
  logic         [  LANES-1:0][ENTRIES-1:0] take;
  logic                                    lane_found;
  lane_index_t                             win_lane;
  logic         [ENTRIES-1:0]              win_onehot;
  logic                                    pushed_eligible;
  logic                                    pushed_first;
  logic                                    winner_valid;
  olist_entry_t                            winner;
  logic                                    bound_beats;
  logic                                    bound_won;
  logic                                    take_winner;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        take[lane][i] = in_filled[lane][i] && !ext_hit[lane][i] &&
            key_le(rows[lane][i].key, key_eff);
      end
    end
    lane_found = 1'b0;
    win_lane   = '0;
    for (int unsigned lane = LANES; lane > 0; lane--) begin
      if (take[lane-1] != '0) begin
        lane_found = 1'b1;
        win_lane   = LANE_W'(lane - 1);
      end
    end
    win_onehot      = first_of(take[win_lane]);
    pushed_eligible = push_active && key_le(r.entry.key, key_eff);

    // The pushed entry goes after every entry of rank at or before its own.
    pushed_first    = 1'b0;
    if (pushed_eligible) begin
      if (!lane_found || !push_lane_valid) begin
        pushed_first = 1'b1;
      end else if (push_lane < win_lane) begin
        pushed_first = 1'b1;
      end else if (push_lane == win_lane) begin
        pushed_first = (take[push_lane] & in_filled[push_lane] & ~in_rank_after[push_lane]) == '0;
      end
    end

    winner_valid = lane_found || pushed_eligible;
    if (pushed_first) begin
      winner      = r.entry;
      bound_beats = key_lt(r.bound.rank, r.entry.rank);
    end else begin
      winner      = entry_at(rows[win_lane], win_onehot);
      bound_beats = (in_bound_before[win_lane] & win_onehot) != '0;
    end
    bound_won = deq_active && r.bound_valid && key_le(r.bound.key, key_eff) &&
        (!winner_valid || bound_beats);
    take_winner = deq_active && !bound_won && winner_valid && !pushed_first;
  end

  // --------------------------------------------------------------------------
  // Repair pair
  // --------------------------------------------------------------------------
  // The fuller sublist of the pair takes one entry from the other.
  logic        repair;
  logic        repair_found;
  lane_index_t repair_left;
  lane_index_t repair_right;
  logic        repair_fill_left;

  always_comb begin
    repair       = r.kind == KIND_REPAIR;
    repair_found = 1'b0;
    repair_left  = '0;
    repair_right = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (in_lanes[lane].valid && in_lanes[lane].role.repair_left) begin
        repair_found = 1'b1;
        repair_left  = LANE_W'(lane);
      end
      if (in_lanes[lane].valid && in_lanes[lane].role.repair_right) begin
        repair_right = LANE_W'(lane);
      end
    end
    repair_fill_left = in_lanes[repair_left].count >= in_lanes[repair_right].count;
  end

  // --------------------------------------------------------------------------
  // Structure
  // --------------------------------------------------------------------------
  logic         inserting;
  logic         insert_new;
  logic         push_overflow;
  olist_entry_t spill_entry;
  logic         spill_is_pushed;
  logic         spill_to_lane;
  logic         spill_new;
  logic         new_valid;
  logic         head_removal;
  count_t       spill_lane_left;

  always_comb begin
    logic push_loses;
    logic spill_loses_ext;
    logic spill_loses_win;
    inserting = push_active && !(deq_active && !bound_won && pushed_first);
    insert_new = inserting && !push_lane_valid;
    push_loses = (ext_hit[push_lane] != '0) || (take_winner && win_lane == push_lane);
    push_overflow = inserting && push_lane_valid && in_lanes[push_lane].count == FULL &&
        !push_loses;
    spill_is_pushed = in_rank_after[push_lane] == '0;
    spill_entry = spill_is_pushed ? r.entry : rows[push_lane][ENTRIES-1];
    spill_loses_ext = ext_hit[spill_lane] != '0;
    spill_loses_win = take_winner && win_lane == spill_lane;
    spill_lane_left = in_lanes[spill_lane].count - CNT_W'(spill_loses_ext) -
        CNT_W'(spill_loses_win);
    spill_to_lane = push_overflow && spill_lane_valid && spill_lane_left != FULL;
    spill_new = push_overflow && !spill_to_lane;
    new_valid = spill_new || insert_new;
    head_removal = r.kind == KIND_DEQ_HEAD && in_used != '0;
  end

  // A sublist put back on the free lists takes a few cycles to reach the
  // list output, so a new sublist can wait here for alloc_ready.
  assign in_ready        = !in_valid || ((out_ready || !out_valid) && (!new_valid || alloc_ready));

  assign alloc_take      = leave && new_valid;
  assign reserve_release = leave && r.reserved;

  always_comb begin
    alloc_avoid = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (in_lanes[lane].valid) begin
        alloc_avoid[in_lanes[lane].ptr[BANK_W-1:0]] = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Row edits
  // --------------------------------------------------------------------------
  row_t               edited       [LANES];
  count_t [LANES-1:0] edited_count;
  logic   [LANES-1:0] changed;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_edit
    logic                       remove_a_valid;
    logic         [ENTRIES-1:0] remove_a_hits;
    logic                       remove_b_valid;
    logic         [ENTRIES-1:0] remove_b_hits;
    logic                       insert_valid;
    logic                       prepend_valid;
    olist_entry_t               prepend_entry;
    logic                       append_valid;
    olist_entry_t               append_entry;
    logic                       is_left;
    logic                       is_right;
    count_t                     left_count;
    // The removed entries and the spill come from the pick above.
    /* verilator lint_off UNUSEDSIGNAL */
    logic                       removed_a_valid;
    olist_entry_t               removed_a;
    logic                       removed_b_valid;
    olist_entry_t               removed_b;
    logic                       spill_valid;
    olist_entry_t               spill;
    /* verilator lint_on UNUSEDSIGNAL */

    assign is_left    = repair && LANE_W'(lane) == repair_left;
    assign is_right   = repair && LANE_W'(lane) == repair_right;
    assign left_count = in_lanes[repair_left].count;

    always_comb begin
      remove_a_valid = 1'b0;
      remove_a_hits  = '0;
      remove_b_valid = 1'b0;
      remove_b_hits  = '0;
      insert_valid   = 1'b0;
      prepend_valid  = 1'b0;
      prepend_entry  = '0;
      append_valid   = 1'b0;
      append_entry   = '0;
      if (in_lanes[lane].valid) begin
        if (ext_hit[lane] != '0) begin
          remove_a_valid = 1'b1;
          remove_a_hits  = ext_hit[lane];
        end
        if (is_right && repair_fill_left) begin
          remove_a_valid = 1'b1;
          remove_a_hits  = in_filled[lane];
        end
        if (is_left && !repair_fill_left) begin
          remove_a_valid = 1'b1;
          remove_a_hits  = in_filled[lane] & ~(in_filled[lane] >> 1);
        end
        if (take_winner && LANE_W'(lane) == win_lane) begin
          remove_b_valid = 1'b1;
          remove_b_hits  = take[lane];
        end
        if (head_removal && in_lanes[lane].slot == '0) begin
          remove_b_valid = 1'b1;
          remove_b_hits  = in_filled[lane];
        end
        insert_valid = inserting && push_lane_valid && LANE_W'(lane) == push_lane;
        if (spill_to_lane && LANE_W'(lane) == spill_lane) begin
          prepend_valid = 1'b1;
          prepend_entry = spill_entry;
        end
        if (is_right && !repair_fill_left) begin
          prepend_valid = 1'b1;
          prepend_entry = rows[repair_left][IDX_W'(left_count-CNT_W'(1))];
        end
        if (is_left && repair_fill_left) begin
          append_valid = 1'b1;
          append_entry = rows[repair_right][0];
        end
      end
    end

    nmt_olist_lane_edit #(
        .ENTRIES(ENTRIES)
    ) u_edit (
        .row            (rows[lane]),
        .count          (in_lanes[lane].count),
        .filled         (in_filled[lane]),
        .remove_a_valid (remove_a_valid),
        .remove_a_hits  (remove_a_hits),
        .remove_b_valid (remove_b_valid),
        .remove_b_hits  (remove_b_hits),
        .insert_valid   (insert_valid),
        .rank_after     (in_rank_after[lane]),
        .entry          (r.entry),
        .prepend_valid  (prepend_valid),
        .prepend_entry  (prepend_entry),
        .append_valid   (append_valid),
        .append_entry   (append_entry),
        .row_out        (edited[lane]),
        .count_out      (edited_count[lane]),
        .removed_a_valid(removed_a_valid),
        .removed_a      (removed_a),
        .removed_b_valid(removed_b_valid),
        .removed_b      (removed_b),
        .spill_valid    (spill_valid),
        .spill          (spill)
    );

    assign changed[lane] = in_lanes[lane].valid && (remove_a_valid || remove_b_valid ||
        insert_valid || prepend_valid || append_valid);
  end

  // --------------------------------------------------------------------------
  // Response
  // --------------------------------------------------------------------------
  olist_status_e status;
  olist_entry_t  rsp_entry;
  key_t          rsp_key;
  olist_status_e ext_status;
  olist_entry_t  head_entry;

  always_comb begin
    head_entry = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (in_lanes[lane].valid && in_lanes[lane].slot == '0) begin
        head_entry = rows[lane][0];
      end
    end
  end

  always_comb begin
    status    = OLS_OK;
    rsp_entry = r.entry;
    rsp_key   = r.key;
    case (r.kind)
      KIND_PUSH: begin
        status = full ? OLS_FULL : OLS_OK;
      end
      KIND_DEQ, KIND_PUSH_DEQ: begin
        if (full) begin
          status = OLS_FULL;
        end else if (bound_won) begin
          rsp_entry = r.bound;
          rsp_key   = key_eff;
        end else if (winner_valid) begin
          rsp_entry = winner;
          rsp_key   = key_eff;
        end else begin
          status = OLS_EMPTY;
        end
      end
      KIND_EXTRACT: begin
        status    = ext_found ? OLS_OK : OLS_ABSENT;
        rsp_entry = ext_found ? ext_entry : r.entry;
      end
      KIND_DEQ_HEAD: begin
        status    = head_removal ? OLS_OK : OLS_EMPTY;
        rsp_entry = head_entry;
      end
      default: begin
        status = OLS_BADOP;
      end
    endcase
    if (decides && r.ext_valid) begin
      ext_status = ext_found ? OLS_OK : OLS_ABSENT;
    end else begin
      ext_status = OLS_BADOP;
    end
  end

  // --------------------------------------------------------------------------
  // Head before the operation
  // --------------------------------------------------------------------------
  logic                      head_check;
  olist_entry_t [HEAD_N-1:0] old_head;

  always_comb begin
    row_t   first_row;
    row_t   second_row;
    count_t first_count;
    first_row   = '0;
    second_row  = '0;
    first_count = '0;
    head_check  = insert_new;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (in_lanes[lane].valid && in_lanes[lane].role.head_first) begin
        head_check  = 1'b1;
        first_row   = rows[lane];
        first_count = in_lanes[lane].count;
      end
      if (in_lanes[lane].valid && in_lanes[lane].role.head_second) begin
        second_row = rows[lane];
      end
    end
    for (int unsigned index = 0; index < HEAD_N; index++) begin
      if (CNT_W'(index) < first_count) begin
        old_head[index] = first_row[index];
      end else begin
        old_head[index] = second_row[IDX_W'(CNT_W'(index)-first_count)];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Record for W
  // --------------------------------------------------------------------------
  w_record_t rec;
  ptr_t      spill_ptr;
  ptr_t      push_ptr;

  always_comb begin
    spill_ptr = spill_new ? alloc_ptr : in_lanes[spill_lane].ptr;
    push_ptr  = insert_new ? alloc_ptr : in_lanes[push_lane].ptr;
    if (push_overflow && spill_is_pushed) begin
      push_ptr = spill_ptr;
    end

    rec            = '0;
    rec.req        = r;
    rec.lanes      = in_lanes;
    rec.lane_write = changed;
    rec.new_valid  = new_valid;
    rec.new_first  = insert_new;
    rec.new_after  = in_push_slot;
    rec.new_ptr    = alloc_ptr;
    rec.respond    = !repair;
    rec.status     = status;
    rec.entry      = rsp_entry;
    rec.key        = rsp_key;
    rec.bound_won  = bound_won;
    rec.ext_status = ext_status;
    rec.ext_entry  = ext_entry;
    rec.inserted   = inserting;
    rec.removed    = 2'(ext_found) + 2'(take_winner) + 2'(head_removal);
    rec.head_check = head_check && !repair;
    rec.old_head   = old_head;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      rec.lane_count[lane] = edited_count[lane];
      rec.lane_freed[lane] = changed[lane] && edited_count[lane] == '0;
    end

    // Location writes
    if (inserting) begin
      rec.loc_valid[0] = 1'b1;
      rec.loc_id[0]    = r.entry.id;
      rec.loc_ptr[0]   = push_ptr;
    end
    if (push_overflow && !spill_is_pushed) begin
      rec.loc_valid[1] = 1'b1;
      rec.loc_id[1]    = spill_entry.id;
      rec.loc_ptr[1]   = spill_ptr;
    end
    if (repair && repair_found) begin
      rec.loc_valid[1] = 1'b1;
      if (repair_fill_left) begin
        rec.loc_id[1]  = rows[repair_right][0].id;
        rec.loc_ptr[1] = in_lanes[repair_left].ptr;
      end else begin
        rec.loc_id[1]  = rows[repair_left][IDX_W'(in_lanes[repair_left].count-CNT_W'(1))].id;
        rec.loc_ptr[1] = in_lanes[repair_right].ptr;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage W registers
  // --------------------------------------------------------------------------
  logic w_valid_q;

  assign out_valid = w_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
    end else if (out_ready || !w_valid_q) begin
      w_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (leave) begin
      out_rec <= rec;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        out_rows[lane] <= edited[lane];
      end
      out_new_row    <= '0;
      out_new_row[0] <= spill_new ? spill_entry : r.entry;
    end
  end

endmodule
