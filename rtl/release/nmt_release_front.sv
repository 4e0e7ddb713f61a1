// ============================================================================
// nmt_release_front.sv : list time following the client's logical cycle
// ============================================================================
module nmt_release_front
  import nmt_pkg::*;
  import nmt_release_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Logical cycle of the client, its time base and the increment that
    // the time base adds after it
    input cycle_t                       front_cycle,
    input front_time_t                  front_time,
    input logic        [TIME_INC_W-1:0] time_inc,

    // Stops, each checked against the earliest head beside the selector's
    // final compare: the kept targets by key and the strides as base and
    // increment
    output key_t                            target_key [FRONT_HISTORY],
    output front_time_t                     stride_base,
    output logic        [   TIME_INC_W-1:0] stride_inc,
    input  logic        [FRONT_TARGETS-1:0] head_due,

    // Push that the selector does not see yet, and whether the list may move
    input logic push_valid,
    input key_t push_key,
    input logic head_first,
    input logic hold,
    input logic pending,

    // Latest first-due cycle whose release would still take the next slot
    input logic   slot_valid,
    input cycle_t slot_floor,

    // Head first due at the list time it moves to in this cycle
    output logic   take_now,
    output cycle_t take_cycle,

    // List time
    output cycle_t list_cycle,
    output key_t   list_key,
    output cycle_t horizon
);

  // --------------------------------------------------------------------------
  // Target history
  // --------------------------------------------------------------------------
  // The client's cycles arrive in order but may jump. Each new one is kept
  // with its exact time and the increment that follows it, so that the list
  // can stop on any of them. Whether a kept cycle directly follows the next
  // older one is kept beside it.
  //
  // The client presents every cycle at which the increment changes, so the
  // increment is constant between two kept cycles unless the newer one is
  // such a change. A change ahead of the list time is never dropped, because
  // the steps across a gap would then take the wrong increment. A full
  // history drops its oldest entry that is passed or no change, or else the
  // new cycle when that is no change, which the client presents again.
  cycle_t                          history_cycle_q [FRONT_HISTORY];
  front_time_t                     history_time_q  [FRONT_HISTORY];
  logic        [   TIME_INC_W-1:0] history_inc_q   [FRONT_HISTORY];
  logic                            history_valid_q [FRONT_HISTORY];
  logic                            history_change_q[FRONT_HISTORY];
  logic                            follows_q       [FRONT_HISTORY];
  logic                            target_new;
  logic                            target_change;
  logic        [FRONT_HISTORY-1:0] droppable;
  logic        [  FRONT_HISTORY:0] shift;
  logic                            target_keep;
  logic        [FRONT_HISTORY-1:0] ahead;

  // A dropped change is for the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            change_lost;
  /* verilator lint_on UNUSEDSIGNAL */

  assign target_new    = !history_valid_q[0] || (front_cycle != history_cycle_q[0]);
  assign target_change = !history_valid_q[0] || (time_inc != history_inc_q[0]);

  // Entry i moves down when an entry at or below it is dropped
  always_comb begin
    for (int unsigned i = 0; i < FRONT_HISTORY; i++) begin
      droppable[i] = !history_valid_q[i] || !ahead[i] || !history_change_q[i];
    end
    shift[FRONT_HISTORY] = 1'b0;
    for (int i = FRONT_HISTORY - 1; i >= 0; i--) begin
      shift[i] = shift[i+1] || droppable[i];
    end
    target_keep = shift[0] || target_change;
    if (!shift[0]) begin
      shift = '1;
    end
  end

  assign change_lost = target_new && target_change && (droppable == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < FRONT_HISTORY; i++) begin
        history_valid_q[i] <= 1'b0;
        follows_q[i]       <= 1'b0;
      end
    end else if (target_new && target_keep) begin
      history_valid_q[0] <= 1'b1;
      follows_q[0] <= shift[1] && history_valid_q[0] &&
          (front_cycle == history_cycle_q[0] + CYCLE_W'(1));
      for (int unsigned i = 1; i < FRONT_HISTORY; i++) begin
        if (shift[i]) begin
          history_valid_q[i] <= history_valid_q[i-1];
          follows_q[i]       <= follows_q[i-1] && shift[i+1];
        end
      end
    end
    if (target_new && target_keep) begin
      history_cycle_q[0]  <= front_cycle;
      history_time_q[0]   <= front_time;
      history_inc_q[0]    <= time_inc;
      history_change_q[0] <= target_change;
      for (int unsigned i = 1; i < FRONT_HISTORY; i++) begin
        if (shift[i]) begin
          history_cycle_q[i]  <= history_cycle_q[i-1];
          history_time_q[i]   <= history_time_q[i-1];
          history_inc_q[i]    <= history_inc_q[i-1];
          history_change_q[i] <= history_change_q[i-1];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Strides
  // --------------------------------------------------------------------------
  // Steps from the list time take the increment that follows the kept cycle
  // the list last moved to, which holds up to the next kept change. The list
  // leaves reset one cycle before the client's first cycle, so that it moves
  // to that cycle and takes its increment.
  cycle_t                       cycle_q;
  front_time_t                  time_q;
  logic        [TIME_INC_W-1:0] inc_q;
  front_time_t                  stride_time[STRIDES];
  logic                         move_en;

  always_comb begin
    for (int unsigned j = 0; j < STRIDES; j++) begin
      stride_time[j] = time_q + (FRONT_TIME_W'(inc_q) << j);
    end
  end

  assign stride_base = time_q;
  assign stride_inc  = inc_q;

  // --------------------------------------------------------------------------
  // Candidate stops
  // --------------------------------------------------------------------------
  // A stop is allowed where the earliest head is not yet due, so every entry
  // is first due exactly at a stop. The kept targets ahead of the list time
  // are a prefix of the history, newest first.
  cycle_t                     gap           [FRONT_HISTORY];
  cycle_t                     nearest_gap;
  logic   [FRONT_HISTORY-1:0] nearest_pick;
  logic                       nearest_later;
  logic                       nearest_valid;
  logic   [FRONT_HISTORY-1:0] oldest_ahead;
  logic   [FRONT_HISTORY-1:0] next_cycle;
  logic   [FRONT_TARGETS-1:0] push_due;
  logic   [FRONT_HISTORY-1:0] clear;
  logic   [      STRIDES-1:0] stride_fits;
  logic   [      STRIDES-1:0] stride_clear;

  for (genvar i = 0; i < FRONT_HISTORY; i++) begin : g_history_key
    assign target_key[i] = front_key(history_time_q[i]);
  end

  // A push held at the intake can be due at a stop, and then a head that
  // does not precede it is not taken there until the selector sees it.
  always_comb begin
    for (int unsigned i = 0; i < FRONT_HISTORY; i++) begin
      push_due[i] = push_valid && key_le(push_key, target_key[i]);
    end
    for (int unsigned j = 0; j < STRIDES; j++) begin
      push_due[FRONT_HISTORY+j] = push_valid &&
          key_le_sum(push_key, time_q, FRONT_TIME_W'(inc_q) << j);
    end
    for (int unsigned i = 0; i < FRONT_HISTORY; i++) begin
      gap[i]        = history_cycle_q[i] - cycle_q;
      ahead[i]      = history_valid_q[i] && (gap[i] != '0) && !gap[i][CYCLE_W-1];
      next_cycle[i] = history_cycle_q[i] == cycle_q + CYCLE_W'(1);
      clear[i]      = ahead[i] && !head_due[i] && !push_due[i];
    end
    for (int unsigned i = 0; i < FRONT_HISTORY; i++) begin
      oldest_ahead[i] = ahead[i] && ((i + 1 == FRONT_HISTORY) || !ahead[(i+1)%FRONT_HISTORY]);
    end

    // The oldest flag wins, and the pick is an AND-OR of one-hot flags
    nearest_later = 1'b0;
    for (int i = FRONT_HISTORY - 1; i >= 0; i--) begin
      nearest_pick[i] = oldest_ahead[i] && !nearest_later;
      nearest_later   = nearest_later || oldest_ahead[i];
    end

    nearest_valid = ahead != '0;
    nearest_gap   = '0;
    for (int unsigned i = 0; i < FRONT_HISTORY; i++) begin
      nearest_gap = nearest_gap | (gap[i] & {CYCLE_W{nearest_pick[i]}});
    end

    // A step of 2^j cycles stays short of the nearest target
    for (int unsigned j = 0; j < STRIDES; j++) begin
      stride_fits[j] = nearest_valid && ((nearest_gap >> (j + 1)) != '0 ||
          (nearest_gap[j] && ((nearest_gap & CYCLE_W'((64'd1 << j) - 1)) != '0)));
      stride_clear[j] = stride_fits[j] && !head_due[FRONT_HISTORY+j] && !push_due[FRONT_HISTORY+j];
    end
  end

  // --------------------------------------------------------------------------
  // Move
  // --------------------------------------------------------------------------
  // The latest clear target wins. When the target after it is the next
  // cycle, the head is first due there, so the list moves straight to it
  // and the head is taken in the same cycle. Below the oldest kept target the
  // longest clear stride is taken, or a single step of the increment. Every
  // choice is a one-hot pick of flags already computed.
  logic        [FRONT_HISTORY-1:0] newest_clear;
  logic        [FRONT_HISTORY-1:0] clear_newer;
  logic        [      STRIDES-1:0] longest_stride;
  logic        [      STRIDES-1:0] stride_pick;
  logic                            stride_later;
  logic                            clear_any;
  logic                            next_any;
  logic                            stride_any;
  logic        [FRONT_HISTORY-1:0] history_pick;
  logic        [FRONT_HISTORY-1:0] history_due;
  logic        [      STRIDES-1:0] stride_take;
  logic                            step_take;
  cycle_t                          move_cycle;
  front_time_t                     move_time;
  logic        [   TIME_INC_W-1:0] move_inc;
  logic                            move_due;

  always_comb begin
    for (int unsigned i = 0; i < FRONT_HISTORY; i++) begin
      clear_newer[i] = 1'b0;
      for (int unsigned k = 0; k < i; k++) begin
        clear_newer[i] = clear_newer[i] || clear[k];
      end
      newest_clear[i] = clear[i] && !clear_newer[i];
    end
    for (int unsigned j = 0; j < STRIDES; j++) begin
      longest_stride[j] = stride_clear[j] && ((j + 1 == STRIDES) || !stride_clear[(j+1)%STRIDES]);
    end
    stride_later = 1'b0;
    for (int j = STRIDES - 1; j >= 0; j--) begin
      stride_pick[j] = longest_stride[j] && !stride_later;
      stride_later   = stride_later || longest_stride[j];
    end
    clear_any  = clear != '0;
    next_any   = (oldest_ahead & next_cycle) != '0;
    stride_any = stride_clear != '0;

    // Kept target taken, and whether the head is first due there
    for (int unsigned i = 0; i < FRONT_HISTORY; i++) begin
      if (clear_any) begin
        history_due[i] = (i + 1 < FRONT_HISTORY) && newest_clear[(i+1)%FRONT_HISTORY] &&
            follows_q[i];
        history_pick[i] = history_due[i] || (newest_clear[i] && !((i != 0) &&
            follows_q[(i+FRONT_HISTORY-1)%FRONT_HISTORY]));
      end else begin
        history_due[i]  = next_any && nearest_pick[i];
        history_pick[i] = history_due[i];
      end
    end
    for (int unsigned j = 0; j < STRIDES; j++) begin
      stride_take[j] = !clear_any && !next_any && stride_any && stride_pick[j];
    end
    step_take  = !clear_any && !next_any && !stride_any;

    // Every choice is a one-hot AND-OR of flags already computed
    move_cycle = '0;
    move_time  = '0;
    move_inc   = '0;
    move_due   = step_take && head_due[FRONT_HISTORY] && (head_first || !push_due[FRONT_HISTORY]);
    for (int unsigned i = 0; i < FRONT_HISTORY; i++) begin
      move_cycle = move_cycle | (history_cycle_q[i] & {CYCLE_W{history_pick[i]}});
      move_time  = move_time | (history_time_q[i] & {FRONT_TIME_W{history_pick[i]}});
      move_inc   = move_inc | (history_inc_q[i] & {TIME_INC_W{history_pick[i]}});
      move_due   = move_due || (history_due[i] && head_due[i] && (head_first || !push_due[i]));
    end
    for (int unsigned j = 0; j < STRIDES; j++) begin
      move_cycle = move_cycle | ((cycle_q + CYCLE_W'(64'd1 << j)) &
          {CYCLE_W{stride_take[j] || ((j == 0) && step_take)}});
      move_time = move_time | (stride_time[j] &
          {FRONT_TIME_W{stride_take[j] || ((j == 0) && step_take)}});
    end
    if (history_pick == '0) begin
      move_inc = inc_q;
    end
  end

  // A head that is due at a kept target no later than the slot floor is
  // released in the next slot whatever its exact due cycle, so it is taken
  // at once and the list stays put. This keeps up with heads due faster than
  // one per slot while the list time lags.
  logic   [FRONT_HISTORY-1:0] bound_hit;
  logic                       bound_take;
  cycle_t                     bound_cycle;
  logic   [FRONT_HISTORY-1:0] bound_pick;
  logic                       bound_later;

  always_comb begin
    for (int unsigned i = 0; i < FRONT_HISTORY; i++) begin
      bound_hit[i] = ahead[i] && slot_valid && head_due[i] && (head_first || !push_due[i]) &&
          cycle_le(history_cycle_q[i], slot_floor);
    end
    bound_later = 1'b0;
    for (int i = FRONT_HISTORY - 1; i >= 0; i--) begin
      bound_pick[i] = bound_hit[i] && !bound_later;
      bound_later   = bound_later || bound_hit[i];
    end
    bound_cycle = '0;
    for (int unsigned i = 0; i < FRONT_HISTORY; i++) begin
      bound_cycle = bound_cycle | (history_cycle_q[i] & {CYCLE_W{bound_pick[i]}});
    end
    bound_take = !hold && (bound_hit != '0);
  end

  assign move_en = !hold && nearest_valid && !bound_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q <= '1;
      time_q  <= '0;
      inc_q   <= '0;
    end else if (move_en) begin
      cycle_q <= move_cycle;
      time_q  <= move_time;
      inc_q   <= move_inc;
    end
  end

  assign take_now   = (move_en && move_due) || bound_take;
  assign take_cycle = bound_take ? bound_cycle : move_cycle;

  assign list_cycle = cycle_q;
  assign list_key   = front_key(time_q);

  // --------------------------------------------------------------------------
  // Horizon
  // --------------------------------------------------------------------------
  // An entry not yet taken is first due at the list time or later, and one
  // that is due there may still be on its way to the queue.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      horizon <= CYCLE_W'(N_REL);
    end else begin
      horizon <= cycle_q + CYCLE_W'(N_REL) + CYCLE_W'(!pending);
    end
  end

endmodule
