// ============================================================================
// nmt_fifo_flop.sv : synchronous FIFO in flops
// ============================================================================
module nmt_fifo_flop #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [          WIDTH-1:0] in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [          WIDTH-1:0] out_data,
    output logic [$clog2(DEPTH+1)-1:0] level,
    output logic                       full,
    output logic                       empty
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  logic [  WIDTH-1:0] mem      [DEPTH];
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] rd_ptr_q;
  logic [LEVEL_W-1:0] level_q;
  logic               push;
  logic               pop;

  if (DEPTH < 2) begin : g_depth_check
    $error("nmt_fifo_flop: DEPTH must be at least 2");
  end

  // Flags and handshakes
  // Both sides are held off while rst_n is low, including the first reset
  // cycle when the counters still hold their old values.
  assign full      = level_q == LEVEL_W'(DEPTH);
  assign empty     = level_q == '0;
  assign in_ready  = rst_n && !full;
  assign out_valid = rst_n && !empty;
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;
  assign level     = level_q;

  // Pointers and level
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == LAST) ? '0 : wr_ptr_q + PTR_W'(1);
      end

      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == LAST) ? '0 : rd_ptr_q + PTR_W'(1);
      end

      if (push && !pop) begin
        level_q <= level_q + LEVEL_W'(1);
      end else if (pop && !push) begin
        level_q <= level_q - LEVEL_W'(1);
      end
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      mem[wr_ptr_q] <= in_data;
    end
  end

  assign out_data = mem[rd_ptr_q];

endmodule
