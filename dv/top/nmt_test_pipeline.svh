// ============================================================================
// nmt_test_pipeline.svh : inputs meeting overlapped decisions
// ============================================================================

// ----------------------------------------------------------------------------
// test-top-defer-paced
// ----------------------------------------------------------------------------
// A tenant whose only flow is granted defers until the post-grant event,
// which the queue manager sends 150 to 250 cycles late. A paced flow of
// another tenant in the same class is released during those deferrals, and
// the model bounds the decision after each release. The deferred tenant must
// hold no decision, so the paced flow keeps its release bound.
class nmt_test_defer_paced extends nmt_pace_base;

  localparam int unsigned CLS = 0;
  localparam int unsigned DEFERRED = 3;
  localparam int unsigned PACED = 4;
  localparam int unsigned RIVAL = 5;
  localparam int unsigned DEFERRED_FLOW = 300;
  localparam int unsigned PACED_FLOW = 400;
  localparam int unsigned RIVAL_FLOWS[2] = '{500, 501};
  localparam int unsigned RUN_CYCLES = 12_000;
  localparam int unsigned MIN_INSIDE = 4;

  bit traffic_on;

  function new(nmt_tb_env env);
    super.new(env, "defer_paced");
  endfunction

  // Keeps each flow at two frames or more
  task automatic top_up();
    while (traffic_on) begin
      env.cycles(16);
      foreach (flow_tenant[flow])
        if (!env.qm.frames.exists(flow) || env.qm.frames[flow].size() < 2)
          case (flow_tenant[flow])
            DEFERRED: frames(flow, 2, LEN_MAX - 1000, LEN_MAX);
            PACED:    frames(flow, 2, 1400, 1500);
            default:  frames(flow, 2, 256, 1024);
          endcase
    end
  endtask

  virtual task body();
    longint bounded_before;
    longint decision;
    longint window_start[$];
    longint window_end[$];
    longint reply;
    int unsigned during;
    int unsigned paced;

    bring_up();
    set_class_sigma(CLS, scenario_sigma(3 * scenario_weight(INV_WEIGHT_ONE)));
    setup_tenant(DEFERRED, CLS, INV_WEIGHT_ONE, '{DEFERRED_FLOW}, '{INV_WEIGHT_ONE});
    cfg_tenant(PACED, CLS, INV_WEIGHT_ONE, scenario_sigma(scenario_weight(INV_WEIGHT_ONE)));
    add_paced_flow(PACED_FLOW, PACED, INV_WEIGHT_ONE, pace_inv_rate(10_000.0));
    setup_tenant(RIVAL, CLS, INV_WEIGHT_ONE, '{RIVAL_FLOWS[0], RIVAL_FLOWS[1]}, '{INV_WEIGHT_ONE,
                 INV_WEIGHT_ONE});
    collect();
    bounded_before = env.scoreboard.bound_checked();

    env.qm.reply_delay_min = 150;
    env.qm.reply_delay_max = 250;
    env.dma.pattern        = READY_ALWAYS;
    traffic_on             = 1'b1;
    fork
      top_up();
    join_none
    enable(1'b1);
    env.watchdog.expect_progress("deferred tenant beside a paced flow", 8000);
    env.cycles(RUN_CYCLES);
    traffic_on = 1'b0;
    env.cycles(32);
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 8;
    drain(60_000, "deferred tenant beside a paced flow");

    // Deferral windows of the deferred tenant, from its decision to the
    // visibility of its post-grant event
    foreach (env.monitor.grants[i])
      if (env.monitor.grants[i].flow == DEFERRED_FLOW) begin
        reply = reply_of(env.monitor.grants[i]);
        if (reply < 0) continue;
        window_start.push_back(decision_of(env.monitor.grants[i]));
        window_end.push_back(reply + longint'(N_VIS));
      end
    during = 0;
    paced  = 0;
    foreach (env.monitor.grants[i])
      if (env.monitor.grants[i].flow == PACED_FLOW) begin
        paced++;
        decision = decision_of(env.monitor.grants[i]);
        foreach (window_start[w])
          if (decision > window_start[w] && decision < window_end[w]) begin
            during++;
            break;
          end
      end
    nmt_tb_log::check(during >= MIN_INSIDE, $sformatf(
                      "paced flow decided during a deferral only %0d times (%0d grants)", during,
                      paced));
    nmt_tb_log::check(env.scoreboard.bound_checked() - bounded_before >= longint'(MIN_INSIDE),
                      $sformatf("only %0d decisions checked against the release bound",
                                env.scoreboard.bound_checked() - bounded_before));
    nmt_tb_log::info($sformatf(
                     "%0d deferrals, %0d paced grants, %0d of them during a deferral, %0d decisions bounded, %0d late",
                     window_start.size(), paced, during,
                     env.scoreboard.bound_checked() - bounded_before,
                     env.scoreboard.bound_late()));
    close_checks(1'b1);
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-refill-exact and test-top-meet-cycle
// ----------------------------------------------------------------------------
// One busy class: 24 tenants of two flows at mixed weights and one heavy
// tenant of four equal flows with 128-byte frames, which wins every decision
// it can take part in. When its choice is made at once, its refill outcome
// lists it exactly N_REF cycles after its grant, and a decision of that cycle
// that follows the class's previous decision by one or two cycles must take
// it. With paced flows added (meet-cycle), releases, refill outcomes and
// events also become visible in the cycle of a decision. The model counts
// both cases from the design's decision cycles, and each test fails unless
// its case occurs often enough.
class nmt_test_pipeline_meet extends nmt_pace_base;

  localparam int unsigned CLS = 1;
  localparam int unsigned TENANTS_BUSY = 24;
  localparam int unsigned HEAVY = 40;
  localparam int unsigned PACED_TENANTS = 3;
  localparam int unsigned RUN_CYCLES = 8_000;
  localparam int unsigned QUEUE_LIMIT = 2;
  localparam int unsigned MIN_MEETS = 8;
  localparam int unsigned BusyInv[3] = '{INV_WEIGHT_ONE / 2, INV_WEIGHT_ONE, INV_WEIGHT_ONE * 2};

  bit          with_pacing;
  bit          traffic_on;
  int unsigned flows_in_use[$];
  int unsigned heavy_flows[$];

  function new(nmt_tb_env env, string name, bit with_pacing);
    super.new(env, name);
    this.with_pacing = with_pacing;
  endfunction

  task automatic configure();
    longint unsigned sum;
    int unsigned flow;
    int unsigned inv;
    int unsigned first_inv;

    sum = TENANTS_BUSY * scenario_weight(BusyInv[0]) + scenario_weight(INV_WEIGHT_ONE / 16);
    if (with_pacing) sum += PACED_TENANTS * scenario_weight(INV_WEIGHT_ONE);
    set_class_sigma(CLS, scenario_sigma(sum));
    start_collector();
    flow = 1000;
    for (int unsigned t = 0; t < TENANTS_BUSY; t++) begin
      first_inv = BusyInv[env.rng.below(3)];
      inv = BusyInv[env.rng.below(3)];
      setup_tenant(t, CLS, BusyInv[env.rng.below(3)], '{flow, flow + 1}, '{first_inv, inv});
      flows_in_use.push_back(flow);
      flows_in_use.push_back(flow + 1);
      flow += 2;
    end
    heavy_flows = '{2000, 2001, 2002, 2003};
    setup_tenant(HEAVY, CLS, INV_WEIGHT_ONE / 16, heavy_flows, '{INV_WEIGHT_ONE, INV_WEIGHT_ONE,
                 INV_WEIGHT_ONE, INV_WEIGHT_ONE});
    if (with_pacing)
      for (int unsigned p = 0; p < PACED_TENANTS; p++) begin
        cfg_tenant(50 + p, CLS, INV_WEIGHT_ONE, scenario_sigma(2 * scenario_weight(INV_WEIGHT_ONE)));
        for (int unsigned k = 0; k < 2; k++) begin
          add_paced_flow(3000 + 2 * p + k, 50 + p, INV_WEIGHT_ONE, pace_inv_rate(10_000.0));
          flows_in_use.push_back(3000 + 2 * p + k);
        end
      end
    stop_collector();
  endtask

  // Busy and paced flows at random, the heavy flows always backlogged
  task automatic arrivals();
    int unsigned flow;
    while (traffic_on) begin
      @(env.sys.cb);
      foreach (heavy_flows[k])
        if (!env.qm.frames.exists(heavy_flows[k]) || env.qm.frames[heavy_flows[k]].size() < 2)
          env.qm.add_frame(heavy_flows[k], 128);
      if (!env.rng.chance(70)) continue;
      flow = flows_in_use[env.rng.below(flows_in_use.size())];
      if (env.qm.frames.exists(flow) && env.qm.frames[flow].size() >= QUEUE_LIMIT) continue;
      env.qm.add_frame(flow, (flow >= 3000) ? env.rng.range(LEN_MIN, 512) :
                                              env.rng.range(LEN_MIN, 2048));
    end
  endtask

  virtual task body();
    longint decision;
    longint last_heavy;
    int unsigned exact;
    longint meets_all;
    longint meets_outcome;

    bring_up();
    configure();
    env.qm.reply_delay_min   = 1;
    env.qm.reply_delay_max   = 3;
    env.qm.unflagged_percent = 40;
    env.dma.pattern          = READY_ALWAYS;
    traffic_on               = 1'b1;
    fork
      arrivals();
    join_none
    enable(1'b1);
    env.watchdog.expect_progress("busy class", 8000);
    env.cycles(RUN_CYCLES);
    traffic_on = 1'b0;
    env.cycles(4);
    drain(60_000, "busy class");

    exact      = 0;
    last_heavy = -1;
    foreach (env.monitor.grants[i])
      if (flow_tenant[env.monitor.grants[i].flow] == HEAVY) begin
        decision = decision_of(env.monitor.grants[i]);
        if (last_heavy >= 0 && decision == last_heavy + longint'(N_REFILL)) exact++;
        last_heavy = decision;
      end
    meets_all     = env.scoreboard.meets(0);
    meets_outcome = env.scoreboard.meets(1);
    nmt_tb_log::info($sformatf(
                     "%0d grants, heavy tenant granted N_REF cycles after its last grant %0d times, model: %0d decisions with an event, an outcome and a release in their cycle, %0d taking a tenant listed in their cycle right after the class's last decision",
                     grants_seen(), exact, meets_all, meets_outcome));
    if (with_pacing)
      nmt_tb_log::check(meets_all >= longint'(MIN_MEETS), $sformatf(
                        "an event, a refill outcome and a release met a decision only %0d times",
                        meets_all));
    else
      nmt_tb_log::check(meets_outcome >= longint'(MIN_MEETS), $sformatf(
                        "a decision one or two cycles after the last took a tenant listed in its cycle only %0d times",
                        meets_outcome));
    close_checks(1'b1);
  endtask

endclass
