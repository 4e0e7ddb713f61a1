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

endmodule
