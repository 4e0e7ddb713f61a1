// ============================================================================
// nmt_test_timebase.svh : time base increment, slew and coherent reads
// ============================================================================
class nmt_test_timebase extends nmt_test_base;

  typedef struct {
    longint                first_cycle;
    logic [TIME_INC_W-1:0] increment;
  } slew_t;

  // Increment in force from each cycle on, since the last reset
  slew_t slews[$];

  localparam logic [TIME_INC_W-1:0] INC_MIN = 32'h0001_0000;

  function new(nmt_tb_env env);
    super.new(env, "timebase");
  endfunction

  // --------------------------------------------------------------------------
  // Expected time
  // --------------------------------------------------------------------------
  // T(n) is zero in cycles 0 and 1 and then T(n) = T(n-1) + I(n-2), so T(n)
  // sums I(j) over j = 0 to n - 2.
  function logic [TIME_W-1:0] expected_time(longint n);
    logic [TIME_W-1:0] total;
    longint first;
    longint last;
    total = '0;
    foreach (slews[k]) begin
      first = slews[k].first_cycle;
      last  = (k + 1 < slews.size()) ? slews[k+1].first_cycle - 1 : n - 2;
      if (last > n - 2) last = n - 2;
      if (last >= first) total += TIME_W'(64'(last - first + 1)) * TIME_W'(slews[k].increment);
    end
    return total;
  endfunction

  task automatic check_time(string what);
    logic [TIME_W-1:0] value;
    longint at;
    read_time(value, at);
    if (at >= 0)
      nmt_tb_log::check(value == expected_time(at), $sformatf(
                        "%s: time of cycle %0d is 0x%020h, expected 0x%020h", what, at, value,
                        expected_time(at)));
  endtask

  // A slew write takes effect in the cycle in which BVALID rises for it
  task automatic slew(logic [TIME_INC_W-1:0] increment);
    axil_result_t result;
    env.master.write(REG_TIME_INC, increment, '1, result);
    nmt_tb_log::check(result.done && result.resp == AXI_RESP_OKAY, $sformatf(
                      "increment write 0x%08h: done %0d, response %0d", increment, result.done,
                      result.resp));
    if (result.done && result.resp == AXI_RESP_OKAY)
      slews.push_back('{first_cycle: env.cycle_of(result.rise_edge), increment: increment});
  endtask

  task automatic ro_write(reg_addr_t addr, string what);
    axil_result_t result;
    env.master.write(addr, env.rng.word(), '1, result);
    nmt_tb_log::check(result.done && result.resp == RESP_RO_WRITE, $sformatf(
                      "%s: done %0d, response %0d, expected %0d", what, result.done, result.resp,
                      RESP_RO_WRITE));
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  virtual task body();
    longint crossing;
    logic [TIME_INC_W-1:0] increment;
    logic [TIME_W-1:0] base;
    logic [TIME_W-1:0] target;

    env.reset(env.rng.range(1, 16));
    slews.delete();
    slews.push_back('{first_cycle: 0, increment: TIME_INC_RESET});

    // Reset value and the first cycles, during the walk
    check_time("cycle 0 read");
    env.master.read_check(REG_TIME_INC, TIME_INC_RESET, '1, "time increment after reset");
    repeat (8) check_time("during the walk");

    // Slew to random increments, reading in between
    for (int i = 0; i < 24; i++) begin
      increment = (i % 4 == 3) ? INC_MIN : env.rng.range(INC_MIN, 32'h00ff_ffff);
      slew(increment);
      repeat (env.rng.range(1, 4)) begin
        env.cycles(env.rng.below(40));
        check_time($sformatf("after slew %0d", i));
      end
    end

    // The time cannot be written
    ro_write(REG_TIME_LO, "write of TIME_LO");
    ro_write(REG_TIME_MID, "write of TIME_MID");
    ro_write(REG_TIME_HI, "write of TIME_HI");
    repeat (4) check_time("after refused writes");

    // Largest increment, then back-to-back reads across the carry into the
    // high word of the whole ns
    slew('1);
    base     = expected_time(slews[$].first_cycle + 1);
    target   = ((base >> (TIME_FRAC_W + 32)) + 1) << (TIME_FRAC_W + 32);
    crossing = slews[$].first_cycle + 1 + longint'((target - base + TIME_W'(slews[$].increment) - 1)
                                                   / TIME_W'(slews[$].increment));
    env.watchdog.expect_progress("wait for the carry into the high word", 80000);
    env.until_cycle(crossing - 12);
    repeat (8) check_time("across the carry into the high word");
    slew(TIME_INC_RESET);
    repeat (4) check_time("after the return to the reset increment");

    // The time base restarts from zero after a reset. With the largest
    // increment the upper words are soon non-zero, but read zero until the
    // first TIME_LO read latches them.
    env.reset(env.rng.range(1, 16));
    slews.delete();
    slews.push_back('{first_cycle: 0, increment: TIME_INC_RESET});
    env.master.read_check(REG_TIME_INC, TIME_INC_RESET, '1, "time increment after a second reset");
    slew('1);
    env.cycles(20);
    env.master.read_check(REG_TIME_MID, 32'h0, '1, "TIME_MID before any TIME_LO read");
    env.master.read_check(REG_TIME_HI, 32'h0, '1, "TIME_HI before any TIME_LO read");
    repeat (4) check_time("after a second reset");
  endtask

endclass
