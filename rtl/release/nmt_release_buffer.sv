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
    input  release_entry_t               push_entry,
    output logic                         push_head,

    // Entries learnt from a head report, already aligned
    input logic                         merge_en,
    input logic           [GROUP_W-1:0] merge_group,
    input release_entry_t               merge_entry[HEAD_N],
    input logic           [ FILL_W-1:0] merge_count,

    // Answer to a push: every outside entry kept until then is in the engine
    input logic               retire_en,
    input logic [GROUP_W-1:0] retire_group,
    input key_t               retire_stamp,

    // Group state
    output logic                         head_valid[         GROUPS],
    output release_entry_t               head_entry[         GROUPS],
    output logic                         unknown   [         GROUPS],
    output logic           [ FILL_W-1:0] length    [         GROUPS],
    output logic           [COUNT_W-1:0] count     [         GROUPS],
    output release_order_t               fence     [         GROUPS],
    // Outside entries of the answered group that may still be in flight
    output logic                         kept_valid[OUTSIDE_SLOTS+1],
    output release_order_t               kept_entry[OUTSIDE_SLOTS+1]
);


  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  release_entry_t               entry_q       [GROUPS] [        DEPTH];
  logic           [ FILL_W-1:0] length_q      [GROUPS];
  logic           [COUNT_W-1:0] count_q       [GROUPS];
  release_order_t               fence_q       [GROUPS];
  release_order_t               last_q        [GROUPS];

  // Entries outside the buffer that may still be in flight, each kept until
  // the answer to a given push. Past OUTSIDE_SLOTS they share one floor.
  logic                         slot_valid_q  [GROUPS] [OUTSIDE_SLOTS];
  release_order_t               slot_entry_q  [GROUPS] [OUTSIDE_SLOTS];
  key_t                         slot_retire_q [GROUPS] [OUTSIDE_SLOTS];
  logic                         floor_valid_q [GROUPS];
  release_order_t               floor_min_q   [GROUPS];
  key_t                         floor_retire_q[GROUPS];

  for (genvar g = 0; g < GROUPS; g++) begin : g_state_out
    assign head_valid[g] = length_q[g] != '0;
    assign head_entry[g] = entry_q[g][0];
    assign unknown[g]    = (count_q[g] != '0) && (length_q[g] == '0);
    assign length[g]     = length_q[g];
    assign count[g]      = count_q[g];
    assign fence[g]      = fence_q[g];
  end

  // --------------------------------------------------------------------------
  // Push path
  // --------------------------------------------------------------------------
  // A removal of this cycle arrives late from the selector, so both paths
  // build their result on the entries before it and shift by one at the end.
  release_entry_t               push_old            [  DEPTH];
  logic           [ FILL_W-1:0] push_length;
  logic           [COUNT_W-1:0] push_count;
  logic                         push_popped;
  logic           [ FILL_W-1:0] push_left_length;
  logic           [COUNT_W-1:0] push_left_count;
  logic           [  DEPTH-1:0] push_ahead;
  logic                         push_inside;
  logic                         push_insert;
  logic                         push_drop;
  release_entry_t               push_spread         [DEPTH+1];
  release_entry_t               push_new            [  DEPTH];
  logic           [ FILL_W-1:0] push_new_length;
  logic                         push_set_fence;
  release_order_t               push_fence;
  logic                         push_outside;
  logic                         push_new_before;
  logic                         push_dropped_before;
  release_order_t               push_outside_entry;
  release_order_t               push_last;
  logic                         push_new_last;

  always_comb begin
    push_old         = entry_q[push_group];
    push_length      = length_q[push_group];
    push_count       = count_q[push_group];
    push_popped      = pop_en && (pop_group == push_group);
    push_left_length = push_length - FILL_W'(push_popped);
    push_left_count  = push_count - COUNT_W'(push_popped);

    // Older entries of equal key stay ahead, and so does a head being
    // removed. The buffer is sorted, so the entries ahead form a prefix.
    for (int unsigned i = 0; i < DEPTH; i++) begin
      push_ahead[i] = (FILL_W'(i) < push_length) &&
          (((i == 0) && push_popped) || key_le(push_old[i].rank, push_entry.rank));
    end
    push_inside = 1'b0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if ((FILL_W'(i) < push_length) && !push_ahead[i]) begin
        push_inside = 1'b1;
      end
    end

    // Insert inside the known entries, or append to a complete group
    push_insert = push_inside || ((COUNT_W'(push_length) == push_count) &&
        (push_popped || (push_length < FILL_W'(DEPTH))));
    push_drop = push_insert && !push_popped && (push_length == FILL_W'(DEPTH));

    // Entries with the push in place, one more than the buffer holds
    for (int unsigned i = 0; i <= DEPTH; i++) begin
      if ((i < DEPTH) && push_ahead[i%DEPTH]) begin
        push_spread[i] = push_old[i%DEPTH];
      end else if ((i == 0) || push_ahead[(i+DEPTH-1)%DEPTH]) begin
        push_spread[i] = push_entry;
      end else begin
        push_spread[i] = push_old[(i+DEPTH-1)%DEPTH];
      end
    end
    for (int unsigned i = 0; i < DEPTH; i++) begin
      push_new[i] = push_popped ? push_spread[i+1] : push_spread[i];
    end
    push_new_length = (push_insert && !push_drop) ? push_left_length + FILL_W'(1) :
        push_left_length;

    // The last entry of the buffer bounds the known part of the group
    push_set_fence = push_insert && (push_drop || !push_inside);
    push_fence = order_of(push_drop ? push_spread[DEPTH-1] : push_entry);

    // A dropped or unbuffered entry may still be on its way to the engine.
    // Only one that comes before the last entry of the group can hide
    // between reported entries. Both candidates are compared at once.
    push_last = last_q[push_group];
    push_new_last = (push_left_count == '0) || key_le(push_last.rank, push_entry.rank);
    push_new_before = order_before(order_of(push_entry), push_last);
    push_dropped_before = order_before(order_of(push_old[DEPTH-1]), push_last);
    push_outside_entry = order_of(push_drop ? push_old[DEPTH-1] : push_entry);
    push_outside = (push_drop || !push_insert) && (push_left_count != '0) &&
        (push_drop ? push_dropped_before : push_new_before);

    push_head = push_en && push_insert && (push_popped ? !push_ahead[1] : !push_ahead[0]);
  end

  // --------------------------------------------------------------------------
  // Merge path
  // --------------------------------------------------------------------------
  release_entry_t              merge_old        [  DEPTH];
  logic           [FILL_W-1:0] merge_length;
  logic                        merge_popped;
  logic           [FILL_W-1:0] merge_room;
  logic           [FILL_W-1:0] merge_take;
  release_entry_t              merge_spread     [DEPTH+1];
  release_entry_t              merge_new        [  DEPTH];
  logic           [FILL_W-1:0] merge_new_length;
  release_order_t              merge_fence;

  always_comb begin
    merge_old    = entry_q[merge_group];
    merge_length = length_q[merge_group];
    merge_popped = pop_en && (pop_group == merge_group);

    merge_room   = FILL_W'(DEPTH) - merge_length + FILL_W'(merge_popped);
    merge_take   = (merge_count < merge_room) ? merge_count : merge_room;

    // Reported entries after the buffered ones, one more than the buffer holds
    for (int unsigned i = 0; i <= DEPTH; i++) begin
      merge_spread[i] = merge_old[i%DEPTH];
      for (int unsigned j = 0; j < HEAD_N; j++) begin
        if (FILL_W'(i) == merge_length + FILL_W'(j)) begin
          merge_spread[i] = merge_entry[j];
        end
      end
    end
    for (int unsigned i = 0; i < DEPTH; i++) begin
      merge_new[i] = merge_popped ? merge_spread[i+1] : merge_spread[i];
    end
    merge_new_length = merge_length - FILL_W'(merge_popped) + merge_take;

    merge_fence      = order_of(merge_entry[0]);
    for (int unsigned j = 1; j < HEAD_N; j++) begin
      if (FILL_W'(j) + FILL_W'(1) == merge_take) begin
        merge_fence = order_of(merge_entry[j]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outside entries of the answered group
  // --------------------------------------------------------------------------
  always_comb begin
    for (int unsigned k = 0; k < OUTSIDE_SLOTS; k++) begin
      kept_valid[k] = slot_valid_q[retire_group][k] &&
          !(retire_en && key_le(slot_retire_q[retire_group][k], retire_stamp));
      kept_entry[k] = slot_entry_q[retire_group][k];
    end
    kept_valid[OUTSIDE_SLOTS] = floor_valid_q[retire_group] &&
        !(retire_en && key_le(floor_retire_q[retire_group], retire_stamp));
    kept_entry[OUTSIDE_SLOTS] = floor_min_q[retire_group];
  end

  // --------------------------------------------------------------------------
  // Group update
  // --------------------------------------------------------------------------
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic                     popped;
    logic                     pushed;
    logic                     merged;
    logic                     retiring;
    logic [OUTSIDE_SLOTS-1:0] slot_free;
    logic [OUTSIDE_SLOTS-1:0] slot_take;
    logic                     floor_keep;

    assign popped   = pop_en && (pop_group == GROUP_W'(g));
    assign pushed   = push_en && (push_group == GROUP_W'(g));
    assign merged   = merge_en && (merge_group == GROUP_W'(g)) && (merge_take != '0);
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

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        length_q[g]      <= '0;
        count_q[g]       <= '0;
        floor_valid_q[g] <= 1'b0;
        for (int unsigned k = 0; k < OUTSIDE_SLOTS; k++) begin
          slot_valid_q[g][k] <= 1'b0;
        end
      end else begin
        // Entries
        if (pushed) begin
          entry_q[g]  <= push_new;
          length_q[g] <= push_new_length;
        end else if (merged) begin
          entry_q[g]  <= merge_new;
          length_q[g] <= merge_new_length;
        end else if (popped) begin
          for (int unsigned i = 0; i + 1 < DEPTH; i++) begin
            entry_q[g][i] <= entry_q[g][i+1];
          end
          length_q[g] <= length_q[g] - FILL_W'(1);
        end

        // Logical entry count
        if (pushed && !popped) begin
          count_q[g] <= count_q[g] + COUNT_W'(1);
        end else if (popped && !pushed) begin
          count_q[g] <= count_q[g] - COUNT_W'(1);
        end

        // Fence
        if (pushed && push_set_fence) begin
          fence_q[g] <= push_fence;
        end else if (merged) begin
          fence_q[g] <= merge_fence;
        end

        // Last entry of the group
        if (pushed && push_new_last) begin
          last_q[g] <= order_of(push_entry);
        end

        // Outside entries, kept until the answer to the current push
        for (int unsigned k = 0; k < OUTSIDE_SLOTS; k++) begin
          if (pushed && push_outside && slot_take[k]) begin
            slot_valid_q[g][k]  <= 1'b1;
            slot_entry_q[g][k]  <= push_outside_entry;
            slot_retire_q[g][k] <= push_entry.key;
          end else if (slot_free[k]) begin
            slot_valid_q[g][k] <= 1'b0;
          end
        end
        if (pushed && push_outside && (slot_take == '0)) begin
          floor_valid_q[g]  <= 1'b1;
          floor_retire_q[g] <= push_entry.key;
          if (!floor_keep || order_before(push_outside_entry, floor_min_q[g])) begin
            floor_min_q[g] <= push_outside_entry;
          end
        end else begin
          floor_valid_q[g] <= floor_keep;
        end
      end
    end
  end

endmodule
