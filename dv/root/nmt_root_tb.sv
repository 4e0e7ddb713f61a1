// ============================================================================
// nmt_root_tb.sv : class root unit test against the cycle reference
// ============================================================================
`timescale 1ns / 1ps

module nmt_root_tb;
  import nmt_pkg::*;

  import "DPI-C" function void root_ref_reset();
  import "DPI-C" function void root_ref_set_class(
    input int unsigned cls,
    input int unsigned rate,
    input int unsigned burst,
    input int unsigned limit
  );
  import "DPI-C" function void root_ref_cycle(
    input int unsigned enable,
    input int unsigned class_enable,
    input int unsigned class_shape,
    input int unsigned time_inc,
    input int unsigned xoff,
    input int unsigned listed,
    input int unsigned cpl_valid,
    input int unsigned cpl_class,
    input int unsigned cpl_bytes,
    output int unsigned ready,
    output int unsigned take_valid,
    output int unsigned take_class,
    output int unsigned xoff_seen,
    output int unsigned underflow
  );
  import "DPI-C" function void root_ref_decide(
    input int unsigned cls,
    input int unsigned len
  );
  import "DPI-C" function longint root_ref_tokens(input int unsigned cls);
  import "DPI-C" function int unsigned root_ref_inflight(input int unsigned cls);

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int unsigned TOKEN_W = 52;
  localparam int unsigned CHARGE_DEADLINE = N_VIS - 5;
  localparam int unsigned MAX_ERRORS = 10;
  localparam int unsigned PERIOD = 10;
  localparam logic [TIME_INC_W-1:0] TIME_INC_RESET = 32'h0002_5A5A;

  typedef enum int {
    MODE_MIXED,
    MODE_SHAPING,
    MODE_INFLIGHT,
    MODE_WRAP
  } mode_e;

  typedef struct {
    int unsigned len;
    longint      deadline;
  } owed_t;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------
  logic                               clk;
  logic                               rst_n;
  logic                               enable;
  logic      [         CLASSES-1:0]   class_enable;
  logic      [         CLASSES-1:0]   class_shape;
  rate_t                              class_rate          [CLASSES];
  logic      [         BURST_W-1:0]   class_burst         [CLASSES];
  logic      [      INFLIGHT_W-1:0]   class_inflight_limit[CLASSES];
  logic      [      TIME_INC_W-1:0]   time_inc;
  logic      [         CLASSES-1:0]   xoff;
  logic      [         CLASSES-1:0]   xoff_sync;
  logic      [         CLASSES-1:0]   xoff_seen;
  logic                               cpl_underflow;
  logic      [         CLASSES-1:0]   class_listed;
  logic      [         CLASSES-1:0]   class_ready;
  logic                               take_valid;
  class_id_t                          take_class;
  logic                               dec_valid;
  logic                               charge_valid;
  len_t                               charge_len;
  logic                               cpl_valid;
  class_id_t                          cpl_class;
  logic      [     CPL_BYTES_W-1:0]   cpl_bytes;

  nmt_sync #(
      .WIDTH(CLASSES)
  ) u_xoff_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(xoff),
      .sync_out(xoff_sync)
  );

  nmt_root_harness dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .enable              (enable),
      .class_enable        (class_enable),
      .class_shape         (class_shape),
      .class_rate          (class_rate),
      .class_burst         (class_burst),
      .class_inflight_limit(class_inflight_limit),
      .time_inc            (time_inc),
      .xoff_sync           (xoff_sync),
      .xoff_seen           (xoff_seen),
      .cpl_underflow       (cpl_underflow),
      .class_listed        (class_listed),
      .class_ready         (class_ready),
      .take_valid          (take_valid),
      .take_class          (take_class),
      .dec_valid           (dec_valid),
      .charge_valid        (charge_valid),
      .charge_len          (charge_len),
      .cpl_valid           (cpl_valid),
      .cpl_class           (cpl_class),
      .cpl_bytes           (cpl_bytes)
  );

  // Internal state, compared with the reference every cycle
  logic [   TOKEN_W-1:0] dut_tokens  [CLASSES];
  logic [INFLIGHT_W-1:0] dut_inflight[CLASSES];

  for (genvar index = 0; index < CLASSES; index++) begin : g_tap
    assign dut_tokens[index]   = dut.u_root.g_class[index].u_bucket.tokens_q;
    assign dut_inflight[index] = dut.u_root.g_class[index].u_inflight.inflight_q;
  end

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  // --------------------------------------------------------------------------
  // Random numbers
  // --------------------------------------------------------------------------
  longint unsigned rng_state;

  function automatic int unsigned draw();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[47:16];
  endfunction

  function automatic int unsigned draw_below(int unsigned bound);
    return draw() % bound;
  endfunction

  function automatic bit chance(int unsigned per_mille);
    return draw_below(1000) < per_mille;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus values
  // --------------------------------------------------------------------------
  mode_e mode;

  function automatic rate_t pick_rate();
    unique case (draw_below(6))
      0: return '0;
      1: return rate_t'(draw_below(1 << 20));
      2: return rate_t'(32'h0100_0000 + draw_below(32'h0800_0000));
      3: return rate_t'(32'h0800_0000 + draw_below(32'h4000_0000));
      4: return '1;
      default: return draw();
    endcase
  endfunction

  function automatic logic [BURST_W-1:0] pick_burst();
    unique case (draw_below(5))
      0: return '0;
      1: return BURST_W'(draw_below(20000));
      2: return '1;
      default: return BURST_W'(draw());
    endcase
  endfunction

  function automatic logic [INFLIGHT_W-1:0] pick_limit();
    if (mode == MODE_INFLIGHT) begin
      return INFLIGHT_W'(draw_below(40000));
    end
    unique case (draw_below(4))
      0: return '1;
      1: return INFLIGHT_W'(draw_below(30000));
      2: return '0;
      default: return INFLIGHT_W'(draw());
    endcase
  endfunction

  function automatic logic [TIME_INC_W-1:0] pick_increment();
    unique case (draw_below(5))
      0: return TIME_INC_RESET;
      1: return 32'h0001_0000;
      2: return '1;
      default: return 32'h0001_0000 + draw_below(32'h0004_0000);
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  int unsigned     seed;
  int unsigned     cycles;
  int unsigned     errors;
  longint          cycle;
  owed_t           owed         [$];
  logic [INFLIGHT_W-1:0] inflight_ahead[CLASSES];
  int unsigned     decisions;
  int unsigned     lower_taken;
  int unsigned     underflows;
  int unsigned     shaped_blocked;
  int unsigned     paused_cycles;
  int unsigned     increment_changes;
  int unsigned     wraps;
  int unsigned     top_crossings;
  longint          tokens_before;
  bit              saturate;
  int unsigned     landing_len [64];

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "too many errors");
    end
  endtask

  task automatic reset_inputs();
    enable       = 1'b0;
    class_enable = '1;
    class_shape  = '0;
    time_inc     = TIME_INC_RESET;
    for (int index = 0; index < CLASSES; index++) begin
      class_rate[index]           = '0;
      class_burst[index]          = '0;
      class_inflight_limit[index] = '1;
    end
    dec_valid    = 1'b0;
    charge_valid = 1'b0;
    charge_len   = '0;
    owed.delete();
  endtask

  // Traffic inputs, driven in every cycle including reset
  task automatic drive_traffic();
    int unsigned listed_rate;
    if (mode == MODE_WRAP) begin
      // Class 0 alone, with completions that match the charges in the first
      // half and small ones in the second, so that its count saturates
      xoff         = '0;
      class_listed = 8'h01;
      cpl_class    = '0;
      cpl_valid    = saturate ? chance(300) : 1'b1;
      cpl_bytes    = saturate ? CPL_BYTES_W'(draw_below(2000)) : CPL_BYTES_W'(LEN_MAX);
      return;
    end
    listed_rate = (mode == MODE_SHAPING) ? 900 : 600;
    if (chance(mode == MODE_MIXED ? 10 : 30)) begin
      xoff[draw_below(CLASSES)] ^= 1'b1;
    end
    for (int index = 0; index < CLASSES; index++) begin
      if (chance(50)) begin
        class_listed[index] = chance(listed_rate);
      end
    end
    cpl_valid = chance(mode == MODE_INFLIGHT ? 500 : 250);
    cpl_class = class_id_t'(draw_below(CLASSES));
    cpl_bytes = CPL_BYTES_W'(chance(100) ? draw() : draw_below(mode == MODE_INFLIGHT ? 20000 : 6000));
  endtask

  // Register writes, at most one wide register per cycle
  task automatic drive_registers();
    int unsigned index;
    if (mode == MODE_WRAP) begin
      // Small gains until the tokens wrap at the bottom of their range, then
      // one large gain in the cycle after, which carries the sum past the
      // top of the range.
      automatic longint low_gain = (longint'(1) << 32) - 1;
      automatic longint two_charges = longint'(landing_len[cycle%64] +
                                               landing_len[(cycle+1)%64]) << 26;
      enable = 1'b1;
      if (cycle == 0) begin
        class_rate[0] = '1;
        time_inc      = 32'h0001_0000;
      end else if (time_inc != 32'h0001_0000) begin
        time_inc = 32'h0001_0000;
      end else if (root_ref_tokens(0) + 2 * low_gain - two_charges < -(longint'(1) << 51)) begin
        time_inc = '1;
        wraps++;
      end
      return;
    end
    if (cycle == 0 || chance(2)) begin
      enable = (cycle == 0) ? 1'b1 : chance(900);
    end
    if (chance(5)) begin
      class_enable[draw_below(CLASSES)] ^= 1'b1;
    end
    if (chance(mode == MODE_SHAPING ? 3 : 8)) begin
      class_shape[draw_below(CLASSES)] ^= 1'b1;
    end
    if (mode == MODE_SHAPING && cycle == 0) begin
      class_shape = 8'b1011_1111;
    end
    if (chance(mode == MODE_SHAPING ? 80 : 4)) begin
      time_inc = pick_increment();
      increment_changes++;
    end
    if (chance(mode == MODE_MIXED ? 40 : 20)) begin
      index = draw_below(CLASSES);
      unique case (draw_below(3))
        0: class_rate[index] = pick_rate();
        1: class_burst[index] = pick_burst();
        default: class_inflight_limit[index] = pick_limit();
      endcase
    end
  endtask

  // Lengths go out in decision order, each within its deadline
  task automatic drive_charge();
    charge_valid = 1'b0;
    if (owed.size() != 0 && (owed[0].deadline <= cycle || chance(300))) begin
      charge_valid = 1'b1;
      charge_len   = len_t'(owed[0].len);
      void'(owed.pop_front());
    end
  endtask

  task automatic check_cycle();
    int unsigned ready;
    int unsigned want_valid;
    int unsigned want_class;
    int unsigned want_seen;
    int unsigned want_underflow;
    longint      want_tokens;
    logic [TOKEN_W-1:0] tokens_bits;

    for (int index = 0; index < CLASSES; index++) begin
      root_ref_set_class(index, class_rate[index], 32'(class_burst[index]),
                         32'(class_inflight_limit[index]));
    end
    root_ref_cycle(32'(enable), 32'(class_enable), 32'(class_shape), time_inc, 32'(xoff),
                   32'(class_listed), 32'(cpl_valid), 32'(cpl_class), 32'(cpl_bytes), ready,
                   want_valid, want_class, want_seen, want_underflow);

    if (32'(class_ready) != ready) fail($sformatf("ready %b, expected %b", class_ready, ready[7:0]));
    if (32'(take_valid) != want_valid || (take_valid && 32'(take_class) != want_class)) begin
      fail($sformatf("offer %b class %0d, expected %0d class %0d", take_valid, take_class,
                     want_valid, want_class));
    end
    if (32'(xoff_seen) != want_seen) fail($sformatf("pause seen %b, expected %b", xoff_seen,
                                                    want_seen[7:0]));
    if (32'(cpl_underflow) != want_underflow) begin
      fail($sformatf("underflow %b, expected %0d", cpl_underflow, want_underflow));
    end
    for (int index = 0; index < CLASSES; index++) begin
      want_tokens = root_ref_tokens(index);
      tokens_bits = TOKEN_W'(want_tokens);
      if (dut_tokens[index] != tokens_bits) begin
        fail($sformatf("class %0d tokens %h, expected %h", index, dut_tokens[index], tokens_bits));
      end
      if (cycle > 0 && 32'(inflight_ahead[index]) != root_ref_inflight(index)) begin
        fail($sformatf("class %0d bytes in flight %0d, expected %0d", index,
                       inflight_ahead[index], root_ref_inflight(index)));
      end
      inflight_ahead[index] = dut_inflight[index];
    end

    // Class 0 tokens that pass the top of their range and wrap negative
    want_tokens = root_ref_tokens(0);
    if (cycle > 0 && tokens_before > (longint'(1) << 50) && want_tokens < -(longint'(1) << 50)) begin
      top_crossings++;
    end
    tokens_before = want_tokens;

    underflows += want_underflow;
    paused_cycles += (xoff_seen != '0);
    for (int index = 0; index < CLASSES; index++) begin
      if (dut.u_root.shape_q[index] && dut.u_root.negative[index] && class_listed[index]) begin
        shaped_blocked++;
        break;
      end
    end
  endtask

  task automatic decide();
    landing_len[(cycle+N_VIS)%64] = 0;
    dec_valid = take_valid && (mode == MODE_WRAP || chance(mode == MODE_INFLIGHT ? 400 : 700));
    if (dec_valid) begin
      automatic int unsigned len = (mode == MODE_WRAP) ? LEN_MAX :
          LEN_MIN + draw_below(LEN_MAX - LEN_MIN + 1);
      root_ref_decide(32'(take_class), len);
      landing_len[(cycle+N_VIS)%64] = len;
      owed.push_back('{len, cycle + longint'(draw_below(CHARGE_DEADLINE + 1))});
      decisions++;
      lower_taken += (take_class != '0);
    end
  endtask

  task automatic run_reset(input int unsigned length);
    rst_n = 1'b0;
    reset_inputs();
    repeat (length) begin
      drive_traffic();
      @(posedge clk);
      #1;
    end
    rst_n = 1'b1;
    saturate = (cycle != 0);
    for (int slot = 0; slot < 64; slot++) landing_len[slot] = 0;
    root_ref_reset();
    cycle = 0;
  endtask

  initial begin
    string mode_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 60000;
    if (!$value$plusargs("mode=%s", mode_name)) mode_name = "mixed";
    mode = (mode_name == "shaping") ? MODE_SHAPING :
        (mode_name == "inflight") ? MODE_INFLIGHT :
        (mode_name == "wrap") ? MODE_WRAP : MODE_MIXED;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    rst_n = 1'b0;
    reset_inputs();
    xoff = '0;
    class_listed = '0;
    cpl_valid = 1'b0;
    cpl_class = '0;
    cpl_bytes = '0;
    errors = 0;

    @(posedge clk);
    #1;
    run_reset(4);
    for (int unsigned step = 0; step < cycles; step++) begin
      // Reset in mid-traffic, then traffic from the first cycle after it
      if (step == cycles / 2) begin
        run_reset(1 + draw_below(4));
      end
      drive_traffic();
      drive_registers();
      drive_charge();
      #1;
      check_cycle();
      decide();
      @(posedge clk);
      #1;
      cycle++;
    end

    $display("decisions %0d, below class 0 %0d, underflows %0d, shaped blocks %0d, paused %0d,",
             decisions, lower_taken, underflows, shaped_blocked, paused_cycles);
    $display("increment changes %0d, wrap attempts %0d, top crossings %0d, errors %0d",
             increment_changes, wraps, top_crossings, errors);
    if (decisions < cycles / 20) fail("too few decisions");
    if (mode == MODE_WRAP) begin
      if (top_crossings == 0) fail("class tokens never passed the top of their range");
    end else begin
      if (lower_taken == 0 || paused_cycles == 0) fail("priority or pause not exercised");
    end
    if (mode != MODE_MIXED && mode != MODE_WRAP && shaped_blocked == 0) begin
      fail("no shaped class blocked");
    end
    if (mode == MODE_INFLIGHT && underflows == 0) fail("no completion underflow");
    if (errors != 0) $fatal(1, "TEST FAILED seed %0d mode %s", seed, mode_name);
    $display("TEST PASSED seed %0d mode %s cycles %0d", seed, mode_name, cycles);
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(longint'(PERIOD) * 5_000_000);
    $fatal(1, "watchdog expired");
  end

endmodule
