// ============================================================================
// nmt_test_refill_restart.svh : decision after a restarted refill
// ============================================================================

// ----------------------------------------------------------------------------
// test-top-refill-restart
// ----------------------------------------------------------------------------
// A heavy tenant with one flow defers at each grant. Its post-grant event
// reports EMPTY, so the refill that starts there has no head, and a new
// backlog of the flow lists the flow during that refill. The outcome then
// restarts the refill, and the outcome of the restart lists the tenant, which
// the next decision of its class must see. Its small inverse weight makes it
// the choice of that decision whenever it is eligible. Rival tenants with late
// post-grant events and bursts of new backlogs keep the class and the event
// path busy around the restart.
//
// The flow is not paced. A paced flow would reach its tenant by a release,
// and when the decisions of the class are held past the restart, the decision
// after that release is the tenant's own and misses the release bound
// (Normanton-TM Known Issues, release bound).
class nmt_test_refill_restart extends nmt_scenario_base;

  localparam int unsigned CLS = 7;
  localparam int unsigned TENANT = 36;
  localparam int unsigned FLOW = 3011;
  localparam int unsigned TENANT_INV = INV_WEIGHT_ONE / 64;

  localparam int unsigned RIVAL_FIRST = 54;
  localparam int unsigned RIVALS = 10;
  localparam int unsigned RIVALS_ALONE = 5;
  localparam int unsigned RIVAL_FLOW_FIRST = 1600;
  localparam int unsigned RivalInv[3] = '{INV_WEIGHT_ONE / 2, INV_WEIGHT_ONE, INV_WEIGHT_ONE * 2};

  localparam int unsigned CHURN_FIRST = 40;
  localparam int unsigned CHURN_TENANTS = 8;
  localparam int unsigned CHURN_FLOWS = 32;
  localparam int unsigned CHURN_FLOW_FIRST = 2000;
  localparam int unsigned CHURN_INV = INV_WEIGHT_ONE / 4;

  localparam int unsigned RUN_CYCLES = 200_000;
  localparam int unsigned MIN_CASES = 8;

  // Cycles from the restarted refill's outcome to the class decision that
  // must see it
  localparam longint DECISION_WINDOW = longint'(N_REFILL);

  // Post-grant event of the heavy flow after its grant transfer, and its new
  // backlog after the EMPTY event
  localparam int unsigned REPLY_LATE_MAX = 300;
  localparam int unsigned BACKLOG_AFTER_MAX = 40;

  typedef struct {
    longint empty_visible;
    longint event_visible;
  } round_t;

  bit              traffic_on;
  bit              driver_done;
  round_t          rounds[$];
  int unsigned     churn_flows[$];
  int unsigned     rival_flows[$];

  function new(nmt_tb_env env);
    super.new(env, "refill_restart");
  endfunction

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------
  task automatic configure();
    longint unsigned sum;
    int unsigned flows[$];
    int unsigned inv[$];
    int unsigned flow;

    sum = scenario_weight(TENANT_INV) + longint'(CHURN_TENANTS) * scenario_weight(CHURN_INV);
    for (int unsigned r = 0; r < RIVALS; r++) sum += scenario_weight(RivalInv[r % 3]);
    set_class_sigma(CLS, scenario_sigma(sum));
    start_collector();

    setup_tenant(TENANT, CLS, TENANT_INV, '{FLOW}, '{INV_WEIGHT_ONE});

    // Rivals, the first ones with one flow so that each of their grants defers
    flow = RIVAL_FLOW_FIRST;
    for (int unsigned r = 0; r < RIVALS; r++) begin
      flows.delete();
      inv.delete();
      for (int unsigned k = 0; k < ((r < RIVALS_ALONE) ? 1 : 2 + r % 2); k++) begin
        flows.push_back(flow);
        inv.push_back(RivalInv[env.rng.below(3)]);
        rival_flows.push_back(flow);
        flow++;
      end
      setup_tenant(RIVAL_FIRST + r, CLS, RivalInv[r % 3], flows, inv);
    end

    // Tenants whose flows go idle after each frame
    flow = CHURN_FLOW_FIRST;
    for (int unsigned t = 0; t < CHURN_TENANTS; t++) begin
      flows.delete();
      inv.delete();
      for (int unsigned k = 0; k < CHURN_FLOWS; k++) begin
        flows.push_back(flow);
        inv.push_back(INV_WEIGHT_ONE);
        churn_flows.push_back(flow);
        flow++;
      end
      setup_tenant(CHURN_FIRST + t, CLS, CHURN_INV, flows, inv);
    end
    stop_collector();
  endtask

  // --------------------------------------------------------------------------
  // Traffic
  // --------------------------------------------------------------------------
  // Rival flows stay backlogged
  task automatic rivals();
    while (traffic_on) begin
      env.cycles(16);
      foreach (rival_flows[k])
        if (!env.qm.frames.exists(rival_flows[k]) || env.qm.frames[rival_flows[k]].size() < 2)
          frames(rival_flows[k], 2, LEN_MIN, 1500);
    end
  endtask

  // Single frames for idle churn flows, a few at random and the rest in
  // bursts, each frame a new backlog and an EMPTY post-grant event
  task automatic churn();
    longint next_burst;
    int unsigned size;
    int unsigned flow;
    next_burst = env.cycle_now() + longint'(env.rng.range(500, 2000));
    while (traffic_on) begin
      @(env.sys.cb);
      if (env.cycle_now() >= next_burst) begin
        size = env.rng.range(8, 40);
        for (int unsigned k = 0; k < size; k++) begin
          flow = churn_flows[env.rng.below(churn_flows.size())];
          if (env.qm.is_idle(flow)) env.qm.add_frame(flow, env.rng.range(LEN_MIN, 512));
        end
        next_burst = env.cycle_now() + longint'(env.rng.range(2000, 5000));
      end else if (env.rng.below(1000) < 2) begin
        flow = churn_flows[env.rng.below(churn_flows.size())];
        if (env.qm.is_idle(flow)) env.qm.add_frame(flow, env.rng.range(LEN_MIN, 512));
      end
    end
  endtask

  // Index of the owed post-grant event of a flow, -1 when none
  function int reply_index(int unsigned flow);
    foreach (env.qm.replies[i]) if (env.qm.replies[i].flow == flow) return i;
    return -1;
  endfunction

  // Waits for the next accepted event of the flow of the given kind from a
  // log position, and returns its visibility cycle
  task automatic next_event(bit post_grant, inout int unsigned at, output longint visible);
    visible = -1;
    forever begin
      for (int unsigned i = at; i < env.qm.log.size(); i++)
        if (env.qm.log[i].flow == FLOW && env.qm.log[i].flags[EVT_FLAG_POST_GRANT] == post_grant)
        begin
          at = i + 1;
          visible = env.cycle_of(env.qm.log[i].cycle) + longint'(N_VIS);
          return;
        end
      at = env.qm.log.size();
      @(env.sys.cb);
    end
  endtask

  // Rounds of the heavy tenant. Its post-grant event is held for a random
  // time and reports EMPTY, and the next frame follows it within the refill
  // that it starts.
  task automatic heavy_rounds(int unsigned log_at);
    grant_rec_t grant;
    round_t round;
    int unsigned grant_at;
    int reply;
    bit found;

    env.qm.reply_held[FLOW] = 1'b1;
    env.qm.add_frame(FLOW, env.rng.range(LEN_MIN, 256));
    grant_at = 0;
    while (traffic_on) begin
      found = 1'b0;
      while (!found) begin
        while (!found && grant_at < env.monitor.grants.size()) begin
          grant = env.monitor.grants[grant_at];
          grant_at++;
          found = grant.flow == FLOW;
        end
        if (!found) @(env.sys.cb);
      end
      reply = reply_index(FLOW);
      while (reply < 0) begin
        @(env.sys.cb);
        reply = reply_index(FLOW);
      end

      env.qm.replies[reply].due = tb_cycle() + longint'(env.rng.range(0, REPLY_LATE_MAX));
      next_event(1'b1, log_at, round.empty_visible);
      env.cycles(env.rng.range(0, BACKLOG_AFTER_MAX));
      env.qm.add_frame(FLOW, env.rng.range(LEN_MIN, 256));
      next_event(1'b0, log_at, round.event_visible);
      rounds.push_back(round);
      env.watchdog.progress();
    end

    // Last frame answered without a hold
    env.qm.reply_held[FLOW] = 1'b0;
    forever begin
      reply = reply_index(FLOW);
      if (reply >= 0) begin
        env.qm.replies[reply].due = tb_cycle();
        break;
      end
      if (env.qm.is_idle(FLOW)) break;
      @(env.sys.cb);
    end
    driver_done = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Reach
  // --------------------------------------------------------------------------
  function bit class_flow(int unsigned flow);
    return flow_tenant.exists(flow) && flow != FLOW && tenant_class[flow_tenant[flow]] == CLS;
  endfunction

  // Restarts from the rounds, each with the class decisions on either side
  // of the restarted refill's outcome and the post-grant events of other
  // tenants of the class visible in the refill that ended in the restart
  function int unsigned reach();
    longint decisions[$];
    int unsigned tenants[$];
    longint rival_posts[$];
    longint restart;
    longint outcome;
    longint previous;
    longint first;
    int unsigned who;
    int unsigned rival;
    int unsigned restarts;
    int unsigned cases;
    int unsigned heavy_first;

    foreach (env.monitor.grants[i])
      if (env.monitor.grants[i].cls == CLS) begin
        decisions.push_back(decision_of(env.monitor.grants[i]));
        tenants.push_back(flow_tenant.exists(env.monitor.grants[i].flow) ?
                              flow_tenant[env.monitor.grants[i].flow] : '1);
      end
    foreach (env.qm.log[i])
      if (env.qm.log[i].flags[EVT_FLAG_POST_GRANT] && class_flow(env.qm.log[i].flow))
        rival_posts.push_back(env.cycle_of(env.qm.log[i].cycle) + longint'(N_VIS));

    restarts    = 0;
    cases       = 0;
    heavy_first = 0;
    foreach (rounds[r]) begin
      if (rounds[r].event_visible >= rounds[r].empty_visible + longint'(N_REFILL)) continue;
      restarts++;
      restart = rounds[r].empty_visible + longint'(N_REFILL);
      outcome = restart + longint'(N_REFILL);
      previous = -1;
      first    = -1;
      who      = '1;
      foreach (decisions[k])
        if (decisions[k] < outcome) begin
          previous = decisions[k];
        end else begin
          first = decisions[k];
          who   = tenants[k];
          break;
        end
      rival = 0;
      foreach (rival_posts[k])
        if (rival_posts[k] >= rounds[r].empty_visible && rival_posts[k] <= restart) rival++;
      if (first >= 0 && first - outcome < DECISION_WINDOW && rival != 0) begin
        cases++;
        if (who == TENANT) heavy_first++;
      end
      nmt_tb_log::info($sformatf(
                       "restart: EMPTY visible %0d, new backlog %0d, restart %0d, outcome %0d, class decisions %0d before and %0d after it (tenant %0d), %0d rival post-grant events in the refill",
                       rounds[r].empty_visible, rounds[r].event_visible, restart, outcome,
                       (previous < 0) ? previous : outcome - previous,
                       (first < 0) ? first : first - outcome, int'(who), rival));
    end
    nmt_tb_log::info($sformatf(
                     "%0d rounds, %0d refill restarts, %0d with a class decision less than %0d cycles after the outcome and a rival post-grant event in the refill before the restart, %0d of those decisions taking tenant %0d",
                     rounds.size(), restarts, cases, DECISION_WINDOW, heavy_first, TENANT));
    return cases;
  endfunction

  // --------------------------------------------------------------------------
  // Body
  // --------------------------------------------------------------------------
  virtual task body();
    int unsigned cases;
    int unsigned log_at;

    bring_up();
    configure();
    env.qm.reply_delay_min   = 40;
    env.qm.reply_delay_max   = 400;
    env.qm.unflagged_percent = 60;
    env.dma.pattern          = READY_ALWAYS;
    foreach (rival_flows[k]) frames(rival_flows[k], 2, LEN_MIN, 1500);
    log_at = env.qm.log.size();
    traffic_on  = 1'b1;
    driver_done = 1'b0;
    fork
      rivals();
      churn();
      heavy_rounds(log_at);
    join_none
    enable(1'b1);
    env.watchdog.expect_progress("restarted refills in a busy class", 20_000);
    env.cycles(RUN_CYCLES);
    traffic_on = 1'b0;
    env.watchdog.expect_progress("last round of the heavy tenant", 20_000);
    while (!driver_done) @(env.sys.cb);
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 8;
    drain(400_000, "restarted refills in a busy class");

    cases = reach();
    nmt_tb_log::check(cases >= MIN_CASES, $sformatf(
                      "a class decision less than %0d cycles after a restarted refill's outcome only %0d times",
                      DECISION_WINDOW, cases));
    close_checks(1'b1);
  endtask

endclass
