// ============================================================================
// nmt_release_timing.sv : release visibility cycles and presentation
// ============================================================================
module nmt_release_timing
  import nmt_pkg::*;
  import nmt_release_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Whole ns of the current cycle, modulo 2^24
    input key_t time_key,

    // Entry taken from the list in this cycle
    output logic          pop_room,
    input  logic          pop_en,
    input  key_t          pop_key,
    input  release_kind_e pop_kind,
    input  entry_id_t     pop_id,

    // Releases
    output logic          rel_valid,
    output release_kind_e rel_kind,
    output entry_id_t     rel_id,
    output logic          rel_late
);

  localparam int unsigned QUEUE_W = 1 + ENTRY_ID_W + CYCLE_W;
  localparam int unsigned LEVEL_W = $clog2(OUTPUT_DEPTH + 1);

  // --------------------------------------------------------------------------
  // Cycle count and time history
  // --------------------------------------------------------------------------
  cycle_t cycle_q;
  key_t   history_key_q  [DUE_HISTORY];
  logic   history_valid_q[DUE_HISTORY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q <= '0;
      for (int unsigned j = 0; j < DUE_HISTORY; j++) begin
        history_valid_q[j] <= 1'b0;
      end
    end else begin
      cycle_q            <= cycle_q + CYCLE_W'(1);
      history_valid_q[0] <= 1'b1;
      for (int unsigned j = 1; j < DUE_HISTORY; j++) begin
        history_valid_q[j] <= history_valid_q[j-1];
      end
    end
    history_key_q[0] <= time_key;
    for (int unsigned j = 1; j < DUE_HISTORY; j++) begin
      history_key_q[j] <= history_key_q[j-1];
    end
  end

  // --------------------------------------------------------------------------
  // Stage A: entry taken
  // --------------------------------------------------------------------------
  logic          taken_valid_q;
  key_t          taken_key_q;
  release_kind_e taken_kind_q;
  entry_id_t     taken_id_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_valid_q <= 1'b0;
    end else begin
      taken_valid_q <= pop_en;
    end
    taken_key_q  <= pop_key;
    taken_kind_q <= pop_kind;
    taken_id_q   <= pop_id;
  end

  // --------------------------------------------------------------------------
  // Stage B: first due cycle
  // --------------------------------------------------------------------------
  // The history holds the time of the cycle that took the entry and of the
  // cycles before it. The time base never falls, so the cycles in which the
  // entry was already due are a prefix, and the end of the prefix picks the
  // earliest visibility cycle from offsets computed beside the compares.
  logic          [DUE_HISTORY-1:0] due_seen;
  logic          [DUE_HISTORY-1:0] due_first;
  cycle_t                          due_earliest;
  logic                            due_valid_q;
  cycle_t                          earliest_q;
  cycle_t                          earliest_next_q;
  cycle_t                          earliest_present_q;
  release_kind_e                   due_kind_q;
  entry_id_t                       due_id_q;

  always_comb begin
    for (int unsigned j = 0; j < DUE_HISTORY; j++) begin
      due_seen[j] = history_valid_q[j] && key_le(taken_key_q, history_key_q[j]);
    end
    due_earliest = due_seen[0] ? '0 : cycle_q + CYCLE_W'(N_REL);
    for (int unsigned j = 0; j < DUE_HISTORY; j++) begin
      due_first[j] = due_seen[j] && ((j + 1 == DUE_HISTORY) || !due_seen[(j+1)%DUE_HISTORY]);
      if (due_first[j]) begin
        due_earliest = due_earliest | (cycle_q + CYCLE_W'(N_REL) - CYCLE_W'(j + 1));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due_valid_q <= 1'b0;
    end else begin
      due_valid_q <= taken_valid_q;
    end
    earliest_q         <= due_earliest;
    earliest_next_q    <= due_earliest + CYCLE_W'(SLOT_CYCLES);
    earliest_present_q <= due_earliest - CYCLE_W'(RELEASE_LEAD);
    due_kind_q         <= taken_kind_q;
    due_id_q           <= taken_id_q;
  end

  // --------------------------------------------------------------------------
  // Stage C: visibility cycle
  // --------------------------------------------------------------------------
  // The next free slot is also kept advanced by one slot and moved back to
  // its presentation cycle, so that only the compare stays in this stage.
  cycle_t next_slot_q;
  cycle_t next_slot_after_q;
  cycle_t next_present_q;
  logic   slot_bound;
  cycle_t present;

  assign slot_bound = cycle_le(earliest_q, next_slot_q);
  assign present    = slot_bound ? next_present_q : earliest_present_q;

  // The slot bound follows the cycle count while the list is idle, so that
  // it never falls half a range behind.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_slot_q       <= '0;
      next_slot_after_q <= CYCLE_W'(SLOT_CYCLES);
      next_present_q    <= -CYCLE_W'(RELEASE_LEAD);
    end else if (due_valid_q) begin
      next_slot_q <= slot_bound ? next_slot_after_q : earliest_next_q;
      next_slot_after_q <= (slot_bound ? next_slot_after_q : earliest_next_q) +
          CYCLE_W'(SLOT_CYCLES);
      next_present_q <= (slot_bound ? next_slot_after_q : earliest_next_q) - CYCLE_W'(RELEASE_LEAD);
    end else if (!cycle_le(cycle_q, next_slot_q)) begin
      next_slot_q       <= cycle_q;
      next_slot_after_q <= cycle_q + CYCLE_W'(SLOT_CYCLES);
      next_present_q    <= cycle_q - CYCLE_W'(RELEASE_LEAD);
    end
  end

  // --------------------------------------------------------------------------
  // Queue of scheduled releases
  // --------------------------------------------------------------------------
  logic                        queue_out_valid;
  logic                        queue_out_ready;
  logic          [QUEUE_W-1:0] queue_out_data;
  logic          [LEVEL_W-1:0] queue_level;

  // Room is kept from the level, so the flags are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        queue_in_ready;
  logic                        queue_full;
  logic                        queue_empty;
  /* verilator lint_on UNUSEDSIGNAL */
  release_kind_e               queue_kind;
  entry_id_t                   queue_id;
  cycle_t                      present_cycle;
  cycle_t                      next_cycle_q;

  nmt_fifo_flop #(
      .WIDTH(QUEUE_W),
      .DEPTH(OUTPUT_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (due_valid_q),
      .in_ready (queue_in_ready),
      .in_data  ({due_kind_q, due_id_q, present}),
      .out_valid(queue_out_valid),
      .out_ready(queue_out_ready),
      .out_data (queue_out_data),
      .level    (queue_level),
      .full     (queue_full),
      .empty    (queue_empty)
  );

  assign {queue_kind, queue_id, present_cycle} = queue_out_data;

  // Room for the queue, the two stages ahead of it and one more entry
  assign pop_room = (32'(queue_level) + 32'(taken_valid_q) + 32'(due_valid_q)) < OUTPUT_DEPTH - 1;

  // --------------------------------------------------------------------------
  // Presentation
  // --------------------------------------------------------------------------
  // The queue keeps the presentation cycle, and the cycle count is kept one
  // ahead as well, so one compare decides each presentation.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_cycle_q <= CYCLE_W'(1);
    end else begin
      next_cycle_q <= next_cycle_q + CYCLE_W'(1);
    end
  end

  assign queue_out_ready = queue_out_valid && cycle_le(present_cycle, next_cycle_q);

  logic rel_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rel_valid_q <= 1'b0;
      rel_late    <= 1'b0;
    end else begin
      rel_valid_q <= queue_out_ready;
      rel_late    <= queue_out_ready && (present_cycle != next_cycle_q);
    end
    rel_kind <= queue_kind;
    rel_id   <= queue_id;
  end

  // Low from the first cycle of a reset
  assign rel_valid = rel_valid_q && rst_n;

endmodule
