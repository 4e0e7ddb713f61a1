// ============================================================================
// nmt_axil_chk.sv : AXI4-Lite handshake checks
// ============================================================================
module nmt_axil_chk #(
    parameter int unsigned ADDR_W     = 12,
    parameter int unsigned DATA_W     = 32,
    parameter int unsigned MAX_WRITES = 1,
    parameter int unsigned MAX_READS  = 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                awvalid,
    input logic                awready,
    input logic [  ADDR_W-1:0] awaddr,
    input logic                wvalid,
    input logic                wready,
    input logic [  DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic                bvalid,
    input logic                bready,
    input logic [         1:0] bresp,
    input logic                arvalid,
    input logic                arready,
    input logic [  ADDR_W-1:0] araddr,
    input logic                rvalid,
    input logic                rready,
    input logic [  DATA_W-1:0] rdata,
    input logic [         1:0] rresp
);

  localparam int unsigned COUNT_W = 4;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;
  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;

  // --------------------------------------------------------------------------
  // Outstanding transfers
  // --------------------------------------------------------------------------
  logic [COUNT_W-1:0] aw_owed;
  logic [COUNT_W-1:0] w_owed;
  logic [COUNT_W-1:0] r_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_owed <= '0;
      w_owed  <= '0;
      r_owed  <= '0;
    end else begin
      aw_owed <= aw_owed + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
      w_owed  <= w_owed + COUNT_W'(w_fire) - COUNT_W'(b_fire);
      r_owed  <= r_owed + COUNT_W'(ar_fire) - COUNT_W'(r_fire);
    end
  end

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !awready && !wready && !arready && !bvalid && !rvalid)
  else $error("transfer possible while in reset");

  // --------------------------------------------------------------------------
  // Master side
  // --------------------------------------------------------------------------
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ))
  else $error("AW dropped or changed before AWREADY");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ))
  else $error("W dropped or changed before WREADY");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ))
  else $error("AR dropped or changed before ARREADY");

  // --------------------------------------------------------------------------
  // Slave side
  // --------------------------------------------------------------------------
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else $error("B dropped or changed before BREADY");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else $error("R dropped or changed before RREADY");

  a_b_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> (aw_owed != '0) && (w_owed != '0))
  else $error("write response without address and data");

  a_r_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> (r_owed != '0))
  else $error("read response without request");

  a_write_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (aw_owed <= COUNT_W'(MAX_WRITES)) && (w_owed <= COUNT_W'(MAX_WRITES)))
  else $error("more than %0d writes accepted", MAX_WRITES);

  a_read_limit :
  assert property (@(posedge clk) disable iff (!rst_n) r_owed <= COUNT_W'(MAX_READS))
  else $error("more than %0d reads accepted", MAX_READS);

  a_resp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!bvalid || (bresp inside {2'b00, 2'b10})) && (!rvalid || (rresp inside {2'b00, 2'b10})))
  else $error("response other than OKAY or SLVERR");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awready, wready, bvalid, arready, rvalid}
  ))
  else $error("unknown handshake output");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_aw_and_w_together :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && w_fire);
  c_w_before_aw :
  cover property (@(posedge clk) disable iff (!rst_n) w_fire && (aw_owed == w_owed) && !aw_fire);
  c_b_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && !bready);
  c_r_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) rvalid && !rready);
  c_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) r_fire && (rresp == 2'b10));

endmodule

`ifndef SYNTHESIS
bind nmt_csr nmt_axil_chk #(
    .ADDR_W    (nmt_pkg::AXI_ADDR_W),
    .DATA_W    (nmt_pkg::AXI_DATA_W),
    .MAX_WRITES(2),
    .MAX_READS (1)
) u_axil_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(axil.awvalid),
    .awready(axil.awready),
    .awaddr (axil.awaddr),
    .wvalid (axil.wvalid),
    .wready (axil.wready),
    .wdata  (axil.wdata),
    .wstrb  (axil.wstrb),
    .bvalid (axil.bvalid),
    .bready (axil.bready),
    .bresp  (axil.bresp),
    .arvalid(axil.arvalid),
    .arready(axil.arready),
    .araddr (axil.araddr),
    .rvalid (axil.rvalid),
    .rready (axil.rready),
    .rdata  (axil.rdata),
    .rresp  (axil.rresp)
);
`endif
