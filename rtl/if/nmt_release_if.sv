// ============================================================================
// nmt_release_if.sv : release list pushes, releases and time base
// ============================================================================
interface nmt_release_if (
    input logic clk,
    input logic rst_n
);
  import nmt_pkg::*;
  import nmt_release_pkg::*;

  // Entries placed in the list
  logic          push_valid;
  logic          push_ready;
  release_kind_e push_kind;
  entry_id_t     push_id;
  release_time_t push_time;

  // Releases, never back-pressured
  logic          rel_valid;
  release_kind_e rel_kind;
  entry_id_t     rel_id;

  // Whole ns of the time base in the current cycle
  time_ns_t      time_ns;

  // Status and performance events
  logic          init_done;
  logic          perf_push;
  logic          perf_release;
  logic          perf_late;
  logic          perf_blocked;
  logic          perf_engine_stall;

  modport unit(
      input clk,
      input rst_n,
      input push_valid,
      output push_ready,
      input push_kind,
      input push_id,
      input push_time,
      output rel_valid,
      output rel_kind,
      output rel_id,
      input time_ns,
      output init_done,
      output perf_push,
      output perf_release,
      output perf_late,
      output perf_blocked,
      output perf_engine_stall
  );

  modport client(
      input clk,
      input rst_n,
      output push_valid,
      input push_ready,
      output push_kind,
      output push_id,
      output push_time,
      input rel_valid,
      input rel_kind,
      input rel_id,
      output time_ns,
      input init_done,
      input perf_push,
      input perf_release,
      input perf_late,
      input perf_blocked,
      input perf_engine_stall
  );

  modport monitor(
      input clk,
      input rst_n,
      input push_valid,
      input push_ready,
      input push_kind,
      input push_id,
      input push_time,
      input rel_valid,
      input rel_kind,
      input rel_id,
      input time_ns,
      input init_done,
      input perf_push,
      input perf_release,
      input perf_late,
      input perf_blocked,
      input perf_engine_stall
  );

endinterface
