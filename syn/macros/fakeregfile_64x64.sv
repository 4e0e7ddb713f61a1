// ============================================================================
// fakeregfile_64x64.sv : simulation model of the ASAP7 64x64 register file
// ============================================================================
module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int unsigned WORDS = 64;
  localparam int unsigned BITS = 64;

  logic [BITS-1:0] mem[WORDS];

  // Write, one bit per set mask bit
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read
  // The Liberty file leaves a read that meets a write to the same address
  // undefined. The model returns the old word, as the RAM wrapper promises,
  // and holds its output while ren_in is low.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

`ifdef VERILATOR
  initial begin
    logic [BITS-1:0] fill;
    for (int unsigned word = 0; word < WORDS; word++) begin
      fill = '0;
      for (int unsigned part = 0; part < (BITS + 31) / 32; part++) begin
        fill = BITS'({fill, $urandom});
      end
      mem[word] = fill;
    end
  end
`endif

endmodule
