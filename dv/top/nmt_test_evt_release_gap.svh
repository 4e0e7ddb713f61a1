// ============================================================================
// nmt_test_evt_release_gap.svh : releases far apart at a fast time base
// ============================================================================

// ----------------------------------------------------------------------------
// test-top-release-idle-gap
// ----------------------------------------------------------------------------
// At TIME_INC = 0x10000000 (4,096 ns a cycle) a flow paced at 800 ns a byte
// is released once, the release list then stays empty for about 2,100
// cycles (8.6 ms of time base), and the flow is released again. The two
// release keys lie more than 2^23 ns apart, which no rule of the
// Normanton-TM Block Specification, section 6.11, forbids, because only the
// live entries must lie within 2^23 ns of the time base. The run must not
// stop on an assertion, and every grant must match the model.
class nmt_test_release_idle_gap extends nmt_pace_base;

  localparam int unsigned FAST_INC = 32'h1000_0000;
  localparam int unsigned IDLE_CYCLES = 2100;

  // 2,000 bytes at 800 ns a byte keep the release 1.6 ms, about 390 cycles,
  // ahead of the post-grant event
  localparam int unsigned HOLD_LEN = 2000;
  localparam int unsigned SHORT_LEN = LEN_MIN;
  localparam longint unsigned KEY_HALF_NS = 64'd1 << 23;
  localparam longint unsigned KEY_RANGE_NS = 64'd1 << 24;
  localparam longint unsigned MARGIN_NS = 64'd100_000;

  function new(nmt_tb_env env);
    super.new(env, "release_idle_gap");
  endfunction

  // Two frames: the first granted at once, the second after a release
  task automatic released_pair(int unsigned flow, output grant_rec_t first,
                               output grant_rec_t second, input string what);
    bit ok;
    frames(flow, 1, HOLD_LEN, HOLD_LEN);
    frames(flow, 1, SHORT_LEN, SHORT_LEN);
    env.watchdog.expect_progress(what, 20_000);
    next_grant(first, 8000, {what, ": first grant"}, ok);
    next_grant(second, 8000, {what, ": grant after the release"}, ok);
    drain(8000, what);

    // Grant times lie about the pacing interval apart only when the second
    // frame went through the release list. The first grant can come many
    // cycles after the backlog that set the release time, and a second
    // frame that bypassed the list would follow within about 60 cycles.
    nmt_tb_log::check(2 * (second.time_ns - first.time_ns) >= longint'(HOLD_LEN) * 800, $sformatf(
                      "%s: grants at %0d and %0d ns, less than half the pacing interval apart",
                      what, first.time_ns, second.time_ns));
    nmt_tb_log::info($sformatf("%s: grants at %0d ns and %0d ns", what, first.time_ns,
                               second.time_ns));
  endtask

  virtual task body();
    int unsigned tenant;
    int unsigned flow;
    grant_rec_t first[2];
    grant_rec_t second[2];
    longint unsigned apart;

    bring_up();
    tenant = env.rng.below(TENANTS);
    flow   = env.rng.below(FLOWS);
    setup_paced_tenant(tenant, env.rng.below(CLASSES), 0, 0, '{flow}, '{CMD_RATE_MAX});
    collect();

    // Commands are done before the increment changes, because their effect
    // cycles are recovered at the reset increment
    set_increment(FAST_INC);
    enable(1'b1);
    env.cycles(N_VIS + 4);

    released_pair(flow, first[0], second[0], "first release");
    env.watchdog.expect_progress("idle gap", IDLE_CYCLES + 1000);
    env.cycles(IDLE_CYCLES);
    released_pair(flow, first[1], second[1], "second release");

    // The release keys are the release times of the first grants plus the
    // pacing interval, so they lie as far apart as those grants
    apart = first[1].time_ns - first[0].time_ns;
    nmt_tb_log::check(apart > KEY_HALF_NS + MARGIN_NS && apart < KEY_RANGE_NS - MARGIN_NS,
                      $sformatf("releases %0d ns apart, outside the case of %0d to %0d ns", apart,
                                KEY_HALF_NS + MARGIN_NS, KEY_RANGE_NS - MARGIN_NS));
    nmt_tb_log::info($sformatf("release keys about %0d ns apart", apart));
    close_checks(1'b1);
  endtask

endclass
