// ============================================================================
// nmt_sched_release_chk.sv : time history reach of the scheduler
// ============================================================================
module nmt_sched_release_chk
  import nmt_pkg::*;
  import nmt_sched_pkg::cycle_t;
  import nmt_sched_pkg::cycle_le;
#(
    parameter int unsigned REACH   = 2048,
    parameter int unsigned DEPTH   = 2048,
    parameter int unsigned CHANGES = 16
) (
    input logic                           clk,
    input logic                           rst_n,
    input cycle_t                         now,
    input cycle_t                         front_pick,
    input cycle_t                         front_last,
    input cycle_t                         job_request,
    input logic                           change_push,
    input logic   [$clog2(CHANGES+1)-1:0] change_count,
    input logic   [$clog2(CHANGES+1)-1:0] ahead_count,
    input logic                           change_lost
);

  cycle_t front_lag;
  cycle_t job_lag;

  assign front_lag = now - front_pick;
  assign job_lag   = now - job_request;

  // No cycle is asked for past the counted-back reach.
  a_front_reach :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(front_lag) < REACH)
  else $error("nmt_sched_release_chk: list time %0d cycles behind, reach %0d", front_lag, REACH);

  a_job_reach :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(job_lag) < REACH)
  else $error("nmt_sched_release_chk: job %0d cycles behind, reach %0d", job_lag, REACH);

  // Counting back is exact only with every increment change after the cycle
  // still kept.
  a_changes_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !change_lost)
  else $error("nmt_sched_release_chk: increment change dropped with the change queue full");

  // A TIME_INC write waits in the register file while the changes kept and
  // those still ahead of the release list time fill both stores.
  a_change_room :
  assert property (@(posedge clk) disable iff (!rst_n) change_push |->
      32'(change_count) + 32'(ahead_count) < CHANGES)
  else $error("nmt_sched_release_chk: increment change presented to a full change queue");

  a_job_after_front :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(job_lag) >= DEPTH - 1 |-> cycle_le(
      front_last, job_request
  ))
  else
    $error(
        "nmt_sched_release_chk: job cycle %0d past the history and before the list time",
        job_request
    );

endmodule

`ifndef SYNTHESIS
bind nmt_sched_release_time nmt_sched_release_chk #(
    .REACH  (1 << LAG_W),
    .DEPTH  (DEPTH),
    .CHANGES(CHANGES)
) u_release_time_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .now         (now),
    .front_pick  (front_pick),
    .front_last  (front_last_q),
    .job_request (job_request),
    .change_push (change_push),
    .change_count(change_count_q),
    .ahead_count (ahead_count_q),
    .change_lost (change_lost)
);
`endif
