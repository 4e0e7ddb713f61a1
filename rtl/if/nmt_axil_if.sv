// ============================================================================
// nmt_axil_if.sv : AXI4-Lite register port
// ============================================================================
interface nmt_axil_if #(
    parameter int unsigned ADDR_W = nmt_pkg::AXI_ADDR_W,
    parameter int unsigned DATA_W = nmt_pkg::AXI_DATA_W
);

  localparam int unsigned STRB_W = DATA_W / 8;

  // Write address
  logic              awvalid;
  logic              awready;
  logic [ADDR_W-1:0] awaddr;
  logic [       2:0] awprot;

  // Write data
  logic              wvalid;
  logic              wready;
  logic [DATA_W-1:0] wdata;
  logic [STRB_W-1:0] wstrb;

  // Write response
  logic              bvalid;
  logic              bready;
  logic [       1:0] bresp;

  // Read address
  logic              arvalid;
  logic              arready;
  logic [ADDR_W-1:0] araddr;
  logic [       2:0] arprot;

  // Read data
  logic              rvalid;
  logic              rready;
  logic [DATA_W-1:0] rdata;
  logic [       1:0] rresp;

  modport master(
      output awvalid,
      input awready,
      output awaddr,
      output awprot,
      output wvalid,
      input wready,
      output wdata,
      output wstrb,
      input bvalid,
      output bready,
      input bresp,
      output arvalid,
      input arready,
      output araddr,
      output arprot,
      input rvalid,
      output rready,
      input rdata,
      input rresp
  );

  modport slave(
      input awvalid,
      output awready,
      input awaddr,
      input awprot,
      input wvalid,
      output wready,
      input wdata,
      input wstrb,
      output bvalid,
      input bready,
      output bresp,
      input arvalid,
      output arready,
      input araddr,
      input arprot,
      output rvalid,
      input rready,
      output rdata,
      output rresp
  );

  modport monitor(
      input awvalid,
      input awready,
      input awaddr,
      input awprot,
      input wvalid,
      input wready,
      input wdata,
      input wstrb,
      input bvalid,
      input bready,
      input bresp,
      input arvalid,
      input arready,
      input araddr,
      input arprot,
      input rvalid,
      input rready,
      input rdata,
      input rresp
  );

endinterface
