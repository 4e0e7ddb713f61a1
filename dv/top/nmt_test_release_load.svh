// ============================================================================
// nmt_test_release_load.svh : releases during a burst of new backlogs
// ============================================================================

// ----------------------------------------------------------------------------
// test-top-release-event-load
// ----------------------------------------------------------------------------
// Tenants 0 to 62 of class 1 hold 64 flows each, every fourth paced at 2, 4
// or 8 bytes/ns, and tenant 63 of class 0 holds four flows paced at 0.05 to
// 0.08 bytes/ns. The slow flows are granted once each, and their post-grant
// events leave them waiting in the release list. Two frames of 1,500 bytes
// are then queued for every class-1 flow, whose 4,032 unflagged events are
// offered one per cycle, and the slow flows fall due while the burst is
// taken. Class 1 then runs on for a while with its post-grant events, so
// that its own paced flows wait in the release list too. Every release is
// checked by the model against the release bound of the block
// specification, section 6.11.
class nmt_test_release_event_load extends nmt_pace_base;

  localparam int unsigned LOAD_CLASS = 1;
  localparam int unsigned LOAD_TENANTS = 63;
  localparam int unsigned FLOWS_EACH = 64;
  localparam int unsigned LOAD_FLOWS = LOAD_TENANTS * FLOWS_EACH;
  localparam int unsigned LOAD_LEN = 1500;
  localparam int unsigned LOAD_FRAMES = 2;
  localparam int unsigned SLOW_CLASS = 0;
  localparam int unsigned SLOW_TENANT = 63;
  localparam int unsigned SLOW_FIRST = LOAD_FLOWS;
  localparam int unsigned SLOW_FLOWS = 4;
  localparam int unsigned SLOW_SECOND_LEN = 128;

  // Cycles allowed for the slow flows' releases to be decided, and cycles
  // of class-1 traffic after them, in which the paced flows of class 1 wait
  // in the release list behind their post-grant events
  localparam int unsigned RELEASE_LIMIT = 1_500_000;
  localparam int unsigned TAIL_CYCLES = 6000;

  // Slow rates in Mb/s (0.05 to 0.08 bytes/ns), and first frames that put
  // their release times about 1,500 to 3,300 cycles after their backlog
  real         slow_mbps[SLOW_FLOWS] = '{400.0, 480.0, 560.0, 640.0};
  int unsigned slow_len[SLOW_FLOWS] = '{180, 300, 448, 624};
  real         load_mbps[3] = '{16_000.0, 32_000.0, 64_000.0};

  longint      slow_due[SLOW_FLOWS];
  longint      slow_back[SLOW_FLOWS];
  longint      burst_first = -1;
  longint      burst_last = -1;

  function new(nmt_tb_env env);
    super.new(env, "release_event_load");
  endfunction

  // --------------------------------------------------------------------------
  // Release times
  // --------------------------------------------------------------------------
  // Time base of cycle n at the reset increment, raw UQ.16
  function longint unsigned time_of(longint n);
    return (n < 1) ? 0 : longint'(n - 1) * longint'(TIME_INC_RESET);
  endfunction

  // First cycle in which a release time of the given raw UQ.22 ns is due
  function longint due_cycle(longint unsigned release_raw);
    longint unsigned due_ns;
    longint n;
    due_ns = ceil_release(release_raw);
    n = longint'((due_ns << TIME_FRAC_W) / longint'(TIME_INC_RESET));
    while ((time_of(n) >> TIME_FRAC_W) < due_ns) n++;
    while (n > 1 && (time_of(n - 1) >> TIME_FRAC_W) >= due_ns) n--;
    return n;
  endfunction

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------
  task automatic configure_all();
    int unsigned flow;
    int unsigned inv;
    longint unsigned weight;
    weight = scenario_weight(INV_WEIGHT_ONE);
    set_class_sigma(LOAD_CLASS, scenario_sigma(LOAD_TENANTS * weight));
    set_class_sigma(SLOW_CLASS, scenario_sigma(weight));
    start_collector();
    for (int unsigned t = 0; t < LOAD_TENANTS; t++) begin
      cfg_shaped_tenant(t, LOAD_CLASS, INV_WEIGHT_ONE, scenario_sigma(FLOWS_EACH * weight), 0, 0);
      for (int unsigned k = 0; k < FLOWS_EACH; k++) begin
        flow = t * FLOWS_EACH + k;
        inv  = (k % 4 == 0) ? pace_inv_rate(load_mbps[(flow / 4) % 3]) : 0;
        add_paced_flow(flow, t, INV_WEIGHT_ONE, inv);
      end
    end
    cfg_shaped_tenant(SLOW_TENANT, SLOW_CLASS, INV_WEIGHT_ONE,
                      scenario_sigma(SLOW_FLOWS * weight), 0, 0);
    for (int unsigned k = 0; k < SLOW_FLOWS; k++)
      add_paced_flow(SLOW_FIRST + k, SLOW_TENANT, INV_WEIGHT_ONE, pace_inv_rate(slow_mbps[k]));
    stop_collector();
  endtask

  // --------------------------------------------------------------------------
  // Slow flows into the release list
  // --------------------------------------------------------------------------
  // Each slow flow's new backlog is due at once and granted. R then stands
  // at the time base of the backlog's visibility cycle plus the first frame
  // at the flow's rate, and the post-grant event with the second frame
  // leaves the flow waiting until then.
  task automatic slow_flows_waiting();
    int unsigned log_from;
    longint accepted;
    longint unsigned release_raw;
    int unsigned flow;
    log_from = env.qm.log.size();
    for (int unsigned k = 0; k < SLOW_FLOWS; k++) begin
      env.qm.add_frame(SLOW_FIRST + k, slow_len[k]);
      env.qm.add_frame(SLOW_FIRST + k, SLOW_SECOND_LEN);
    end
    env.watchdog.expect_progress("first grants of the slow flows", 20_000);
    for (int unsigned k = 0; k < SLOW_FLOWS; k++) begin
      flow = SLOW_FIRST + k;
      wait_flow_event(flow, log_from, "new backlog of a slow flow", accepted, 20_000);
      release_raw = (time_of(accepted + longint'(N_VIS)) << (RELEASE_FRAC_W - TIME_FRAC_W)) +
          longint'(slow_len[k]) * longint'(flow_inv_rate[flow]);
      slow_due[k] = due_cycle(release_raw);
    end
    for (int unsigned k = 0; k < SLOW_FLOWS; k++) begin
      slow_back[k] = -1;
      while (slow_back[k] < 0 && env.cycle_now() < slow_due[k] + 20_000) begin
        foreach (env.qm.log[i])
          if (i >= log_from && env.qm.log[i].flow == SLOW_FIRST + k &&
              env.qm.log[i].flags[EVT_FLAG_POST_GRANT])
            slow_back[k] = env.cycle_of(env.qm.log[i].cycle) + longint'(N_VIS);
        if (slow_back[k] < 0) env.cycles(4);
      end
      nmt_tb_log::info($sformatf(
                       "slow flow %0d: post-grant event visible in cycle %0d, release due in cycle %0d",
                       SLOW_FIRST + k, slow_back[k], slow_due[k]));
    end
  endtask

  // --------------------------------------------------------------------------
  // Burst
  // --------------------------------------------------------------------------
  // Post-grant events of class 1 are held while the burst is offered, so
  // that the event port carries one unflagged event in every cycle it can
  task automatic burst();
    int unsigned log_from;
    log_from = env.qm.log.size();
    for (int unsigned flow = 0; flow < LOAD_FLOWS; flow++) env.qm.reply_held[flow] = 1'b1;
    for (int unsigned flow = 0; flow < LOAD_FLOWS; flow++)
      for (int unsigned n = 0; n < LOAD_FRAMES; n++) env.qm.add_frame(flow, LOAD_LEN);
    wait_flow_event(0, log_from, "first event of the burst", burst_first, 20_000);
    env.watchdog.expect_progress("events of the burst", 20_000);
    wait_flow_event(LOAD_FLOWS - 1, log_from, "last event of the burst", burst_last,
                    RELEASE_LIMIT);
    for (int unsigned flow = 0; flow < LOAD_FLOWS; flow++) env.qm.reply_held[flow] = 1'b0;
    foreach (env.qm.replies[i])
      if (env.qm.replies[i].due == '1) env.qm.replies[i].due = tb_cycle();
  endtask

  // Second grants of the slow flows, which follow their releases
  task automatic await_releases();
    int unsigned seen;
    longint deadline;
    deadline = env.cycle_now() + longint'(RELEASE_LIMIT);
    env.watchdog.expect_progress("releases of the slow flows", RELEASE_LIMIT + 1000);
    forever begin
      seen = 0;
      for (int unsigned k = 0; k < SLOW_FLOWS; k++) begin
        grant_rec_t list[$];
        flow_grants(SLOW_FIRST + k, list);
        if (list.size() >= 2) seen++;
      end
      if (seen == SLOW_FLOWS) return;
      if (env.cycle_now() > deadline) begin
        nmt_tb_log::error($sformatf("%0d of %0d slow flows decided after their release by cycle %0d",
                                    seen, SLOW_FLOWS, env.cycle_now()));
        return;
      end
      env.cycles(64);
      env.watchdog.progress();
    end
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  virtual task body();
    bit reached;
    reg_data_t value;

    bring_up();
    configure_all();
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 8;
    env.dma.pattern        = READY_ALWAYS;
    enable(1'b1);

    slow_flows_waiting();
    burst();
    nmt_tb_log::info($sformatf("burst of %0d events accepted from cycle %0d to %0d", LOAD_FLOWS,
                               burst_first, burst_last));
    await_releases();

    // Case reached: every slow flow waited in the release list and fell due
    // while the burst was taken
    reached = burst_first >= 0 && burst_last >= 0;
    for (int unsigned k = 0; k < SLOW_FLOWS; k++)
      if (slow_back[k] < 0 || slow_back[k] >= slow_due[k] || slow_due[k] < burst_first ||
          slow_due[k] > burst_last)
        reached = 1'b0;
    nmt_tb_log::check(reached, $sformatf(
                      "not reached: slow flows due in cycles %0d, %0d, %0d and %0d, burst taken from %0d to %0d",
                      slow_due[0], slow_due[1], slow_due[2], slow_due[3], burst_first, burst_last));

    // Decisions stop, the grants in the FIFO leave, and the counters agree
    env.watchdog.expect_progress("class-1 traffic after the releases", TAIL_CYCLES + 1000);
    env.cycles(TAIL_CYCLES);
    enable(1'b0);
    env.watchdog.expect_progress("grants after the disable", 40_000);
    env.cycles(N_VIS + N_REFILL + 256);
    expect_bound_checks(SLOW_FLOWS, "slow flows and the paced flows of class 1");
    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value), 64'(env.scoreboard.model_error_bits()),
                         "ERR_STATUS against the model");
    close_checks();
  endtask

endclass
