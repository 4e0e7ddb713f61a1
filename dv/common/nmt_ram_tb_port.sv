// ============================================================================
// nmt_ram_tb_port.sv : random traffic and reference array for one RAM
// ============================================================================
module nmt_ram_tb_port #(
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PROBE_CYCLES = 64;

  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;

  nmt_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  // --------------------------------------------------------------------------
  // Reference array
  // --------------------------------------------------------------------------
  logic [WIDTH-1:0] model          [DEPTH];
  bit               written        [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               check;
  logic [WIDTH-1:0] unwritten_bits;
  int               collisions;
  int               reads_checked;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int part = 0; part < (WIDTH + 31) / 32; part++) begin
      word = WIDTH'({word, $urandom});
    end
    return word;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus and check
  // --------------------------------------------------------------------------
  // Inputs change on the falling edge. The expected read word is taken from
  // the array before the write of the same cycle lands, which is the old-data
  // rule of the wrapper.
  initial begin
    done           = 1'b0;
    errors         = 0;
    check          = 1'b0;
    collisions     = 0;
    reads_checked  = 0;
    unwritten_bits = '0;
    rd_en          = 1'b0;
    wr_en          = 1'b0;
    rd_addr        = '0;
    wr_addr        = '0;
    wr_data        = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      written[entry] = 1'b0;
    end

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Read issued on the last edge
      if (check) begin
        reads_checked++;
        if (rd_data !== expected) begin
          errors++;
          if (errors <= 5) begin
            $display("ERROR: RAM %0dx%0d read %h, expected %h", DEPTH, WIDTH, rd_data, expected);
          end
        end
      end
      if (rd_en && !written[rd_addr] && cycle <= PROBE_CYCLES) begin
        unwritten_bits |= rd_data;
      end

      // Next request, reads only during the probe phase
      rd_en    = ($urandom_range(3) != 0);
      rd_addr  = ADDR_W'($urandom_range(DEPTH - 1));
      wr_en    = (cycle >= PROBE_CYCLES) && ($urandom_range(2) != 0);
      wr_addr  = ($urandom_range(3) == 0) ? rd_addr : ADDR_W'($urandom_range(DEPTH - 1));
      wr_data  = random_word();

      check    = rd_en && written[rd_addr];
      expected = model[rd_addr];
      if (rd_en && wr_en && (rd_addr == wr_addr)) begin
        collisions++;
      end

      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
      end
    end

    @(negedge clk);
    rd_en = 1'b0;
    wr_en = 1'b0;
    if (check && (rd_data !== expected)) begin
      errors++;
    end

    // Contents before the first write must not read as zero
    if (unwritten_bits == '0) begin
      errors++;
      $display("ERROR: RAM %0dx%0d reads zero before the first write", DEPTH, WIDTH);
    end
    if (collisions < CYCLES / 40) begin
      errors++;
      $display("ERROR: RAM %0dx%0d saw only %0d read-during-write cycles", DEPTH, WIDTH,
               collisions);
    end
    $display("RAM %0dx%0d: %0d reads checked, %0d read-during-write, %0d errors", DEPTH, WIDTH,
             reads_checked, collisions, errors);
    done = 1'b1;
  end

endmodule
