// ============================================================================
// nmt_tb_sys_if.sv : testbench clock, reset, pause and interrupt
// ============================================================================
interface nmt_tb_sys_if (
    input logic clk
);
  import nmt_pkg::*;

  logic               rst_n;
  logic [CLASSES-1:0] xoff;
  logic               irq;

  clocking cb @(posedge clk);
    default input #1step;
    input irq;
  endclocking

  modport tb(clocking cb, output rst_n, output xoff);
  modport dut(input clk, input rst_n, input xoff, output irq);

endinterface
