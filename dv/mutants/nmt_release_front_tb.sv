// ============================================================================
// nmt_release_front_tb.sv : release list time over slewed cycle jumps
// ============================================================================
`timescale 1ns / 1ps

module nmt_release_front_tb
  import nmt_pkg::*;
  import nmt_release_pkg::*;
#(
    parameter int unsigned STEPS = 20000
);

  localparam int unsigned INC_RUN = 32'h0002_0000;
  localparam int unsigned WATCHDOG = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  cycle_t                          front_cycle;
  front_time_t                     front_time;
  logic        [   TIME_INC_W-1:0] time_inc;
  key_t                            target_key  [FRONT_HISTORY];
  front_time_t                     stride_base;
  logic        [   TIME_INC_W-1:0] stride_inc;
  logic        [FRONT_TARGETS-1:0] head_due;
  logic                            take_now;
  cycle_t                          take_cycle;
  cycle_t                          list_cycle;
  key_t                            list_key;
  cycle_t                          horizon;

  nmt_release_front u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .front_cycle(front_cycle),
      .front_time (front_time),
      .time_inc   (time_inc),
      .target_key (target_key),
      .stride_base(stride_base),
      .stride_inc (stride_inc),
      .head_due   (head_due),
      .push_valid (1'b0),
      .push_key   ('0),
      .head_first (1'b1),
      .hold       (1'b0),
      .pending    (1'b0),
      .slot_valid (1'b0),
      .slot_floor ('0),
      .take_now   (take_now),
      .take_cycle (take_cycle),
      .list_cycle (list_cycle),
      .list_key   (list_key),
      .horizon    (horizon)
  );

  // --------------------------------------------------------------------------
  // Earliest head
  // --------------------------------------------------------------------------
  logic head_valid = 1'b0;
  key_t head_key = '0;

  always_comb begin
    for (int unsigned i = 0; i < FRONT_HISTORY; i++) begin
      head_due[i] = head_valid && key_le(head_key, target_key[i]);
    end
    for (int unsigned j = 0; j < STRIDES; j++) begin
      head_due[FRONT_HISTORY+j] = head_valid &&
          key_le(head_key, front_key(stride_base + (FRONT_TIME_W'(stride_inc) << j)));
    end
  end

  // --------------------------------------------------------------------------
  // Kept cycles
  // --------------------------------------------------------------------------
  // The client's cycles run at INC_RUN, while the increment now in force may
  // have been slewed since, as for a client that lags the time base. The
  // list may stop on a kept cycle only with that cycle's own time.
  cycle_t      kept_cycle    [$];
  front_time_t kept_time     [$];
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned takes = 0;
  longint      cycle = 0;
  longint      last_take = 0;

  always @(negedge clk) begin
    cycle++;
    if (rst_n) begin
      for (int unsigned i = 0; i < kept_cycle.size(); i++) begin
        if (list_cycle == kept_cycle[i]) begin
          checks++;
          if (list_key != front_key(kept_time[i])) begin
            if (errors < 10) begin
              $display("ERROR: cycle %0d: list at kept cycle %0d with key %0h, want %0h", cycle,
                       list_cycle, list_key, front_key(kept_time[i]));
            end
            errors++;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && take_now) begin
      head_valid <= 1'b0;
      takes++;
      last_take = cycle;
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  initial begin
    int unsigned jump;
    int unsigned inc_now;

    front_cycle = '0;
    front_time  = '0;
    time_inc    = TIME_INC_W'(INC_RUN);
    kept_cycle.push_back(front_cycle);
    kept_time.push_back(front_time);
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned step = 0; step < STEPS; step++) begin
      @(negedge clk);

      // Next head a little ahead of the newest cycle
      if (!head_valid && $urandom_range(1) == 0) begin
        head_valid = 1'b1;
        head_key   = front_key(front_time) + KEY_W'($urandom_range(1, 12));
      end

      // Jumps of a few cycles, under an increment that may differ from the
      // one the cycles ran at
      if ($urandom_range(1) == 0) begin
        jump        = (1 << $urandom_range(3)) + (($urandom_range(3) == 0) ? 1 : 0);
        front_cycle = front_cycle + CYCLE_W'(jump);
        front_time  = front_time + FRONT_TIME_W'(64'(jump) * 64'(INC_RUN));
        case ($urandom_range(
            3
        ))
          0:       inc_now = INC_RUN / 2;
          1:       inc_now = INC_RUN / 4;
          2:       inc_now = INC_RUN * 2;
          default: inc_now = INC_RUN;
        endcase
        time_inc = TIME_INC_W'(inc_now);
        kept_cycle.push_back(front_cycle);
        kept_time.push_back(front_time);
        if (kept_cycle.size() > FRONT_HISTORY) begin
          void'(kept_cycle.pop_front());
          void'(kept_time.pop_front());
        end
      end

      if (head_valid && cycle - last_take > WATCHDOG) begin
        $display("ERROR: cycle %0d: watchdog, head %0h not taken", cycle, head_key);
        errors++;
        break;
      end
    end

    if (errors != 0 || checks == 0) begin
      $fatal(1, "TEST FAILED: %0d errors in %0d checks, %0d heads taken", errors, checks, takes);
    end
    $display("PASS: %0d checks of the list time at kept cycles, %0d heads taken", checks, takes);
    $finish;
  end

endmodule
