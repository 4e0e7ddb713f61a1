// ============================================================================
// nmt_release_timing.sv : release visibility cycles and release queue
// ============================================================================
module nmt_release_timing
  import nmt_pkg::*;
  import nmt_release_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Entry taken from the list in this cycle, first due in pop_cycle
    output logic          pop_room,
    input  logic          pop_en,
    input  cycle_t        pop_cycle,
    input  release_kind_e pop_kind,
    input  entry_id_t     pop_id,
    output logic          busy,
    output logic          slot_valid,
    output cycle_t        slot_floor,

    // Releases, taken by the client
    output logic          rel_valid,
    input  logic          rel_ready,
    output release_kind_e rel_kind,
    output entry_id_t     rel_id,
    output cycle_t        rel_cycle
);

  localparam int unsigned QUEUE_W = 1 + ENTRY_ID_W + CYCLE_W;
  localparam int unsigned LEVEL_W = $clog2(OUTPUT_DEPTH + 1);

  // --------------------------------------------------------------------------
  // Stage A: entry taken
  // --------------------------------------------------------------------------
  logic          taken_valid_q;
  cycle_t        taken_cycle_q;
  release_kind_e taken_kind_q;
  entry_id_t     taken_id_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_valid_q <= 1'b0;
    end else begin
      taken_valid_q <= pop_en;
    end
    taken_cycle_q <= pop_cycle;
    taken_kind_q  <= pop_kind;
    taken_id_q    <= pop_id;
  end

  // --------------------------------------------------------------------------
  // Stage B: visibility cycle
  // --------------------------------------------------------------------------
  // The next free slot is kept both as a visibility cycle and less N_REL, and
  // one slot ahead, so that the first-due cycle is compared without an add
  // in front. The sums below are formed beside the compare.
  cycle_t next_slot_q;
  cycle_t next_slot_after_q;
  cycle_t floor_q;
  cycle_t floor_after_q;
  logic   have_slot_q;
  logic   slot_bound;
  cycle_t earliest;
  cycle_t visible;

  assign slot_bound = have_slot_q && cycle_le(taken_cycle_q, floor_q);
  assign slot_valid = have_slot_q;
  assign slot_floor = floor_q;
  assign earliest   = taken_cycle_q + CYCLE_W'(N_REL);
  assign visible    = slot_bound ? next_slot_q : earliest;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      have_slot_q       <= 1'b0;
      next_slot_q       <= '0;
      next_slot_after_q <= CYCLE_W'(SLOT_CYCLES);
      floor_q           <= '0;
      floor_after_q     <= '0;
    end else if (taken_valid_q) begin
      have_slot_q <= 1'b1;
      if (slot_bound) begin
        next_slot_q       <= next_slot_after_q;
        next_slot_after_q <= next_slot_after_q + CYCLE_W'(SLOT_CYCLES);
        floor_q           <= floor_after_q;
        floor_after_q     <= floor_after_q + CYCLE_W'(SLOT_CYCLES);
      end else begin
        next_slot_q       <= taken_cycle_q + CYCLE_W'(N_REL + SLOT_CYCLES);
        next_slot_after_q <= taken_cycle_q + CYCLE_W'(N_REL + 2 * SLOT_CYCLES);
        floor_q           <= taken_cycle_q + CYCLE_W'(SLOT_CYCLES);
        floor_after_q     <= taken_cycle_q + CYCLE_W'(2 * SLOT_CYCLES);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Release queue
  // --------------------------------------------------------------------------
  logic               queue_out_valid;
  logic [QUEUE_W-1:0] queue_out_data;
  logic [LEVEL_W-1:0] queue_level;

  // Room is kept from the level, so the flags are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic               queue_in_ready;
  logic               queue_full;
  logic               queue_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  nmt_fifo_flop #(
      .WIDTH(QUEUE_W),
      .DEPTH(OUTPUT_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (taken_valid_q),
      .in_ready (queue_in_ready),
      .in_data  ({taken_kind_q, taken_id_q, visible}),
      .out_valid(queue_out_valid),
      .out_ready(rel_ready && rst_n),
      .out_data (queue_out_data),
      .level    (queue_level),
      .full     (queue_full),
      .empty    (queue_empty)
  );

  assign {rel_kind, rel_id, rel_cycle} = queue_out_data;

  // Low from the first cycle of a reset
  assign rel_valid                     = queue_out_valid && rst_n;

  // Room for the queue, the stage ahead of it and one more entry
  assign pop_room                      = (32'(queue_level) + 32'(taken_valid_q)) < OUTPUT_DEPTH - 1;
  assign busy                          = taken_valid_q;

endmodule
