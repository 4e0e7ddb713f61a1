// ============================================================================
// nmt_csr_sigma_check.sv : class sigma rule check, pipelined
// ============================================================================
module nmt_csr_sigma_check
  import nmt_pkg::*;
#(
    parameter int unsigned WEIGHT_SUM_W = 43
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  sigma_t                    sigma,
    input  logic   [WEIGHT_SUM_W-1:0] weight_sum,
    output logic                      done,
    output logic                      violation
);

  // The rule is sigma x W <= 2^40 in raw units. The product is formed from
  // 16-bit slices over five stages so that no stage holds more than one
  // 16x16 multiply or one 32-bit add.
  localparam int unsigned SLICE_W = 16;
  localparam int unsigned TOP_W = WEIGHT_SUM_W - 2 * SLICE_W;
  localparam int unsigned PRODUCT_W = SIGMA_W + WEIGHT_SUM_W;
  localparam int unsigned LIMIT_BIT = 40;
  localparam int unsigned STAGES = 6;

  if (SIGMA_W != 2 * SLICE_W || TOP_W < 1 || TOP_W > SLICE_W) begin : g_width_check
    $error("nmt_csr_sigma_check: unsupported widths");
  end

  logic [ STAGES-1:0] valid;

  // --------------------------------------------------------------------------
  // Operands
  // --------------------------------------------------------------------------
  logic [SLICE_W-1:0] sigma_low;
  logic [SLICE_W-1:0] sigma_high;
  logic [SLICE_W-1:0] weight_low;
  logic [SLICE_W-1:0] weight_mid;
  logic [  TOP_W-1:0] weight_top;

  always_ff @(posedge clk) begin
    if (start) begin
      sigma_low  <= sigma[SLICE_W-1:0];
      sigma_high <= sigma[2*SLICE_W-1:SLICE_W];
      weight_low <= weight_sum[SLICE_W-1:0];
      weight_mid <= weight_sum[2*SLICE_W-1:SLICE_W];
      weight_top <= weight_sum[WEIGHT_SUM_W-1:2*SLICE_W];
    end
  end

  // --------------------------------------------------------------------------
  // Slice products
  // --------------------------------------------------------------------------
  logic [    2*SLICE_W-1:0] low_by_low;
  logic [    2*SLICE_W-1:0] low_by_mid;
  logic [SLICE_W+TOP_W-1:0] low_by_top;
  logic [    2*SLICE_W-1:0] high_by_low;
  logic [    2*SLICE_W-1:0] high_by_mid;
  logic [SLICE_W+TOP_W-1:0] high_by_top;

  always_ff @(posedge clk) begin
    low_by_low  <= sigma_low * weight_low;
    low_by_mid  <= sigma_low * weight_mid;
    low_by_top  <= sigma_low * weight_top;
    high_by_low <= sigma_high * weight_low;
    high_by_mid <= sigma_high * weight_mid;
    high_by_top <= sigma_high * weight_top;
  end

  // --------------------------------------------------------------------------
  // Rows: one sigma slice times the whole weight sum
  // --------------------------------------------------------------------------
  localparam int unsigned ROW_W = SLICE_W + WEIGHT_SUM_W;

  logic [    3*SLICE_W-1:0] low_partial;
  logic [    3*SLICE_W-1:0] high_partial;
  logic [SLICE_W+TOP_W-1:0] low_top;
  logic [SLICE_W+TOP_W-1:0] high_top;
  logic [        ROW_W-1:0] low_row;
  logic [        ROW_W-1:0] high_row;

  always_ff @(posedge clk) begin
    low_partial[SLICE_W-1:0] <= low_by_low[SLICE_W-1:0];
    low_partial[3*SLICE_W-1:SLICE_W] <= low_by_mid + (2 * SLICE_W)'(low_by_low[2*SLICE_W-1:SLICE_W]);
    high_partial[SLICE_W-1:0] <= high_by_low[SLICE_W-1:0];
    high_partial[3*SLICE_W-1:SLICE_W] <= high_by_mid +
        (2 * SLICE_W)'(high_by_low[2*SLICE_W-1:SLICE_W]);
    low_top <= low_by_top;
    high_top <= high_by_top;
  end

  always_ff @(posedge clk) begin
    low_row[2*SLICE_W-1:0] <= low_partial[2*SLICE_W-1:0];
    low_row[ROW_W-1:2*SLICE_W] <= (ROW_W - 2 * SLICE_W)'(low_top) +
        (ROW_W - 2 * SLICE_W)'(low_partial[3*SLICE_W-1:2*SLICE_W]);
    high_row[2*SLICE_W-1:0] <= high_partial[2*SLICE_W-1:0];
    high_row[ROW_W-1:2*SLICE_W] <= (ROW_W - 2 * SLICE_W)'(high_top) +
        (ROW_W - 2 * SLICE_W)'(high_partial[3*SLICE_W-1:2*SLICE_W]);
  end

  // --------------------------------------------------------------------------
  // Product = low row + high row x 2^16, with the carry at bit 48
  // --------------------------------------------------------------------------
  localparam int unsigned SUM_LOW_W = 2 * SLICE_W;
  localparam int unsigned SUM_HIGH_W = PRODUCT_W - SLICE_W - SUM_LOW_W;

  logic [        SLICE_W-1:0] product_bottom;
  logic [        SUM_LOW_W:0] sum_low;
  logic [ROW_W-3*SLICE_W-1:0] low_row_top;
  logic [ROW_W-SUM_LOW_W-1:0] high_row_top;
  logic [     SUM_HIGH_W-1:0] sum_high;
  logic [      SUM_LOW_W-1:0] sum_low_q;
  logic [        SLICE_W-1:0] product_bottom_q;
  logic [      PRODUCT_W-1:0] product;

  always_ff @(posedge clk) begin
    product_bottom <= low_row[SLICE_W-1:0];
    sum_low        <= {1'b0, low_row[3*SLICE_W-1:SLICE_W]} + {1'b0, high_row[SUM_LOW_W-1:0]};
    low_row_top    <= low_row[ROW_W-1:3*SLICE_W];
    high_row_top   <= high_row[ROW_W-1:SUM_LOW_W];
  end

  always_ff @(posedge clk) begin
    sum_high <= SUM_HIGH_W'(low_row_top) + SUM_HIGH_W'(high_row_top) +
        SUM_HIGH_W'(sum_low[SUM_LOW_W]);
    sum_low_q <= sum_low[SUM_LOW_W-1:0];
    product_bottom_q <= product_bottom;
  end

  assign product = {sum_high, sum_low_q, product_bottom_q};

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-2:0], start};
    end
  end

  assign done = valid[STAGES-1];
  assign violation = (product[PRODUCT_W-1:LIMIT_BIT+1] != '0) ||
      (product[LIMIT_BIT] && (product[LIMIT_BIT-1:0] != '0));

endmodule
