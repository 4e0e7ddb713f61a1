// ============================================================================
// nmt_vtime_mul.sv : pipelined unsigned multiplier, 16-bit partial products
// ============================================================================
module nmt_vtime_mul #(
    parameter int unsigned A_W    = 16,
    parameter int unsigned B_W    = 32,
    parameter int unsigned DROP_W = 0
) (
    input  logic                      clk,
    input  logic [           A_W-1:0] a,
    input  logic [           B_W-1:0] b,
    output logic [A_W+B_W-DROP_W-1:0] product
);

  localparam int unsigned CHUNK = 16;
  localparam int unsigned A_CHUNKS = (A_W + CHUNK - 1) / CHUNK;
  localparam int unsigned B_CHUNKS = (B_W + CHUNK - 1) / CHUNK;
  localparam int unsigned COLUMNS = A_CHUNKS + B_CHUNKS - 1;
  localparam int unsigned WIDE_W = CHUNK * (A_CHUNKS + B_CHUNKS + 1);
  localparam int unsigned COLUMN_W = 2 * CHUNK + 2;
  localparam int unsigned LOW_W = WIDE_W / 2;
  localparam int unsigned HIGH_W = WIDE_W - LOW_W;
  localparam int unsigned OUT_W = A_W + B_W;

  typedef logic [2*CHUNK-1:0] partial_t;
  typedef logic [COLUMN_W-1:0] column_t;

  // --------------------------------------------------------------------------
  // Operand registers
  // --------------------------------------------------------------------------
  logic [A_CHUNKS*CHUNK-1:0] a_q;
  logic [B_CHUNKS*CHUNK-1:0] b_q;

  always_ff @(posedge clk) begin
    a_q <= (A_CHUNKS * CHUNK)'(a);
    b_q <= (B_CHUNKS * CHUNK)'(b);
  end

  // --------------------------------------------------------------------------
  // Partial products
  // --------------------------------------------------------------------------
  partial_t partial_q[A_CHUNKS][B_CHUNKS];

  always_ff @(posedge clk) begin
    for (int i = 0; i < A_CHUNKS; i++) begin
      for (int j = 0; j < B_CHUNKS; j++) begin
        partial_q[i][j] <= a_q[i*CHUNK+:CHUNK] * b_q[j*CHUNK+:CHUNK];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Column sums
  // --------------------------------------------------------------------------
  column_t column_q[COLUMNS];

  always_ff @(posedge clk) begin
    for (int k = 0; k < COLUMNS; k++) begin
      column_t sum;
      sum = '0;
      for (int i = 0; i < A_CHUNKS; i++) begin
        for (int j = 0; j < B_CHUNKS; j++) begin
          if (i + j == k) begin
            sum = sum + COLUMN_W'(partial_q[i][j]);
          end
        end
      end
      column_q[k] <= sum;
    end
  end

  // --------------------------------------------------------------------------
  // Three rows and carry-save reduction
  // --------------------------------------------------------------------------
  // Each column splits into a low, a middle and a top chunk, and chunks of one
  // kind never overlap, so the columns form three plain rows.
  logic [WIDE_W-1:0] row_low;
  logic [WIDE_W-1:0] row_mid;
  logic [WIDE_W-1:0] row_top;
  logic [WIDE_W-1:0] save_sum_q;
  logic [WIDE_W-1:0] save_carry_q;

  always_comb begin
    row_low = '0;
    row_mid = '0;
    row_top = '0;
    for (int k = 0; k < COLUMNS; k++) begin
      row_low[k*CHUNK+:CHUNK]     = column_q[k][CHUNK-1:0];
      row_mid[(k+1)*CHUNK+:CHUNK] = column_q[k][2*CHUNK-1:CHUNK];
      row_top[(k+2)*CHUNK+:2]     = column_q[k][2*CHUNK+:2];
    end
  end

  always_ff @(posedge clk) begin
    save_sum_q <= row_low ^ row_mid ^ row_top;
    save_carry_q <= {
      (row_low[WIDE_W-2:0] & row_mid[WIDE_W-2:0]) |
                     (row_low[WIDE_W-2:0] & row_top[WIDE_W-2:0]) |
                     (row_mid[WIDE_W-2:0] & row_top[WIDE_W-2:0]),
      1'b0
    };
  end

  // --------------------------------------------------------------------------
  // Final add over two stages
  // --------------------------------------------------------------------------
  logic [ LOW_W-1:0] low_sum_q;
  logic              low_carry_q;
  logic [HIGH_W-1:0] high_sum_q;
  logic [HIGH_W-1:0] high_carry_q;
  logic [ LOW_W-1:0] low_out_q;
  logic [HIGH_W-1:0] high_out_q;

  always_ff @(posedge clk) begin
    {low_carry_q, low_sum_q} <= (LOW_W + 1)'(save_sum_q[LOW_W-1:0]) +
                                (LOW_W + 1)'(save_carry_q[LOW_W-1:0]);
    high_sum_q <= save_sum_q[WIDE_W-1:LOW_W];
    high_carry_q <= save_carry_q[WIDE_W-1:LOW_W];
  end

  always_ff @(posedge clk) begin
    low_out_q  <= low_sum_q;
    high_out_q <= high_sum_q + high_carry_q + HIGH_W'(low_carry_q);
  end

  // The product is below 2^OUT_W, so the bits above it are always zero, and
  // the DROP_W bits below it are truncated.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WIDE_W-1:0] wide_product;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wide_product = {high_out_q, low_out_q};
  assign product      = wide_product[OUT_W-1:DROP_W];

endmodule
