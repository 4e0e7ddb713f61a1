// ============================================================================
// nmt_tb_cpl_if.sv : testbench completion port
// ============================================================================
interface nmt_tb_cpl_if (
    input logic clk,
    input logic rst_n
);
  import nmt_pkg::*;

  logic                   valid;
  logic                   ready;
  logic [ CLASS_ID_W-1:0] cls;
  logic [CPL_BYTES_W-1:0] bytes;

  clocking cb @(posedge clk);
    default input #1step;
    input rst_n;
    input ready;
  endclocking

  modport source(clocking cb, output valid, cls, bytes);
  modport sink(input valid, cls, bytes, output ready);

endinterface
