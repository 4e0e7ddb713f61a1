// ============================================================================
// nmt_sched_release_time.sv : time base of past cycles
// ============================================================================
module nmt_sched_release_time
  import nmt_pkg::*;
  import nmt_sched_pkg::cycle_t;
#(
    parameter int unsigned DEPTH = 2048
) (
    input logic clk,
    input logic rst_n,

    // Current cycle and its time base
    input cycle_t now,
    input time_t  time_now,

    // Time base of a cycle no more than DEPTH - 1 cycles back, a cycle later
    input  cycle_t req_cycle,
    output cycle_t rsp_cycle,
    output time_t  rsp_time
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  // --------------------------------------------------------------------------
  // History RAM
  // --------------------------------------------------------------------------
  time_t ram_data;
  logic  bypass_q;
  time_t time_now_q;

  nmt_ram_1r1w #(
      .WIDTH(TIME_W),
      .DEPTH(DEPTH)
  ) u_history (
      .clk    (clk),
      .rd_en  (rst_n),
      .rd_addr(req_cycle[ADDR_W-1:0]),
      .rd_data(ram_data),
      .wr_en  (rst_n),
      .wr_addr(now[ADDR_W-1:0]),
      .wr_data(time_now)
  );

  // The current cycle is written at the end of this cycle, so it is taken
  // from the time base instead.
  always_ff @(posedge clk) begin
    bypass_q   <= req_cycle == now;
    time_now_q <= time_now;
    rsp_cycle  <= req_cycle;
  end

  assign rsp_time = bypass_q ? time_now_q : ram_data;

endmodule
