// ============================================================================
// nmt_shaper_if.sv : token-bucket and pacing requests and responses
// ============================================================================
interface nmt_shaper_if #(
    parameter int unsigned CTX_W = 8
) (
    input logic clk,
    input logic rst_n
);
  import nmt_pkg::*;
  import nmt_shaper_pkg::*;

  // Requests, one per cycle while ready
  logic                     req_valid;
  logic                     req_ready;
  shaper_op_e               req_op;
  tenant_id_t               req_tenant;
  time_t                    req_now;
  len_t                     req_len;
  rate_t                    req_rate;
  inv_rate_t                req_inv_rate;
  logic       [BURST_W-1:0] req_burst;
  logic                     req_init;
  release_t                 req_release;
  logic                     req_new_backlog;
  logic       [  CTX_W-1:0] req_ctx;

  // Responses, in request order after SH_LATENCY cycles, never back-pressured
  logic                     rsp_valid;
  shaper_op_e               rsp_op;
  logic       [  CTX_W-1:0] rsp_ctx;
  tokens_t                  rsp_tokens;
  logic                     rsp_wait;
  release_t                 rsp_release;
  key_t                     rsp_release_key;
  logic                     rsp_due;

  // Initialization walk finished
  logic                     init_done;

  modport unit(
      input clk,
      input rst_n,
      input req_valid,
      output req_ready,
      input req_op,
      input req_tenant,
      input req_now,
      input req_len,
      input req_rate,
      input req_inv_rate,
      input req_burst,
      input req_init,
      input req_release,
      input req_new_backlog,
      input req_ctx,
      output rsp_valid,
      output rsp_op,
      output rsp_ctx,
      output rsp_tokens,
      output rsp_wait,
      output rsp_release,
      output rsp_release_key,
      output rsp_due,
      output init_done
  );

  modport client(
      input clk,
      input rst_n,
      output req_valid,
      input req_ready,
      output req_op,
      output req_tenant,
      output req_now,
      output req_len,
      output req_rate,
      output req_inv_rate,
      output req_burst,
      output req_init,
      output req_release,
      output req_new_backlog,
      output req_ctx,
      input rsp_valid,
      input rsp_op,
      input rsp_ctx,
      input rsp_tokens,
      input rsp_wait,
      input rsp_release,
      input rsp_release_key,
      input rsp_due,
      input init_done
  );

  modport monitor(
      input clk,
      input rst_n,
      input req_valid,
      input req_ready,
      input req_op,
      input req_tenant,
      input req_now,
      input req_len,
      input req_rate,
      input req_inv_rate,
      input req_burst,
      input req_init,
      input req_release,
      input req_new_backlog,
      input req_ctx,
      input rsp_valid,
      input rsp_op,
      input rsp_ctx,
      input rsp_tokens,
      input rsp_wait,
      input rsp_release,
      input rsp_release_key,
      input rsp_due,
      input init_done
  );

endinterface
