// ============================================================================
// nmt_sched_release_time.sv : time base of past cycles
// ============================================================================
module nmt_sched_release_time
  import nmt_pkg::*;
  import nmt_sched_pkg::cycle_t;
#(
    parameter int unsigned DEPTH = 2048,
    parameter int unsigned LAG_W = 24
) (
    input logic clk,
    input logic rst_n,

    // Current cycle, its time base and the time increment
    input cycle_t                  now,
    input time_t                   time_now,
    input logic   [TIME_INC_W-1:0] time_inc,

    // Time base of a past cycle, a cycle later
    input  cycle_t req_cycle,
    output cycle_t rsp_cycle,
    output time_t  rsp_time
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned BACK_W = LAG_W + TIME_INC_W;

  // --------------------------------------------------------------------------
  // Time base of the last DEPTH cycles
  // --------------------------------------------------------------------------
  time_t  fine_data;
  cycle_t lag;

  assign lag = now - req_cycle;

  nmt_ram_1r1w #(
      .WIDTH(TIME_W),
      .DEPTH(DEPTH)
  ) u_fine (
      .clk    (clk),
      .rd_en  (rst_n),
      .rd_addr(req_cycle[ADDR_W-1:0]),
      .rd_data(fine_data),
      .wr_en  (rst_n),
      .wr_addr(now[ADDR_W-1:0]),
      .wr_data(time_now)
  );

  // --------------------------------------------------------------------------
  // Selection
  // --------------------------------------------------------------------------
  // The current cycle is written at the end of this cycle, so it is taken
  // from the time base instead. A cycle older than the history is found by
  // counting the increment back from now, which is exact while the increment
  // has not changed since that cycle.
  logic               bypass_q;
  logic               far_q;
  time_t              time_now_q;
  logic  [BACK_W-1:0] back_q;

  always_ff @(posedge clk) begin
    bypass_q   <= req_cycle == now;
    far_q      <= 32'(lag) >= DEPTH - 1;
    time_now_q <= time_now;
    back_q     <= BACK_W'(lag[LAG_W-1:0]) * BACK_W'(time_inc);
    rsp_cycle  <= req_cycle;
  end

  always_comb begin
    rsp_time = fine_data;
    if (bypass_q) begin
      rsp_time = time_now_q;
    end else if (far_q) begin
      rsp_time = time_now_q - TIME_W'(back_q);
    end
  end

endmodule
