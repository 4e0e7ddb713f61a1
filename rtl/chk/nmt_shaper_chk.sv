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

  localparam int unsigned WALK_W = $clog2(NUM_TENANTS + 2);

  typedef struct packed {
    shaper_op_e       op;
    logic [CTX_W-1:0] ctx;
  } pending_t;

  logic                      accept;
  pending_t                  pending_q     [$];
  pending_t                  expected;
  logic     [SH_LATENCY-1:0] accepted_q;
  logic     [    WALK_W-1:0] walk_cycles_q;

  assign accept = req_valid && req_ready;

  always_comb begin
    expected = (pending_q.size() != 0) ? pending_q[0] : '0;
  end

  // --------------------------------------------------------------------------
  // Reference order and latency
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q.delete();
      accepted_q    <= '0;
      walk_cycles_q <= '0;
    end else begin
      if (rsp_valid && pending_q.size() != 0) begin
        void'(pending_q.pop_front());
      end
      if (accept) begin
        pending_q.push_back('{op: req_op, ctx: req_ctx});
      end
      accepted_q <= {accepted_q[SH_LATENCY-2:0], accept};
      if (!init_done) begin
        walk_cycles_q <= walk_cycles_q + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !req_ready && !rsp_valid)
  else $error("shaper handshake active in reset");

  a_ready_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n) req_ready == init_done)
  else $error("shaper ready %b with init_done %b", req_ready, init_done);

  a_walk_length :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      init_done
  ) |-> walk_cycles_q == WALK_W'(NUM_TENANTS))
  else $error("shaper walk took %0d cycles", walk_cycles_q);

  a_request_legal :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !$isunknown(
      req_op
  ) && (req_op <= SH_PACE) && ((req_op == SH_PACE) || (int'(req_tenant) < NUM_TENANTS)))
  else $error("shaper request op %0d tenant %0d", req_op, req_tenant);

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid == accepted_q[SH_LATENCY-1])
  else $error("shaper response out of its fixed latency");

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> (rsp_op == expected.op) && (rsp_ctx == expected.ctx))
  else
    $error(
        "shaper response op %0d ctx %h, expected %0d %h", rsp_op, rsp_ctx, expected.op, expected.ctx
    );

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
