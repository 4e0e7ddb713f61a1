// ============================================================================
// nmt_ctl_recip_tb.sv : flow weight rounding unit test
// ============================================================================

module nmt_ctl_recip_tb;
  import nmt_pkg::*;

  localparam int unsigned WEIGHT_W = INV_WEIGHT_W + 1;
  localparam longint unsigned INV_WEIGHT_MAX = 29_826_161;
  localparam longint unsigned DIVIDEND = 64'd1 << 32;

  logic                clk;
  logic                rst_n;
  logic                start;
  inv_weight_t         inv_weight;
  logic                done;
  logic [WEIGHT_W-1:0] weight;
  int                  errors;
  int                  checks;

  nmt_ctl_recip #(
      .WEIGHT_W(WEIGHT_W)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .inv_weight(inv_weight),
      .done      (done),
      .weight    (weight)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Flow weight w = ceil(2^32 / w^-1), and the sigma rule relies on w x w^-1
  // never falling below 2^32.
  task automatic check(input longint unsigned value);
    longint unsigned expected;
    int              wait_cycles;
    expected = (DIVIDEND + value - 1) / value;
    @(negedge clk);
    start      = 1'b1;
    inv_weight = inv_weight_t'(value);
    @(negedge clk);
    start       = 1'b0;
    wait_cycles = 0;
    while (!done && wait_cycles < 100) begin
      @(negedge clk);
      wait_cycles++;
    end
    checks++;
    if (!done || longint'(weight) != expected || longint'(weight) * value < DIVIDEND) begin
      errors++;
      $display("ERROR: w^-1 %0d gave weight %0d, expected %0d", value, weight, expected);
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("seed %0d scenario rounding", seed);
    errors     = 0;
    checks     = 0;
    start      = 1'b0;
    inv_weight = '0;
    rst_n      = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Both ends of the legal range and the exact powers of two
    check(1);
    check(2);
    check(3);
    check(7);
    check(255);
    check(256);
    check(257);
    check(65535);
    check(65536);
    check(65537);
    check(1 << 20);
    check((1 << 20) + 1);
    check(INV_WEIGHT_MAX - 1);
    check(INV_WEIGHT_MAX);
    check(INV_WEIGHT_MAX + 1);
    check(64'hFFFF_FFFF);
    for (int i = 0; i < 2000; i++) check($urandom_range(INV_WEIGHT_MAX, 1));
    for (int i = 0; i < 500; i++) check(64'($urandom()) | 64'd1);

    $display("  %0d weights checked", checks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
