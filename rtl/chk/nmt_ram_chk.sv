// ============================================================================
// nmt_ram_chk.sv : RAM wrapper port checks
// ============================================================================
module nmt_ram_chk #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned ROWS  = 1
) (
    input logic                     clk,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic [         ROWS-1:0] rd_row_en,
    input logic [         ROWS-1:0] wr_row_en
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  // --------------------------------------------------------------------------
  // Addresses
  // --------------------------------------------------------------------------
  a_rd_addr_known :
  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr))
  else $error("read address unknown");

  a_wr_addr_known :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr))
  else $error("write address unknown");

  if (2 ** ADDR_W != DEPTH) begin : g_range
    a_rd_addr_range :
    assert property (@(posedge clk) rd_en |-> rd_addr < ADDR_W'(DEPTH))
    else $error("read address %0d beyond depth %0d", rd_addr, DEPTH);

    a_wr_addr_range :
    assert property (@(posedge clk) wr_en |-> wr_addr < ADDR_W'(DEPTH))
    else $error("write address %0d beyond depth %0d", wr_addr, DEPTH);
  end

  // --------------------------------------------------------------------------
  // Macro ports
  // --------------------------------------------------------------------------
  // A wrapper read or write drives exactly one row of macros, so no macro
  // port is used twice in a cycle.
  a_rd_one_row :
  assert property (@(posedge clk) rd_en ? $onehot(rd_row_en) : (rd_row_en == '0))
  else $error("read row enables %b", rd_row_en);

  a_wr_one_row :
  assert property (@(posedge clk) wr_en ? $onehot(wr_row_en) : (wr_row_en == '0))
  else $error("write row enables %b", wr_row_en);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_read_during_write :
  cover property (@(posedge clk) rd_en && wr_en && (rd_addr == wr_addr));

endmodule

`ifndef SYNTHESIS
bind nmt_ram_1r1w nmt_ram_chk #(
    .DEPTH(DEPTH),
    .ROWS (ROWS)
) u_ram_chk (
    .clk      (clk),
    .rd_en    (rd_en),
    .rd_addr  (rd_addr),
    .wr_en    (wr_en),
    .wr_addr  (wr_addr),
    .rd_row_en(rd_row_en),
    .wr_row_en(wr_row_en)
);
`endif
