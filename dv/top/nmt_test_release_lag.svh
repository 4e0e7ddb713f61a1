// ============================================================================
// nmt_test_release_lag.svh : release times while the scheduler lags
// ============================================================================

// ----------------------------------------------------------------------------
// Base of the lag tests
// ----------------------------------------------------------------------------
// The scheduler may apply an input long after its cycle, and a decision waits
// until every input visible before it has been applied, so a decision that
// could have been made earlier shows how far the block stood behind the
// clock. The time base of every edge is logged, so that decision cycles are
// found under any increment.
class nmt_release_lag_base extends nmt_pace_base;

  longint unsigned log_first_edge;
  longint          log_times[$];
  bit              log_on = 1'b0;

  function new(nmt_tb_env env, string name);
    super.new(env, name);
  endfunction

  // --------------------------------------------------------------------------
  // Time base log
  // --------------------------------------------------------------------------
  task automatic start_time_log();
    log_times.delete();
    log_first_edge = tb_cycle();
    log_on = 1'b1;
    fork
      while (log_on) begin
        log_times.push_back(env.scoreboard.time_raw(log_first_edge + 64'(log_times.size())));
        @(env.sys.cb);
      end
    join_none
  endtask

  // Time base of a logged edge, or of a later edge at the increments known
  // now, raw UQ48.16, -1 when unknown
  function longint time_at(longint unsigned edge_count);
    if (edge_count < log_first_edge) return -1;
    if (edge_count - log_first_edge < 64'(log_times.size()))
      return log_times[edge_count-log_first_edge];
    return env.scoreboard.time_raw(edge_count);
  endfunction

  // Logged edge whose time base has the given whole ns, -1 when none
  function longint edge_of_ns(longint unsigned whole_ns);
    int low;
    int high;
    int middle;
    low  = 0;
    high = log_times.size() - 1;
    while (low <= high) begin
      middle = (low + high) / 2;
      if ((log_times[middle] >>> TIME_FRAC_W) == longint'(whole_ns))
        return longint'(log_first_edge) + longint'(middle);
      if ((log_times[middle] >>> TIME_FRAC_W) < longint'(whole_ns)) low = middle + 1;
      else high = middle - 1;
    end
    return -1;
  endfunction

  // First edge from the given one on at which a release time of the given
  // whole ns is due
  function longint due_edge(longint unsigned from_edge, longint unsigned whole_ns);
    longint value;
    for (longint unsigned e = from_edge; e < from_edge + 64'd10_000_000; e++) begin
      value = time_at(e);
      if (value < 0) return -1;
      if ((value >>> TIME_FRAC_W) >= longint'(whole_ns)) return longint'(e);
    end
    return -1;
  endfunction

  function longint decision_edge(grant_rec_t grant);
    return edge_of_ns(grant.time_ns);
  endfunction

  // Cycles from a grant's decision to its transfer, -1 when the decision
  // cycle is not logged
  function longint grant_lag(grant_rec_t grant);
    longint decided;
    decided = decision_edge(grant);
    if (decided < 0) return -1;
    return longint'(grant.cycle) - decided;
  endfunction

  // With +lag_trace every grant is listed with its decision and transfer
  function void trace_lags();
    if (!$test$plusargs("lag_trace")) return;
    foreach (env.monitor.grants[i])
      nmt_tb_log::info($sformatf("grant %0d: flow %0d, class %0d, decided at edge %0d, offered %0d cycles later",
                                 i, env.monitor.grants[i].flow, env.monitor.grants[i].cls,
                                 decision_edge(env.monitor.grants[i]),
                                 grant_lag(env.monitor.grants[i])));
  endfunction

  // --------------------------------------------------------------------------
  // Pause
  // --------------------------------------------------------------------------
  // Changes the pause bits in the mask together, so that decisions see the
  // new value from the given edge on
  task automatic pause_from(logic [CLASSES-1:0] mask, bit value, longint unsigned seen_edge);
    while (tb_cycle() + 1 + 64'(N_XOFF) < seen_edge) @(env.sys.cb);
    // verilator lint_off ZERODLY
    #(CLK_PERIOD_PS / 2);
    // verilator lint_on ZERODLY
    for (int c = 0; c < CLASSES; c++) if (mask[c]) env.sys.xoff[c] = value;
    env.pause.edges++;
    env.scoreboard.on_xoff(tb_cycle() + 1, env.sys.xoff);
  endtask

  // Event log index of the latest event of a flow, -1 when none
  function int last_event(int unsigned flow);
    for (int i = env.qm.log.size() - 1; i >= 0; i--) if (env.qm.log[i].flow == flow) return i;
    return -1;
  endfunction

endclass

// ----------------------------------------------------------------------------
// test-top-release-lag-burst
// ----------------------------------------------------------------------------
// Tenant 9 with 400 flows paced at 40 bytes/ns and tenant 10 with 8 flows
// paced at 2 bytes/ns, both in class 2, which is paused. One new backlog a
// cycle for each of the 408 flows, each due in its own cycle or the next,
// puts the block thousands of cycles behind the clock. The class is then
// resumed and the flows are drained.
class nmt_test_release_lag_burst extends nmt_release_lag_base;

  localparam int unsigned CLS = 2;
  localparam int unsigned FAST_TENANT = 9;
  localparam int unsigned SLOW_TENANT = 10;
  localparam int unsigned FAST_FLOWS = 400;
  localparam int unsigned SLOW_FLOWS = 8;
  localparam int unsigned FAST_FIRST = 1024;
  localparam int unsigned SLOW_FIRST = 2048;
  localparam int unsigned FAST_LEN_MAX = 263;
  localparam int unsigned SLOW_LEN = 1000;
  localparam longint WAIT_MIN = 1000;

  function new(nmt_tb_env env);
    super.new(env, "release_lag_burst");
  endfunction

  virtual task body();
    int unsigned fast[$];
    int unsigned slow[$];
    int unsigned fast_rates[$];
    int unsigned slow_rates[$];
    int unsigned order[$];
    int unsigned index;
    int unsigned swap;
    int unsigned prior;
    longint unsigned first_accept;
    longint unsigned last_accept;
    longint resume_edge;
    longint wait_cycles;
    grant_rec_t list[$];

    bring_up();
    set_class_sigma(CLS, scenario_sigma(2 * scenario_weight(INV_WEIGHT_ONE)));
    for (int unsigned k = 0; k < FAST_FLOWS; k++) begin
      fast.push_back(FAST_FIRST + k);
      fast_rates.push_back(pace_inv_rate(320_000.0));
    end
    for (int unsigned k = 0; k < SLOW_FLOWS; k++) begin
      slow.push_back(SLOW_FIRST + k);
      slow_rates.push_back(pace_inv_rate(16_000.0));
    end
    start_collector();
    setup_paced_tenant(FAST_TENANT, CLS, 0, 0, fast, fast_rates);
    setup_paced_tenant(SLOW_TENANT, CLS, 0, 0, slow, slow_rates);
    stop_collector();
    enable(1'b1);
    set_pause(CLS, 1'b1);
    env.cycles(N_XOFF + 4);

    // Burst in a random order
    foreach (fast[k]) order.push_back(fast[k]);
    foreach (slow[k]) order.push_back(slow[k]);
    for (int unsigned k = 0; k + 1 < order.size(); k++) begin
      index        = k + env.rng.below(order.size() - k);
      swap         = order[k];
      order[k]     = order[index];
      order[index] = swap;
    end
    start_time_log();
    prior = env.qm.accepted;
    foreach (order[k])
      env.qm.add_frame(order[k], (order[k] >= SLOW_FIRST) ? SLOW_LEN :
                       env.rng.range(LEN_MIN, FAST_LEN_MAX));
    env.watchdog.expect_progress("burst of new backlogs", 4000);
    while (env.qm.accepted < prior + order.size()) begin
      env.cycles(250);
      nmt_tb_log::info($sformatf("%0d of %0d new backlogs accepted by edge %0d",
                                 env.qm.accepted - prior, order.size(), tb_cycle()));
    end
    first_accept = env.qm.log[prior].cycle;
    last_accept  = env.qm.log[$].cycle;
    nmt_tb_log::info($sformatf("%0d new backlogs accepted over %0d cycles", order.size(),
                               last_accept - first_accept + 1));

    set_pause(CLS, 1'b0);
    resume_edge = longint'(tb_cycle()) + 1 + longint'(N_XOFF);
    drain(400_000, "paced new backlogs");
    log_on = 1'b0;
    trace_lags();

    nmt_tb_log::check_eq(64'(grants_seen()), 64'(order.size()), "grants of the burst");
    foreach (order[k]) begin
      flow_grants(order[k], list);
      nmt_tb_log::check_eq(64'(list.size()), 1, $sformatf("grants of flow %0d", order[k]));
    end

    // Reach: decisions wait for every input visible before them, so the
    // first decision after the resume waited for the burst
    wait_cycles = (grants_seen() != 0) ? decision_edge(env.monitor.grants[0]) - resume_edge : -1;
    nmt_tb_log::info($sformatf("first decision %0d cycles after the resume", wait_cycles));
    nmt_tb_log::check(wait_cycles >= WAIT_MIN, $sformatf(
                      "first decision %0d cycles after the resume, at least %0d needed",
                      wait_cycles, WAIT_MIN));
    close_checks(1'b1);
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-release-lag-push
// ----------------------------------------------------------------------------
// A flow P paced at 10 ns a byte in class 0 is granted once and goes idle,
// and classes 0 and 1 are paused. An unpaced flow Q of class 1 is then
// backlogged, class 3 is kept backlogged, and a burst of paced new backlogs
// in paused class 2 fills the event queue. P's next new backlog comes
// inside the burst with its release time about LEAD cycles ahead, so it
// goes to the release list behind the burst's events. Both classes resume
// in the cycle in which P's release is visible, so the first decision of
// either must take P, and a release made after that decision would give it
// to Q.
class nmt_test_release_lag_push extends nmt_release_lag_base;

  localparam int unsigned PACED_CLS = 0;
  localparam int unsigned RIVAL_CLS = 1;
  localparam int unsigned LAG_CLS = 2;
  localparam int unsigned BUSY_CLS = 3;
  localparam int unsigned PACED_TENANT = 12;
  localparam int unsigned RIVAL_TENANT = 13;
  localparam int unsigned LAG_TENANT_FIRST = 24;
  localparam int unsigned BUSY_TENANT_FIRST = 48;
  localparam int unsigned PACED_FLOW = 3000;
  localparam int unsigned RIVAL_FLOW = 3100;
  localparam int unsigned LAG_FIRST = 1024;
  localparam int unsigned BUSY_FIRST = 3200;
  localparam int unsigned FIRST_LEN = 1000;
  localparam int unsigned PACE_NS = 10;
  localparam int unsigned LAG_FLOWS = 64;
  localparam int unsigned LAG_TENANTS = 8;
  localparam int unsigned FIRST_PART = 40;
  localparam int unsigned BUSY = 4;
  localparam int unsigned LEAD = 60;
  localparam int unsigned OFFER = 30;
  localparam int unsigned LOADED = 32;
  localparam int unsigned SETTLE = 600;

  bit          traffic_on;
  int unsigned busy_flows[$];

  function new(nmt_tb_env env);
    super.new(env, "release_lag_push");
  endfunction

  task automatic busy_traffic();
    while (traffic_on) begin
      foreach (busy_flows[k])
        if (!env.qm.frames.exists(busy_flows[k]) || env.qm.frames[busy_flows[k]].size() < 2)
          frames(busy_flows[k], 2, LEN_MIN, 1500);
      env.cycles(16);
    end
  endtask

  function int unsigned class_grants(int unsigned cls);
    int unsigned count = 0;
    foreach (env.monitor.grants[i]) if (env.monitor.grants[i].cls == cls) count++;
    return count;
  endfunction

  virtual task body();
    int unsigned lag[$];
    int unsigned group[$];
    int unsigned group_rates[$];
    int unsigned prior;
    int index;
    longint unsigned first_visible;
    longint unsigned release_raw;
    longint unsigned due_ns;
    longint due;
    longint aim;
    longint visible_edge;
    longint resume_edge;
    longint decided;
    int unsigned loaded;
    int unsigned logged;
    grant_rec_t after[$];
    grant_rec_t list[$];
    logic [CLASSES-1:0] both;

    bring_up();
    set_class_sigma(PACED_CLS, scenario_sigma(scenario_weight(INV_WEIGHT_ONE)));
    set_class_sigma(RIVAL_CLS, scenario_sigma(scenario_weight(INV_WEIGHT_ONE)));
    set_class_sigma(LAG_CLS, scenario_sigma(longint'(LAG_TENANTS) *
                                            scenario_weight(INV_WEIGHT_ONE)));
    set_class_sigma(BUSY_CLS, scenario_sigma(longint'(BUSY) * scenario_weight(INV_WEIGHT_ONE)));
    for (int unsigned k = 0; k < LAG_FLOWS; k++) lag.push_back(LAG_FIRST + k);
    start_collector();
    setup_paced_tenant(PACED_TENANT, PACED_CLS, 0, 0, '{PACED_FLOW}, '{PACE_NS << RELEASE_FRAC_W});
    setup_paced_tenant(RIVAL_TENANT, RIVAL_CLS, 0, 0, '{RIVAL_FLOW}, '{0});
    for (int unsigned t = 0; t < LAG_TENANTS; t++) begin
      group.delete();
      group_rates.delete();
      for (int unsigned k = t; k < LAG_FLOWS; k += LAG_TENANTS) begin
        group.push_back(lag[k]);
        group_rates.push_back(pace_inv_rate(320_000.0));
      end
      setup_paced_tenant(LAG_TENANT_FIRST + t, LAG_CLS, 0, 0, group, group_rates);
    end
    for (int unsigned t = 0; t < BUSY; t++) begin
      setup_paced_tenant(BUSY_TENANT_FIRST + t, BUSY_CLS, 0, 0, '{BUSY_FIRST + 2 * t,
                         BUSY_FIRST + 2 * t + 1}, '{0, 0});
      busy_flows.push_back(BUSY_FIRST + 2 * t);
      busy_flows.push_back(BUSY_FIRST + 2 * t + 1);
    end
    stop_collector();
    enable(1'b1);
    set_pause(LAG_CLS, 1'b1);
    env.dma.pattern = READY_ALWAYS;
    start_time_log();

    // First grant of P, after which P goes idle and both classes pause
    prior = env.qm.accepted;
    env.qm.add_frame(PACED_FLOW, FIRST_LEN);
    wait_accepted(prior + 1, "first backlog of P", 400);
    first_visible = env.qm.log[last_event(PACED_FLOW)].cycle + 64'(N_VIS);
    env.watchdog.expect_progress("first grant of P", 4000);
    do begin
      @(env.sys.cb);
      flow_grants(PACED_FLOW, list);
    end while (list.size() == 0);
    both = '0;
    both[PACED_CLS] = 1'b1;
    both[RIVAL_CLS] = 1'b1;
    pause_from(both, 1'b1, tb_cycle() + 1 + 64'(N_XOFF));
    while (!env.qm.is_idle(PACED_FLOW)) @(env.sys.cb);

    // Release time after the first grant. The first backlog found R behind
    // the time base, so R became the time base of its visibility cycle.
    while (tb_cycle() < first_visible) @(env.sys.cb);
    release_raw = (longint'(time_at(first_visible)) << (RELEASE_FRAC_W - TIME_FRAC_W)) +
                  longint'(FIRST_LEN) * (longint'(PACE_NS) << RELEASE_FRAC_W);
    due_ns = ceil_release(release_raw);
    due = due_edge(tb_cycle(), due_ns);
    aim = due - longint'(LEAD) - longint'(N_VIS);
    nmt_tb_log::info($sformatf("P due at %0d ns, edge %0d, its new backlog aimed at edge %0d",
                               due_ns, due, aim));
    nmt_tb_log::check(aim - longint'(SETTLE) > longint'(tb_cycle()) + 200,
                      "time left before the burst");

    // Rival listed while its class is paused, and class 3 busy from here
    env.qm.add_frame(RIVAL_FLOW, LEN_MAX);
    traffic_on = 1'b1;
    fork
      busy_traffic();
    join_none

    // Burst. Its first part fills the event queue, so that the events that
    // follow are taken one at a time as the event path frees a place. P's new
    // backlog is offered once the first part is in, OFFER cycles ahead of
    // its aim, and comes in at the next free place.
    env.watchdog.expect_progress("burst and the new backlog of P", 40_000);
    while (longint'(tb_cycle()) + longint'(SETTLE) < aim) @(env.sys.cb);
    prior = env.qm.accepted;
    for (int unsigned k = 0; k < FIRST_PART; k++)
      env.qm.add_frame(lag[k], env.rng.range(LEN_MIN, 263));
    while (env.qm.accepted < prior + FIRST_PART || longint'(tb_cycle()) + longint'(OFFER) < aim)
      @(env.sys.cb);
    logged = env.qm.log.size();
    env.qm.add_frame(PACED_FLOW, LEN_MIN);
    for (int unsigned k = FIRST_PART; k < LAG_FLOWS; k++)
      env.qm.add_frame(lag[k], env.rng.range(LEN_MIN, 263));
    while (last_event(PACED_FLOW) < int'(logged)) @(env.sys.cb);
    index = last_event(PACED_FLOW);
    visible_edge = longint'(env.qm.log[index].cycle) + longint'(N_VIS);
    loaded = 0;
    for (int i = int'(prior); i < index; i++)
      if (env.qm.log[i].cycle + 1000 > env.qm.log[index].cycle) loaded++;
    nmt_tb_log::info($sformatf(
                     "new backlog of P visible at edge %0d (cycle %0d), due %0d cycles later, %0d burst events in the 1,000 cycles before it",
                     visible_edge, env.cycle_of(64'(visible_edge)), due - visible_edge, loaded));

    // Both classes resume in the cycle in which P's release is visible
    resume_edge = due + longint'(N_REL);
    pause_from(both, 1'b0, resume_edge);
    env.watchdog.expect_progress("grants of P and its rival", 100_000);
    while (class_grants(PACED_CLS) + class_grants(RIVAL_CLS) < 3) @(env.sys.cb);
    traffic_on = 1'b0;
    set_pause(LAG_CLS, 1'b0);
    drain(400_000, "burst, P, its rival and class 3");
    log_on = 1'b0;
    trace_lags();

    // P before its rival after the resume
    foreach (env.monitor.grants[i])
      if (env.monitor.grants[i].cls == PACED_CLS || env.monitor.grants[i].cls == RIVAL_CLS)
        after.push_back(env.monitor.grants[i]);
    nmt_tb_log::check(after.size() == 3 && after[1].flow == PACED_FLOW &&
                      after[2].flow == RIVAL_FLOW, "P granted first after the resume, then Q");
    if (after.size() >= 2) begin
      decided = decision_edge(after[1]);
      nmt_tb_log::info($sformatf("first decision after the resume %0d cycles after P's release",
                                 decided - (due + longint'(N_REL))));
      nmt_tb_log::check(decided >= resume_edge, "first decision after the resume");
    end

    // Reach: P pushed behind a loaded event path, due a few cycles after its
    // own cycle
    nmt_tb_log::check(visible_edge < due && due - visible_edge <= 2 * longint'(LEAD), $sformatf(
                      "P due %0d cycles after its new backlog, 1 to %0d wanted",
                      due - visible_edge, 2 * LEAD));
    nmt_tb_log::check(loaded >= LOADED, $sformatf(
                      "%0d burst events in the 1,000 cycles before P's new backlog, %0d wanted",
                      loaded, LOADED));
    close_checks(1'b1);
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-release-lag-slew
// ----------------------------------------------------------------------------
// Eight tenants of classes 0 to 3 each hold a flow paced at 800 ns a byte,
// which waits in the release list after its first grant, and an unpaced
// sibling. Tenant 40 of class 7 has 60 flows paced at 50 bytes/ns. Their new
// backlogs, offered one a cycle, fill the event queue and put the block
// behind the clock, and 24 writes of TIME_INC follow back to back while the
// rest of them come in, alternating two values. An event for each sibling
// follows. The waiting flows are released long
// after the writes, at due cycles that depend on every one of them.
class nmt_test_release_lag_slew extends nmt_release_lag_base;

  localparam int unsigned PAIRS = 8;
  localparam int unsigned PAIR_TENANT_FIRST = 16;
  localparam int unsigned PAIR_FLOW_FIRST = 512;
  localparam int unsigned FAST_TENANT = 40;
  localparam int unsigned FAST_CLS = 7;
  localparam int unsigned FAST_FLOWS = 60;
  localparam int unsigned FAST_FIRST = 1536;
  localparam int unsigned CHANGES = 24;
  localparam int unsigned KEPT = 16;
  localparam int unsigned INC_HIGH = 32'h0003_0000;
  localparam int unsigned INC_LOW = 32'h0002_5A5A;

  localparam int unsigned GAP = 64;

  function new(nmt_tb_env env);
    super.new(env, "release_lag_slew");
  endfunction

  virtual task body();
    int unsigned paced[PAIRS];
    int unsigned sibling[PAIRS];
    int unsigned fast[$];
    int unsigned fast_rates[$];
    int unsigned prior;
    longint unsigned changes[$];
    longint unsigned starts[$];
    longint listed;
    longint first_decision;
    axil_result_t result;
    grant_rec_t list[$];

    bring_up();
    for (int c = 0; c < 4; c++)
      set_class_sigma(c, scenario_sigma(2 * scenario_weight(INV_WEIGHT_ONE)));
    set_class_sigma(FAST_CLS, scenario_sigma(scenario_weight(INV_WEIGHT_ONE)));
    for (int unsigned k = 0; k < FAST_FLOWS; k++) begin
      fast.push_back(FAST_FIRST + k);
      fast_rates.push_back(32'(PACE_RAW_MIN));
    end
    start_collector();
    for (int unsigned k = 0; k < PAIRS; k++) begin
      paced[k]   = PAIR_FLOW_FIRST + 2 * k;
      sibling[k] = PAIR_FLOW_FIRST + 2 * k + 1;
      setup_paced_tenant(PAIR_TENANT_FIRST + k, k / 2, 0, 0, '{paced[k], sibling[k]}, '{
                         32'(PACE_RAW_MAX), 0});
    end
    setup_paced_tenant(FAST_TENANT, FAST_CLS, 0, 0, fast, fast_rates);
    stop_collector();
    enable(1'b1);
    env.dma.pattern = READY_ALWAYS;

    // Paced flows into the release list after their first grant
    foreach (paced[k]) begin
      env.qm.add_frame(paced[k], LEN_MIN);
      env.qm.add_frame(paced[k], env.rng.range(LEN_MIN, 1500));
    end
    env.watchdog.expect_progress("first grants of the paced flows", 20_000);
    while (grants_seen() < PAIRS || env.qm.replies.size() != 0 || env.qm.showing)
      @(env.sys.cb);
    env.cycles(N_VIS + 8);

    // Burst, then the increment changes
    start_time_log();
    prior = env.qm.accepted;
    foreach (fast[k]) env.qm.add_frame(fast[k], env.rng.range(LEN_MIN, 1500));
    wait_accepted(prior + 1, "first new backlog of the burst", 400);
    listed = longint'(env.qm.log[prior].cycle) + longint'(N_VIS);
    env.cycles(GAP);

    // The block may hold a write response while it has no room for the
    // change, so no time is assumed for it
    env.master.handshake_limit = 400_000;
    env.watchdog.expect_progress("increment changes", 400_000);
    for (int unsigned k = 0; k < CHANGES; k++) begin
      starts.push_back(tb_cycle());
      env.master.write(REG_TIME_INC, (k % 2 == 0) ? INC_HIGH : INC_LOW, '1, result);
      nmt_tb_log::check(result.done && result.resp == AXI_RESP_OKAY, $sformatf(
                        "TIME_INC write %0d", k + 1));
      changes.push_back(result.rise_edge);
      nmt_tb_log::info($sformatf("TIME_INC write %0d offered at edge %0d, taken at edge %0d",
                                 k + 1, starts[k], result.rise_edge));
    end
    increment = INC_LOW;
    nmt_tb_log::info($sformatf("%0d increment changes over %0d cycles, %0d of %0d new backlogs in",
                               CHANGES, changes[$] - changes[0], env.qm.accepted - prior,
                               FAST_FLOWS));
    foreach (sibling[k]) env.qm.add_frame(sibling[k], env.rng.range(LEN_MIN, 1500));
    drain(400_000, "paced flows, siblings and the burst");
    log_on = 1'b0;
    trace_lags();

    foreach (paced[k]) begin
      flow_grants(paced[k], list);
      nmt_tb_log::check_eq(64'(list.size()), 2, $sformatf("grants of paced flow %0d", paced[k]));
      flow_grants(sibling[k], list);
      nmt_tb_log::check_eq(64'(list.size()), 1, $sformatf("grants of sibling %0d", sibling[k]));
    end

    // Reach: class 7 could take part from the first new backlog of the
    // burst on, before the first change, and its first decision waited
    // for inputs not yet applied until after the 17th change was offered
    first_decision = -1;
    foreach (env.monitor.grants[i])
      if (env.monitor.grants[i].cls == FAST_CLS) begin
        first_decision = decision_edge(env.monitor.grants[i]);
        break;
      end
    nmt_tb_log::info($sformatf(
                     "class %0d listed from edge %0d, first decided at edge %0d, change %0d offered at edge %0d",
                     FAST_CLS, listed, first_decision, KEPT + 1, starts[KEPT]));
    nmt_tb_log::check(listed < longint'(starts[0]) && first_decision > longint'(starts[KEPT]),
                      $sformatf("class %0d not held from before the first change to after change %0d",
                                FAST_CLS, KEPT + 1));
    close_checks(1'b1);
  endtask

endclass
