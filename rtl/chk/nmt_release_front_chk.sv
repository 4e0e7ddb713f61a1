// ============================================================================
// nmt_release_front_chk.sv : release list time assertions
// ============================================================================
module nmt_release_front_chk (
    input logic clk,
    input logic rst_n,
    input logic change_lost
);

  // Steps across a gap take the increment of the kept cycle behind them, so
  // no increment change ahead of the list time may leave the history.
  a_change_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !change_lost)
  else $error("nmt_release_front_chk: increment change dropped ahead of the list time");

endmodule

`ifndef SYNTHESIS
bind nmt_release_front nmt_release_front_chk u_front_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .change_lost(change_lost)
);
`endif
