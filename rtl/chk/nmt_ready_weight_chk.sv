// ============================================================================
// nmt_ready_weight_chk.sv : ready weight and sigma bound checks
// ============================================================================
module nmt_ready_weight_chk
  import nmt_pkg::*;
#(
    parameter int unsigned NUM_TENANTS  = nmt_pkg::TENANTS,
    parameter int unsigned CHANGE_PORTS = 4,
    parameter int unsigned CHARGE_PORTS = 1
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic          [       CHANGE_PORTS-1:0] intake_valid,
    input logic          [$clog2(NUM_TENANTS)-1:0] intake_tenant[CHANGE_PORTS],
    input logic          [       CHANGE_PORTS-1:0] merge_valid,
    input logic signed   [       READY_WEIGHT_W:0] updated      [CHANGE_PORTS],
    input logic          [       CHARGE_PORTS-1:0] sigma_valid,
    input ready_weight_t                           sigma_weight [CHARGE_PORTS],
    input ready_sigma_t                            sigma_value  [CHARGE_PORTS]
);

  localparam int unsigned PRODUCT_W = READY_WEIGHT_W + READY_SIGMA_W + 1;
  localparam logic [PRODUCT_W-1:0] BOUND = PRODUCT_W'(1) << READY_SIGMA_K;
  localparam ready_weight_t SATURATE_LIMIT = READY_WEIGHT_W'(1) << (READY_SIGMA_K - READY_SIGMA_W);

  typedef logic [PRODUCT_W-1:0] product_t;

  // --------------------------------------------------------------------------
  // Ready weight range
  // --------------------------------------------------------------------------
  for (genvar p = 0; p < CHANGE_PORTS; p++) begin : g_change
    logic [$clog2(NUM_TENANTS)-1:0] tenant_q;

    always_ff @(posedge clk) begin
      tenant_q <= intake_tenant[p];
    end

    a_weight_not_negative :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_valid[p] |-> !updated[p][READY_WEIGHT_W])
    else $error("port %0d: ready weight went below zero", p);

    for (genvar q = p + 1; q < CHANGE_PORTS; q++) begin : g_pair
      c_same_tenant :
      cover property (@(posedge clk) disable iff (!rst_n)
          intake_valid[p] && intake_valid[q] && (intake_tenant[p] == intake_tenant[q]));
    end

    c_back_to_back :
    cover property (@(posedge clk) disable iff (!rst_n)
        intake_valid[p] ##1 intake_valid[p] && (intake_tenant[p] == tenant_q));
  end

  // --------------------------------------------------------------------------
  // Sigma bound
  // --------------------------------------------------------------------------
  for (genvar c = 0; c < CHARGE_PORTS; c++) begin : g_charge
    product_t product;
    product_t next_product;

    assign product      = product_t'(sigma_value[c]) * product_t'(sigma_weight[c]);
    assign next_product = product + product_t'(sigma_weight[c]);

    a_sigma_bound :
    assert property (@(posedge clk) disable iff (!rst_n) sigma_valid[c] |-> product <= BOUND)
    else
      $error(
          "charge port %0d: sigma %0d x W %0d exceeds 2^%0d",
          c,
          sigma_value[c],
          sigma_weight[c],
          READY_SIGMA_K
      );

    a_sigma_floor :
    assert property (@(posedge clk) disable iff (!rst_n)
        sigma_valid[c] && (sigma_weight[c] > SATURATE_LIMIT) |-> next_product > BOUND)
    else
      $error(
          "charge port %0d: sigma %0d below floor(2^K / %0d)", c, sigma_value[c], sigma_weight[c]
      );

    a_sigma_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        sigma_valid[c] && (sigma_weight[c] == '0) |-> sigma_value[c] == '0)
    else $error("charge port %0d: sigma of an empty tenant is not zero", c);

    c_saturate :
    cover property (@(posedge clk) disable iff (!rst_n) sigma_valid[c] && (sigma_value[c] == '1));
  end

endmodule

`ifndef SYNTHESIS
bind nmt_ready_weight nmt_ready_weight_chk #(
    .NUM_TENANTS (NUM_TENANTS),
    .CHANGE_PORTS(CHANGE_PORTS),
    .CHARGE_PORTS(CHARGE_PORTS)
) u_ready_weight_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .intake_valid (intake_valid),
    .intake_tenant(intake_tenant),
    .merge_valid  (merge_valid),
    .updated      (updated),
    .sigma_valid  (sigma_valid),
    .sigma_weight (sigma_weight),
    .sigma_value  (sigma_value)
);
`endif
