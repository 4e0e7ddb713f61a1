// ============================================================================
// nmt_shaper_chk.sv : shaper handshake, latency and bucket checks
// ============================================================================
module nmt_shaper_chk
  import nmt_pkg::*;
  import nmt_shaper_pkg::*;
#(
    parameter int unsigned NUM_TENANTS = 1024,
    parameter int unsigned CTX_W       = 8
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     req_valid,
    input logic                     req_ready,
    input shaper_op_e               req_op,
    input tenant_id_t               req_tenant,
    input logic       [  CTX_W-1:0] req_ctx,
    input logic                     rsp_valid,
    input shaper_op_e               rsp_op,
    input logic       [  CTX_W-1:0] rsp_ctx,
    input tokens_t                  rsp_tokens,
    input release_t                 rsp_release,
    input logic                     rsp_due,
    input logic                     rsp_wait,
    input logic                     init_done,
    input logic                     token_write,
    input tokens_t                  token_value,
    input logic       [BURST_W-1:0] token_cap,
    input logic       [BURST_W-1:0] token_burst_new,
    input logic                     token_init
);

  logic accept;

  assign accept = req_valid && req_ready;

  // --------------------------------------------------------------------------
  // Order, latency, reset and walk
  // --------------------------------------------------------------------------
  nmt_fixed_latency_chk #(
      .LATENCY    (SH_LATENCY),
      .OP_W       ($bits(shaper_op_e)),
      .CTX_W      (CTX_W),
      .WALK_CYCLES(NUM_TENANTS),
      .NAME       ("shaper")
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
  a_request_legal :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !$isunknown(
      req_op
  ) && (req_op <= SH_PACE) && ((req_op == SH_PACE) || (int'(req_tenant) < NUM_TENANTS)))
  else $error("shaper request op %0d tenant %0d", req_op, req_tenant);

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------
  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> !$isunknown(
      {rsp_tokens, rsp_release, rsp_due, rsp_wait}
  ))
  else $error("shaper response unknown");

  // --------------------------------------------------------------------------
  // Buckets never exceed their cap
  // --------------------------------------------------------------------------
  a_token_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      token_write |-> (token_value <= tokens_t'({token_init ? token_burst_new : token_cap,
                                                 TOKENS_FRAC_W'(0)})))
  else $error("shaper tokens %h above the cap %0d", token_value, token_cap);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && (req_op != SH_PACE) ##1 accept && (req_op != SH_PACE) &&
      (req_tenant == $past(
      req_tenant
  )));

  c_wait :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_valid && rsp_wait);

endmodule

`ifndef SYNTHESIS
bind nmt_shaper nmt_shaper_chk #(
    .NUM_TENANTS(NUM_TENANTS),
    .CTX_W      (CTX_W)
) u_shaper_chk (
    .clk            (sh.clk),
    .rst_n          (sh.rst_n),
    .req_valid      (sh.req_valid),
    .req_ready      (sh.req_ready),
    .req_op         (sh.req_op),
    .req_tenant     (sh.req_tenant),
    .req_ctx        (sh.req_ctx),
    .rsp_valid      (sh.rsp_valid),
    .rsp_op         (sh.rsp_op),
    .rsp_ctx        (sh.rsp_ctx),
    .rsp_tokens     (sh.rsp_tokens),
    .rsp_release    (sh.rsp_release),
    .rsp_due        (sh.rsp_due),
    .rsp_wait       (sh.rsp_wait),
    .init_done      (sh.init_done),
    .token_write    (stage_q[ST_TOKENS].valid && (stage_q[ST_TOKENS].op != SH_PACE)),
    .token_value    (tokens_new),
    .token_cap      (bucket_q[ST_TOKENS].cap),
    .token_burst_new(bucket_q[ST_TOKENS].burst_new),
    .token_init     (stage_q[ST_TOKENS].init && (stage_q[ST_TOKENS].op == SH_CONFIG))
);
`endif
