// ============================================================================
// nmt_vtime_harness.sv : nmt_vtime with flat ports for unit lint and test
// ============================================================================
module nmt_vtime_harness
  import nmt_pkg::*;
  import nmt_vtime_pkg::*;
#(
    parameter int unsigned NUM_TENANTS = nmt_pkg::TENANTS,
    parameter int unsigned CTX_W       = 8,
    parameter int unsigned PORTS       = VT_PORTS
) (
    input logic clk,
    input logic rst_n,

    // Requests, one set per port
    input  logic                     req_valid      [PORTS],
    output logic                     req_ready      [PORTS],
    input  vtime_op_e                req_op         [PORTS],
    input  vtime_level_e             req_level      [PORTS],
    input  tenant_id_t               req_parent     [PORTS],
    input  tenant_id_t               req_parent_new [PORTS],
    input  tag_t                     req_tag        [PORTS],
    input  len_t                     req_len        [PORTS],
    input  inv_weight_t              req_inv_weight [PORTS],
    input  sigma_t                   req_sigma      [PORTS],
    input  ready_sigma_t             req_tenant_sigma[PORTS],
    input  key_t                     req_key        [PORTS],
    input  logic                     req_new_backlog[PORTS],
    input  logic                     req_clamp      [PORTS],
    input  logic         [CTX_W-1:0] req_ctx        [PORTS],
    input  vtime_product_t           req_product    [PORTS],

    // Responses
    output logic                  rsp_valid     [PORTS],
    output vtime_op_e             rsp_op        [PORTS],
    output logic      [CTX_W-1:0] rsp_ctx       [PORTS],
    output tag_t                  rsp_start     [PORTS],
    output tag_t                  rsp_finish    [PORTS],
    output key_t                  rsp_start_key [PORTS],
    output key_t                  rsp_finish_key[PORTS],

    // Status
    output tag_t class_vtime [CLASSES],
    output tag_t class_window[CLASSES][VT_WINDOW],
    output logic init_done
);

  nmt_vtime_if #(
      .CTX_W(CTX_W)
  ) vt[PORTS] (
      .clk  (clk),
      .rst_n(rst_n)
  );

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign vt[p].req_valid       = req_valid[p];
    assign req_ready[p]          = vt[p].req_ready;
    assign vt[p].req_op          = req_op[p];
    assign vt[p].req_level       = req_level[p];
    assign vt[p].req_parent      = req_parent[p];
    assign vt[p].req_parent_new  = req_parent_new[p];
    assign vt[p].req_tag         = req_tag[p];
    assign vt[p].req_len         = req_len[p];
    assign vt[p].req_inv_weight  = req_inv_weight[p];
    assign vt[p].req_sigma       = req_sigma[p];
    assign vt[p].req_tenant_sigma = req_tenant_sigma[p];
    assign vt[p].req_key         = req_key[p];
    assign vt[p].req_new_backlog = req_new_backlog[p];
    assign vt[p].req_clamp       = req_clamp[p];
    assign vt[p].req_ctx         = req_ctx[p];
    assign vt[p].req_product     = req_product[p];
    assign rsp_valid[p]          = vt[p].rsp_valid;
    assign rsp_op[p]             = vt[p].rsp_op;
    assign rsp_ctx[p]            = vt[p].rsp_ctx;
    assign rsp_start[p]          = vt[p].rsp_start;
    assign rsp_finish[p]         = vt[p].rsp_finish;
    assign rsp_start_key[p]      = vt[p].rsp_start_key;
    assign rsp_finish_key[p]     = vt[p].rsp_finish_key;
  end

  assign class_vtime  = vt[0].class_vtime;
  assign class_window = vt[0].class_window;
  assign init_done   = vt[0].init_done;

  nmt_vtime #(
      .NUM_TENANTS(NUM_TENANTS),
      .CTX_W      (CTX_W),
      .PORTS      (PORTS)
  ) u_vtime (
      .vt(vt)
  );

endmodule
