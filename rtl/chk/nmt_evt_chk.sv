// ============================================================================
// nmt_evt_chk.sv : event queue and grant channel assertions
// ============================================================================
module nmt_evt_chk
  import nmt_pkg::*;
#(
    parameter int unsigned JOB_DEPTH   = 32,
    parameter int unsigned GRANT_DEPTH = 8,
    parameter int unsigned COUNT_W     = 6
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic walk_done,

    input logic                               evt_valid,
    input logic                               evt_ready,
    input logic                               event_due,
    input logic                               command_taken,
    input logic   [              COUNT_W-1:0] pending,
    input logic   [              COUNT_W-1:0] job_free,
    input logic   [  $clog2(JOB_DEPTH+1)-1:0] job_level,
    input logic                               job_empty,
    input logic                               job_full,
    input logic                               job_push,
    input logic                               job_in_ready,
    input logic                               job_arriving,
    input logic   [                ERR_W-1:0] error_event,
    input logic                               grant_push,
    input logic                               grant_in_ready,
    input logic   [$clog2(GRANT_DEPTH+1)-1:0] grant_level,
    input logic                               grant_full,
    input logic                               grant_empty,
    input logic                               gnt_valid,
    input logic                               gnt_ready,
    input grant_t                             grant_head,
    input logic                               cpl_ready
);

  // --------------------------------------------------------------------------
  // Ports closed until the walk ends
  // --------------------------------------------------------------------------
  a_closed_in_walk :
  assert property (@(posedge clk) !init_done |-> !evt_ready && !cpl_ready)
  else $error("event or completion port open during reset or the walk");

  a_table_walk :
  assert property (@(posedge clk) disable iff (!rst_n) !walk_done |-> !(evt_valid && evt_ready) &&
      !grant_push && !command_taken)
  else $error("event, grant or command effect during the event table walk");

  // --------------------------------------------------------------------------
  // Job queue
  // --------------------------------------------------------------------------
  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> evt_ready == (job_free >
      pending))
  else
    $error(
        "evt_ready disagrees with the job queue room (%0d free, %0d pending)", job_free, pending
    );

  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pending <= COUNT_W'(N_VIS) &&
      pending <= job_free)
  else $error("%0d events in the visibility ring with %0d job places", pending, job_free);

  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_in_ready)
  else $error("event job queue overflow");

  a_job_level :
  assert property (@(posedge clk) disable iff (!rst_n) job_empty == (job_level == '0) &&
      job_full == (job_level == ($clog2(
      JOB_DEPTH + 1
  ))'(JOB_DEPTH)))
  else $error("event job queue level and flags disagree");

  // The sequencer holds its decision in a cycle with a job, so every job
  // must have been announced.
  a_job_announced :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_arriving)
  else $error("event job pushed without the warning of the cycle before");

  a_job_due :
  assert property (@(posedge clk) disable iff (!rst_n) (job_push || error_event != '0) |->
      event_due)
  else $error("event outcome outside a visibility cycle");

  a_one_event_error :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      error_event
  ) && !(job_push && error_event != '0))
  else $error("one event raised several outcomes %b", error_event);

  // --------------------------------------------------------------------------
  // Grant FIFO and channel
  // --------------------------------------------------------------------------
  a_grant_room :
  assert property (@(posedge clk) disable iff (!rst_n) grant_push |-> grant_in_ready)
  else $error("grant FIFO overflow");

  a_grant_level :
  assert property (@(posedge clk) disable iff (!rst_n) (grant_full == (grant_level == ($clog2(
      GRANT_DEPTH + 1
  ))'(GRANT_DEPTH))) && (gnt_valid == !grant_empty))
  else $error("grant FIFO level and flags disagree");

  a_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid && !gnt_ready |=> gnt_valid &&
      $stable(
      grant_head
  ))
  else $error("grant dropped or changed before its transfer");

  // Grants leave in decision order, one decision per cycle at most, so their
  // times strictly increase.
  time_ns_t last_time_q;
  logic     last_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_time_q  <= '0;
    end else if (gnt_valid && gnt_ready) begin
      last_valid_q <= 1'b1;
      last_time_q  <= grant_head.time_ns;
    end
  end

  a_grant_order :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid && last_valid_q |->
      grant_head.time_ns > last_time_q)
  else $error("grant time %0d not after the previous grant %0d", grant_head.time_ns, last_time_q);

  c_event_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) evt_valid && !evt_ready && init_done);

  c_coalesced :
  cover property (@(posedge clk) disable iff (!rst_n) event_due && !job_push && error_event == '0);

  c_warned_no_job :
  cover property (@(posedge clk) disable iff (!rst_n) job_arriving && !job_push);

endmodule

`ifndef SYNTHESIS
bind nmt_evt nmt_evt_chk #(
    .JOB_DEPTH  (JOB_DEPTH),
    .GRANT_DEPTH(GRANT_DEPTH),
    .COUNT_W    (COUNT_W)
) u_evt_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (init_done),
    .walk_done     (walk_done),
    .evt_valid     (evt_valid),
    .evt_ready     (evt_ready),
    .event_due     (event_due),
    .command_taken (ctl.apply_valid && !ctl.apply_hold),
    .pending       (pending_q),
    .job_free      (job_free),
    .job_level     (job_level),
    .job_empty     (job_empty),
    .job_full      (job_full),
    .job_push      (job_push),
    .job_in_ready  (job_in_ready),
    .job_arriving  (sched.event_arriving),
    .error_event   (event_errors),
    .grant_push    (sched.grant_push),
    .grant_in_ready(grant_in_ready),
    .grant_level   (grant_level),
    .grant_full    (grant_full),
    .grant_empty   (grant_empty),
    .gnt_valid     (gnt_valid),
    .gnt_ready     (gnt_ready),
    .grant_head    (grant_head),
    .cpl_ready     (cpl_ready)
);
`endif
