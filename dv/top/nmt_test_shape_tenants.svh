// ============================================================================
// nmt_test_shape_tenants.svh : tenant token buckets across the rate range
// ============================================================================

// ----------------------------------------------------------------------------
// test-top-shape-range
// ----------------------------------------------------------------------------
// Six shaped tenants from 10 Mb/s to 400 Gb/s, one per class, each with a
// backlog of about 150 us at its rate. The token-bucket checker holds every
// tenant to rate x interval + burst + 9,216 bytes on every grant. A last
// phase sends one tenant inactive with negative tokens and back.
class nmt_test_shape_range extends nmt_pace_base;

  function new(nmt_tb_env env);
    super.new(env, "shape_range");
  endfunction

  virtual task body();
    real         mbps[$];
    int unsigned bursts[$];
    int unsigned flow_counts[$];
    int unsigned frame_counts[$];
    int unsigned len_low[$];
    int unsigned len_high[$];
    int unsigned tenants[$];
    int unsigned tenant_flows[][$];
    int unsigned flows[$];
    int unsigned no_pacing[$];
    int unsigned tenant;
    int unsigned flow;
    int unsigned rate;
    int unsigned deficit;
    longint unsigned first_ns;
    grant_rec_t list[$];

    bring_up();
    mbps         = '{10.0, 100.0, 1000.0, 10_000.0, 100_000.0, 400_000.0};
    bursts       = '{64, 256, 1500, 9216, 9216, 18432};
    flow_counts  = '{1, 2, 2, 2, 2, 2};
    frame_counts = '{4, 6, 12, 20, 40, 40};
    len_low      = '{64, 64, 64, 1500, 1500, 9216};
    len_high     = '{64, 256, 1500, 9216, 9216, 9216};
    tenant_flows = new[mbps.size()];
    foreach (mbps[i]) begin
      do tenant = env.rng.below(TENANTS); while (taken(tenants, tenant));
      tenants.push_back(tenant);
      flows.delete();
      no_pacing.delete();
      for (int unsigned k = 0; k < flow_counts[i]; k++) begin
        do flow = env.rng.below(FLOWS); while (flow_tenant.exists(flow) || taken(flows, flow));
        flows.push_back(flow);
        no_pacing.push_back(0);
      end
      tenant_flows[i] = flows;
      setup_paced_tenant(tenant, i, tenant_rate(mbps[i]), bursts[i], flows, no_pacing);
    end
    collect();
    enable(1'b1);
    env.cycles(N_VIS + 2);

    foreach (tenants[i])
      foreach (tenant_flows[i][k]) frames(tenant_flows[i][k], frame_counts[i], len_low[i],
                                          len_high[i]);
    drain(400_000, "shaped tenants");
    foreach (tenants[i])
      nmt_tb_log::info($sformatf("tenant %0d at %.3f Mb/s (burst %0d): %.3f Mb/s measured, %0d bytes",
                                 tenants[i], tenant_mbps(tenant_rate(mbps[i])), bursts[i],
                                 measured_mbps(tenants[i]),
                                 env.scoreboard.tenant_bytes(tenants[i])));

    // Inactive with negative tokens: a jumbo frame leaves the 1 Gb/s tenant
    // at least 9,216 - 1,500 bytes short, and its next backlog waits for them
    tenant = tenants[2];
    flow   = tenant_flows[2][0];
    rate   = tenant_rate(mbps[2]);
    env.qm.add_frame(flow, LEN_MAX);
    drain(20_000, "jumbo frame of the 1 Gb/s tenant");
    flow_grants(flow, list);
    first_ns = list[$].time_ns;
    env.qm.add_frame(flow, 1000);
    drain(200_000, "backlog with negative tokens");
    flow_grants(flow, list);
    deficit = LEN_MAX - bursts[2];
    nmt_tb_log::check(list[$].time_ns >= first_ns + longint'(real'(deficit) * 8000.0 / mbps[2]) - 2,
                      $sformatf("grant at %0d ns after a jumbo frame at %0d ns, before %0d bytes refilled",
                                list[$].time_ns, first_ns, deficit));
    nmt_tb_log::info($sformatf("negative tokens: frame granted %0d ns after the jumbo frame",
                               list[$].time_ns - first_ns));
    close_checks(1'b1);
    expect_bound_checks(1, "shaped tenants");
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-shape-long
// ----------------------------------------------------------------------------
// One tenant shaped at 400 Gb/s with two flows of jumbo frames, at a time
// increment of 1.0 ns, so that the tenant needs one grant every 184 cycles.
// The long-run rate is measured over more than 2,000 grants, the 18.4 MB
// that one frame of allowance needs inside a 0.1% tolerance.
class nmt_test_shape_long extends nmt_pace_base;

  localparam int unsigned FRAMES_PER_FLOW = 1040;
  localparam int unsigned MARK_AFTER = 30;
  localparam int unsigned WINDOW_GRANTS = 2040;
  localparam int unsigned TOLERANCE_PPM = 1000;

  function new(nmt_tb_env env);
    super.new(env, "shape_long");
  endfunction

  virtual task body();
    int unsigned tenant;
    int unsigned flows[$];
    int unsigned flow;
    longint deadline;

    bring_up();
    tenant = env.rng.below(TENANTS);
    for (int unsigned k = 0; k < 2; k++) begin
      do flow = env.rng.below(FLOWS); while (taken(flows, flow));
      flows.push_back(flow);
    end
    setup_paced_tenant(tenant, 0, tenant_rate(400_000.0), LEN_MAX, flows, '{0, 0});
    collect();

    // The command checks of the scenario base read effect cycles from result
    // times at the reset increment, so the increment changes after them
    set_increment(TIME_INC_ONE_NS);
    enable(1'b1);
    env.cycles(N_VIS + 2);

    foreach (flows[k]) frames(flows[k], FRAMES_PER_FLOW, LEN_MAX, LEN_MAX);
    env.watchdog.expect_progress("first burst", 20_000);
    deadline = env.cycle_now() + 100_000;
    while (grants_seen() < MARK_AFTER && env.cycle_now() < deadline) env.cycles(16);
    env.scoreboard.rate_mark(tenant);
    env.watchdog.expect_progress("long-run window", 20_000);
    deadline = env.cycle_now() + 1_500_000;
    while (grants_seen() < MARK_AFTER + WINDOW_GRANTS && env.cycle_now() < deadline)
      env.cycles(64);
    nmt_tb_log::check(grants_seen() >= MARK_AFTER + WINDOW_GRANTS, $sformatf(
                      "%0d grants by cycle %0d", grants_seen(), env.cycle_now()));
    env.scoreboard.rate_check(tenant, TOLERANCE_PPM);
    nmt_tb_log::info($sformatf("tenant %0d at %.1f Mb/s measured at %.1f Mb/s over %0d grants",
                               tenant, tenant_mbps(tenant_rate(400_000.0)),
                               measured_mbps(tenant), grants_seen()));
    drain(400_000, "rest of the backlog");
    close_checks(1'b1);
    expect_bound_checks(1, "400 Gb/s tenant");
  endtask

endclass
