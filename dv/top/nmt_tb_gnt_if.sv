// ============================================================================
// nmt_tb_gnt_if.sv : testbench grant port
// ============================================================================
interface nmt_tb_gnt_if (
    input logic clk,
    input logic rst_n
);
  import nmt_pkg::*;

  logic                  valid;
  logic                  ready;
  logic [ FLOW_ID_W-1:0] flow;
  logic [CLASS_ID_W-1:0] cls;
  logic [     LEN_W-1:0] len;
  logic [ TIME_NS_W-1:0] time_ns;

  clocking cb @(posedge clk);
    default input #1step;
    input rst_n, valid, ready, flow, cls, len, time_ns;
  endclocking

  modport sink(clocking cb, output ready);
  modport source(output valid, flow, cls, len, time_ns, input ready);

endinterface
