// ============================================================================
// nmt_fixed_latency_chk.sv : in-order fixed-latency pipeline checks
// ============================================================================
module nmt_fixed_latency_chk #(
    parameter int unsigned LATENCY     = 8,
    parameter int unsigned OP_W        = 3,
    parameter int unsigned CTX_W       = 8,
    parameter int unsigned WALK_CYCLES = 64,
    parameter string       NAME        = "unit"
) (
    input logic             clk,
    input logic             rst_n,
    input logic             req_valid,
    input logic             req_ready,
    input logic [ OP_W-1:0] req_op,
    input logic [CTX_W-1:0] req_ctx,
    input logic             rsp_valid,
    input logic [ OP_W-1:0] rsp_op,
    input logic [CTX_W-1:0] rsp_ctx,
    input logic             init_done
);

  localparam int unsigned WALK_W = $clog2(WALK_CYCLES + 2);

  typedef struct packed {
    logic [OP_W-1:0]  op;
    logic [CTX_W-1:0] ctx;
  } pending_t;

  logic                   accept;
  pending_t               pending_q     [$];
  pending_t               expected;
  logic     [LATENCY-1:0] accepted_q;
  logic     [ WALK_W-1:0] walk_cycles_q;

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
      accepted_q <= {accepted_q[LATENCY-2:0], accept};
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
  else $error("%s handshake active in reset", NAME);

  a_ready_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n) req_ready == init_done)
  else $error("%s ready %b with init_done %b", NAME, req_ready, init_done);

  a_walk_length :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      init_done
  ) |-> walk_cycles_q == WALK_W'(WALK_CYCLES))
  else $error("%s walk took %0d cycles", NAME, walk_cycles_q);

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid == accepted_q[LATENCY-1])
  else $error("%s response out of its fixed latency", NAME);

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> (rsp_op == expected.op) && (rsp_ctx == expected.ctx))
  else
    $error(
        "%s response op %0d ctx %h, expected %0d %h",
        NAME,
        rsp_op,
        rsp_ctx,
        expected.op,
        expected.ctx
    );

endmodule
