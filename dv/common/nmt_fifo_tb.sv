// ============================================================================
// nmt_fifo_tb.sv : FIFO testbench
// ============================================================================
module nmt_fifo_tb;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 1000;
  localparam int unsigned PORTS = 5;

  // Resets in mid-traffic, as start cycle and length
  localparam int unsigned RESETS = 4;
  localparam int unsigned RESET_AT[RESETS] = '{0, 3001, 9377, 15000};
  localparam int unsigned RESET_CYCLES[RESETS] = '{5, 1, 2, 3};

  logic             clk;
  logic             rst_n;
  logic             run;
  logic [PORTS-1:0] done;
  int               errors[PORTS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // FIFOs under test
  // --------------------------------------------------------------------------
  nmt_fifo_tb_port #(
      .WIDTH      (8),
      .DEPTH      (2),
      .RAM_STORAGE(1'b0),
      .LATENCY    (1)
  ) u_port_flop_2 (
      .clk   (clk),
      .rst_n (rst_n),
      .run   (run),
      .done  (done[0]),
      .errors(errors[0])
  );

  nmt_fifo_tb_port #(
      .WIDTH      (13),
      .DEPTH      (3),
      .RAM_STORAGE(1'b0),
      .LATENCY    (1)
  ) u_port_flop_3 (
      .clk   (clk),
      .rst_n (rst_n),
      .run   (run),
      .done  (done[1]),
      .errors(errors[1])
  );

  nmt_fifo_tb_port #(
      .WIDTH      (32),
      .DEPTH      (16),
      .RAM_STORAGE(1'b0),
      .LATENCY    (1)
  ) u_port_flop_16 (
      .clk   (clk),
      .rst_n (rst_n),
      .run   (run),
      .done  (done[2]),
      .errors(errors[2])
  );

  nmt_fifo_tb_port #(
      .WIDTH      (72),
      .DEPTH      (64),
      .RAM_STORAGE(1'b1),
      .LATENCY    (3)
  ) u_port_ram_64 (
      .clk   (clk),
      .rst_n (rst_n),
      .run   (run),
      .done  (done[3]),
      .errors(errors[3])
  );

  nmt_fifo_tb_port #(
      .WIDTH      (16),
      .DEPTH      (5),
      .RAM_STORAGE(1'b1),
      .LATENCY    (3)
  ) u_port_ram_5 (
      .clk   (clk),
      .rst_n (rst_n),
      .run   (run),
      .done  (done[4]),
      .errors(errors[4])
  );

  // --------------------------------------------------------------------------
  // Reset and run length
  // --------------------------------------------------------------------------
  // rst_n changes just after the rising edge, so every port sees it stable
  // on the falling edge.
  initial begin
    rst_n = 1'b0;
    run   = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      rst_n <= 1'b1;
      for (int index = 0; index < RESETS; index++) begin
        if (cycle >= RESET_AT[index] && cycle < RESET_AT[index] + RESET_CYCLES[index]) begin
          rst_n <= 1'b0;
        end
      end
    end
    run <= 1'b0;
  end

  // --------------------------------------------------------------------------
  // Verdict
  // --------------------------------------------------------------------------
  initial begin
    int total;
    int cycle;
    cycle = 0;
    while (done != '1) begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycle);
      end
    end
    total = 0;
    for (int port = 0; port < PORTS; port++) begin
      total += errors[port];
    end
    if (total != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", total);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
