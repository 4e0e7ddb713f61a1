// ============================================================================
// nmt_evt.sv : event intake, grant channel and completions
// ============================================================================
module nmt_evt
  import nmt_pkg::*;
  import nmt_sched_pkg::*;
#(
    parameter int unsigned EVENT_DEPTH = 32,
    parameter int unsigned GRANT_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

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

    nmt_evt_if.evt  sched,
    nmt_root_if.evt root
);

  localparam int unsigned EVENT_W = $bits(queued_event_t);
  localparam int unsigned GRANT_W = $bits(grant_t);

  // --------------------------------------------------------------------------
  // Event queue
  // --------------------------------------------------------------------------
  // Each event is stamped with its visibility cycle, N_VIS after acceptance.
  logic                                      event_in_ready;
  logic                                      event_accept;
  queued_event_t                             event_in;
  logic          [              EVENT_W-1:0] event_out;
  logic          [$clog2(EVENT_DEPTH+1)-1:0] event_level;
  logic                                      event_full;
  logic                                      event_empty;

  assign evt_ready    = init_done && event_in_ready;
  assign event_accept = evt_valid && evt_ready;

  always_comb begin
    event_in.evt.flow  = evt_flow;
    event_in.evt.len   = evt_len;
    event_in.evt.flags = evt_flags;
    event_in.due       = sched.now + cycle_t'(N_VIS);
  end

  nmt_fifo_flop #(
      .WIDTH(EVENT_W),
      .DEPTH(EVENT_DEPTH)
  ) u_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (event_accept),
      .in_ready (event_in_ready),
      .in_data  (event_in),
      .out_valid(sched.event_valid),
      .out_ready(sched.event_pop),
      .out_data (event_out),
      .level    (event_level),
      .full     (event_full),
      .empty    (event_empty)
  );

  assign sched.event_head = queued_event_t'(event_out);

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
