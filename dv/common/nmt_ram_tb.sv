// ============================================================================
// nmt_ram_tb.sv : RAM wrapper testbench
// ============================================================================
module nmt_ram_tb;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 1000;
  localparam int unsigned PORTS = 4;

  logic             clk;
  logic [PORTS-1:0] done;
  int               errors[PORTS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Arrays under test
  // --------------------------------------------------------------------------
  // With NMT_ASAP7_MACROS set, the first three map to 128x64, 64x64 and
  // 32x46 macros. The last is below the macro threshold in both builds.
  nmt_ram_tb_port #(
      .WIDTH (100),
      .DEPTH (600),
      .CYCLES(CYCLES)
  ) u_port_600x100 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  nmt_ram_tb_port #(
      .WIDTH (128),
      .DEPTH (64),
      .CYCLES(CYCLES)
  ) u_port_64x128 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  nmt_ram_tb_port #(
      .WIDTH (40),
      .DEPTH (300),
      .CYCLES(CYCLES)
  ) u_port_300x40 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  nmt_ram_tb_port #(
      .WIDTH (9),
      .DEPTH (37),
      .CYCLES(CYCLES)
  ) u_port_37x9 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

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

    // Mapping actually built
`ifdef NMT_ASAP7_MACROS
    if (!u_port_600x100.u_ram.USE_MACROS || u_port_600x100.u_ram.MACRO != 0 ||
        !u_port_64x128.u_ram.USE_MACROS || u_port_64x128.u_ram.MACRO != 1 ||
        !u_port_300x40.u_ram.USE_MACROS || u_port_300x40.u_ram.MACRO != 2 ||
        u_port_37x9.u_ram.USE_MACROS) begin
      total++;
      $display("ERROR: RAMs not mapped to the expected macros");
    end
`else
    if (u_port_600x100.u_ram.USE_MACROS) begin
      total++;
      $display("ERROR: behavioural build mapped to macros");
    end
`endif
    if (total != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", total);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
