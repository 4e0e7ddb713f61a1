// ============================================================================
// nmt_evt.sv : event intake, grant channel and completions
// ============================================================================
module nmt_evt
  import nmt_pkg::*;
  import nmt_sched_pkg::*;
#(
    parameter int unsigned NUM_FLOWS   = FLOWS,
    parameter int unsigned JOB_DEPTH   = 32,
    parameter int unsigned GRANT_DEPTH = 8
) (
    input  logic clk,
    input  logic rst_n,
    input  logic init_done,
    output logic walk_done,

    // Backlog events
    input  logic                   evt_valid,
    output logic                   evt_ready,
    input  logic [  FLOW_ID_W-1:0] evt_flow,
    input  logic [      LEN_W-1:0] evt_len,
    input  logic [EVT_FLAGS_W-1:0] evt_flags,

    // Grants
    output logic                  gnt_valid,
    input  logic                  gnt_ready,
    output logic [ FLOW_ID_W-1:0] gnt_flow,
    output logic [CLASS_ID_W-1:0] gnt_class,
    output logic [     LEN_W-1:0] gnt_len,
    output logic [ TIME_NS_W-1:0] gnt_time,

    // Completions
    input  logic                   cpl_valid,
    output logic                   cpl_ready,
    input  logic [ CLASS_ID_W-1:0] cpl_class,
    input  logic [CPL_BYTES_W-1:0] cpl_bytes,

    // Time base and command effects
    input time_t time_now,

    nmt_evt_if.evt     sched,
    nmt_ctl_if.monitor ctl,
    nmt_root_if.evt    root,

    // Event errors and counter pulse
    output logic [ERR_W-1:0] error_event,
    output logic             event_dropped
);

  localparam int unsigned JOB_W = $bits(event_job_t);
  localparam int unsigned GRANT_W = $bits(grant_t);
  localparam int unsigned JOB_LEVEL_W = $clog2(JOB_DEPTH + 1);
  localparam int unsigned COUNT_W = $clog2(JOB_DEPTH + N_VIS + 1);

  typedef logic [COUNT_W-1:0] count_t;

  // --------------------------------------------------------------------------
  // Classification
  // --------------------------------------------------------------------------
  logic                   event_accept;
  event_t                 event_in;
  logic                   event_due;
  logic                   job_push;
  event_job_t             job_in;
  logic       [ERR_W-1:0] event_errors;

  assign event_accept   = evt_valid && evt_ready;
  assign event_in.flow  = evt_flow;
  assign event_in.len   = evt_len;
  assign event_in.flags = evt_flags;

  nmt_evt_classify #(
      .NUM_FLOWS(NUM_FLOWS)
  ) u_classify (
      .clk           (clk),
      .rst_n         (rst_n),
      .walk_done     (walk_done),
      .accept        (event_accept),
      .accept_event  (event_in),
      .command_valid (ctl.apply_valid && !ctl.apply_hold),
      .command_op    (ctl.apply_op),
      .command_flow  (ctl.apply_flow),
      .command_tenant(ctl.apply_tenant_new),
      .command_paced (ctl.apply_pace_inv_rate != '0),
      .grant_valid   (sched.grant_push),
      .grant_flow    (sched.grant.flow),
      .note_valid    (ctl.note_valid && ctl.note_ready),
      .note_flow     (ctl.note_flow),
      .note_free     (ctl.note_free),
      .flush_busy    (ctl.flush_busy),
      .now           (sched.now),
      .time_now      (time_now),
      .due_valid     (event_due),
      .job_arriving  (sched.event_arriving),
      .job_push      (job_push),
      .job           (job_in),
      .error_event   (event_errors)
  );

  assign error_event   = event_errors;
  assign event_dropped = event_errors != '0;

  // --------------------------------------------------------------------------
  // Job queue
  // --------------------------------------------------------------------------
  // Every event still in the visibility ring holds a place in the job queue,
  // so a classification never waits for the sequencer. Ready falls only when
  // the queue has no place left for one more event.
  logic                     job_in_ready;
  logic   [      JOB_W-1:0] job_out;
  logic   [JOB_LEVEL_W-1:0] job_level;
  logic                     job_full;
  logic                     job_empty;
  count_t                   pending_q;
  count_t                   job_free;

  nmt_fifo_flop #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_push),
      .in_ready (job_in_ready),
      .in_data  (job_in),
      .out_valid(sched.event_valid),
      .out_ready(sched.event_pop),
      .out_data (job_out),
      .level    (job_level),
      .full     (job_full),
      .empty    (job_empty)
  );

  assign sched.event_head = event_job_t'(job_out);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + count_t'(event_accept) - count_t'(event_due);
    end
  end

  assign job_free  = count_t'(JOB_DEPTH) - count_t'(job_level);
  assign evt_ready = init_done && (job_free > pending_q);

  // --------------------------------------------------------------------------
  // Grant FIFO and channel
  // --------------------------------------------------------------------------
  logic                               grant_in_ready;
  logic   [              GRANT_W-1:0] grant_out;
  grant_t                             grant_head;
  logic   [$clog2(GRANT_DEPTH+1)-1:0] grant_level;
  logic                               grant_full;
  logic                               grant_empty;

  nmt_fifo_flop #(
      .WIDTH(GRANT_W),
      .DEPTH(GRANT_DEPTH)
  ) u_grants (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sched.grant_push),
      .in_ready (grant_in_ready),
      .in_data  (sched.grant),
      .out_valid(gnt_valid),
      .out_ready(gnt_ready),
      .out_data (grant_out),
      .level    (grant_level),
      .full     (grant_full),
      .empty    (grant_empty)
  );

  assign sched.grant_room = grant_in_ready;
  assign grant_head       = grant_t'(grant_out);
  assign gnt_flow         = grant_head.flow;
  assign gnt_class        = grant_head.cls;
  assign gnt_len          = grant_head.len;
  assign gnt_time         = grant_head.time_ns;

  // --------------------------------------------------------------------------
  // Completions
  // --------------------------------------------------------------------------
  // The root delays each completion to its visibility cycle.
  assign cpl_ready        = init_done && rst_n;
  assign root.cpl_valid   = cpl_valid && cpl_ready;
  assign root.cpl_class   = cpl_class;
  assign root.cpl_bytes   = cpl_bytes;

endmodule
