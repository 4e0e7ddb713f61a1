// ============================================================================
// nmt_root_inflight.sv : class bytes in flight and limit
// ============================================================================
module nmt_root_inflight
  import nmt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Charge and completion landing two cycles from now
    input logic                   charge,
    input len_t                   charge_len,
    input logic                   cpl,
    input logic [CPL_BYTES_W-1:0] cpl_bytes,

    // Limit of the next cycle
    input logic [INFLIGHT_W-1:0] limit_next,

    // Bytes in flight below the limit in this cycle
    output logic below_limit,

    // Completion clamped at zero in this cycle
    output logic underflow
);

  localparam logic [INFLIGHT_W-1:0] INFLIGHT_MAX = '1;

  // --------------------------------------------------------------------------
  // Count, two cycles ahead of visibility
  // --------------------------------------------------------------------------
  // The charge saturates first and the completion then clamps at zero. The
  // saturated and unsaturated results are formed in parallel.
  logic [INFLIGHT_W-1:0] inflight_q;
  logic [  INFLIGHT_W:0] charged;
  logic [INFLIGHT_W+1:0] remaining;
  logic [INFLIGHT_W-1:0] saturated_remaining;
  logic                  saturated;
  logic                  clamped;
  logic [INFLIGHT_W-1:0] inflight_after;
  logic [           1:0] underflow_q;

  assign charged = {1'b0, inflight_q} + (INFLIGHT_W + 1)'(charge ? charge_len : len_t'(0));
  assign remaining = {2'b00, inflight_q} + (INFLIGHT_W + 2)'(charge ? charge_len : len_t'(0)) -
      (INFLIGHT_W + 2)'(cpl ? cpl_bytes : '0);
  assign saturated_remaining = INFLIGHT_MAX - INFLIGHT_W'(cpl ? cpl_bytes : '0);
  assign saturated = charged[INFLIGHT_W];
  assign clamped = cpl && !saturated && remaining[INFLIGHT_W+1];

  always_comb begin
    if (saturated) begin
      inflight_after = saturated_remaining;
    end else if (clamped) begin
      inflight_after = '0;
    end else begin
      inflight_after = remaining[INFLIGHT_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_q  <= '0;
      below_limit <= 1'b1;
      underflow_q <= '0;
    end else begin
      inflight_q  <= inflight_after;
      below_limit <= inflight_q < limit_next;
      underflow_q <= {underflow_q[0], clamped};
    end
  end

  assign underflow = underflow_q[1];

endmodule
