// ============================================================================
// nmt_ready_weight_if.sv : tenant ready weight, sigma and flow weights
// ============================================================================
interface nmt_ready_weight_if #(
    parameter int unsigned CHANGE_PORTS = 4,
    parameter int unsigned WEIGHT_READS = 2,
    parameter int unsigned CHARGE_PORTS = 1
) (
    input logic clk,
    input logic rst_n
);
  import nmt_pkg::*;

  // Readiness changes, one per port per cycle, summed per tenant
  logic          [CHANGE_PORTS-1:0] change_valid;
  tenant_id_t                       change_tenant      [CHANGE_PORTS];
  weight_delta_t                    change_delta       [CHANGE_PORTS];

  // Flow weight table
  logic                             weight_write_valid;
  flow_id_t                         weight_write_flow;
  flow_weight_t                     weight_write_value;
  logic          [WEIGHT_READS-1:0] weight_read_valid;
  flow_id_t                         weight_read_flow   [WEIGHT_READS];
  flow_weight_t                     weight_read_value  [WEIGHT_READS];

  // Charges, answered READY_SIGMA_LATENCY cycles later with the W_t read in
  // the charge cycle and sigma_t = floor(2^K / W_t)
  logic          [CHARGE_PORTS-1:0] charge_valid;
  tenant_id_t                       charge_tenant      [CHARGE_PORTS];
  logic          [CHARGE_PORTS-1:0] sigma_valid;
  ready_sigma_t                     sigma_value        [CHARGE_PORTS];
  ready_weight_t                    sigma_weight       [CHARGE_PORTS];

  modport unit(
      input clk,
      input rst_n,
      input change_valid,
      input change_tenant,
      input change_delta,
      input weight_write_valid,
      input weight_write_flow,
      input weight_write_value,
      input weight_read_valid,
      input weight_read_flow,
      output weight_read_value,
      input charge_valid,
      input charge_tenant,
      output sigma_valid,
      output sigma_value,
      output sigma_weight
  );

  modport sched(
      output change_valid,
      output change_tenant,
      output change_delta,
      output weight_write_valid,
      output weight_write_flow,
      output weight_write_value,
      output weight_read_valid,
      output weight_read_flow,
      input weight_read_value,
      output charge_valid,
      output charge_tenant,
      input sigma_valid,
      input sigma_value,
      input sigma_weight
  );

endinterface
