// ============================================================================
// nmt_shaper_harness.sv : nmt_shaper with flat ports for unit lint and test
// ============================================================================
module nmt_shaper_harness
  import nmt_pkg::*;
  import nmt_shaper_pkg::*;
#(
    parameter int unsigned NUM_TENANTS = nmt_pkg::TENANTS,
    parameter int unsigned CTX_W       = 8
) (
    input logic clk,
    input logic rst_n,

    // Requests
    input  logic                     req_valid,
    output logic                     req_ready,
    input  shaper_op_e               req_op,
    input  tenant_id_t               req_tenant,
    input  time_t                    req_now,
    input  len_t                     req_len,
    input  rate_t                    req_rate,
    input  inv_rate_t                req_inv_rate,
    input  logic       [BURST_W-1:0] req_burst,
    input  logic                     req_init,
    input  release_t                 req_release,
    input  logic                     req_new_backlog,
    input  logic       [  CTX_W-1:0] req_ctx,

    // Responses
    output logic                   rsp_valid,
    output shaper_op_e             rsp_op,
    output logic       [CTX_W-1:0] rsp_ctx,
    output tokens_t                rsp_tokens,
    output logic                   rsp_wait,
    output release_t               rsp_release,
    output key_t                   rsp_release_key,
    output logic                   rsp_due,

    // Status
    output logic init_done
);

  nmt_shaper_if #(
      .CTX_W(CTX_W)
  ) sh (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign sh.req_valid       = req_valid;
  assign req_ready          = sh.req_ready;
  assign sh.req_op          = req_op;
  assign sh.req_tenant      = req_tenant;
  assign sh.req_now         = req_now;
  assign sh.req_len         = req_len;
  assign sh.req_rate        = req_rate;
  assign sh.req_inv_rate    = req_inv_rate;
  assign sh.req_burst       = req_burst;
  assign sh.req_init        = req_init;
  assign sh.req_release     = req_release;
  assign sh.req_new_backlog = req_new_backlog;
  assign sh.req_ctx         = req_ctx;
  assign rsp_valid          = sh.rsp_valid;
  assign rsp_op             = sh.rsp_op;
  assign rsp_ctx            = sh.rsp_ctx;
  assign rsp_tokens         = sh.rsp_tokens;
  assign rsp_wait           = sh.rsp_wait;
  assign rsp_release        = sh.rsp_release;
  assign rsp_release_key    = sh.rsp_release_key;
  assign rsp_due            = sh.rsp_due;
  assign init_done          = sh.init_done;

  nmt_shaper #(
      .NUM_TENANTS(NUM_TENANTS),
      .CTX_W      (CTX_W)
  ) u_shaper (
      .sh(sh.unit)
  );

endmodule
