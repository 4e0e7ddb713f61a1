// ============================================================================
// nmt_vtime_chk.sv : virtual-time handshake, latency and order checks
// ============================================================================
module nmt_vtime_chk
  import nmt_pkg::*;
  import nmt_vtime_pkg::*;
#(
    parameter int unsigned NUM_TENANTS = 1024,
    parameter int unsigned CTX_W       = 8
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     req_valid,
    input logic                     req_ready,
    input vtime_op_e                req_op,
    input vtime_level_e             req_level,
    input tenant_id_t               req_parent,
    input tenant_id_t               req_parent_new,
    input logic         [CTX_W-1:0] req_ctx,
    input logic                     rsp_valid,
    input vtime_op_e                rsp_op,
    input logic         [CTX_W-1:0] rsp_ctx,
    input tag_t                     rsp_start,
    input tag_t                     rsp_finish,
    input tag_t                     class_vtime   [CLASSES],
    input logic                     init_done
);

  logic accept;

  assign accept = req_valid && req_ready;

  // --------------------------------------------------------------------------
  // Order, latency, reset and walk
  // --------------------------------------------------------------------------
  nmt_fixed_latency_chk #(
      .LATENCY    (VT_LATENCY),
      .OP_W       ($bits(vtime_op_e)),
      .CTX_W      (CTX_W),
      .WALK_CYCLES(NUM_TENANTS),
      .NAME       ("vtime")
  ) u_pipe_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_op   (req_op),
      .req_ctx  (req_ctx),
      .rsp_valid(rsp_valid),
      .rsp_op   (rsp_op),
      .rsp_ctx  (rsp_ctx),
      .init_done(init_done)
  );

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  a_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !$isunknown(
      {req_op, req_level, req_parent, req_parent_new}
  ))
  else $error("vtime request fields unknown");

  a_request_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> (req_op <= VT_REBASE) &&
      ((req_level == VT_TENANT) ?
       (int'(req_parent) < NUM_TENANTS) &&
       ((req_op != VT_REBASE) || (int'(req_parent_new) < NUM_TENANTS)) :
       (int'(req_parent) < CLASSES) && (req_op != VT_CLAMP) &&
       ((req_op != VT_REBASE) || (int'(req_parent_new) < CLASSES))))
  else $error("vtime request op %0d level %0d parent %0d", req_op, req_level, req_parent);

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------
  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> !$isunknown(
      {rsp_start, rsp_finish}
  ))
  else $error("vtime response unknown");

  // --------------------------------------------------------------------------
  // Class virtual time never moves back
  // --------------------------------------------------------------------------
  tag_t class_vtime_q[CLASSES];

  always_ff @(posedge clk) begin
    class_vtime_q <= class_vtime;
  end

  for (genvar c = 0; c < CLASSES; c++) begin : g_class
    tag_t advance;
    assign advance = class_vtime[c] - class_vtime_q[c];

    a_class_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n || !init_done) !advance[TAG_W-1])
    else $error("class %0d virtual time moved back", c);
  end

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) accept ##1 accept && (req_parent == $past(
      req_parent
  )));

  c_rebase :
  cover property (@(posedge clk) disable iff (!rst_n) accept && (req_op == VT_REBASE));

endmodule

`ifndef SYNTHESIS
bind nmt_vtime nmt_vtime_chk #(
    .NUM_TENANTS(NUM_TENANTS),
    .CTX_W      (CTX_W)
) u_vtime_chk (
    .clk           (vt.clk),
    .rst_n         (vt.rst_n),
    .req_valid     (vt.req_valid),
    .req_ready     (vt.req_ready),
    .req_op        (vt.req_op),
    .req_level     (vt.req_level),
    .req_parent    (vt.req_parent),
    .req_parent_new(vt.req_parent_new),
    .req_ctx       (vt.req_ctx),
    .rsp_valid     (vt.rsp_valid),
    .rsp_op        (vt.rsp_op),
    .rsp_ctx       (vt.rsp_ctx),
    .rsp_start     (vt.rsp_start),
    .rsp_finish    (vt.rsp_finish),
    .class_vtime   (vt.class_vtime),
    .init_done     (vt.init_done)
);
`endif
