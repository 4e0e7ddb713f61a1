// ============================================================================
// nmt_sched_release_time.sv : time base of past cycles
// ============================================================================
module nmt_sched_release_time
  import nmt_pkg::*;
  import nmt_sched_pkg::cycle_t;
  import nmt_sched_pkg::cycle_le;
#(
    parameter int unsigned DEPTH   = 2048,
    parameter int unsigned LAG_W   = 24,
    parameter int unsigned CHANGES = 16
) (
    input logic clk,
    input logic rst_n,

    // Current cycle, its time base and the time increment
    input cycle_t                  now,
    input time_t                   time_now,
    input logic   [TIME_INC_W-1:0] time_inc,

    // Room for one more increment change, and the release horizon, which is
    // at most N_REL + 1 cycles past the release list time
    output logic   change_room,
    input  cycle_t horizon,

    // Cycles for the release list, in order and with every cycle at which
    // the increment changes, each a cycle later with its time base and the
    // increment that follows it
    input  cycle_t                  front_request,
    output cycle_t                  front_cycle,
    output time_t                   front_time,
    output logic   [TIME_INC_W-1:0] front_inc,

    // Time base of a job's cycle, a cycle later
    input  cycle_t job_request,
    output time_t  job_time
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned BACK_W = LAG_W + TIME_INC_W;
  localparam int unsigned COUNT_W = $clog2(CHANGES + 1);
  localparam int unsigned SLOT_W = $clog2(CHANGES);

  typedef logic [TIME_INC_W-1:0] inc_t;

  // --------------------------------------------------------------------------
  // Time base of the last DEPTH cycles
  // --------------------------------------------------------------------------
  cycle_t front_pick;
  time_t  front_data;
  time_t  job_data;

  nmt_ram_1r1w #(
      .WIDTH(TIME_W),
      .DEPTH(DEPTH)
  ) u_front_history (
      .clk    (clk),
      .rd_en  (rst_n),
      .rd_addr(front_pick[ADDR_W-1:0]),
      .rd_data(front_data),
      .wr_en  (rst_n),
      .wr_addr(now[ADDR_W-1:0]),
      .wr_data(time_now)
  );

  nmt_ram_1r1w #(
      .WIDTH(TIME_W),
      .DEPTH(DEPTH)
  ) u_job_history (
      .clk    (clk),
      .rd_en  (rst_n),
      .rd_addr(job_request[ADDR_W-1:0]),
      .rd_data(job_data),
      .wr_en  (rst_n),
      .wr_addr(now[ADDR_W-1:0]),
      .wr_data(time_now)
  );

  // --------------------------------------------------------------------------
  // Increment changes
  // --------------------------------------------------------------------------
  // The time base adds in cycle n + 1 the increment of cycle n - 1, so a new
  // increment seen in cycle w first steps from cycle w + 1 on, and the time
  // of w + 1 is already known in w. Every change not yet presented to the
  // release list is kept, oldest first, with that cycle, its time and the
  // new increment.
  cycle_t               change_cycle_q    [CHANGES];
  time_t                change_time_q     [CHANGES];
  inc_t                 change_inc_q      [CHANGES];
  logic   [COUNT_W-1:0] change_count_q;
  logic   [COUNT_W-1:0] change_count_next;
  inc_t                 inc_last_q;
  inc_t                 inc_front_q;
  logic                 change_push;
  logic                 change_pop;
  logic                 change_lost;
  logic   [ SLOT_W-1:0] change_slot;

  assign change_push = time_inc != inc_last_q;
  assign change_slot = SLOT_W'(change_count_q - COUNT_W'(change_pop));
  assign change_lost = change_push && !change_pop && (change_count_q == COUNT_W'(CHANGES));
  assign change_count_next = change_count_q - COUNT_W'(change_pop) +
      COUNT_W'(change_push && !change_lost);

  // The time base is zero in cycles 0 and 1, so the increment before reset
  // counts as zero and the first one is a change at cycle 1.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      change_count_q <= '0;
      inc_last_q     <= '0;
    end else begin
      change_count_q <= change_count_next;
      inc_last_q     <= time_inc;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < CHANGES; k++) begin
      if (change_pop && (k + 1 < CHANGES)) begin
        change_cycle_q[k] <= change_cycle_q[(k+1)%CHANGES];
        change_time_q[k]  <= change_time_q[(k+1)%CHANGES];
        change_inc_q[k]   <= change_inc_q[(k+1)%CHANGES];
      end
    end
    if (change_push && !change_lost) begin
      change_cycle_q[change_slot] <= now + cycle_t'(1);
      change_time_q[change_slot]  <= time_now + TIME_W'(inc_last_q);
      change_inc_q[change_slot]   <= time_inc;
    end
  end

  // --------------------------------------------------------------------------
  // Changes ahead of the release list time
  // --------------------------------------------------------------------------
  // The release list keeps a presented change until its list time has passed
  // it, in a store of CHANGES entries as well, so a presented change stays
  // counted until the horizon shows the list time at or past its cycle. The
  // register file holds a TIME_INC write while the two counts fill CHANGES.
  // Writes commit at most once in two cycles, so the change of one write is
  // counted before the next one is let through.
  cycle_t               passed_bound;
  cycle_t               ahead_cycle_q    [CHANGES];
  logic   [COUNT_W-1:0] ahead_count_q;
  logic   [COUNT_W-1:0] ahead_count_next;
  logic                 ahead_pop;
  logic   [ SLOT_W-1:0] ahead_slot;
  logic   [  COUNT_W:0] kept_next;

  assign passed_bound     = horizon - cycle_t'(N_REL + 1);
  assign ahead_pop        = (ahead_count_q != '0) && cycle_le(ahead_cycle_q[0], passed_bound);
  assign ahead_slot       = SLOT_W'(ahead_count_q - COUNT_W'(ahead_pop));
  assign ahead_count_next = ahead_count_q - COUNT_W'(ahead_pop) + COUNT_W'(change_pop);
  assign kept_next        = (COUNT_W + 1)'(change_count_next) + (COUNT_W + 1)'(ahead_count_next);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_count_q <= '0;
      change_room   <= 1'b1;
    end else begin
      ahead_count_q <= ahead_count_next;
      change_room   <= kept_next < (COUNT_W + 1)'(CHANGES);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < CHANGES; k++) begin
      if (ahead_pop && (k + 1 < CHANGES)) begin
        ahead_cycle_q[k] <= ahead_cycle_q[(k+1)%CHANGES];
      end
    end
    if (change_pop) begin
      ahead_cycle_q[ahead_slot] <= change_cycle_q[0];
    end
  end

  // --------------------------------------------------------------------------
  // Release list cycles
  // --------------------------------------------------------------------------
  // A request never goes back, and the oldest change at or before it is
  // presented first. Between presented cycles the increment is therefore
  // constant unless the newer one is a change.
  cycle_t front_last_q;
  cycle_t front_floor;
  logic   front_change;

  assign front_floor  = cycle_le(front_last_q, front_request) ? front_request : front_last_q;
  assign front_change = (change_count_q != '0) && cycle_le(change_cycle_q[0], front_floor);
  assign front_pick   = front_change ? change_cycle_q[0] : front_floor;
  assign change_pop   = rst_n && front_change;

  // The cycle count is itself in reset, so a one-cycle reset would leave
  // its old value here; zero is the count of the first cycle after reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_last_q <= '0;
      inc_front_q  <= '0;
    end else begin
      front_last_q <= front_pick;
      if (front_change) begin
        inc_front_q <= change_inc_q[0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Times of cycles past the history
  // --------------------------------------------------------------------------
  // A cycle older than the history is counted back from the first change
  // after it, or from now when there is none, with the increment in force
  // up to there. Only changes not yet presented are kept, so this is exact
  // for the release list's cycles and for every job cycle at or after them.
  cycle_t job_anchor_cycle;
  time_t  job_anchor_time;
  inc_t   job_inc;
  cycle_t front_anchor_cycle;
  time_t  front_anchor_time;

  always_comb begin
    job_anchor_cycle = now;
    job_anchor_time  = time_now;
    job_inc          = inc_front_q;
    for (int k = CHANGES - 1; k >= 0; k--) begin
      if ((COUNT_W'(k) < change_count_q) && !cycle_le(change_cycle_q[k], job_request)) begin
        job_anchor_cycle = change_cycle_q[k];
        job_anchor_time  = change_time_q[k];
      end
    end
    for (int unsigned k = 0; k < CHANGES; k++) begin
      if ((COUNT_W'(k) < change_count_q) && cycle_le(change_cycle_q[k], job_request)) begin
        job_inc = change_inc_q[k];
      end
    end

    front_anchor_cycle = now;
    front_anchor_time  = time_now;
    if (change_count_q != '0) begin
      front_anchor_cycle = change_cycle_q[0];
      front_anchor_time  = change_time_q[0];
    end
  end

  // --------------------------------------------------------------------------
  // Selection
  // --------------------------------------------------------------------------
  // The current cycle is written at the end of this cycle, so it is taken
  // from the time base instead.
  logic                front_bypass_q;
  logic                front_far_q;
  logic                front_exact_q;
  time_t               front_exact_time_q;
  time_t               front_anchor_q;
  logic   [BACK_W-1:0] front_back_q;
  logic                job_bypass_q;
  logic                job_far_q;
  time_t               job_anchor_q;
  logic   [BACK_W-1:0] job_back_q;
  time_t               time_now_q;
  cycle_t              front_lag;
  cycle_t              job_lag;

  assign front_lag = now - front_pick;
  assign job_lag   = now - job_request;

  // The release list takes its first cycle from here in the first cycle
  // after reset, so these leave reset as cycle zero at time zero. Loaded from
  // the old cycle count, a one-cycle reset would hold the list at that cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_now_q     <= '0;
      front_cycle    <= '0;
      front_inc      <= '0;
      front_exact_q  <= 1'b0;
      front_bypass_q <= 1'b1;
      front_far_q    <= 1'b0;
    end else begin
      time_now_q     <= time_now;
      front_cycle    <= front_pick;
      front_inc      <= front_change ? change_inc_q[0] : inc_front_q;
      front_exact_q  <= front_change;
      front_bypass_q <= front_pick == now;
      front_far_q    <= 32'(front_lag) >= DEPTH - 1;
    end
  end

  always_ff @(posedge clk) begin
    front_exact_time_q <= change_time_q[0];
    front_anchor_q     <= front_anchor_time;
    front_back_q       <= BACK_W'(LAG_W'(front_anchor_cycle - front_pick)) * BACK_W'(inc_front_q);
    job_bypass_q       <= job_request == now;
    job_far_q          <= 32'(job_lag) >= DEPTH - 1;
    job_anchor_q       <= job_anchor_time;
    job_back_q         <= BACK_W'(LAG_W'(job_anchor_cycle - job_request)) * BACK_W'(job_inc);
  end

  always_comb begin
    front_time = front_data;
    if (front_exact_q) begin
      front_time = front_exact_time_q;
    end else if (front_bypass_q) begin
      front_time = time_now_q;
    end else if (front_far_q) begin
      front_time = front_anchor_q - TIME_W'(front_back_q);
    end

    job_time = job_data;
    if (job_bypass_q) begin
      job_time = time_now_q;
    end else if (job_far_q) begin
      job_time = job_anchor_q - TIME_W'(job_back_q);
    end
  end

endmodule
