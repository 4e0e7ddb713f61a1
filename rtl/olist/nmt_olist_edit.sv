// ============================================================================
// nmt_olist_edit.sv : sublist row insert, remove, split and borrow
// ============================================================================
module nmt_olist_edit
  import nmt_pkg::*;
#(
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned HEAD_N  = 1
) (
    // Operation
    input logic                                 insert,
    input logic                                 remove,
    input logic                                 swap,
    input logic                                 list_empty,
    input olist_entry_t                         entry,
    input logic         [$clog2(ENTRIES+1)-1:0] index,
    input logic         [$clog2(ENTRIES+1)-1:0] insert_index,
    input logic                                 split_right,
    input logic                                 borrow_left,
    input logic                                 borrow_right,
    input logic                                 prepend,
    input olist_entry_t                         prepend_entry,

    // Head position
    input logic                         slot_first,
    input logic                         slot_second,
    input logic [$clog2(ENTRIES+1)-1:0] first_count,
    input logic                         left_read,
    input logic                         right_read,

    // Rows as read
    input olist_entry_t [          ENTRIES-1:0] row_left,
    input olist_entry_t [          ENTRIES-1:0] row_target,
    input olist_entry_t [          ENTRIES-1:0] row_right,
    input logic         [$clog2(ENTRIES+1)-1:0] count_left,
    input logic         [$clog2(ENTRIES+1)-1:0] count_target,
    input logic         [$clog2(ENTRIES+1)-1:0] count_right,

    // Target sublist
    output olist_entry_t                         removed,
    output olist_entry_t [          ENTRIES-1:0] target_row,
    output logic         [$clog2(ENTRIES+1)-1:0] target_count,
    output logic                                 target_write,
    output logic                                 target_freed,

    // Neighbour or new sublist
    output logic         [                  1:0] other_kind,
    output olist_entry_t [          ENTRIES-1:0] other_row,
    output logic         [$clog2(ENTRIES+1)-1:0] other_count,
    output logic                                 other_write,
    output logic                                 other_freed,

    // Location updates
    output logic      entry_moved,
    output logic      entry_to_other,
    output logic      shifted_valid,
    output entry_id_t shifted,
    output logic      shifted_to_other,

    // Head report
    output logic         head_changed,
    output olist_entry_t head_entry  [HEAD_N]
);

  localparam int unsigned CNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam logic [CNT_W-1:0] FULL = CNT_W'(ENTRIES);

  localparam logic [1:0] OTHER_NONE = 2'd0;
  localparam logic [1:0] OTHER_LEFT = 2'd1;
  localparam logic [1:0] OTHER_RIGHT = 2'd2;
  localparam logic [1:0] OTHER_NEW = 2'd3;

  typedef olist_entry_t [ENTRIES-1:0] row_t;

  // --------------------------------------------------------------------------
  // Row shifts
  // --------------------------------------------------------------------------
  row_t                     removed_row;
  row_t                     inserted_row;
  row_t                     borrowed_left_row;
  row_t                     borrowed_right_row;
  row_t                     right_shift_down;
  row_t                     right_shift_up;
  row_t                     single_row;
  row_t                     swapped_row;
  logic         [CNT_W-1:0] swap_index;
  olist_entry_t             tail;
  olist_entry_t             left_tail;

  assign removed   = row_target[IDX_W'(index)];
  assign left_tail = prepend ? prepend_entry : row_left[IDX_W'(count_left-CNT_W'(1))];
  assign tail      = (index == FULL) ? entry : row_target[ENTRIES-1];

  always_comb begin
    for (int unsigned slot = 0; slot < ENTRIES; slot++) begin
      // Remove at index
      if (CNT_W'(slot) < index || slot == ENTRIES - 1) begin
        removed_row[slot] = row_target[slot];
      end else begin
        removed_row[slot] = row_target[slot+1];
      end

      // Insert at index, dropping the last entry of a full row
      if (CNT_W'(slot) < index) begin
        inserted_row[slot] = row_target[slot];
      end else if (CNT_W'(slot) == index) begin
        inserted_row[slot] = entry;
      end else begin
        inserted_row[slot] = row_target[slot-1];
      end

      // Remove at index, then take the left tail in front
      if (slot == 0) begin
        borrowed_left_row[slot] = left_tail;
      end else if (CNT_W'(slot) <= index) begin
        borrowed_left_row[slot] = row_target[slot-1];
      end else begin
        borrowed_left_row[slot] = row_target[slot];
      end

      // Remove at index, then take the right head at the end
      if (slot == ENTRIES - 1) begin
        borrowed_right_row[slot] = row_right[0];
      end else begin
        borrowed_right_row[slot] = removed_row[slot];
      end

      // Right neighbour gives its head or takes the tail
      if (slot == ENTRIES - 1) begin
        right_shift_down[slot] = row_right[slot];
      end else begin
        right_shift_down[slot] = row_right[slot+1];
      end

      if (slot == 0) begin
        right_shift_up[slot] = tail;
      end else begin
        right_shift_up[slot] = row_right[slot-1];
      end

      single_row[slot] = list_empty ? entry : tail;
    end
  end

  // Remove at index, then insert the new entry where it now belongs
  assign swap_index = (index < insert_index) ? insert_index - CNT_W'(1) : insert_index;

  always_comb begin
    for (int unsigned slot = 0; slot < ENTRIES; slot++) begin
      if (CNT_W'(slot) < swap_index) begin
        swapped_row[slot] = removed_row[slot];
      end else if (CNT_W'(slot) == swap_index) begin
        swapped_row[slot] = entry;
      end else begin
        swapped_row[slot] = removed_row[slot-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Edit selection
  // --------------------------------------------------------------------------
  logic target_full;

  assign target_full = count_target == FULL;

  always_comb begin
    target_row       = row_target;
    target_count     = count_target;
    target_write     = 1'b0;
    target_freed     = 1'b0;
    other_kind       = OTHER_NONE;
    other_row        = row_right;
    other_count      = count_right;
    other_write      = 1'b0;
    other_freed      = 1'b0;
    entry_moved      = 1'b0;
    entry_to_other   = 1'b0;
    shifted_valid    = 1'b0;
    shifted          = tail.id;
    shifted_to_other = 1'b0;

    if (remove) begin
      target_count = count_target - CNT_W'(1);
      target_row   = removed_row;
      target_write = 1'b1;

      if (prepend) begin
        target_row   = borrowed_left_row;
        target_count = count_target;
      end else if (count_target == CNT_W'(1)) begin
        target_write = 1'b0;
        target_freed = 1'b1;
      end else if (borrow_left) begin
        target_row    = borrowed_left_row;
        target_count  = FULL;
        other_kind    = OTHER_LEFT;
        other_row     = row_left;
        other_count   = count_left - CNT_W'(1);
        other_freed   = count_left == CNT_W'(1);
        shifted_valid = 1'b1;
        shifted       = left_tail.id;
      end else if (borrow_right) begin
        target_row    = borrowed_right_row;
        target_count  = FULL;
        other_kind    = OTHER_RIGHT;
        other_row     = right_shift_down;
        other_count   = count_right - CNT_W'(1);
        other_freed   = count_right == CNT_W'(1);
        other_write   = count_right != CNT_W'(1);
        shifted_valid = 1'b1;
        shifted       = row_right[0].id;
      end
    end else if (swap) begin
      target_row   = swapped_row;
      target_write = 1'b1;
      entry_moved  = 1'b1;
    end else if (insert) begin
      entry_moved = 1'b1;

      if (list_empty) begin
        other_kind     = OTHER_NEW;
        other_row      = single_row;
        other_count    = CNT_W'(1);
        other_write    = 1'b1;
        entry_to_other = 1'b1;
      end else begin
        target_row   = inserted_row;
        target_write = 1'b1;
        if (!target_full) begin
          target_count = count_target + CNT_W'(1);
        end else begin
          // The tail leaves a full row, and it is the new entry itself when
          // that goes last.
          entry_to_other   = index == FULL;
          shifted_valid    = index != FULL;
          shifted_to_other = 1'b1;
          other_write      = 1'b1;
          if (split_right) begin
            other_kind  = OTHER_RIGHT;
            other_row   = right_shift_up;
            other_count = count_right + CNT_W'(1);
          end else begin
            other_kind  = OTHER_NEW;
            other_row   = single_row;
            other_count = CNT_W'(1);
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Head report
  // --------------------------------------------------------------------------
  // The first entries after the edit lie in the rows this operation holds,
  // in chain order left, target, new, right.
  localparam int unsigned CHAIN_ROWS = 4;

  logic [  CNT_W:0] global_index;
  row_t             chain_row    [CHAIN_ROWS];
  logic [CNT_W-1:0] chain_count  [CHAIN_ROWS];

  logic [CNT_W-1:0] first_index;

  // A swap changes the entries from the lower of its two positions on
  assign first_index = (swap && swap_index < index) ? swap_index : index;

  always_comb begin
    if (slot_first) begin
      global_index = {1'b0, first_index};
    end else begin
      global_index = {1'b0, first_count} + {1'b0, first_index};
    end

    head_changed = (insert && list_empty) ||
        ((insert || remove || swap) && (slot_first || slot_second) &&
         (global_index < (CNT_W + 1)'(HEAD_N)));
  end

  always_comb begin
    chain_row[0] = other_kind == OTHER_LEFT ? other_row : row_left;
    chain_count[0] = (left_read && slot_second) ?
        ((other_kind == OTHER_LEFT) ? (other_freed ? '0 : other_count) : count_left) : '0;
    chain_row[1] = target_row;
    chain_count[1] = (target_freed || (insert && list_empty)) ? '0 : target_count;
    chain_row[2] = other_row;
    chain_count[2] = (other_kind == OTHER_NEW) ? other_count : '0;
    chain_row[3] = other_kind == OTHER_RIGHT ? other_row : row_right;
    chain_count[3] = right_read ?
        ((other_kind == OTHER_RIGHT) ? (other_freed ? '0 : other_count) : count_right) : '0;
  end

  always_comb begin
    for (int unsigned head = 0; head < HEAD_N; head++) begin
      logic [CNT_W:0] offset;
      logic           found;
      offset           = (CNT_W + 1)'(head);
      found            = 1'b0;
      head_entry[head] = chain_row[1][0];
      for (int unsigned row = 0; row < CHAIN_ROWS; row++) begin
        if (!found) begin
          if (offset < {1'b0, chain_count[row]}) begin
            head_entry[head] = chain_row[row][IDX_W'(offset)];
            found            = 1'b1;
          end else begin
            offset = offset - {1'b0, chain_count[row]};
          end
        end
      end
    end
  end

endmodule
