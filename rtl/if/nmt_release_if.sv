// ============================================================================
// nmt_release_if.sv : release list pushes, releases and list time
// ============================================================================
interface nmt_release_if (
    input logic clk,
    input logic rst_n
);
  import nmt_pkg::*;
  import nmt_release_pkg::*;

  // Entries placed in the list
  logic                           push_valid;
  logic                           push_ready;
  release_kind_e                  push_kind;
  entry_id_t                      push_id;
  release_time_t                  push_time;

  // Releases with their visibility cycle, taken by the client
  logic                           rel_valid;
  logic                           rel_ready;
  release_kind_e                  rel_kind;
  entry_id_t                      rel_id;
  cycle_t                         rel_cycle;

  // No release outside the queue is visible before this cycle
  cycle_t                         horizon;

  // Logical cycle of the client, its time base and the increment after it
  cycle_t                         front_cycle;
  time_t                          front_time;
  logic          [TIME_INC_W-1:0] time_inc;

  // Status and performance events
  logic                           init_done;
  logic                           perf_push;
  logic                           perf_release;
  logic                           perf_blocked;
  logic                           perf_engine_stall;
  logic                           perf_replay;
  logic                           perf_bank_stall;

  modport unit(
      input clk,
      input rst_n,
      input push_valid,
      output push_ready,
      input push_kind,
      input push_id,
      input push_time,
      output rel_valid,
      input rel_ready,
      output rel_kind,
      output rel_id,
      output rel_cycle,
      output horizon,
      input front_cycle,
      input front_time,
      input time_inc,
      output init_done,
      output perf_push,
      output perf_release,
      output perf_blocked,
      output perf_engine_stall,
      output perf_replay,
      output perf_bank_stall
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
      output rel_ready,
      input rel_kind,
      input rel_id,
      input rel_cycle,
      input horizon,
      output front_cycle,
      output front_time,
      output time_inc,
      input init_done,
      input perf_push,
      input perf_release,
      input perf_blocked,
      input perf_engine_stall,
      input perf_replay,
      input perf_bank_stall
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
      input rel_ready,
      input rel_kind,
      input rel_id,
      input rel_cycle,
      input horizon,
      input front_cycle,
      input front_time,
      input time_inc,
      input init_done,
      input perf_push,
      input perf_release,
      input perf_blocked,
      input perf_engine_stall,
      input perf_replay,
      input perf_bank_stall
  );

endinterface
