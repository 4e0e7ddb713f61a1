// ============================================================================
// nmt_ctl_recip.sv : weight from inverse weight, radix-8 divider
// ============================================================================
module nmt_ctl_recip
  import nmt_pkg::*;
#(
    parameter int unsigned WEIGHT_W = 33
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       start,
    input  inv_weight_t                inv_weight,
    output logic                       done,
    output logic        [WEIGHT_W-1:0] weight
);

  // The weight is ceil(2^32 / w^-1). The dividend 2^32 is taken three bits
  // per cycle, so each step holds seven parallel subtracts and a select.
  localparam int unsigned DIGIT_W = 3;
  localparam int unsigned DIGITS = (WEIGHT_W + DIGIT_W - 1) / DIGIT_W;
  localparam int unsigned QUOTIENT_W = DIGITS * DIGIT_W;
  localparam int unsigned PARTIAL_W = INV_WEIGHT_W + DIGIT_W;
  localparam int unsigned MULTIPLES = (1 << DIGIT_W) - 1;
  localparam int unsigned COUNT_W = $clog2(DIGITS + 1);
  localparam logic [QUOTIENT_W-1:0] DIVIDEND = QUOTIENT_W'(1) << INV_WEIGHT_W;

  if (QUOTIENT_W < INV_WEIGHT_W + 1) begin : g_width_check
    $error("nmt_ctl_recip: quotient narrower than the dividend");
  end

  typedef logic [PARTIAL_W-1:0] partial_t;

  // --------------------------------------------------------------------------
  // Divisor multiples
  // --------------------------------------------------------------------------
  partial_t multiple[1:MULTIPLES];

  always_ff @(posedge clk) begin
    if (start) begin
      multiple[1] <= partial_t'(inv_weight);
      multiple[2] <= partial_t'(inv_weight) << 1;
      multiple[3] <= partial_t'(inv_weight) + (partial_t'(inv_weight) << 1);
      multiple[4] <= partial_t'(inv_weight) << 2;
      multiple[5] <= partial_t'(inv_weight) + (partial_t'(inv_weight) << 2);
      multiple[6] <= (partial_t'(inv_weight) << 1) + (partial_t'(inv_weight) << 2);
      multiple[7] <= (partial_t'(inv_weight) << 3) - partial_t'(inv_weight);
    end
  end

  // --------------------------------------------------------------------------
  // Digit step
  // --------------------------------------------------------------------------
  logic     [     COUNT_W-1:0] remaining;
  logic     [INV_WEIGHT_W-1:0] remainder;
  logic     [  QUOTIENT_W-1:0] dividend_bits;
  logic     [  QUOTIENT_W-1:0] quotient;
  logic                        rounding;
  partial_t                    shifted;
  partial_t                    difference    [1:MULTIPLES];
  logic     [     MULTIPLES:1] fits;
  logic     [     DIGIT_W-1:0] digit;

  // The new remainder is below the divisor, so its top bits are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  partial_t                    next_partial;
  /* verilator lint_on UNUSEDSIGNAL */

  assign shifted = {remainder, dividend_bits[QUOTIENT_W-1-:DIGIT_W]};

  for (genvar k = 1; k <= MULTIPLES; k++) begin : g_trial
    logic [PARTIAL_W:0] trial;

    assign trial         = {1'b0, shifted} - {1'b0, multiple[k]};
    assign fits[k]       = !trial[PARTIAL_W];
    assign difference[k] = trial[PARTIAL_W-1:0];
  end

  // The multiples grow with k, so the fitting set is a run from 1 up.
  always_comb begin
    digit        = '0;
    next_partial = shifted;
    for (int k = 1; k <= MULTIPLES; k++) begin
      if (fits[k]) begin
        digit        = DIGIT_W'(k);
        next_partial = difference[k];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining <= '0;
      rounding  <= 1'b0;
      done      <= 1'b0;
    end else begin
      done     <= rounding;
      rounding <= (remaining == COUNT_W'(1));
      if (start) begin
        remaining <= COUNT_W'(DIGITS);
      end else if (remaining != '0) begin
        remaining <= remaining - COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      remainder     <= '0;
      dividend_bits <= DIVIDEND;
      quotient      <= '0;
    end else if (remaining != '0) begin
      remainder     <= INV_WEIGHT_W'(next_partial);
      dividend_bits <= dividend_bits << DIGIT_W;
      quotient      <= {quotient[QUOTIENT_W-DIGIT_W-1:0], digit};
    end
  end

  // Round up when the division leaves a remainder
  always_ff @(posedge clk) begin
    if (rounding) begin
      weight <= WEIGHT_W'(quotient) + WEIGHT_W'(remainder != '0);
    end
  end

endmodule
