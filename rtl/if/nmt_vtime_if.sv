// ============================================================================
// nmt_vtime_if.sv : WF2Q+ tag and virtual-time requests and responses
// ============================================================================
interface nmt_vtime_if #(
    parameter int unsigned CTX_W = 8
) (
    input logic clk,
    input logic rst_n
);
  import nmt_pkg::*;
  import nmt_vtime_pkg::*;

  // Requests, one per cycle while ready
  logic                       req_valid;
  logic                       req_ready;
  vtime_op_e                  req_op;
  vtime_level_e               req_level;
  tenant_id_t                 req_parent;
  tenant_id_t                 req_parent_new;
  tag_t                       req_tag;
  len_t                       req_len;
  inv_weight_t                req_inv_weight;
  sigma_t                     req_sigma;
  ready_sigma_t               req_tenant_sigma;
  key_t                       req_key;
  logic                       req_new_backlog;
  logic                       req_clamp;
  logic           [CTX_W-1:0] req_ctx;

  // Increment of a VT_CHARGE_PRODUCT. Clients that never issue that
  // operation leave it undriven.
  /* verilator lint_off UNDRIVEN */
  vtime_product_t             req_product;
  /* verilator lint_on UNDRIVEN */

  // Responses, in request order after VT_LATENCY cycles, never back-pressured
  logic                       rsp_valid;
  vtime_op_e                  rsp_op;
  logic           [CTX_W-1:0] rsp_ctx;
  tag_t                       rsp_start;
  tag_t                       rsp_finish;
  key_t                       rsp_start_key;
  key_t                       rsp_finish_key;

  // Class virtual time seen by decisions, D_V charges behind
  tag_t                       class_vtime      [CLASSES];

  // Entry w is the class history w charges ahead of class_vtime. Only the
  // listing pipeline of the real-time scheduler reads it.
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t                       class_window     [CLASSES] [VT_WINDOW];
  /* verilator lint_on UNUSEDSIGNAL */

  // Initialization walk finished
  logic                       init_done;

  modport unit(
      input clk,
      input rst_n,
      input req_valid,
      output req_ready,
      input req_op,
      input req_level,
      input req_parent,
      input req_parent_new,
      input req_tag,
      input req_len,
      input req_inv_weight,
      input req_sigma,
      input req_tenant_sigma,
      input req_key,
      input req_new_backlog,
      input req_clamp,
      input req_ctx,
      input req_product,
      output rsp_valid,
      output rsp_op,
      output rsp_ctx,
      output rsp_start,
      output rsp_finish,
      output rsp_start_key,
      output rsp_finish_key,
      output class_vtime,
      output class_window,
      output init_done
  );

  modport client(
      input clk,
      input rst_n,
      output req_valid,
      input req_ready,
      output req_op,
      output req_level,
      output req_parent,
      output req_parent_new,
      output req_tag,
      output req_len,
      output req_inv_weight,
      output req_sigma,
      output req_tenant_sigma,
      output req_key,
      output req_new_backlog,
      output req_clamp,
      output req_ctx,
      output req_product,
      input rsp_valid,
      input rsp_op,
      input rsp_ctx,
      input rsp_start,
      input rsp_finish,
      input rsp_start_key,
      input rsp_finish_key,
      input class_vtime,
      input class_window,
      input init_done
  );

  modport monitor(
      input clk,
      input rst_n,
      input req_valid,
      input req_ready,
      input req_op,
      input req_level,
      input req_parent,
      input req_parent_new,
      input req_tag,
      input req_len,
      input req_inv_weight,
      input req_sigma,
      input req_tenant_sigma,
      input req_key,
      input req_new_backlog,
      input req_clamp,
      input req_ctx,
      input req_product,
      input rsp_valid,
      input rsp_op,
      input rsp_ctx,
      input rsp_start,
      input rsp_finish,
      input rsp_start_key,
      input rsp_finish_key,
      input class_vtime,
      input class_window,
      input init_done
  );

endinterface
