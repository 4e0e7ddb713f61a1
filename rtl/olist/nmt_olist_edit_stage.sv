// ============================================================================
// nmt_olist_edit_stage.sv : edit stage control and result record
// ============================================================================
module nmt_olist_edit_stage
  import nmt_pkg::*;
#(
    parameter int unsigned PARENTS   = 64,
    parameter int unsigned POOL_SIZE = 192,
    parameter int unsigned BANKS     = 4,
    parameter int unsigned ENTRIES   = 64,
    parameter int unsigned SLOTS     = 32,
    parameter bit          LOC_EN    = 1'b1,
    parameter int unsigned LOC_DEPTH = 4096,
    parameter int unsigned HELD      = 16,
    parameter int unsigned PARENT_W  = 10,
    // The tag width shares its name with the package's tag width.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned TAG_W     = 8,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned HEAD_N    = 1
) (
    advance,
    edit_in,
    row_left,
    row_target,
    row_right,
    alloc_ready,
    alloc_ptr,
    alloc_take,
    alloc_avoid,
    alloc_stall,
    edit_out,
    target_row,
    other_row,
    spill_row
);

  // Ports are declared here because their types come from the shared record
  // definitions, which depend on the parameters.
  `include "nmt_olist_types.svh"

  input logic advance;
  input op_t edit_in;
  input row_t row_left;
  input row_t row_target;
  input row_t row_right;
  input logic alloc_ready;
  input ptr_t alloc_ptr;
  output logic alloc_take;
  output logic [BANKS-1:0] alloc_avoid;
  output logic alloc_stall;
  output op_t edit_out;
  output row_t target_row;
  output row_t other_row;
  output row_t spill_row;

  // --------------------------------------------------------------------------
  // Edit control
  // --------------------------------------------------------------------------
  olist_entry_t       removed;
  count_t             target_count;
  logic               target_write;
  logic               target_freed;
  logic         [1:0] other_kind;
  count_t             other_count;
  logic               other_write;
  logic               other_freed;
  logic               entry_moved;
  logic               entry_to_other;
  logic               shifted_valid;
  entry_id_t          shifted_id;
  logic               shifted_to_other;
  logic               head_changed;
  olist_entry_t       head             [HEAD_N];
  logic               insert;
  logic               remove;
  logic               swap;
  logic               entry_wins;
  logic               bound_wins;
  logic               need_alloc;
  logic               side_push;
  logic               side_alloc;
  row_t               edit_other_row;
  logic               push_front;
  olist_entry_t       push_tail;

  always_comb begin
    logic winner_first;
    logic entry_first;
    winner_first = !edit_in.rank_gt[IDX_W'(edit_in.position)];
    entry_first = edit_in.kind == KIND_PUSH_DEQ && edit_in.status == OLS_OK &&
        (!edit_in.has_winner || (!winner_first && edit_in.entry_eligible));

    // Final pick against the bound, which loses ties to both rivals
    bound_wins = edit_in.bound_eligible && edit_in.has_winner && edit_in.status == OLS_OK &&
        (entry_first ? edit_in.bound_first : edit_in.bound_rank_gt[IDX_W'(edit_in.position)]);
    entry_wins = entry_first && !bound_wins;
    swap = edit_in.valid && edit_in.swap && !entry_wins;
    remove = edit_in.valid && edit_in.remove && !entry_wins && !bound_wins && !edit_in.swap;
    insert = edit_in.valid && edit_in.insert;
    side_push = remove && edit_in.side_push;
    push_front = side_push && edit_in.push_front;
    side_alloc = side_push && edit_in.count_push == FULL && !edit_in.push_split_right &&
        !edit_in.push_front;
    need_alloc = side_alloc || (insert &&
        (edit_in.list_empty || (edit_in.count_target == FULL && !edit_in.split_right)));
  end

  // Tail that a full push sublist passes to the winner's sublist
  assign push_tail = (edit_in.push_position == FULL) ? edit_in.entry : row_left[ENTRIES-1];

  nmt_olist_edit #(
      .ENTRIES(ENTRIES),
      .HEAD_N (HEAD_N)
  ) u_edit (
      .insert          (insert),
      .remove          (remove),
      .swap            (swap),
      .list_empty      (edit_in.list_empty),
      .entry           (edit_in.entry),
      .index           (edit_in.position),
      .insert_index    (edit_in.insert_position),
      .split_right     (edit_in.split_right),
      .borrow_left     (edit_in.borrow_left),
      .borrow_right    (edit_in.borrow_right),
      .prepend         (push_front),
      .prepend_entry   (push_tail),
      .slot_first      (edit_in.slot_first),
      .slot_second     (edit_in.slot_second),
      .first_count     (edit_in.first_count),
      .left_read       (edit_in.read_left),
      .right_read      (edit_in.read_right),
      .row_left        (row_left),
      .row_target      (row_target),
      .row_right       (row_right),
      .count_left      (edit_in.count_left),
      .count_target    (edit_in.count_target),
      .count_right     (edit_in.count_right),
      .removed         (removed),
      .target_row      (target_row),
      .target_count    (target_count),
      .target_write    (target_write),
      .target_freed    (target_freed),
      .other_kind      (other_kind),
      .other_row       (edit_other_row),
      .other_count     (other_count),
      .other_write     (other_write),
      .other_freed     (other_freed),
      .entry_moved     (entry_moved),
      .entry_to_other  (entry_to_other),
      .shifted_valid   (shifted_valid),
      .shifted         (shifted_id),
      .shifted_to_other(shifted_to_other),
      .head_changed    (head_changed),
      .head_entry      (head)
  );

  // --------------------------------------------------------------------------
  // Pushed entry in its own sublist
  // --------------------------------------------------------------------------
  // The sublist of a PUSH_DEQ's pushed entry arrives in the left row and the
  // sublist after it in the right row. The insert and any split are written
  // as the other and the spill sublists of the operation.
  row_t            push_row;
  count_t          push_count;
  logic      [1:0] spill_kind;
  count_t          spill_count;
  logic            spill_write;
  logic            push_entry_spilled;
  logic            push_shifted_valid;
  entry_id_t       push_shifted;

  // Outputs for a removal or a head report are not used on this side.
  /* verilator lint_off PINCONNECTEMPTY */
  nmt_olist_edit #(
      .ENTRIES(ENTRIES),
      .HEAD_N (HEAD_N)
  ) u_push_edit (
      .insert          (side_push),
      .remove          (1'b0),
      .swap            (1'b0),
      .list_empty      (1'b0),
      .entry           (edit_in.entry),
      .index           (edit_in.push_position),
      .insert_index    (edit_in.push_position),
      .split_right     (edit_in.push_split_right),
      .borrow_left     (1'b0),
      .borrow_right    (1'b0),
      .prepend         (1'b0),
      .prepend_entry   (edit_in.entry),
      .slot_first      (1'b0),
      .slot_second     (1'b0),
      .first_count     ('0),
      .left_read       (1'b0),
      .right_read      (1'b0),
      .row_left        (row_left),
      .row_target      (row_left),
      .row_right       (row_right),
      .count_left      ('0),
      .count_target    (edit_in.count_push),
      .count_right     (edit_in.count_push_right),
      .removed         (),
      .target_row      (push_row),
      .target_count    (push_count),
      .target_write    (),
      .target_freed    (),
      .other_kind      (spill_kind),
      .other_row       (spill_row),
      .other_count     (spill_count),
      .other_write     (spill_write),
      .other_freed     (),
      .entry_moved     (),
      .entry_to_other  (push_entry_spilled),
      .shifted_valid   (push_shifted_valid),
      .shifted         (push_shifted),
      .shifted_to_other(),
      .head_changed    (),
      .head_entry      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign other_row = side_push ? push_row : edit_other_row;

  // --------------------------------------------------------------------------
  // Sublist allocation
  // --------------------------------------------------------------------------
  // New rows go away from the banks of their neighbours.
  always_comb begin
    alloc_avoid = '0;
    if (side_alloc) begin
      alloc_avoid[edit_in.ptr_push[BANK_W-1:0]] = 1'b1;
      if (edit_in.mark_push_right) begin
        alloc_avoid[edit_in.ptr_push_right[BANK_W-1:0]] = 1'b1;
      end
    end else if (!edit_in.list_empty) begin
      alloc_avoid[edit_in.ptr_target[BANK_W-1:0]] = 1'b1;
      if (edit_in.has_right) begin
        alloc_avoid[edit_in.ptr_right[BANK_W-1:0]] = 1'b1;
      end
    end
  end

  assign alloc_stall = need_alloc && !alloc_ready;
  assign alloc_take  = need_alloc && advance;

  // --------------------------------------------------------------------------
  // Result record
  // --------------------------------------------------------------------------
  always_comb begin
    op_t op;
    op = edit_in;
    if (op.kind != KIND_INSERT) begin
      op.result    = (entry_wins || op.status != OLS_OK) ? op.entry : removed;
      op.bound_win = op.bound_win || bound_wins;
      if (op.bound_win) begin
        op.result = op.bound;
      end
    end
    op.again = op.kind == KIND_PUSH_DEQ && op.status == OLS_OK && !entry_wins && !op.swap &&
        !op.side_push;
    op.side_push = side_push;
    if (op.kind == KIND_INSERT) begin
      op.head_changed = op.head_changed || head_changed;
    end else begin
      op.head_changed = head_changed;
    end
    op.remove           = remove;
    op.swap             = swap;
    op.insert           = insert;
    op.target_count_new = target_count;
    op.target_write     = target_write;
    op.target_freed     = target_freed;
    op.target_min_rank  = target_row[0].rank;
    op.other_kind       = other_kind;
    op.other_count      = other_count;
    op.other_write      = other_write;
    op.other_freed      = other_freed;
    op.other_min_rank   = other_row[0].rank;
    case (other_kind)
      OTHER_LEFT:  op.other_ptr = op.ptr_left;
      OTHER_RIGHT: op.other_ptr = op.ptr_right;
      default:     op.other_ptr = alloc_ptr;
    endcase
    op.loc_entry_valid = LOC_EN && entry_moved;
    op.loc_entry_ptr   = entry_to_other ? op.other_ptr : op.ptr_target;
    op.loc_shift_valid = LOC_EN && shifted_valid;
    op.loc_shift_id    = shifted_id;
    op.loc_shift_ptr   = shifted_to_other ? op.other_ptr : op.ptr_target;
    op.spill_kind      = '0;
    op.spill_ptr       = (spill_kind == OTHER_RIGHT) ? op.ptr_push_right : alloc_ptr;
    op.spill_count     = spill_count;
    op.spill_write     = 1'b0;
    op.spill           = spill_row[0];

    // The removal moves no entry, so the pushed entry and a spilled tail
    // take both location writes.
    if (side_push) begin
      op.other_ptr   = op.ptr_push;
      op.other_count = push_count;
      op.other_write = 1'b1;
      op.spill_kind  = spill_kind;
      op.spill_write = spill_write;
      if (push_front) begin
        op.spill_kind  = '0;
        op.spill_write = 1'b0;
        op.spill_ptr   = op.ptr_target;
      end
      op.loc_entry_valid = LOC_EN;
      op.loc_entry_ptr   = push_entry_spilled ? op.spill_ptr : op.ptr_push;
      op.loc_shift_valid = LOC_EN && push_shifted_valid;
      op.loc_shift_id    = push_shifted;
      op.loc_shift_ptr   = op.spill_ptr;
    end
    // A second pass that inserts beyond the first entries keeps the head
    // found by the first pass.
    if (op.kind != KIND_INSERT || head_changed) begin
      for (int unsigned index = 0; index < HEAD_N; index++) begin
        op.head[index] = head[index];
      end
    end
    edit_out = op;
  end

endmodule
