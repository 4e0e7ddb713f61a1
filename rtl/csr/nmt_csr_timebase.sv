// ============================================================================
// nmt_csr_timebase.sv : free-running 64.16 ns time base
// ============================================================================
module nmt_csr_timebase
  import nmt_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic  [TIME_INC_W-1:0] increment,
    output time_t                  time_now
);

  localparam int unsigned LOW_W = TIME_INC_W;
  localparam int unsigned HIGH_W = TIME_W - LOW_W;

  // The 80-bit add is split at bit 32, and the carry reaches the high word
  // one cycle later. The low word is published one cycle late to match, so
  // the published value is always coherent.
  logic [ LOW_W-1:0] low;
  logic [ LOW_W-1:0] low_published;
  logic              carry;
  logic [HIGH_W-1:0] high;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low           <= '0;
      carry         <= 1'b0;
      low_published <= '0;
      high          <= '0;
    end else begin
      {carry, low}  <= {1'b0, low} + {1'b0, increment};
      low_published <= low;
      high          <= high + HIGH_W'(carry);
    end
  end

  assign time_now = {high, low_published};

endmodule
