// ============================================================================
// nmt_ready_weight_recip.sv : pipelined sigma from ready weight
// ============================================================================
module nmt_ready_weight_recip
  import nmt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          in_valid,
    input ready_weight_t in_weight,

    output logic          out_valid,
    output ready_weight_t out_weight,
    output ready_sigma_t  out_sigma
);

  // --------------------------------------------------------------------------
  // Digits
  // --------------------------------------------------------------------------
  // The quotient floor(2^K / W) is formed two bits a stage. Its top digit
  // sits at 2^(2 x DIGITS - 2), so the first partial remainder is the
  // dividend's bits above that, and the rest of the dividend is zero.
  localparam int unsigned DIGIT_W = 2;
  localparam int unsigned DIGITS = (READY_SIGMA_W + DIGIT_W) / DIGIT_W;
  localparam int unsigned QUOTIENT_W = DIGITS * DIGIT_W;
  localparam int unsigned TRIAL_W = READY_WEIGHT_W + DIGIT_W + 1;
  localparam int unsigned FIRST_REMAINDER = 1 << (READY_SIGMA_K - QUOTIENT_W);

  // Weights up to this value give a quotient past the sigma width.
  localparam ready_weight_t SATURATE_LIMIT = READY_WEIGHT_W'(1 << (READY_SIGMA_K - READY_SIGMA_W));

  if (READY_SIGMA_K <= QUOTIENT_W || READY_SIGMA_K - QUOTIENT_W >= READY_WEIGHT_W) begin : g_check
    $error("nmt_ready_weight_recip: unsupported sigma and weight widths");
  end

  typedef logic [TRIAL_W-1:0] trial_t;

  typedef struct packed {
    logic                  valid;
    logic                  zero;
    logic                  saturate;
    ready_weight_t         weight;
    trial_t                triple;
    ready_weight_t         remainder;
    logic [QUOTIENT_W-1:0] quotient;
  } stage_t;

  // --------------------------------------------------------------------------
  // Input and multiples
  // --------------------------------------------------------------------------
  logic          in_valid_q;
  ready_weight_t in_weight_q;
  stage_t        stage_q     [1:DIGITS+1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= in_valid;
    end
    in_weight_q <= in_weight;
  end

  // Only the first partial remainder is set, because a weight below it
  // saturates and its digits are dropped.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_q[1].valid <= 1'b0;
    end else begin
      stage_q[1].valid <= in_valid_q;
    end
    stage_q[1].zero      <= (in_weight_q == '0);
    stage_q[1].saturate  <= (in_weight_q != '0) && (in_weight_q <= SATURATE_LIMIT);
    stage_q[1].weight    <= in_weight_q;
    stage_q[1].triple    <= trial_t'(in_weight_q) + (trial_t'(in_weight_q) << 1);
    stage_q[1].remainder <= READY_WEIGHT_W'(FIRST_REMAINDER);
    stage_q[1].quotient  <= '0;
  end

  // --------------------------------------------------------------------------
  // Digit stages
  // --------------------------------------------------------------------------
  for (genvar s = 1; s <= DIGITS; s++) begin : g_digit
    trial_t               shifted;
    trial_t               less_one;
    trial_t               less_two;
    trial_t               less_three;
    logic   [DIGIT_W-1:0] digit;
    // The difference is below the weight, so its top bits are zero.
    /* verilator lint_off UNUSEDSIGNAL */
    trial_t               difference;
    /* verilator lint_on UNUSEDSIGNAL */

    assign shifted    = trial_t'(stage_q[s].remainder) << DIGIT_W;
    assign less_one   = shifted - trial_t'(stage_q[s].weight);
    assign less_two   = shifted - (trial_t'(stage_q[s].weight) << 1);
    assign less_three = shifted - stage_q[s].triple;

    // The three trials run side by side and the largest that fits is taken.
    always_comb begin
      if (!less_three[TRIAL_W-1]) begin
        digit      = 2'd3;
        difference = less_three;
      end else if (!less_two[TRIAL_W-1]) begin
        digit      = 2'd2;
        difference = less_two;
      end else if (!less_one[TRIAL_W-1]) begin
        digit      = 2'd1;
        difference = less_one;
      end else begin
        digit      = 2'd0;
        difference = shifted;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_q[s+1].valid <= 1'b0;
      end else begin
        stage_q[s+1].valid <= stage_q[s].valid;
      end
      stage_q[s+1].zero      <= stage_q[s].zero;
      stage_q[s+1].saturate  <= stage_q[s].saturate;
      stage_q[s+1].weight    <= stage_q[s].weight;
      stage_q[s+1].triple    <= stage_q[s].triple;
      stage_q[s+1].remainder <= READY_WEIGHT_W'(difference);
      stage_q[s+1].quotient  <= {stage_q[s].quotient[QUOTIENT_W-DIGIT_W-1:0], digit};
    end
  end

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------
  // The last stage drops its multiples and remainder, and the quotient bits
  // above the sigma width are zero whenever the quotient is used.
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t                  last;
  logic   [QUOTIENT_W-1:0] quotient;
  /* verilator lint_on UNUSEDSIGNAL */

  assign last       = stage_q[DIGITS+1];
  assign quotient   = last.quotient;
  assign out_valid  = last.valid;
  assign out_weight = last.weight;

  always_comb begin
    if (last.zero) begin
      out_sigma = '0;
    end else if (last.saturate) begin
      out_sigma = '1;
    end else begin
      out_sigma = quotient[READY_SIGMA_W-1:0];
    end
  end

endmodule
