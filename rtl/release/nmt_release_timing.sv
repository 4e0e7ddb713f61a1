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

  localparam int unsigned COUNT_W = $clog2(DUE_HISTORY + 1);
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
  // cycles before it, so the count of cycles in which the entry was already
  // due gives its due cycle.
  logic          [COUNT_W-1:0] due_count;
  logic                        due_valid_q;
  cycle_t                      due_cycle_q;
  release_kind_e               due_kind_q;
  entry_id_t                   due_id_q;

  always_comb begin
    due_count = '0;
    for (int unsigned j = 0; j < DUE_HISTORY; j++) begin
      if (history_valid_q[j] && key_le(taken_key_q, history_key_q[j])) begin
        due_count = due_count + COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due_valid_q <= 1'b0;
    end else begin
      due_valid_q <= taken_valid_q;
    end
    due_cycle_q <= cycle_q - CYCLE_W'(due_count);
    due_kind_q  <= taken_kind_q;
    due_id_q    <= taken_id_q;
  end

  // --------------------------------------------------------------------------
  // Stage C: visibility cycle
  // --------------------------------------------------------------------------
  cycle_t next_slot_q;
  cycle_t earliest;
  cycle_t visible;

  assign earliest = due_cycle_q + CYCLE_W'(N_REL);
  assign visible  = cycle_le(earliest, next_slot_q) ? next_slot_q : earliest;

  // The slot bound follows the cycle count while the list is idle, so that
  // it never falls half a range behind.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_slot_q <= '0;
    end else if (due_valid_q) begin
      next_slot_q <= visible + CYCLE_W'(SLOT_CYCLES);
    end else if (!cycle_le(cycle_q, next_slot_q)) begin
      next_slot_q <= cycle_q;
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
  cycle_t                      queue_visible;
  cycle_t                      present_cycle;
  cycle_t                      next_cycle;

  nmt_fifo_flop #(
      .WIDTH(QUEUE_W),
      .DEPTH(OUTPUT_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (due_valid_q),
      .in_ready (queue_in_ready),
      .in_data  ({due_kind_q, due_id_q, visible}),
      .out_valid(queue_out_valid),
      .out_ready(queue_out_ready),
      .out_data (queue_out_data),
      .level    (queue_level),
      .full     (queue_full),
      .empty    (queue_empty)
  );

  assign {queue_kind, queue_id, queue_visible} = queue_out_data;

  // Room for the queue, the two stages ahead of it and one more entry
  assign pop_room = (32'(queue_level) + 32'(taken_valid_q) + 32'(due_valid_q)) < OUTPUT_DEPTH - 1;

  // --------------------------------------------------------------------------
  // Presentation
  // --------------------------------------------------------------------------
  assign present_cycle = queue_visible - CYCLE_W'(RELEASE_LEAD);
  assign next_cycle = cycle_q + CYCLE_W'(1);
  assign queue_out_ready = queue_out_valid && cycle_le(present_cycle, next_cycle);

  logic rel_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rel_valid_q <= 1'b0;
      rel_late    <= 1'b0;
    end else begin
      rel_valid_q <= queue_out_ready;
      rel_late    <= queue_out_ready && (present_cycle != next_cycle);
    end
    rel_kind <= queue_kind;
    rel_id   <= queue_id;
  end

  // Low from the first cycle of a reset
  assign rel_valid = rel_valid_q && rst_n;

endmodule
