// ============================================================================
// nmt_root_bucket.sv : class max-rate token bucket
// ============================================================================
module nmt_root_bucket
  import nmt_pkg::*;
#(
    parameter int unsigned TOKEN_W = 52
) (
    input logic clk,
    input logic rst_n,

    // Rate of the next cycle and increment of this cycle
    input rate_t                  rate_next,
    input logic  [    RATE_W+1:0] rate_triple_next,
    input logic  [TIME_INC_W-1:0] time_inc,

    // Burst of this cycle and charge landing in the next cycle
    input logic [BURST_W-1:0] burst_now,
    input logic               charge_next,
    input len_t               charge_len_next,

    // Tokens of this cycle below zero
    output logic negative
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned TOKEN_FRAC_W = RATE_FRAC_W;
  localparam int unsigned PRODUCT_W = RATE_W + TIME_INC_W;
  localparam int unsigned GAIN_W = PRODUCT_W - TIME_FRAC_W;
  localparam int unsigned DIGITS = TIME_INC_W / 2;
  localparam int unsigned LEVELS = 6;
  localparam int unsigned LEVEL_ROWS[LEVELS+1] = '{16, 11, 8, 6, 4, 3, 2};

  typedef logic [PRODUCT_W-1:0] row_t;
  typedef logic signed [TOKEN_W-1:0] token_t;

  if (DIGITS != LEVEL_ROWS[0]) begin : g_digits_check
    $error("nmt_root_bucket: the row tree expects a 32-bit increment");
  end

  // --------------------------------------------------------------------------
  // Gain, one cycle ahead
  // --------------------------------------------------------------------------
  // The gain added in cycle n is rate x increment of cycle n - 2, truncated to
  // the token fraction. The increment arrives only two cycles ahead, so the
  // product is formed in one stage as a carry-save pair: radix-4 rows of
  // rate multiples reduced by a 3:2 tree. Every row is non-negative and the
  // rows sum to the product, so no row or pair value can reach 2^64. The
  // carry out of the dropped low half is kept as a third term.
  row_t                 tree         [LEVELS+1][LEVEL_ROWS[0]];
  logic [TIME_FRAC_W:0] low_sum;
  logic [   GAIN_W-1:0] gain_sum_q;
  logic [   GAIN_W-1:0] gain_carry_q;
  logic                 gain_low_q;

  always_comb begin
    for (int unsigned level = 0; level <= LEVELS; level++) begin
      for (int unsigned row = 0; row < LEVEL_ROWS[0]; row++) begin
        tree[level][row] = '0;
      end
    end

    // Radix-4 rows
    for (int unsigned digit = 0; digit < DIGITS; digit++) begin
      unique case (time_inc[2*digit+:2])
        2'd0:    tree[0][digit] = '0;
        2'd1:    tree[0][digit] = row_t'(rate_next) << (2 * digit);
        2'd2:    tree[0][digit] = row_t'(rate_next) << (2 * digit + 1);
        default: tree[0][digit] = row_t'(rate_triple_next) << (2 * digit);
      endcase
    end

    // 3:2 reduction
    for (int unsigned level = 0; level < LEVELS; level++) begin
      for (int unsigned group = 0; group < LEVEL_ROWS[level] / 3; group++) begin
        tree[level+1][2*group] = tree[level][3*group] ^ tree[level][3*group+1] ^
            tree[level][3*group+2];
        tree[level+1][2*group+1] = ((tree[level][3*group] & tree[level][3*group+1]) |
            (tree[level][3*group] & tree[level][3*group+2]) |
            (tree[level][3*group+1] & tree[level][3*group+2])) << 1;
      end
      for (int unsigned rest = 0; rest < LEVEL_ROWS[level] % 3; rest++) begin
        tree[level+1][2*(LEVEL_ROWS[level]/3)+rest] = tree[level][3*(LEVEL_ROWS[level]/3)+rest];
      end
    end

    low_sum = {1'b0, tree[LEVELS][0][TIME_FRAC_W-1:0]} + {1'b0, tree[LEVELS][1][TIME_FRAC_W-1:0]};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_sum_q   <= '0;
      gain_carry_q <= '0;
      gain_low_q   <= 1'b0;
    end else begin
      gain_sum_q   <= tree[LEVELS][0][PRODUCT_W-1:TIME_FRAC_W];
      gain_carry_q <= tree[LEVELS][1][PRODUCT_W-1:TIME_FRAC_W];
      gain_low_q   <= low_sum[TIME_FRAC_W];
    end
  end

  // --------------------------------------------------------------------------
  // Fill, cap and charge
  // --------------------------------------------------------------------------
  // The tokens wrap at their format width, and the cap compares the wrapped
  // sum. The exact sum only leaves the range at the top, so the wrapped sum
  // is above the burst when the exact sum lies between the burst and the top
  // of the range. Both bounds and both candidates are formed in parallel.
  localparam logic [TOKEN_W+1:0] TOKEN_TOP = ((TOKEN_W + 2)'(1) << (TOKEN_W - 1)) - 1'b1;

  token_t               tokens_q;
  logic   [TOKEN_W+1:0] tokens_wide;
  logic   [TOKEN_W+1:0] headroom;
  logic   [TOKEN_W+1:0] room_to_top;
  token_t               sum_charged;
  token_t               burst_tokens;
  token_t               charge_tokens;
  logic                 over_burst;

  assign burst_tokens = token_t'({burst_now, TOKEN_FRAC_W'(0)});
  assign charge_tokens = charge_next ? token_t'({charge_len_next, TOKEN_FRAC_W'(0)}) : '0;

  assign tokens_wide = {{2{tokens_q[TOKEN_W-1]}}, tokens_q};
  assign headroom = (TOKEN_W + 2)'(burst_tokens) - tokens_wide - (TOKEN_W + 2)'(gain_sum_q) -
      (TOKEN_W + 2)'(gain_carry_q) - (TOKEN_W + 2)'(gain_low_q);
  assign room_to_top = TOKEN_TOP - tokens_wide - (TOKEN_W + 2)'(gain_sum_q) -
      (TOKEN_W + 2)'(gain_carry_q) - (TOKEN_W + 2)'(gain_low_q);
  assign sum_charged = tokens_q + token_t'(gain_sum_q) + token_t'(gain_carry_q) +
      token_t'(gain_low_q) - charge_tokens;

  assign over_burst = headroom[TOKEN_W+1] && !room_to_top[TOKEN_W+1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tokens_q <= '0;
    end else begin
      tokens_q <= over_burst ? burst_tokens - charge_tokens : sum_charged;
    end
  end

  assign negative = tokens_q[TOKEN_W-1];

endmodule
