// ============================================================================
// nmt_release_harness.sv : nmt_release with flat ports for lint and test
// ============================================================================
module nmt_release_harness
  import nmt_pkg::*;
  import nmt_release_pkg::*;
#(
    parameter int unsigned NUM_FLOWS   = nmt_pkg::FLOWS,
    parameter int unsigned NUM_TENANTS = nmt_pkg::TENANTS
) (
    input logic clk,
    input logic rst_n,

    // Pushes
    input  logic          push_valid,
    output logic          push_ready,
    input  release_kind_e push_kind,
    input  entry_id_t     push_id,
    input  release_time_t push_time,

    // Releases
    output logic          rel_valid,
    output release_kind_e rel_kind,
    output entry_id_t     rel_id,

    // Time base and status
    input  time_ns_t time_ns,
    output logic     init_done,
    output logic     perf_push,
    output logic     perf_release,
    output logic     perf_late,
    output logic     perf_blocked,
    output logic     perf_engine_stall,
    output logic     perf_replay,
    output logic     perf_bank_stall,
    output cycle_t   horizon
);

  localparam int unsigned RELEASE_LEAD = 4;

  nmt_release_if rel (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // --------------------------------------------------------------------------
  // List time
  // --------------------------------------------------------------------------
  // The harness follows the time base one cycle at a time, as a client that
  // never lags. The increment is only used for steps past the kept targets.
  cycle_t cycle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + CYCLE_W'(1);
    end
  end

  assign rel.front_cycle = cycle_q;
  assign rel.front_time  = {time_ns, TIME_FRAC_W'(0)};
  assign rel.time_inc    = TIME_INC_W'(64'd2 << TIME_FRAC_W);

  // --------------------------------------------------------------------------
  // Presentation
  // --------------------------------------------------------------------------
  // Each release is presented RELEASE_LEAD cycles before its visibility
  // cycle, as the unit test reference expects.
  cycle_t present_cycle;
  logic   rel_valid_q;
  logic   rel_late_q;

  assign present_cycle = rel.rel_cycle - CYCLE_W'(RELEASE_LEAD);
  assign rel.rel_ready = rel.rel_valid && cycle_le(present_cycle, cycle_q + CYCLE_W'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rel_valid_q <= 1'b0;
      rel_late_q  <= 1'b0;
    end else begin
      rel_valid_q <= rel.rel_ready;
      rel_late_q  <= rel.rel_ready && (present_cycle != cycle_q + CYCLE_W'(1));
    end
    rel_kind <= rel.rel_kind;
    rel_id   <= rel.rel_id;
  end

  assign rel_valid = rel_valid_q && rst_n;
  assign perf_late = rel_late_q;

  assign rel.push_valid    = push_valid;
  assign push_ready        = rel.push_ready;
  assign rel.push_kind     = push_kind;
  assign rel.push_id       = push_id;
  assign rel.push_time     = push_time;
  assign init_done         = rel.init_done;
  assign perf_push         = rel.perf_push;
  assign perf_release      = rel.perf_release;
  assign perf_blocked      = rel.perf_blocked;
  assign perf_engine_stall = rel.perf_engine_stall;
  assign perf_replay       = rel.perf_replay;
  assign perf_bank_stall   = rel.perf_bank_stall;
  assign horizon           = rel.horizon;

  nmt_release #(
      .NUM_FLOWS  (NUM_FLOWS),
      .NUM_TENANTS(NUM_TENANTS)
  ) u_release (
      .bus(rel.unit)
  );

endmodule
