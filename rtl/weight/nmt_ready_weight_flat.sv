// ============================================================================
// nmt_ready_weight_flat.sv : nmt_ready_weight with flat ports
// ============================================================================
module nmt_ready_weight_flat
  import nmt_pkg::*;
#(
    parameter int unsigned NUM_FLOWS    = nmt_pkg::FLOWS,
    parameter int unsigned NUM_TENANTS  = nmt_pkg::TENANTS,
    parameter int unsigned CHANGE_PORTS = 4,
    parameter int unsigned WEIGHT_READS = 2,
    parameter int unsigned CHARGE_PORTS = 1
) (
    input logic clk,
    input logic rst_n,

    // Readiness changes
    input logic          [CHANGE_PORTS-1:0] change_valid,
    input tenant_id_t                       change_tenant[CHANGE_PORTS],
    input weight_delta_t                    change_delta [CHANGE_PORTS],

    // Flow weights
    input  logic                            weight_write_valid,
    input  flow_id_t                        weight_write_flow,
    input  flow_weight_t                    weight_write_value,
    input  logic         [WEIGHT_READS-1:0] weight_read_valid,
    input  flow_id_t                        weight_read_flow  [WEIGHT_READS],
    output flow_weight_t                    weight_read_value [WEIGHT_READS],

    // Charges
    input  logic          [CHARGE_PORTS-1:0] charge_valid,
    input  tenant_id_t                       charge_tenant[CHARGE_PORTS],
    output logic          [CHARGE_PORTS-1:0] sigma_valid,
    output ready_sigma_t                     sigma_value  [CHARGE_PORTS],
    output ready_weight_t                    sigma_weight [CHARGE_PORTS]
);

  nmt_ready_weight_if #(
      .CHANGE_PORTS(CHANGE_PORTS),
      .WEIGHT_READS(WEIGHT_READS),
      .CHARGE_PORTS(CHARGE_PORTS)
  ) rw (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign rw.change_valid       = change_valid;
  assign rw.change_tenant      = change_tenant;
  assign rw.change_delta       = change_delta;
  assign rw.weight_write_valid = weight_write_valid;
  assign rw.weight_write_flow  = weight_write_flow;
  assign rw.weight_write_value = weight_write_value;
  assign rw.weight_read_valid  = weight_read_valid;
  assign rw.weight_read_flow   = weight_read_flow;
  assign weight_read_value     = rw.weight_read_value;
  assign rw.charge_valid       = charge_valid;
  assign rw.charge_tenant      = charge_tenant;
  assign sigma_valid           = rw.sigma_valid;
  assign sigma_value           = rw.sigma_value;
  assign sigma_weight          = rw.sigma_weight;

  nmt_ready_weight #(
      .NUM_FLOWS   (NUM_FLOWS),
      .NUM_TENANTS (NUM_TENANTS),
      .CHANGE_PORTS(CHANGE_PORTS),
      .WEIGHT_READS(WEIGHT_READS),
      .CHARGE_PORTS(CHARGE_PORTS)
  ) u_ready_weight (
      .rw(rw)
  );

endmodule
