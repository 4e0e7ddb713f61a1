// ============================================================================
// nmt_top.sv : Normanton-TM egress scheduler top level
// ============================================================================
module nmt_top
  import nmt_pkg::*;
#(
    parameter int unsigned NUM_FLOWS   = nmt_pkg::FLOWS,
    parameter int unsigned NUM_TENANTS = nmt_pkg::TENANTS
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite registers and command queue
    input  logic                    s_axil_awvalid,
    output logic                    s_axil_awready,
    input  logic [  AXI_ADDR_W-1:0] s_axil_awaddr,
    input  logic [             2:0] s_axil_awprot,
    input  logic                    s_axil_wvalid,
    output logic                    s_axil_wready,
    input  logic [  AXI_DATA_W-1:0] s_axil_wdata,
    input  logic [AXI_DATA_W/8-1:0] s_axil_wstrb,
    output logic                    s_axil_bvalid,
    input  logic                    s_axil_bready,
    output logic [             1:0] s_axil_bresp,
    input  logic                    s_axil_arvalid,
    output logic                    s_axil_arready,
    input  logic [  AXI_ADDR_W-1:0] s_axil_araddr,
    input  logic [             2:0] s_axil_arprot,
    output logic                    s_axil_rvalid,
    input  logic                    s_axil_rready,
    output logic [  AXI_DATA_W-1:0] s_axil_rdata,
    output logic [             1:0] s_axil_rresp,

    // Backlog events
    input  logic                   evt_valid,
    output logic                   evt_ready,
    input  logic [  FLOW_ID_W-1:0] evt_flow,
    input  logic [      LEN_W-1:0] evt_len,
    input  logic [EVT_FLAGS_W-1:0] evt_flags,

    // Grants
    output logic                  gnt_valid,
    input  logic                  gnt_ready,
    output logic [ FLOW_ID_W-1:0] gnt_flow,
    output logic [CLASS_ID_W-1:0] gnt_class,
    output logic [     LEN_W-1:0] gnt_len,
    output logic [ TIME_NS_W-1:0] gnt_time,

    // Completions
    input  logic                   cpl_valid,
    output logic                   cpl_ready,
    input  logic [ CLASS_ID_W-1:0] cpl_class,
    input  logic [CPL_BYTES_W-1:0] cpl_bytes,

    // Per-class pause, asynchronous
    input logic [CLASSES-1:0] xoff,

    // Interrupt
    output logic irq
);

  // --------------------------------------------------------------------------
  // Initialization walk
  // --------------------------------------------------------------------------
  // No unit in the top holds state that needs a walk yet, so the walk ends
  // in the first cycle after reset.
  logic init_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Register port
  // --------------------------------------------------------------------------
  nmt_axil_if axil ();
  nmt_csr_if csr_bus ();

  assign axil.awvalid   = s_axil_awvalid;
  assign s_axil_awready = axil.awready;
  assign axil.awaddr    = s_axil_awaddr;
  assign axil.awprot    = s_axil_awprot;
  assign axil.wvalid    = s_axil_wvalid;
  assign s_axil_wready  = axil.wready;
  assign axil.wdata     = s_axil_wdata;
  assign axil.wstrb     = s_axil_wstrb;
  assign s_axil_bvalid  = axil.bvalid;
  assign axil.bready    = s_axil_bready;
  assign s_axil_bresp   = axil.bresp;
  assign axil.arvalid   = s_axil_arvalid;
  assign s_axil_arready = axil.arready;
  assign axil.araddr    = s_axil_araddr;
  assign axil.arprot    = s_axil_arprot;
  assign s_axil_rvalid  = axil.rvalid;
  assign axil.rready    = s_axil_rready;
  assign s_axil_rdata   = axil.rdata;
  assign s_axil_rresp   = axil.rresp;

  nmt_csr #(
      .NUM_FLOWS  (NUM_FLOWS),
      .NUM_TENANTS(NUM_TENANTS)
  ) u_csr (
      .clk  (clk),
      .rst_n(rst_n),
      .axil (axil.slave),
      .csr  (csr_bus.csr),
      .irq  (irq)
  );

  // --------------------------------------------------------------------------
  // Pause and root
  // --------------------------------------------------------------------------
  nmt_root_if root_bus ();

  nmt_sync #(
      .WIDTH(CLASSES)
  ) u_xoff_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(xoff),
      .sync_out(root_bus.xoff_sync)
  );

  nmt_root u_root (
      .clk  (clk),
      .rst_n(rst_n),
      .root (root_bus.root)
  );

  assign root_bus.enable       = csr_bus.enable;
  assign root_bus.class_enable = csr_bus.class_enable;
  assign root_bus.class_shape  = csr_bus.class_shape;
  assign root_bus.class_rate   = csr_bus.class_rate;
  assign root_bus.class_burst  = csr_bus.class_burst;
  assign root_bus.time_inc     = csr_bus.time_inc;
  assign csr_bus.class_xoff    = root_bus.xoff_seen;

  for (genvar class_index = 0; class_index < CLASSES; class_index++) begin : g_class_limit
    assign root_bus.class_inflight_limit[class_index] = csr_bus.class_inflight_limit[class_index];
  end

  // Completions
  assign cpl_ready             = rst_n && init_done_q;
  assign root_bus.cpl_valid    = cpl_valid && cpl_ready;
  assign root_bus.cpl_class    = cpl_class;
  assign root_bus.cpl_bytes    = cpl_bytes;

  // --------------------------------------------------------------------------
  // Main path not yet built
  // --------------------------------------------------------------------------
  // Until the scheduling units are instanced, the event and grant ports
  // accept nothing, no tenant is listed and commands stay queued.
  assign csr_bus.init_done     = init_done_q;
  assign csr_bus.cmd_ready     = 1'b0;
  assign csr_bus.result_valid  = 1'b0;
  assign csr_bus.result        = '0;
  assign csr_bus.result_time   = '0;
  assign csr_bus.class_alarm   = '0;
  assign root_bus.class_listed = '0;
  assign root_bus.dec_valid    = 1'b0;
  assign root_bus.charge_valid = 1'b0;
  assign root_bus.charge_len   = '0;

  always_comb begin
    csr_bus.error_event                    = '0;
    csr_bus.error_event[ERR_CPL_UNDERFLOW] = root_bus.cpl_underflow;
  end

  assign csr_bus.grant           = 1'b0;
  assign csr_bus.grant_class     = '0;
  assign csr_bus.grant_len       = '0;
  assign csr_bus.replay          = '0;
  assign csr_bus.bank_stall      = '0;
  assign csr_bus.event_dropped   = 1'b0;
  assign csr_bus.command_refused = 1'b0;

  for (genvar class_index = 0; class_index < CLASSES; class_index++) begin : g_class_sum
    assign csr_bus.class_weight_sum[class_index] = '0;
  end

  assign evt_ready = 1'b0;
  assign gnt_valid = 1'b0;
  assign gnt_flow  = '0;
  assign gnt_class = '0;
  assign gnt_len   = '0;
  assign gnt_time  = '0;

endmodule
