// ============================================================================
// nmt_tb_axil_if.sv : testbench AXI4-Lite register port
// ============================================================================
interface nmt_tb_axil_if (
    input logic clk,
    input logic rst_n
);
  import nmt_pkg::*;

  logic                    awvalid;
  logic                    awready;
  logic [  AXI_ADDR_W-1:0] awaddr;
  logic [             2:0] awprot;
  logic                    wvalid;
  logic                    wready;
  logic [  AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic                    bvalid;
  logic                    bready;
  logic [             1:0] bresp;
  logic                    arvalid;
  logic                    arready;
  logic [  AXI_ADDR_W-1:0] araddr;
  logic [             2:0] arprot;
  logic                    rvalid;
  logic                    rready;
  logic [  AXI_DATA_W-1:0] rdata;
  logic [             1:0] rresp;

  // Inputs are sampled through the clocking block. Outputs are driven by
  // nonblocking assignment at the clocking event instead, because this
  // simulator loses clocking-block output drives under random initialization.
  clocking cb @(posedge clk);
    default input #1step;
    input rst_n;
    input awready, wready, bvalid, bresp, arready, rvalid, rdata, rresp;
  endclocking

  modport master(clocking cb,
      output awvalid, awaddr, awprot, wvalid, wdata, wstrb, bready,
      output arvalid, araddr, arprot, rready
  );
  modport slave(
      input awvalid, awaddr, awprot, wvalid, wdata, wstrb, bready,
      input arvalid, araddr, arprot, rready,
      output awready, wready, bvalid, bresp, arready, rvalid, rdata, rresp
  );

endinterface
