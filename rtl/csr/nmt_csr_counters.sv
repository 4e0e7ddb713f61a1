// ============================================================================
// nmt_csr_counters.sv : wrapping event and byte counters
// ============================================================================
module nmt_csr_counters
  import nmt_pkg::*;
#(
    parameter int unsigned PERF_SOURCES = 3,
    parameter int unsigned COUNT_W      = 32
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         grant,
    input  class_id_t                    grant_class,
    input  len_t                         grant_len,
    input  logic      [PERF_SOURCES-1:0] replay,
    input  logic      [PERF_SOURCES-1:0] bank_stall,
    input  logic                         event_dropped,
    input  logic                         command_refused,
    input  logic                         hazard_stall,
    input  logic                         decision_wait,
    input  logic                         pending_full,
    input  logic                         command_slot,
    output logic      [     COUNT_W-1:0] grants,
    output logic      [     COUNT_W-1:0] replays,
    output logic      [     COUNT_W-1:0] bank_stalls,
    output logic      [     COUNT_W-1:0] dropped_events,
    output logic      [     COUNT_W-1:0] refused_commands,
    output logic      [     COUNT_W-1:0] hazard_stalls,
    output logic      [     COUNT_W-1:0] decision_waits,
    output logic      [     COUNT_W-1:0] pending_full_slots,
    output logic      [     COUNT_W-1:0] command_slots,
    output logic      [     COUNT_W-1:0] class_bytes       [CLASSES]
);

  localparam int unsigned SOURCE_COUNT_W = $clog2(PERF_SOURCES + 1);

  // --------------------------------------------------------------------------
  // Input stage
  // --------------------------------------------------------------------------
  // pending_full comes from a scheduler flop, so it goes to its counter
  // directly and the count keeps the latency of the other pulses.
  logic                           grant_q;
  class_id_t                      grant_class_q;
  len_t                           grant_len_q;
  logic      [SOURCE_COUNT_W-1:0] replay_count;
  logic      [SOURCE_COUNT_W-1:0] bank_stall_count;
  logic                           event_dropped_q;
  logic                           command_refused_q;
  logic                           hazard_stall_q;
  logic                           decision_wait_q;
  logic                           command_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_q           <= 1'b0;
      grant_class_q     <= '0;
      grant_len_q       <= '0;
      replay_count      <= '0;
      bank_stall_count  <= '0;
      event_dropped_q   <= 1'b0;
      command_refused_q <= 1'b0;
      hazard_stall_q    <= 1'b0;
      decision_wait_q   <= 1'b0;
      command_slot_q    <= 1'b0;
    end else begin
      grant_q           <= grant;
      grant_class_q     <= grant_class;
      grant_len_q       <= grant_len;
      replay_count      <= SOURCE_COUNT_W'($countones(replay));
      bank_stall_count  <= SOURCE_COUNT_W'($countones(bank_stall));
      event_dropped_q   <= event_dropped;
      command_refused_q <= command_refused;
      hazard_stall_q    <= hazard_stall;
      decision_wait_q   <= decision_wait;
      command_slot_q    <= command_slot;
    end
  end

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grants             <= '0;
      replays            <= '0;
      bank_stalls        <= '0;
      dropped_events     <= '0;
      refused_commands   <= '0;
      hazard_stalls      <= '0;
      decision_waits     <= '0;
      pending_full_slots <= '0;
      command_slots      <= '0;
    end else begin
      grants             <= grants + COUNT_W'(grant_q);
      replays            <= replays + COUNT_W'(replay_count);
      bank_stalls        <= bank_stalls + COUNT_W'(bank_stall_count);
      dropped_events     <= dropped_events + COUNT_W'(event_dropped_q);
      refused_commands   <= refused_commands + COUNT_W'(command_refused_q);
      hazard_stalls      <= hazard_stalls + COUNT_W'(hazard_stall_q);
      decision_waits     <= decision_waits + COUNT_W'(decision_wait_q);
      pending_full_slots <= pending_full_slots + COUNT_W'(pending_full);
      command_slots      <= command_slots + COUNT_W'(command_slot_q);
    end
  end

  for (genvar c = 0; c < CLASSES; c++) begin : g_class_bytes
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        class_bytes[c] <= '0;
      end else if (grant_q && (grant_class_q == CLASS_ID_W'(c))) begin
        class_bytes[c] <= class_bytes[c] + COUNT_W'(grant_len_q);
      end
    end
  end

endmodule
