// ============================================================================
// nmt_csr_axil.sv : AXI4-Lite slave front end
// ============================================================================
module nmt_csr_axil
  import nmt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    nmt_axil_if.slave axil,

    // Register write, one cycle per access
    output logic                    write_valid,
    input  logic                    write_ready,
    output logic [  AXI_ADDR_W-1:2] write_addr,
    output logic [  AXI_DATA_W-1:0] write_data,
    output logic [AXI_DATA_W/8-1:0] write_strb,
    input  logic                    write_error,

    // Register read, one cycle per access
    output logic                  read_valid,
    output logic [AXI_ADDR_W-1:2] read_addr,
    input  logic [AXI_DATA_W-1:0] read_data,
    input  logic                  read_error
);

  // --------------------------------------------------------------------------
  // Write channels
  // --------------------------------------------------------------------------
  // AW and W are each held in a one-entry buffer, so they may arrive in
  // either order or together. Every ready and valid output is also gated
  // with rst_n, so that no transfer completes in a cycle with reset low.
  logic       aw_open;
  logic       w_open;
  logic       aw_full;
  logic       w_full;
  logic       aw_fire;
  logic       w_fire;
  logic       aw_full_next;
  logic       w_full_next;
  logic       bvalid_next;
  logic       bvalid;
  logic [1:0] bresp;

  assign aw_fire     = axil.awvalid && aw_open;
  assign w_fire      = axil.wvalid && w_open;
  assign write_valid = aw_full && w_full && !bvalid;

  always_comb begin
    aw_full_next = aw_full;
    w_full_next  = w_full;
    bvalid_next  = bvalid;
    if (write_valid && write_ready) begin
      aw_full_next = 1'b0;
      w_full_next  = 1'b0;
      bvalid_next  = 1'b1;
    end else if (bvalid && axil.bready) begin
      bvalid_next = 1'b0;
    end
    if (aw_fire) begin
      aw_full_next = 1'b1;
    end
    if (w_fire) begin
      w_full_next = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open <= 1'b0;
      w_open  <= 1'b0;
      aw_full <= 1'b0;
      w_full  <= 1'b0;
      bvalid  <= 1'b0;
      bresp   <= AXI_RESP_OKAY;
    end else begin
      aw_open <= !aw_full_next;
      w_open  <= !w_full_next;
      aw_full <= aw_full_next;
      w_full  <= w_full_next;
      bvalid  <= bvalid_next;
      if (write_valid && write_ready) begin
        bresp <= write_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      write_addr <= axil.awaddr[AXI_ADDR_W-1:2];
    end
    if (w_fire) begin
      write_data <= axil.wdata;
      write_strb <= axil.wstrb;
    end
  end

  assign axil.awready = aw_open && rst_n;
  assign axil.wready  = w_open && rst_n;
  assign axil.bvalid  = bvalid && rst_n;
  assign axil.bresp   = bresp;

  // --------------------------------------------------------------------------
  // Read channels
  // --------------------------------------------------------------------------
  logic ar_open;
  logic ar_full;
  logic ar_fire;
  logic ar_full_next;
  logic rvalid_next;
  logic rvalid;

  assign ar_fire    = axil.arvalid && ar_open;
  assign read_valid = ar_full;

  always_comb begin
    ar_full_next = ar_full;
    rvalid_next  = rvalid;
    if (read_valid) begin
      ar_full_next = 1'b0;
      rvalid_next  = 1'b1;
    end else if (rvalid && axil.rready) begin
      rvalid_next = 1'b0;
    end
    if (ar_fire) begin
      ar_full_next = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_open    <= 1'b0;
      ar_full    <= 1'b0;
      rvalid     <= 1'b0;
      axil.rresp <= AXI_RESP_OKAY;
      axil.rdata <= '0;
    end else begin
      ar_open <= !ar_full_next && !rvalid_next;
      ar_full <= ar_full_next;
      rvalid  <= rvalid_next;
      if (read_valid) begin
        axil.rresp <= read_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        axil.rdata <= read_error ? '0 : read_data;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      read_addr <= axil.araddr[AXI_ADDR_W-1:2];
    end
  end

  assign axil.arready = ar_open && rst_n;
  assign axil.rvalid  = rvalid && rst_n;

  // Protection and byte address bits carry no meaning here
  logic unused_request_bits;
  assign unused_request_bits = ^{axil.awprot, axil.arprot, axil.awaddr[1:0], axil.araddr[1:0]};

endmodule
