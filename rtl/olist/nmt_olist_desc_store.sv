// ============================================================================
// nmt_olist_desc_store.sv : descriptor rows in RAM or flops
// ============================================================================
module nmt_olist_desc_store #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64,
    parameter bit          FLOPS = 1'b0
) (
    input  logic                     clk,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data
);

  if (FLOPS) begin : g_flops
    // Every row is written by the initialization walk before it is read.
    logic [WIDTH-1:0] rows[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        rows[wr_addr] <= wr_data;
      end
    end

    // Same timing as the RAM, so the pipeline does not change
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= rows[rd_addr];
      end
    end

  end else begin : g_ram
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
  end

endmodule
