// ============================================================================
// nmt_release_buffer.sv : per-group flop buffers of the first entries
// ============================================================================
module nmt_release_buffer
  import nmt_pkg::*;
  import nmt_release_pkg::*;
#(
    parameter int unsigned GROUPS  = 5,
    parameter int unsigned DEPTH   = BUFFER_DEPTH,
    parameter int unsigned HEAD_N  = RELEASE_HEAD_N,
    parameter int unsigned GROUP_W = 3,
    parameter int unsigned COUNT_W = 11,
    parameter int unsigned FILL_W  = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Removal of a group head
    input logic               pop_en,
    input logic [GROUP_W-1:0] pop_group,

    // New entry
    input  logic                         push_en,
    input  logic           [GROUP_W-1:0] push_group,
    input  logic           [GROUP_W-1:0] push_next_group,
    input  release_entry_t               push_entry,
    output logic                         push_head,

    // Entries learnt from a head report, already aligned
    input logic                         merge_en,
    input logic           [GROUP_W-1:0] merge_group,
    input release_entry_t               merge_entry[HEAD_N],
    input logic           [ FILL_W-1:0] merge_count,
    input logic                         merge_any,

    // Answer to a push: every outside entry kept until then is in the engine
    input logic               retire_en,
    input logic [GROUP_W-1:0] retire_group,
    input key_t               retire_stamp,

    // Group of the answer registered at the end of this cycle
    input logic [GROUP_W-1:0] next_group,

    // Group state
    output logic                         head_valid    [         GROUPS],
    output release_entry_t               head_entry    [         GROUPS],
    output logic                         unknown       [         GROUPS],
    output logic           [ FILL_W-1:0] length        [         GROUPS],
    output logic           [COUNT_W-1:0] count         [         GROUPS],
    // Fence of the answered group, and its outside entries that may still
    // be in flight
    output release_order_t               answer_fence,
    output logic                         answer_partial,
    output logic                         kept_valid    [OUTSIDE_SLOTS+1],
    output release_order_t               kept_entry    [OUTSIDE_SLOTS+1]
);


  localparam int unsigned ENTRY_BITS = $bits(release_entry_t);
  localparam int unsigned ORDER_BITS = $bits(release_order_t);

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  release_entry_t               entry_q               [       GROUPS] [        DEPTH];
  logic           [ FILL_W-1:0] length_q              [       GROUPS];
  logic           [COUNT_W-1:0] count_q               [       GROUPS];
  release_order_t               fence_q               [       GROUPS];
  release_order_t               last_q                [       GROUPS];

  // Entries outside the buffer that may still be in flight, each kept until
  // the answer to a given push. Past OUTSIDE_SLOTS they share one floor.
  logic                         slot_valid_q          [       GROUPS] [OUTSIDE_SLOTS];
  release_order_t               slot_entry_q          [       GROUPS] [OUTSIDE_SLOTS];
  key_t                         slot_retire_q         [       GROUPS] [OUTSIDE_SLOTS];
  logic                         floor_valid_q         [       GROUPS];
  release_order_t               floor_min_q           [       GROUPS];
  key_t                         floor_retire_q        [       GROUPS];

  // Group state of the held push, picked in the cycle before
  key_t                         held_rank_q           [        DEPTH];
  key_t                         held_tail_key_q;
  logic           [ FILL_W-1:0] held_length_q;
  logic           [COUNT_W-1:0] held_count_q;
  release_order_t               held_last_q;

  // Group state answered in this cycle, picked in the cycle before
  release_order_t               answer_fence_q;
  logic           [ FILL_W-1:0] answer_length_q;
  logic                         answer_partial_q;
  logic                         answer_slot_valid_q   [OUTSIDE_SLOTS];
  release_order_t               answer_slot_entry_q   [OUTSIDE_SLOTS];
  key_t                         answer_slot_retire_q  [OUTSIDE_SLOTS];
  logic                         answer_floor_valid_q;
  release_order_t               answer_floor_min_q;
  key_t                         answer_floor_retire_q;

  for (genvar g = 0; g < GROUPS; g++) begin : g_state_out
    assign head_valid[g] = length_q[g] != '0;
    assign head_entry[g] = entry_q[g][0];
    assign unknown[g]    = (count_q[g] != '0) && (length_q[g] == '0);
    assign length[g]     = length_q[g];
    assign count[g]      = count_q[g];
  end

  // --------------------------------------------------------------------------
  // Push path
  // --------------------------------------------------------------------------
  // A removal of this cycle arrives late from the selector, so both paths
  // build their result for either outcome on the entries before it, and the
  // removal only picks one at the flops.
  release_entry_t               push_old               [DEPTH];
  logic           [ FILL_W-1:0] push_length;
  logic           [COUNT_W-1:0] push_count;
  logic                         push_popped;
  logic           [  DEPTH-1:0] push_before_new;
  logic                         push_new_before;
  logic                         push_dropped_before;
  logic                         push_last_before;
  release_order_t               push_last;

  // Results for a head kept (0) and a head removed (1)
  logic           [ FILL_W-1:0] push_left_length       [    2];
  logic           [COUNT_W-1:0] push_left_count        [    2];
  logic           [  DEPTH-1:0] push_case_ahead        [    2];
  logic                         push_case_inside       [    2];
  logic                         push_case_insert       [    2];
  logic                         push_case_drop         [    2];
  release_entry_t               push_spread            [    2] [DEPTH+1];
  release_entry_t               push_case_new          [    2] [  DEPTH];
  logic           [ FILL_W-1:0] push_case_length       [    2];
  logic                         push_case_set_fence    [    2];
  release_order_t               push_case_fence        [    2];
  logic                         push_case_outside      [    2];
  release_order_t               push_case_outside_entry[    2];
  logic                         push_case_new_last     [    2];
  logic                         push_case_head         [    2];

  // Selected outcome, for the testbench trace
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [  DEPTH-1:0] push_ahead;
  logic                         push_insert;
  logic                         push_drop;
  logic                         push_outside;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    push_old    = entry_q[push_group];
    push_length = held_length_q;
    push_count  = held_count_q;
    push_popped = pop_en && (pop_group == push_group);

    // Compares that do not depend on the removal
    for (int unsigned i = 0; i < DEPTH; i++) begin
      push_before_new[i] = key_le(held_rank_q[i], push_entry.rank);
    end
    push_last = held_last_q;
    push_last_before = key_le(push_last.rank, push_entry.rank);
    push_new_before = order_before(order_of(push_entry), push_last);
    push_dropped_before =
        order_before('{rank: held_rank_q[DEPTH-1], key: held_tail_key_q}, push_last);

    for (int unsigned c = 0; c < 2; c++) begin
      push_left_length[c] = push_length - FILL_W'(c);
      push_left_count[c]  = push_count - COUNT_W'(c);

      // Older entries of equal key stay ahead, and so does a head being
      // removed. The buffer is sorted, so the entries ahead form a prefix.
      for (int unsigned i = 0; i < DEPTH; i++) begin
        push_case_ahead[c][i] = (FILL_W'(i) < push_length) &&
            (((i == 0) && (c == 1)) || push_before_new[i]);
      end
      push_case_inside[c] = 1'b0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if ((FILL_W'(i) < push_length) && !push_case_ahead[c][i]) begin
          push_case_inside[c] = 1'b1;
        end
      end

      // Insert inside the known entries, or append to a complete group
      push_case_insert[c] = push_case_inside[c] || ((COUNT_W'(push_length) == push_count) &&
          ((c == 1) || (push_length < FILL_W'(DEPTH))));
      push_case_drop[c] = push_case_insert[c] && (c == 0) && (push_length == FILL_W'(DEPTH));

      // Entries with the push in place, one more than the buffer holds
      for (int unsigned i = 0; i <= DEPTH; i++) begin
        if ((i < DEPTH) && push_case_ahead[c][i%DEPTH]) begin
          push_spread[c][i] = push_old[i%DEPTH];
        end else if ((i == 0) || push_case_ahead[c][(i+DEPTH-1)%DEPTH]) begin
          push_spread[c][i] = push_entry;
        end else begin
          push_spread[c][i] = push_old[(i+DEPTH-1)%DEPTH];
        end
      end
      for (int unsigned i = 0; i < DEPTH; i++) begin
        push_case_new[c][i] = (c == 1) ? push_spread[c][i+1] : push_spread[c][i];
      end
      push_case_length[c] = (push_case_insert[c] && !push_case_drop[c]) ?
          push_left_length[c] + FILL_W'(1) : push_left_length[c];

      // The last entry of the buffer bounds the known part of the group
      push_case_set_fence[c] = push_case_insert[c] && (push_case_drop[c] || !push_case_inside[c]);
      push_case_fence[c] = order_of(push_case_drop[c] ? push_spread[c][DEPTH-1] : push_entry);

      // A dropped or unbuffered entry may still be on its way to the engine.
      // Only one that comes before the last entry of the group can hide
      // between reported entries. Both candidates are compared at once.
      push_case_new_last[c] = (push_left_count[c] == '0) || push_last_before;
      push_case_outside_entry[c] = order_of(push_case_drop[c] ? push_old[DEPTH-1] : push_entry);
      push_case_outside[c] = (push_case_drop[c] || !push_case_insert[c]) &&
          (push_left_count[c] != '0) &&
          (push_case_drop[c] ? push_dropped_before : push_new_before);

      push_case_head[c] = push_case_insert[c] &&
          ((c == 1) ? !push_case_ahead[c][1] : !push_case_ahead[c][0]);
    end

    push_ahead   = push_case_ahead[push_popped];
    push_insert  = push_case_insert[push_popped];
    push_drop    = push_case_drop[push_popped];
    push_outside = push_case_outside[push_popped];
    push_head    = push_en && (push_popped ? push_case_head[1] : push_case_head[0]);
  end

  // --------------------------------------------------------------------------
  // Merge path
  // --------------------------------------------------------------------------
  release_entry_t              merge_old       [  DEPTH];
  logic           [FILL_W-1:0] merge_length;
  release_entry_t              merge_spread    [DEPTH+1];
  logic           [FILL_W-1:0] merge_room      [      2];
  logic           [FILL_W-1:0] merge_take      [      2];
  logic                        merge_fits      [      2];
  release_entry_t              merge_new       [      2] [DEPTH];
  logic           [FILL_W-1:0] merge_new_length[      2];
  release_order_t              merge_fence     [      2];
  logic           [HEAD_N-1:0] merge_place     [DEPTH+1];
  logic           [HEAD_N-1:0] merge_last      [      2];

  always_comb begin
    merge_old    = entry_q[merge_group];
    merge_length = answer_length_q;

    // Reported entries after the buffered ones, one more than the buffer holds
    for (int unsigned i = 0; i <= DEPTH; i++) begin
      for (int unsigned j = 0; j < HEAD_N; j++) begin
        merge_place[i][j] = FILL_W'(i) == merge_length + FILL_W'(j);
      end
      merge_spread[i] = (merge_place[i] == '0) ? merge_old[i%DEPTH] : '0;
      for (int unsigned j = 0; j < HEAD_N; j++) begin
        merge_spread[i] = merge_spread[i] | (merge_entry[j] & {ENTRY_BITS{merge_place[i][j]}});
      end
    end

    // The merge takes at least one entry when the report has one after the
    // buffer and the buffer has room, which avoids the count on the enable.
    for (int unsigned c = 0; c < 2; c++) begin
      merge_room[c] = FILL_W'(DEPTH) - merge_length + FILL_W'(c);
      merge_take[c] = (merge_count < merge_room[c]) ? merge_count : merge_room[c];
      merge_fits[c] = merge_any && ((c == 1) || (merge_length != FILL_W'(DEPTH)));
      for (int unsigned i = 0; i < DEPTH; i++) begin
        merge_new[c][i] = (c == 1) ? merge_spread[i+1] : merge_spread[i];
      end
      merge_new_length[c] = merge_length - FILL_W'(c) + merge_take[c];

      // Last entry taken, the first one when none or one is taken
      for (int unsigned j = 1; j < HEAD_N; j++) begin
        merge_last[c][j] = FILL_W'(j) + FILL_W'(1) == merge_take[c];
      end
      merge_last[c][0] = merge_last[c][HEAD_N-1:1] == '0;
      merge_fence[c]   = '0;
      for (int unsigned j = 0; j < HEAD_N; j++) begin
        merge_fence[c] = merge_fence[c] |
            (order_of(merge_entry[j]) & {ORDER_BITS{merge_last[c][j]}});
      end
    end
  end

  // --------------------------------------------------------------------------
  // Group update
  // --------------------------------------------------------------------------
  // Every group forms its next state for both outcomes of the removal.
  release_entry_t               entry_next       [GROUPS] [        DEPTH];
  logic           [ FILL_W-1:0] length_next      [GROUPS];
  logic           [COUNT_W-1:0] count_next       [GROUPS];
  release_order_t               fence_next       [GROUPS];
  release_order_t               last_next        [GROUPS];
  logic                         slot_valid_next  [GROUPS] [OUTSIDE_SLOTS];
  release_order_t               slot_entry_next  [GROUPS] [OUTSIDE_SLOTS];
  key_t                         slot_retire_next [GROUPS] [OUTSIDE_SLOTS];
  logic                         floor_valid_next [GROUPS];
  release_order_t               floor_min_next   [GROUPS];
  key_t                         floor_retire_next[GROUPS];

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic                               popped;
    logic                               pushed;
    logic                               merged           [2];
    logic                               retiring;
    logic           [OUTSIDE_SLOTS-1:0] slot_free;
    logic           [OUTSIDE_SLOTS-1:0] slot_take;
    logic                               floor_keep;
    release_entry_t                     case_entry       [2] [        DEPTH];
    logic           [       FILL_W-1:0] case_length      [2];
    logic           [      COUNT_W-1:0] case_count       [2];
    release_order_t                     case_fence       [2];
    release_order_t                     case_last        [2];
    logic                               case_slot_valid  [2] [OUTSIDE_SLOTS];
    release_order_t                     case_slot_entry  [2] [OUTSIDE_SLOTS];
    key_t                               case_slot_retire [2] [OUTSIDE_SLOTS];
    logic                               case_floor_valid [2];
    release_order_t                     case_floor_min   [2];
    key_t                               case_floor_retire[2];

    assign popped   = pop_en && (pop_group == GROUP_W'(g));
    assign pushed   = push_en && (push_group == GROUP_W'(g));
    assign retiring = retire_en && (retire_group == GROUP_W'(g));

    // First slot free after this cycle's answer
    always_comb begin
      slot_take = '0;
      for (int unsigned k = 0; k < OUTSIDE_SLOTS; k++) begin
        slot_free[k] = !slot_valid_q[g][k] ||
            (retiring && key_le(slot_retire_q[g][k], retire_stamp));
      end
      for (int unsigned k = 0; k < OUTSIDE_SLOTS; k++) begin
        if (slot_free[k] && (slot_take == '0)) begin
          slot_take[k] = 1'b1;
        end
      end
      floor_keep = floor_valid_q[g] && !(retiring && key_le(floor_retire_q[g], retire_stamp));
    end

    always_comb begin
      for (int unsigned c = 0; c < 2; c++) begin
        merged[c]      = merge_en && (merge_group == GROUP_W'(g)) && merge_fits[c];

        // Entries
        case_entry[c]  = entry_q[g];
        case_length[c] = length_q[g];
        if (pushed) begin
          case_entry[c]  = push_case_new[c];
          case_length[c] = push_case_length[c];
        end else if (merged[c]) begin
          case_entry[c]  = merge_new[c];
          case_length[c] = merge_new_length[c];
        end else if (c == 1) begin
          for (int unsigned i = 0; i + 1 < DEPTH; i++) begin
            case_entry[c][i] = entry_q[g][i+1];
          end
          case_length[c] = length_q[g] - FILL_W'(1);
        end

        // Logical entry count
        case_count[c] = count_q[g];
        if (pushed && (c == 0)) begin
          case_count[c] = count_q[g] + COUNT_W'(1);
        end else if ((c == 1) && !pushed) begin
          case_count[c] = count_q[g] - COUNT_W'(1);
        end

        // Fence
        case_fence[c] = fence_q[g];
        if (pushed && push_case_set_fence[c]) begin
          case_fence[c] = push_case_fence[c];
        end else if (merged[c]) begin
          case_fence[c] = merge_fence[c];
        end

        // Last entry of the group
        case_last[c] = last_q[g];
        if (pushed && push_case_new_last[c]) begin
          case_last[c] = order_of(push_entry);
        end

        // Outside entries, kept until the answer to the current push
        for (int unsigned k = 0; k < OUTSIDE_SLOTS; k++) begin
          case_slot_valid[c][k]  = slot_valid_q[g][k];
          case_slot_entry[c][k]  = slot_entry_q[g][k];
          case_slot_retire[c][k] = slot_retire_q[g][k];
          if (pushed && push_case_outside[c] && slot_take[k]) begin
            case_slot_valid[c][k]  = 1'b1;
            case_slot_entry[c][k]  = push_case_outside_entry[c];
            case_slot_retire[c][k] = push_entry.key;
          end else if (slot_free[k]) begin
            case_slot_valid[c][k] = 1'b0;
          end
        end
        case_floor_min[c]    = floor_min_q[g];
        case_floor_retire[c] = floor_retire_q[g];
        if (pushed && push_case_outside[c] && (slot_take == '0)) begin
          case_floor_valid[c]  = 1'b1;
          case_floor_retire[c] = push_entry.key;
          if (!floor_keep || order_before(push_case_outside_entry[c], floor_min_q[g])) begin
            case_floor_min[c] = push_case_outside_entry[c];
          end
        end else begin
          case_floor_valid[c] = floor_keep;
        end
      end
    end

    // The removal picks the outcome
    always_comb begin
      entry_next[g]        = popped ? case_entry[1] : case_entry[0];
      length_next[g]       = popped ? case_length[1] : case_length[0];
      count_next[g]        = popped ? case_count[1] : case_count[0];
      fence_next[g]        = popped ? case_fence[1] : case_fence[0];
      last_next[g]         = popped ? case_last[1] : case_last[0];
      slot_valid_next[g]   = popped ? case_slot_valid[1] : case_slot_valid[0];
      slot_entry_next[g]   = popped ? case_slot_entry[1] : case_slot_entry[0];
      slot_retire_next[g]  = popped ? case_slot_retire[1] : case_slot_retire[0];
      floor_valid_next[g]  = popped ? case_floor_valid[1] : case_floor_valid[0];
      floor_min_next[g]    = popped ? case_floor_min[1] : case_floor_min[0];
      floor_retire_next[g] = popped ? case_floor_retire[1] : case_floor_retire[0];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        length_q[g]      <= '0;
        count_q[g]       <= '0;
        floor_valid_q[g] <= 1'b0;
        for (int unsigned k = 0; k < OUTSIDE_SLOTS; k++) begin
          slot_valid_q[g][k] <= 1'b0;
        end
      end else begin
        entry_q[g]        <= entry_next[g];
        length_q[g]       <= length_next[g];
        count_q[g]        <= count_next[g];
        fence_q[g]        <= fence_next[g];
        last_q[g]         <= last_next[g];
        slot_valid_q[g]   <= slot_valid_next[g];
        slot_entry_q[g]   <= slot_entry_next[g];
        slot_retire_q[g]  <= slot_retire_next[g];
        floor_valid_q[g]  <= floor_valid_next[g];
        floor_min_q[g]    <= floor_min_next[g];
        floor_retire_q[g] <= floor_retire_next[g];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Held push group
  // --------------------------------------------------------------------------
  // The push compares start from flops, because the held group register
  // drives the wide entry select and reaches them late. The ranks, fill and
  // last entry of the group held in the next cycle are picked from the next
  // state.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_length_q   <= '0;
      held_count_q    <= '0;
      held_last_q     <= last_q[push_next_group];
      held_tail_key_q <= entry_q[push_next_group][DEPTH-1].key;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        held_rank_q[i] <= entry_q[push_next_group][i].rank;
      end
    end else begin
      held_length_q   <= length_next[push_next_group];
      held_count_q    <= count_next[push_next_group];
      held_last_q     <= last_next[push_next_group];
      held_tail_key_q <= entry_next[push_next_group][DEPTH-1].key;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        held_rank_q[i] <= entry_next[push_next_group][i].rank;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Answered group
  // --------------------------------------------------------------------------
  // The fence, the outside entries and whether the buffer holds only part
  // of the group are picked for the group answered in the next cycle from
  // the next state, so that the merge starts from flops instead of a wide
  // group select.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_fence_q        <= fence_q[next_group];
      answer_partial_q      <= 1'b0;
      answer_length_q       <= '0;
      answer_slot_entry_q   <= slot_entry_q[next_group];
      answer_slot_retire_q  <= slot_retire_q[next_group];
      answer_floor_valid_q  <= 1'b0;
      answer_floor_min_q    <= floor_min_q[next_group];
      answer_floor_retire_q <= floor_retire_q[next_group];
      for (int unsigned k = 0; k < OUTSIDE_SLOTS; k++) begin
        answer_slot_valid_q[k] <= 1'b0;
      end
    end else begin
      answer_fence_q        <= fence_next[next_group];
      answer_partial_q      <= COUNT_W'(length_next[next_group]) != count_next[next_group];
      answer_length_q       <= length_next[next_group];
      answer_slot_valid_q   <= slot_valid_next[next_group];
      answer_slot_entry_q   <= slot_entry_next[next_group];
      answer_slot_retire_q  <= slot_retire_next[next_group];
      answer_floor_valid_q  <= floor_valid_next[next_group];
      answer_floor_min_q    <= floor_min_next[next_group];
      answer_floor_retire_q <= floor_retire_next[next_group];
    end
  end

  assign answer_fence   = answer_fence_q;
  assign answer_partial = answer_partial_q;

  always_comb begin
    for (int unsigned k = 0; k < OUTSIDE_SLOTS; k++) begin
      kept_valid[k] = answer_slot_valid_q[k] &&
          !(retire_en && key_le(answer_slot_retire_q[k], retire_stamp));
      kept_entry[k] = answer_slot_entry_q[k];
    end
    kept_valid[OUTSIDE_SLOTS] = answer_floor_valid_q &&
        !(retire_en && key_le(answer_floor_retire_q, retire_stamp));
    kept_entry[OUTSIDE_SLOTS] = answer_floor_min_q;
  end

endmodule
