// ============================================================================
// nmt_regfile_model.sv : behaviour shared by the register-file macro models
// ============================================================================
module nmt_regfile_model #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned BITS  = 64
) (
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(WORDS)-1:0] raddr_in,
    output logic [         BITS-1:0] rdata_out,
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(WORDS)-1:0] waddr_in,
    input  logic [         BITS-1:0] wdata_in,
    input  logic [         BITS-1:0] wmask_in
);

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
    for (int unsigned word = 0; word < WORDS; word++) begin
      for (int unsigned bit_index = 0; bit_index < BITS; bit_index++) begin
        mem[word][bit_index] = 1'($urandom);
      end
    end
  end
`endif

endmodule
