// ============================================================================
// nmt_vtime_harness.sv : nmt_vtime with flat ports for unit lint and test
// ============================================================================
module nmt_vtime_harness
  import nmt_pkg::*;
  import nmt_vtime_pkg::*;
#(
    parameter int unsigned NUM_TENANTS = nmt_pkg::TENANTS,
    parameter int unsigned CTX_W       = 8
) (
    input logic clk,
    input logic rst_n,

    // Requests
    input  logic                     req_valid,
    output logic                     req_ready,
    input  vtime_op_e                req_op,
    input  vtime_level_e             req_level,
    input  tenant_id_t               req_parent,
    input  tenant_id_t               req_parent_new,
    input  tag_t                     req_tag,
    input  len_t                     req_len,
    input  inv_weight_t              req_inv_weight,
    input  sigma_t                   req_sigma,
    input  key_t                     req_key,
    input  logic                     req_new_backlog,
    input  logic                     req_clamp,
    input  logic         [CTX_W-1:0] req_ctx,

    // Responses
    output logic                  rsp_valid,
    output vtime_op_e             rsp_op,
    output logic      [CTX_W-1:0] rsp_ctx,
    output tag_t                  rsp_start,
    output tag_t                  rsp_finish,
    output key_t                  rsp_start_key,
    output key_t                  rsp_finish_key,

    // Status
    output tag_t class_vtime[CLASSES],
    output logic init_done
);

  nmt_vtime_if #(
      .CTX_W(CTX_W)
  ) vt (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign vt.req_valid       = req_valid;
  assign req_ready          = vt.req_ready;
  assign vt.req_op          = req_op;
  assign vt.req_level       = req_level;
  assign vt.req_parent      = req_parent;
  assign vt.req_parent_new  = req_parent_new;
  assign vt.req_tag         = req_tag;
  assign vt.req_len         = req_len;
  assign vt.req_inv_weight  = req_inv_weight;
  assign vt.req_sigma       = req_sigma;
  assign vt.req_key         = req_key;
  assign vt.req_new_backlog = req_new_backlog;
  assign vt.req_clamp       = req_clamp;
  assign vt.req_ctx         = req_ctx;
  assign rsp_valid          = vt.rsp_valid;
  assign rsp_op             = vt.rsp_op;
  assign rsp_ctx            = vt.rsp_ctx;
  assign rsp_start          = vt.rsp_start;
  assign rsp_finish         = vt.rsp_finish;
  assign rsp_start_key      = vt.rsp_start_key;
  assign rsp_finish_key     = vt.rsp_finish_key;
  assign class_vtime        = vt.class_vtime;
  assign init_done          = vt.init_done;

  nmt_vtime #(
      .NUM_TENANTS(NUM_TENANTS),
      .CTX_W      (CTX_W)
  ) u_vtime (
      .vt(vt.unit)
  );

endmodule
