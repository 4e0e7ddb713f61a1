// ============================================================================
// nmt_test_pace_flows.svh : paced flows alone, together and after idle
// ============================================================================

// ----------------------------------------------------------------------------
// test-top-pace-alone
// ----------------------------------------------------------------------------
// One flow paced at 1 Gb/s with a standing backlog. Every grant is checked
// against the model, the pacing checker and the release bound. With
// +time_inc=<hex> the time increment is set to that value before the
// backlog, so that the bound is checked at a slewed time base.
class nmt_test_pace_alone extends nmt_pace_base;

  localparam int unsigned FRAMES = 24;

  function new(nmt_tb_env env);
    super.new(env, "pace_alone");
  endfunction

  virtual task body();
    int unsigned tenant;
    int unsigned flow;
    int unsigned cls;
    grant_rec_t list[$];
    real mbps;
    int unsigned slewed;

    bring_up();
    tenant = env.rng.below(TENANTS);
    flow   = env.rng.below(FLOWS);
    cls    = env.rng.below(CLASSES);
    setup_paced_tenant(tenant, cls, 0, 0, '{flow}, '{pace_inv_rate(1000.0)});
    collect();
    enable(1'b1);
    env.cycles(N_VIS + 2);

    // Slewed after the commands, whose effect cycles are found at the reset
    // increment
    if ($value$plusargs("time_inc=%h", slewed)) begin
      set_increment(slewed);
      nmt_tb_log::info($sformatf("time increment 0x%05h", slewed));
    end
    frames(flow, FRAMES, LEN_MIN, 1500);
    drain(400_000, "paced backlog");
    flow_grants(flow, list);
    nmt_tb_log::check_eq(64'(list.size()), 64'(FRAMES), "grants of the paced flow");
    mbps = measured_mbps(tenant);
    nmt_tb_log::info($sformatf("paced flow at 1,000 Mb/s measured at %.1f Mb/s over %0d grants",
                               mbps, list.size()));
    close_checks(1'b1);
    expect_bound_checks(FRAMES - 1, "paced flow");
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-pace-multi
// ----------------------------------------------------------------------------
// Flows of one tenant paced from 100 Mb/s to 400 Gb/s beside an unpaced one,
// all backlogged at once, so that slow flows wait in the release list while
// the fast ones and the unpaced one take the tenant's grants.
class nmt_test_pace_multi extends nmt_pace_base;

  function new(nmt_tb_env env);
    super.new(env, "pace_multi");
  endfunction

  virtual task body();
    int unsigned tenant;
    int unsigned cls;
    int unsigned flows[$];
    int unsigned inv_rates[$];
    int unsigned counts[$];
    int unsigned longest[$];
    real         rates[$];
    int unsigned flow;
    grant_rec_t  list[$];

    bring_up();
    tenant = env.rng.below(TENANTS);
    cls    = env.rng.below(CLASSES);
    rates  = '{100.0, 1000.0, 10_000.0, 100_000.0, 400_000.0, 0.0};
    counts = '{5, 24, 40, 40, 40, 40};
    longest = '{256, 512, 1500, 9216, 9216, 1500};
    foreach (rates[i]) begin
      do flow = env.rng.below(FLOWS); while (flow_tenant.exists(flow) || taken(flows, flow));
      flows.push_back(flow);
      inv_rates.push_back((rates[i] == 0.0) ? 0 : pace_inv_rate(rates[i]));
    end
    setup_paced_tenant(tenant, cls, 0, 0, flows, inv_rates);
    collect();
    enable(1'b1);
    env.cycles(N_VIS + 2);

    foreach (flows[i]) frames(flows[i], counts[i], LEN_MIN, longest[i]);
    drain(600_000, "paced flows of one tenant");
    foreach (flows[i]) begin
      flow_grants(flows[i], list);
      nmt_tb_log::check_eq(64'(list.size()), 64'(counts[i]), $sformatf("grants of flow %0d",
                                                                      flows[i]));
    end
    nmt_tb_log::info($sformatf("%0d paced grants checked by the pacing checker",
                               env.scoreboard.paced_grants()));
    nmt_tb_log::check(env.scoreboard.paced_grants() >= 149, "paced grants reached the checker");
    // The tenant is the only one of its class and refills after every
    // grant, so its class cannot take part from every release on and the
    // release bound does not apply here
    close_checks(1'b1);
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-pace-idle
// ----------------------------------------------------------------------------
// A flow paced at 1 Gb/s sends one frame, stays idle far past its release
// time and then gets five frames at once. Its new backlog sets R to the time
// base, so the five grants keep 8 ns per byte from the backlog and none of
// the idle time is banked. A sixth backlog then comes while R is still ahead,
// which keeps R.
class nmt_test_pace_idle extends nmt_pace_base;

  localparam int unsigned FRAME_LEN = 1000;

  function new(nmt_tb_env env);
    super.new(env, "pace_idle");
  endfunction

  // Time base of a cycle at the reset increment, raw UQ.16
  function longint unsigned reset_time_raw(longint cycle);
    return (cycle < 1) ? 0 : longint'(cycle - 1) * longint'(TIME_INC_RESET);
  endfunction

  // Grants of a backlog of count frames that started with R = release, raw
  // UQ.22, each no earlier than ceil(R), with R advancing by the frame
  task automatic check_paced(int unsigned flow, int unsigned first, int unsigned count,
                             longint unsigned release_time, int unsigned inv_rate, string what,
                             output longint unsigned next_release);
    grant_rec_t list[$];
    longint unsigned due;
    longint unsigned late_most;
    flow_grants(flow, list);
    late_most = 0;
    if (list.size() < first + count) begin
      nmt_tb_log::error($sformatf("%s: %0d grants of the flow, %0d expected", what, list.size(),
                                  first + count));
      next_release = release_time;
      return;
    end
    for (int unsigned k = first; k < first + count; k++) begin
      due = ceil_release(release_time);
      nmt_tb_log::check(list[k].time_ns >= due, $sformatf(
                        "%s: grant %0d at %0d ns, before its release time %0d ns", what,
                        k - first, list[k].time_ns, due));
      if (list[k].time_ns >= due && list[k].time_ns - due > late_most)
        late_most = list[k].time_ns - due;
      release_time += longint'(list[k].len) * longint'(inv_rate);
    end
    next_release = release_time;
    nmt_tb_log::info($sformatf("%s: %0d grants, the latest %0d ns after its release time", what,
                               count, late_most));
  endtask

  virtual task body();
    int unsigned tenant;
    int unsigned flow;
    int unsigned cls;
    int unsigned inv_rate;
    int unsigned prior;
    longint accepted;
    longint unsigned release_time;
    longint unsigned ahead;
    grant_rec_t list[$];

    bring_up();
    tenant   = env.rng.below(TENANTS);
    flow     = env.rng.below(FLOWS);
    cls      = env.rng.below(CLASSES);
    inv_rate = pace_inv_rate(1000.0);
    setup_paced_tenant(tenant, cls, 0, 0, '{flow}, '{inv_rate});
    collect();
    enable(1'b1);
    env.cycles(N_VIS + 2);

    // One frame, then idle for about 40 us, five times its 8 us interval
    env.qm.add_frame(flow, FRAME_LEN);
    drain(20_000, "first frame");
    env.watchdog.expect_progress("idle", 40_000);
    env.cycles(17_000);

    // Five frames at once: R restarts at the time base of the backlog
    prior = env.qm.accepted;
    frames(flow, 5, FRAME_LEN, FRAME_LEN);
    wait_accepted(prior + 1, "backlog after idle");
    accepted = event_cycle(flow, 1'b0);
    release_time  = reset_time_raw(accepted + longint'(N_VIS)) << (RELEASE_FRAC_W - TIME_FRAC_W);
    drain(100_000, "backlog after idle");
    check_paced(flow, 1, 5, release_time, inv_rate, "backlog after idle", release_time);

    // A new backlog before R is due keeps R
    flow_grants(flow, list);
    ahead = ceil_release(release_time);
    nmt_tb_log::check(ahead > list[$].time_ns + 2000, $sformatf(
                      "release time %0d ns not ahead of the last grant at %0d ns", ahead,
                      list[$].time_ns));
    frames(flow, 2, FRAME_LEN, FRAME_LEN);
    drain(100_000, "backlog before the release time");
    check_paced(flow, 6, 2, release_time, inv_rate, "backlog before the release time", release_time);
    close_checks(1'b1);
    expect_bound_checks(5, "idle paced flow");
  endtask

endclass
