// ============================================================================
// nmt_release_front.sv : list time following the client's logical cycle
// ============================================================================
module nmt_release_front
  import nmt_pkg::*;
  import nmt_release_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Logical cycle of the client and its time base
    input cycle_t                       front_cycle,
    input front_time_t                  front_time,
    input logic        [TIME_INC_W-1:0] time_inc,

    // Earliest group head, the push of this cycle that the selector does not
    // see yet, and whether the list may move
    input logic best_valid,
    input key_t best_key,
    input logic push_valid,
    input key_t push_key,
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
  // with its exact time, so that the list can stop on any of them.
  cycle_t      history_cycle_q[FRONT_HISTORY];
  front_time_t history_time_q [FRONT_HISTORY];
  logic        history_valid_q[FRONT_HISTORY];
  logic        target_new;

  assign target_new = !history_valid_q[0] || (front_cycle != history_cycle_q[0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < FRONT_HISTORY; i++) begin
        history_valid_q[i] <= 1'b0;
      end
    end else if (target_new) begin
      history_valid_q[0] <= 1'b1;
      for (int unsigned i = 1; i < FRONT_HISTORY; i++) begin
        history_valid_q[i] <= history_valid_q[i-1];
      end
    end
    if (target_new) begin
      history_cycle_q[0] <= front_cycle;
      history_time_q[0]  <= front_time;
      for (int unsigned i = 1; i < FRONT_HISTORY; i++) begin
        history_cycle_q[i] <= history_cycle_q[i-1];
        history_time_q[i]  <= history_time_q[i-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Candidate stops
  // --------------------------------------------------------------------------
  // A stop is allowed where the earliest head is not yet due, so every entry
  // is first due exactly at a stop. Kept targets come first. Between the
  // list time and the oldest kept target ahead of it the time is extended by
  // powers of two of the increment.
  cycle_t                          cycle_q;
  front_time_t                     time_q;
  logic        [FRONT_HISTORY-1:0] ahead;
  logic        [FRONT_HISTORY-1:0] clear;
  logic        [      STRIDES-1:0] stride_fits;
  logic        [      STRIDES-1:0] stride_clear;
  front_time_t                     stride_time   [STRIDES];
  cycle_t                          nearest_cycle;
  front_time_t                     nearest_time;
  logic                            nearest_valid;

  always_comb begin
    nearest_valid = 1'b0;
    nearest_cycle = cycle_q;
    nearest_time  = time_q;
    for (int unsigned i = 0; i < FRONT_HISTORY; i++) begin
      ahead[i] = history_valid_q[i] && (history_cycle_q[i] != cycle_q) &&
          cycle_le(cycle_q, history_cycle_q[i]);
      clear[i] = ahead[i] && (!best_valid || !key_le(best_key, front_key(history_time_q[i]))) &&
          (!push_valid || !key_le(push_key, front_key(history_time_q[i])));
      if (ahead[i]) begin
        nearest_valid = 1'b1;
        nearest_cycle = history_cycle_q[i];
        nearest_time  = history_time_q[i];
      end
    end
    for (int unsigned j = 0; j < STRIDES; j++) begin
      stride_time[j] = time_q + (FRONT_TIME_W'(time_inc) << j);
      stride_fits[j] = nearest_valid && cycle_le(cycle_q + CYCLE_W'(64'd1 << j), nearest_cycle) &&
          (cycle_q + CYCLE_W'(64'd1 << j) != nearest_cycle);
      stride_clear[j] = stride_fits[j] &&
          (!best_valid || !key_le(best_key, front_key(stride_time[j]))) &&
          (!push_valid || !key_le(push_key, front_key(stride_time[j])));
    end
  end

  // --------------------------------------------------------------------------
  // Move
  // --------------------------------------------------------------------------
  // The latest clear target wins. When the target after it is the next
  // cycle, the head is first due there, so the list moves straight to it
  // and the head is taken in the same cycle. Below the oldest kept target the
  // longest clear stride is taken, or a single step of the increment.
  logic        [$clog2(FRONT_HISTORY)-1:0] newest_clear;
  logic                                    clear_any;
  cycle_t                                  move_cycle;
  front_time_t                             move_time;
  logic                                    move_due;
  logic                                    move_en;

  always_comb begin
    clear_any    = clear != '0;
    newest_clear = '0;
    for (int i = FRONT_HISTORY - 1; i >= 0; i--) begin
      if (clear[i]) begin
        newest_clear = ($clog2(FRONT_HISTORY))'(i);
      end
    end

    move_cycle = cycle_q;
    move_time  = time_q;
    move_due   = 1'b0;
    if (clear_any) begin
      move_cycle = history_cycle_q[newest_clear];
      move_time  = history_time_q[newest_clear];
      if (newest_clear != '0) begin
        if (history_cycle_q[newest_clear-1] == history_cycle_q[newest_clear] + CYCLE_W'(1)) begin
          move_cycle = history_cycle_q[newest_clear-1];
          move_time  = history_time_q[newest_clear-1];
          move_due   = 1'b1;
        end
      end
    end else if (nearest_cycle == cycle_q + CYCLE_W'(1)) begin
      move_cycle = nearest_cycle;
      move_time  = nearest_time;
      move_due   = 1'b1;
    end else if (stride_clear != '0) begin
      for (int unsigned j = 0; j < STRIDES; j++) begin
        if (stride_clear[j]) begin
          move_cycle = cycle_q + CYCLE_W'(64'd1 << j);
          move_time  = stride_time[j];
        end
      end
    end else begin
      move_cycle = cycle_q + CYCLE_W'(1);
      move_time  = stride_time[0];
      move_due   = 1'b1;
    end

    // The push of this cycle may be the entry that is due
    move_due = move_due && best_valid && key_le(best_key, front_key(move_time));
  end

  // A head that is due at a kept target no later than the slot floor is
  // released in the next slot whatever its exact due cycle, so it is taken
  // at once and the list stays put. This keeps up with heads due faster than
  // one per slot while the list time lags.
  logic   [FRONT_HISTORY-1:0] bound_hit;
  logic                       bound_take;
  cycle_t                     bound_cycle;

  always_comb begin
    bound_cycle = cycle_q;
    for (int unsigned i = 0; i < FRONT_HISTORY; i++) begin
      bound_hit[i] = ahead[i] && best_valid && slot_valid && key_le(
          best_key, front_key(history_time_q[i])) && cycle_le(history_cycle_q[i], slot_floor);
      if (bound_hit[i]) begin
        bound_cycle = history_cycle_q[i];
      end
    end
    bound_take = !hold && (bound_hit != '0);
  end

  assign move_en = !hold && nearest_valid && !bound_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q <= '0;
      time_q  <= '0;
    end else if (move_en) begin
      cycle_q <= move_cycle;
      time_q  <= move_time;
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
