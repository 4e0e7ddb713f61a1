// ============================================================================
// nmt_sync_tb.sv : synchronizer latency and reset value testbench
// ============================================================================
module nmt_sync_tb;

  localparam int unsigned CYCLES = 4000;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 100;
  localparam int unsigned BUS_WIDTH = 3;
  localparam int unsigned BUS_STAGES = 2;
  localparam logic [BUS_WIDTH-1:0] BUS_RESET = 3'b101;
  localparam int unsigned BIT_STAGES = 3;
  localparam logic BIT_RESET = 1'b1;
  localparam int unsigned RESET_AT = 1500;

  logic                 clk;
  logic                 rst_n;
  logic [BUS_WIDTH-1:0] bus_in;
  logic [BUS_WIDTH-1:0] bus_out;
  logic                 bit_in;
  logic                 bit_out;
  int                   errors;
  int                   bus_latency;
  int                   bit_latency;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  nmt_sync #(
      .WIDTH      (BUS_WIDTH),
      .STAGES     (BUS_STAGES),
      .RESET_VALUE(BUS_RESET)
  ) u_sync_bus (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(bus_in),
      .sync_out(bus_out)
  );

  nmt_sync #(
      .WIDTH      (1),
      .STAGES     (BIT_STAGES),
      .RESET_VALUE(BIT_RESET)
  ) u_sync_bit (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(bit_in),
      .sync_out(bit_out)
  );

  // --------------------------------------------------------------------------
  // Expected outputs
  // --------------------------------------------------------------------------
  // The output after an edge is the input taken STAGES edges earlier, or the
  // reset value while that edge falls in reset.
  logic [BUS_WIDTH-1:0] bus_history[BUS_STAGES];
  logic                 bit_history[BIT_STAGES];

  always @(posedge clk) begin
    if (rst_n) begin
      if (bus_out !== bus_history[BUS_STAGES-1]) begin
        errors++;
        $display("ERROR: bus output %b, expected %b", bus_out, bus_history[BUS_STAGES-1]);
      end
      if (bit_out !== bit_history[BIT_STAGES-1]) begin
        errors++;
        $display("ERROR: bit output %b, expected %b", bit_out, bit_history[BIT_STAGES-1]);
      end
    end

    for (int stage = BUS_STAGES - 1; stage > 0; stage--) begin
      bus_history[stage] = rst_n ? bus_history[stage-1] : BUS_RESET;
    end
    bus_history[0] = rst_n ? bus_in : BUS_RESET;
    for (int stage = BIT_STAGES - 1; stage > 0; stage--) begin
      bit_history[stage] = rst_n ? bit_history[stage-1] : BIT_RESET;
    end
    bit_history[0] = rst_n ? bit_in : BIT_RESET;
  end

  // Reset value at the outputs after every reset edge
  logic reset_edge;

  always @(posedge clk) begin
    reset_edge = !rst_n;
  end

  always @(negedge clk) begin
    if (reset_edge && (bus_out !== BUS_RESET || bit_out !== BIT_RESET)) begin
      errors++;
      $display("ERROR: outputs %b %b in reset", bus_out, bit_out);
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  // Inputs change 3 time units after a rising edge, away from both edges.
  // The latency is measured on the first input change after reset.
  task automatic measure_latency(output int bus_cycles, output int bit_cycles);
    logic [BUS_WIDTH-1:0] bus_before;
    logic                 bit_before;
    bus_cycles = 0;
    bit_cycles = 0;
    bus_before = bus_out;
    bit_before = bit_out;
    @(posedge clk);
    #3;
    bus_in = ~bus_before;
    bit_in = ~bit_before;
    for (int cycle = 1; cycle <= 8; cycle++) begin
      @(posedge clk);
      #1;
      if (bus_cycles == 0 && bus_out == ~bus_before) begin
        bus_cycles = cycle;
      end
      if (bit_cycles == 0 && bit_out == ~bit_before) begin
        bit_cycles = cycle;
      end
    end
  endtask

  initial begin
    errors     = 0;
    reset_edge = 1'b0;
    rst_n      = 1'b0;
    bus_in     = BUS_RESET;
    bit_in     = BIT_RESET;
    repeat (4) @(posedge clk);
    #3 rst_n = 1'b1;
    repeat (4) @(posedge clk);

    measure_latency(bus_latency, bit_latency);
    if (bus_latency != BUS_STAGES || bit_latency != BIT_STAGES) begin
      errors++;
      $display("ERROR: latency %0d and %0d cycles, expected %0d and %0d", bus_latency, bit_latency,
               BUS_STAGES, BIT_STAGES);
    end

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #3;
      if (cycle == RESET_AT) begin
        rst_n = 1'b0;
      end else if (cycle == RESET_AT + 3) begin
        rst_n = 1'b1;
      end
      if ($urandom_range(3) == 0) begin
        bus_in = BUS_WIDTH'($urandom);
      end
      if ($urandom_range(3) == 0) begin
        bit_in = 1'($urandom);
      end
    end

    $display("sync: latency %0d and %0d cycles, %0d errors", bus_latency, bit_latency, errors);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
