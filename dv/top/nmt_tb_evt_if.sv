// ============================================================================
// nmt_tb_evt_if.sv : testbench backlog event port
// ============================================================================
interface nmt_tb_evt_if (
    input logic clk,
    input logic rst_n
);
  import nmt_pkg::*;

  logic                   valid;
  logic                   ready;
  logic [  FLOW_ID_W-1:0] flow;
  logic [      LEN_W-1:0] len;
  logic [EVT_FLAGS_W-1:0] flags;

  clocking cb @(posedge clk);
    default input #1step;
    input rst_n;
    input ready;
  endclocking

  modport source(clocking cb, output valid, flow, len, flags);
  modport sink(input valid, flow, len, flags, output ready);

endinterface
