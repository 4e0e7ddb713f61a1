// ============================================================================
// nmt_sched_release_chk.sv : time history reach of the scheduler
// ============================================================================
module nmt_sched_release_chk
  import nmt_pkg::*;
  import nmt_sched_pkg::cycle_t;
#(
    parameter int unsigned REACH = 2048
) (
    input logic   clk,
    input logic   rst_n,
    input cycle_t now,
    input cycle_t req_cycle
);

  cycle_t lag;

  assign lag = now - req_cycle;

  // A job never lags its cycle by more than the counted-back reach.
  a_history_reach :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(lag) < REACH)
  else $error("nmt_sched_release_chk: job %0d cycles behind, history reaches %0d", lag, REACH);

endmodule

`ifndef SYNTHESIS
bind nmt_sched_release_time nmt_sched_release_chk #(
    .REACH(1 << LAG_W)
) u_release_time_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .now      (now),
    .req_cycle(req_cycle)
);
`endif
