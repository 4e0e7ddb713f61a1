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
    output logic     perf_engine_stall
);

  nmt_release_if rel (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign rel.push_valid    = push_valid;
  assign push_ready        = rel.push_ready;
  assign rel.push_kind     = push_kind;
  assign rel.push_id       = push_id;
  assign rel.push_time     = push_time;
  assign rel_valid         = rel.rel_valid;
  assign rel_kind          = rel.rel_kind;
  assign rel_id            = rel.rel_id;
  assign rel.time_ns       = time_ns;
  assign init_done         = rel.init_done;
  assign perf_push         = rel.perf_push;
  assign perf_release      = rel.perf_release;
  assign perf_late         = rel.perf_late;
  assign perf_blocked      = rel.perf_blocked;
  assign perf_engine_stall = rel.perf_engine_stall;

  nmt_release #(
      .NUM_FLOWS  (NUM_FLOWS),
      .NUM_TENANTS(NUM_TENANTS)
  ) u_release (
      .bus(rel.unit)
  );

endmodule
