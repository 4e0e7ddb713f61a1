// ============================================================================
// nmt_ctl_rate_check.sv : tenant rate and inverse rate pair check
// ============================================================================
module nmt_ctl_rate_check
  import nmt_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      start,
    input  rate_t     rate,
    input  inv_rate_t inv_rate,
    output logic      done,
    output logic      product_bad
);

  // The raw product must lie in 2^48 to 2^48 + 2^36. It is formed from
  // 16-bit slices so that no stage holds more than one multiply or add.
  localparam int unsigned SLICE_W = 16;
  localparam int unsigned PRODUCT_W = RATE_W + INV_RATE_W;
  localparam int unsigned UNIT_BIT = 48;
  localparam int unsigned SLACK_BIT = 36;
  localparam int unsigned STAGES = 4;

  if (RATE_W != 2 * SLICE_W || INV_RATE_W != 2 * SLICE_W) begin : g_width_check
    $error("nmt_ctl_rate_check: unsupported widths");
  end

  logic [   STAGES-1:0] valid;

  // --------------------------------------------------------------------------
  // Slice products
  // --------------------------------------------------------------------------
  logic [2*SLICE_W-1:0] low_by_low;
  logic [2*SLICE_W-1:0] low_by_high;
  logic [2*SLICE_W-1:0] high_by_low;
  logic [2*SLICE_W-1:0] high_by_high;

  always_ff @(posedge clk) begin
    if (start) begin
      low_by_low   <= rate[SLICE_W-1:0] * inv_rate[SLICE_W-1:0];
      low_by_high  <= rate[SLICE_W-1:0] * inv_rate[2*SLICE_W-1:SLICE_W];
      high_by_low  <= rate[2*SLICE_W-1:SLICE_W] * inv_rate[SLICE_W-1:0];
      high_by_high <= rate[2*SLICE_W-1:SLICE_W] * inv_rate[2*SLICE_W-1:SLICE_W];
    end
  end

  // --------------------------------------------------------------------------
  // Middle sum
  // --------------------------------------------------------------------------
  logic [  2*SLICE_W:0] middle;
  logic [2*SLICE_W-1:0] bottom;
  logic [2*SLICE_W-1:0] top;

  always_ff @(posedge clk) begin
    middle <= {1'b0, low_by_high} + {1'b0, high_by_low};
    bottom <= low_by_low;
    top    <= high_by_high;
  end

  // --------------------------------------------------------------------------
  // Low and high words
  // --------------------------------------------------------------------------
  logic [  2*SLICE_W:0] low_word;
  logic [    SLICE_W:0] middle_high;
  logic [2*SLICE_W-1:0] top_q;

  always_ff @(posedge clk) begin
    low_word    <= {1'b0, bottom} + {1'b0, middle[SLICE_W-1:0], SLICE_W'(0)};
    middle_high <= middle[2*SLICE_W:SLICE_W];
    top_q       <= top;
  end

  logic [PRODUCT_W-1:0] product;
  logic [2*SLICE_W-1:0] high_word;

  always_ff @(posedge clk) begin
    high_word <= top_q + (2 * SLICE_W)'(middle_high) + (2 * SLICE_W)'(low_word[2*SLICE_W]);
    product[2*SLICE_W-1:0] <= low_word[2*SLICE_W-1:0];
  end

  assign product[PRODUCT_W-1:2*SLICE_W] = high_word;

  // --------------------------------------------------------------------------
  // Window
  // --------------------------------------------------------------------------
  logic above_unit;
  logic at_most_slack;

  assign above_unit = product[PRODUCT_W-1:UNIT_BIT] == (PRODUCT_W - UNIT_BIT)'(1);
  assign at_most_slack = (product[UNIT_BIT-1:SLACK_BIT] == '0) ||
      ((product[UNIT_BIT-1:SLACK_BIT] == (UNIT_BIT - SLACK_BIT)'(1)) &&
       (product[SLACK_BIT-1:0] == '0));
  assign product_bad = !(above_unit && at_most_slack);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-2:0], start};
    end
  end

  assign done = valid[STAGES-1];

endmodule
