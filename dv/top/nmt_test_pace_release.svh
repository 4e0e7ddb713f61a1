// ============================================================================
// nmt_test_pace_release.svh : release bursts and the 24-bit time wrap
// ============================================================================

// ----------------------------------------------------------------------------
// test-top-release-flows
// ----------------------------------------------------------------------------
// All 1,024 flows of one tenant are due in the same ns while the tenant's
// class is paused, and the class is then resumed.
//
// The increment is set to exactly 1.0 ns, so each cycle adds one whole ns.
// Every flow is paced at 32 ns per byte and gets one frame of L bytes and a
// second frame. Its first backlog sets R = T(v), its grant moves R to
// T(v) + 32 L, and its post-grant event puts it in the release list with
// that R. The first backlog of each flow is placed in a cycle v whose
// ceil(T(v)) leaves the same remainder modulo 32 as the common due time N,
// and L = (N - ceil(T(v))) / 32, so every ceil(R) is N.
class nmt_test_release_flows extends nmt_pace_base;

  localparam int unsigned COUNT = 1024;
  localparam int unsigned PACE_NS = 32;
  localparam int unsigned LEAD_LEN = 9216;
  localparam int unsigned GAP = 64;

  function new(nmt_tb_env env);
    super.new(env, "release_flows");
  endfunction

  virtual task body();
    int unsigned tenant;
    int unsigned cls;
    int unsigned pool[$];
    int unsigned flows[$];
    int unsigned inv_rates[$];
    int unsigned index;
    int unsigned swap;
    int unsigned len;
    int unsigned prior;
    int unsigned offset;
    int unsigned late_setup;
    longint unsigned accept_edge;
    longint unsigned visible_ns;
    longint unsigned due_ns;
    longint unsigned reference_edge;
    longint unsigned reference_ns;
    longint reply;
    int unsigned shown;
    int unsigned off_due;
    int unsigned probe_tenant;
    int unsigned probe_flow;
    longint lag;
    grant_rec_t list[$];

    bring_up();
    tenant = env.rng.below(TENANTS);
    cls    = env.rng.below(CLASSES);
    set_class_sigma(cls, scenario_sigma(2 * scenario_weight(INV_WEIGHT_ONE)));
    for (int unsigned f = 0; f < FLOWS; f++) pool.push_back(f);
    for (int unsigned k = 0; k <= COUNT; k++) begin
      index       = k + env.rng.below(FLOWS - k);
      swap        = pool[k];
      pool[k]     = pool[index];
      pool[index] = swap;
      if (k == COUNT) break;
      flows.push_back(pool[k]);
      inv_rates.push_back(PACE_NS << RELEASE_FRAC_W);
    end
    start_collector();
    setup_paced_tenant(tenant, cls, 0, 0, flows, inv_rates);
    stop_collector();

    // The delay from a frame added in the middle of a cycle to the
    // acceptance of its event is measured on a probe flow of another tenant
    // and followed from flow to flow
    probe_tenant = (tenant + 1) % TENANTS;
    probe_flow   = pool[COUNT];
    cfg_tenant(probe_tenant, cls, INV_WEIGHT_ONE, scenario_sigma(scenario_weight(INV_WEIGHT_ONE)));
    add_flow(probe_flow, probe_tenant, INV_WEIGHT_ONE);
    collect();
    set_increment(TIME_INC_ONE_NS);
    env.cycles(8);
    @(env.sys.cb);
    // verilator lint_off ZERODLY
    #(CLK_PERIOD_PS / 2);
    // verilator lint_on ZERODLY
    accept_edge = tb_cycle();
    prior = env.qm.accepted;
    env.qm.add_frame(probe_flow, LEN_MIN);
    wait_accepted(prior + 1, "probe backlog", 100);
    lag = longint'(env.qm.log[$].cycle) - longint'(accept_edge);
    nmt_tb_log::info($sformatf("event accepted %0d edges after a frame added mid-cycle", lag));

    // First backlogs, one flow at a time with the block disabled. The gap
    // lets the event queue empty, because evt_ready falls while it is full
    // and a late acceptance moves the flow's release time.
    env.watchdog.expect_progress("planned backlogs", 4000);
    due_ns = 0;
    late_setup = 0;
    off_due = 0;
    shown = 0;
    foreach (flows[i]) begin
      env.cycles(GAP);
      @(env.sys.cb);
      // verilator lint_off ZERODLY
      #(CLK_PERIOD_PS / 2);
      // verilator lint_on ZERODLY
      accept_edge = tb_cycle() + longint'(lag);
      visible_ns = ceil_time(time_raw_now() + longint'(accept_edge + N_VIS - tb_cycle()) *
                             longint'(TIME_INC_ONE_NS));
      if (i == 0) begin
        due_ns = visible_ns + PACE_NS * LEAD_LEN;
        reference_edge = accept_edge + N_VIS;
        reference_ns = visible_ns;
      end
      offset = 32'((due_ns - visible_ns) % PACE_NS);
      if (offset != 0) begin
        repeat (offset) @(env.sys.cb);
        // verilator lint_off ZERODLY
        #(CLK_PERIOD_PS / 2);
        // verilator lint_on ZERODLY
      end
      accept_edge = tb_cycle() + longint'(lag);
      visible_ns = reference_ns + (accept_edge + N_VIS - reference_edge);
      len = 32'((due_ns - visible_ns) / PACE_NS);
      if (len < LEN_MIN || len > LEN_MAX) begin
        nmt_tb_log::error($sformatf("flow %0d: planned length %0d out of range", flows[i], len));
        break;
      end
      prior = env.qm.accepted;
      env.qm.add_frame(flows[i], len);
      env.qm.add_frame(flows[i], env.rng.range(LEN_MIN, 256));
      wait_accepted(prior + 1, "planned backlog", 100);
      if (env.qm.log[$].cycle != accept_edge) begin
        late_setup++;
        if (late_setup <= 4)
          nmt_tb_log::info($sformatf("flow %0d: event accepted at edge %0d, planned %0d", flows[i],
                                     env.qm.log[$].cycle, accept_edge));
        lag += longint'(env.qm.log[$].cycle) - longint'(accept_edge);
      end
      if (reference_ns + (env.qm.log[$].cycle + N_VIS - reference_edge) + PACE_NS * len != due_ns)
        off_due++;
      env.watchdog.progress();
    end
    nmt_tb_log::info($sformatf("%0d backlogs accepted off their planned edge", late_setup));
    nmt_tb_log::check_eq(64'(off_due), 0, "flows whose release time is not the common one");
    nmt_tb_log::check_eq(64'(ceil_time(time_raw_now())), 64'(reference_ns + tb_cycle() -
                                                             reference_edge),
                         "time base at one ns per cycle");

    // First grants. Every post-grant event must come before N.
    nmt_tb_log::info($sformatf("%0d backlogs placed, common due time %0d ns, time base %0d ns",
                               flows.size(), due_ns, time_ns_now()));
    enable(1'b1);
    env.watchdog.expect_progress("first grants", 20_000);
    while (grants_seen() < COUNT + 1 && time_ns_now() + 2000 < due_ns) begin
      env.cycles(64);
      if (grants_seen() / 128 > shown) begin
        shown = grants_seen() / 128;
        nmt_tb_log::info($sformatf("%0d first grants by %0d ns", grants_seen(), time_ns_now()));
      end
    end
    env.cycles(N_VIS + 16);
    nmt_tb_log::check(grants_seen() == COUNT + 1 && time_ns_now() + 1000 < due_ns, $sformatf(
                      "%0d of %0d first grants before %0d ns, time base %0d ns", grants_seen(),
                      COUNT, due_ns, time_ns_now()));
    foreach (env.monitor.grants[i]) begin
      reply = reply_of(env.monitor.grants[i]);
      nmt_tb_log::check(reply >= 0 && reference_ns + longint'(env.cycle0_edge) + reply + N_VIS -
                        reference_edge < due_ns, $sformatf(
                        "flow %0d: post-grant event not visible before %0d ns",
                        env.monitor.grants[i].flow, due_ns));
    end

    // Due together while paused, then resumed
    set_pause(cls, 1'b1);
    wait_time(due_ns + 4000, "release burst while paused");
    nmt_tb_log::check_eq(64'(grants_seen()), 64'(COUNT + 1), "grants while the class was paused");
    set_pause(cls, 1'b0);
    drain(800_000, "released flows");
    foreach (flows[i]) begin
      flow_grants(flows[i], list);
      nmt_tb_log::check_eq(64'(list.size()), 2, $sformatf("grants of flow %0d", flows[i]));
      if (list.size() == 2)
        nmt_tb_log::check(list[1].time_ns >= due_ns, $sformatf(
                          "flow %0d granted at %0d ns, before its release time %0d ns",
                          flows[i], list[1].time_ns, due_ns));
    end
    nmt_tb_log::info($sformatf("%0d flows due at %0d ns, the last granted at %0d ns", COUNT,
                               due_ns, env.monitor.grants[$].time_ns));
    close_checks(1'b1);
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-release-tenants
// ----------------------------------------------------------------------------
// All 64 tenants of the build wait for tokens and become due in one cycle.
// Their release times follow from their decision times, so they cannot be
// made equal, and the time base is made to jump over all of them instead.
// Each tenant is shaped at 10 Mb/s with a 64-byte burst and sends a
// 1,000-byte frame, which leaves it 936 bytes short, so its release time is
// T(d) + 936 x r^-1. The time base is brought to just before the earliest
// and one increment is written that carries it past the latest.
class nmt_test_release_tenants extends nmt_pace_base;

  localparam int unsigned FIRST_LEN = 1000;
  localparam int unsigned BURST = 64;

  function new(nmt_tb_env env);
    super.new(env, "release_tenants");
  endfunction

  virtual task body();
    int unsigned cls;
    int unsigned rate;
    int unsigned inv_rate;
    int unsigned flows[TENANTS];
    int unsigned taken_flows[$];
    int unsigned flow;
    longint unsigned release_ns[TENANTS];
    longint unsigned earliest;
    longint unsigned latest;
    longint unsigned jump;
    longint unsigned start_edge;
    longint unsigned due_first;
    longint unsigned due_last;
    longint decision;
    longint value;
    grant_rec_t list[$];

    bring_up();
    cls      = env.rng.below(CLASSES);
    rate     = tenant_rate(10.0);
    inv_rate = tenant_inv_rate(rate);
    set_class_sigma(cls, scenario_sigma(longint'(TENANTS) * scenario_weight(INV_WEIGHT_ONE)));
    start_collector();
    for (int unsigned t = 0; t < TENANTS; t++) begin
      do flow = env.rng.below(FLOWS); while (taken(taken_flows, flow));
      taken_flows.push_back(flow);
      flows[t] = flow;
      setup_paced_tenant(t, cls, rate, BURST, '{flow}, '{0});
    end
    stop_collector();
    enable(1'b1);
    env.cycles(N_VIS + 2);

    foreach (flows[t]) begin
      env.qm.add_frame(flows[t], FIRST_LEN);
      env.qm.add_frame(flows[t], env.rng.range(LEN_MIN, 512));
    end
    env.watchdog.expect_progress("first grants", 20_000);
    while (grants_seen() < TENANTS) env.cycles(64);
    env.cycles(N_VIS + N_REFILL + 200);

    // Release times from the decision cycles, at the reset increment
    earliest = '1;
    latest   = 0;
    for (int unsigned t = 0; t < TENANTS; t++) begin
      flow_grants(flows[t], list);
      decision = decision_of(list[0]);
      release_ns[t] = ceil_release(((longint'(decision) - 1) * longint'(TIME_INC_RESET) <<
                                    (RELEASE_FRAC_W - TIME_FRAC_W)) +
                                   longint'(FIRST_LEN - BURST) * longint'(inv_rate));
      if (release_ns[t] < earliest) earliest = release_ns[t];
      if (release_ns[t] > latest) latest = release_ns[t];
    end
    nmt_tb_log::info($sformatf("tenant release times from %0d to %0d ns", earliest, latest));
    nmt_tb_log::check(time_ns_now() + 100_000 < earliest, "tenants released before the jump");

    // Up to just before the earliest, then one cycle past the latest
    advance_time(earliest - 2000);
    env.watchdog.expect_progress("approach", 4000);
    while (time_ns_now() + 120 < earliest) env.cycles(1);
    jump = latest - earliest + 300;
    start_edge = tb_cycle();
    set_increment(32'(jump << TIME_FRAC_W));
    set_increment(TIME_INC_RESET);
    due_first = 0;
    due_last  = 0;
    for (longint unsigned e = start_edge; e <= tb_cycle(); e++) begin
      value = env.scoreboard.time_raw(e);
      if (value < 0) continue;
      if (due_first == 0 && longint'(value) >> TIME_FRAC_W >= earliest) due_first = e;
      if (due_last == 0 && longint'(value) >> TIME_FRAC_W >= latest) due_last = e;
    end
    nmt_tb_log::check(due_first != 0 && due_first == due_last, $sformatf(
                      "tenants due from edge %0d to edge %0d, not in one cycle", due_first,
                      due_last));

    drain(100_000, "released tenants");
    for (int unsigned t = 0; t < TENANTS; t++) begin
      flow_grants(flows[t], list);
      nmt_tb_log::check_eq(64'(list.size()), 2, $sformatf("grants of tenant %0d", t));
      if (list.size() == 2)
        nmt_tb_log::check(list[1].time_ns >= release_ns[t], $sformatf(
                          "tenant %0d granted at %0d ns, before its release time %0d ns", t,
                          list[1].time_ns, release_ns[t]));
    end
    close_checks(1'b1);
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-release-wrap
// ----------------------------------------------------------------------------
// Paced flows and a shaped tenant run while the time base crosses 2^24 ns,
// so that release keys on both sides of the 24-bit wrap share the list.
class nmt_test_release_wrap extends nmt_pace_base;

  localparam longint unsigned WRAP_NS = 64'h100_0000;

  function new(nmt_tb_env env);
    super.new(env, "release_wrap");
  endfunction

  virtual task body();
    int unsigned paced_tenant;
    int unsigned shaped_tenant;
    int unsigned paced[$];
    int unsigned shaped[$];
    int unsigned flow;
    int unsigned before_wrap;
    int unsigned after_wrap;

    bring_up();
    paced_tenant  = env.rng.below(TENANTS);
    do shaped_tenant = env.rng.below(TENANTS); while (shaped_tenant == paced_tenant);
    for (int unsigned k = 0; k < 5; k++) begin
      do flow = env.rng.below(FLOWS); while (taken(paced, flow) || taken(shaped, flow));
      if (k < 3) paced.push_back(flow);
      else shaped.push_back(flow);
    end
    setup_paced_tenant(paced_tenant, 0, 0, 0, paced, '{pace_inv_rate(10_000.0),
                       pace_inv_rate(1000.0), pace_inv_rate(100.0)});
    setup_paced_tenant(shaped_tenant, 1, tenant_rate(1000.0), 1500, shaped, '{0, 0});
    collect();
    enable(1'b1);

    advance_time(WRAP_NS - 40_000);
    nmt_tb_log::info($sformatf("time base at %0d ns, %0d ns before the wrap", time_ns_now(),
                               WRAP_NS - time_ns_now()));
    frames(paced[0], 60, LEN_MIN, 1500);
    frames(paced[1], 12, LEN_MIN, 1500);
    frames(paced[2], 2, LEN_MIN, 512);
    foreach (shaped[k]) frames(shaped[k], 10, LEN_MIN, 1500);
    drain(400_000, "traffic across the wrap");

    before_wrap = 0;
    after_wrap  = 0;
    foreach (env.monitor.grants[i])
      if (env.monitor.grants[i].time_ns < WRAP_NS) before_wrap++;
      else after_wrap++;
    nmt_tb_log::info($sformatf("%0d grants before the 2^24 ns wrap and %0d after", before_wrap,
                               after_wrap));
    nmt_tb_log::check(before_wrap > 10 && after_wrap > 10, "grants on both sides of the wrap");
    close_checks(1'b1);
    expect_bound_checks(1, "releases across the wrap");
  endtask

endclass
