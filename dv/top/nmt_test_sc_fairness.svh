// ============================================================================
// nmt_test_sc_fairness.svh : fluid share at the weight limit
// ============================================================================
class nmt_test_sc_fairness extends nmt_scenario_base;

  localparam int unsigned TENANT = 7;
  localparam int unsigned CLASS_ID = 2;
  localparam int unsigned FLOW_BASE = 1024;
  localparam int unsigned TENANT_FLOWS = 1024;
  localparam int unsigned INV_WEIGHT_LIMIT = 29_826_161;
  localparam int unsigned FRAMES_PER_FLOW = 4;

  // Grants before the late flow's first event, and grants checked after its
  // first grant. The fluid checker bounds its wait, and the grant limit only
  // ends a run in which that check has already failed.
  localparam int unsigned JOIN_AFTER = 64;
  localparam int unsigned GRANTS_AFTER_LATE = 200;
  localparam int unsigned GRANT_LIMIT = 4000;

  function new(nmt_tb_env env);
    super.new(env, "fairness");
  endfunction

  virtual task body();
    int unsigned early[$];
    int unsigned flows[$];
    int unsigned flow_inv[$];
    int unsigned late_flow;
    int unsigned late_grants;
    int unsigned after_join;
    int unsigned tail;
    int unsigned log_from;
    longint late_visible;
    longint arrival;
    longint deadline;
    bit joined;
    bit ok;
    grant_rec_t grant;

    bring_up();

    // One tenant of 1,024 flows at the largest legal inverse weight, the
    // tenant sigma at the rule's limit for all of them
    for (int unsigned f = 0; f < TENANT_FLOWS; f++) begin
      flows.push_back(FLOW_BASE + f);
      flow_inv.push_back(INV_WEIGHT_LIMIT);
    end
    late_flow = FLOW_BASE + env.rng.below(TENANT_FLOWS);
    start_collector();
    setup_tenant(TENANT, CLASS_ID, INV_WEIGHT_ONE, flows, flow_inv);
    stop_collector();
    foreach (flows[i]) if (flows[i] != late_flow) early.push_back(flows[i]);

    // Every early flow is visible before the first decision, so that the
    // fluid and the block start from the same backlog
    env.watchdog.expect_progress("early backlog", 20000);
    foreach (early[i]) frames(early[i], FRAMES_PER_FLOW, LEN_MIN, LEN_MAX);
    wait_accepted(early.size(), "early backlog", early.size() * 400);
    env.cycles(N_VIS + 40);
    fluid_start(early);
    nmt_tb_log::check(nmt_fluid_flow(late_flow, TENANT, INV_WEIGHT_LIMIT) == 0,
                      "fluid checker refused the late flow");
    enable(1'b1);

    // Grants in decision order. The late flow joins the fluid at the
    // visibility cycle of its first event, ahead of the first grant decided
    // from then on.
    late_grants  = 0;
    after_join   = 0;
    tail         = 0;
    late_visible = -1;
    joined       = 1'b0;
    log_from     = 0;
    for (int unsigned n = 0; late_grants == 0 || tail < GRANTS_AFTER_LATE; n++) begin
      env.watchdog.expect_progress("fairness grants", 6000);
      if (n == JOIN_AFTER) begin
        log_from = env.qm.log.size();
        env.qm.add_frame(late_flow, LEN_MAX);
        env.qm.add_frame(late_flow, env.rng.range(LEN_MIN, LEN_MAX));
        env.qm.add_frame(late_flow, env.rng.range(LEN_MIN, LEN_MAX));
      end
      deadline = env.cycle_now() + 4000;
      while (grant_cursor >= env.monitor.grants.size() && env.cycle_now() < deadline)
        @(env.sys.cb);
      if (n >= JOIN_AFTER && late_visible < 0) begin
        arrival = accepted_from_log(late_flow, log_from);
        if (arrival >= 0) late_visible = arrival + longint'(N_VIS);
      end
      if (grant_cursor < env.monitor.grants.size() && !joined && late_visible >= 0 &&
          decision_of(env.monitor.grants[grant_cursor]) >= late_visible) begin
        void'(nmt_fluid_backlog(late_flow, 1));
        joined = 1'b1;
        nmt_tb_log::info($sformatf("late flow %0d visible in cycle %0d, after %0d grants",
                                   late_flow, late_visible, n));
      end
      next_grant(grant, 100, "fairness", ok);
      if (!ok) break;
      if (joined) after_join++;
      if (late_grants != 0) tail++;
      if (grant.flow == late_flow) begin
        late_grants++;
        nmt_tb_log::info($sformatf("late flow granted %0d grants after it joined", after_join));
      end
      if (after_join > GRANT_LIMIT) begin
        nmt_tb_log::error($sformatf("late flow granted %0d times in %0d grants after it joined",
                                    late_grants, GRANT_LIMIT));
        break;
      end
    end
    nmt_tb_log::check(joined, "late flow never joined");

    enable(1'b0);
    env.cycles(N_VIS + 100);
    fluid_finish();
    close_checks();
  endtask

  // Acceptance cycle of the first event of the flow at or after a log index
  function longint accepted_from_log(int unsigned flow, int unsigned from);
    for (int i = from; i < env.qm.log.size(); i++)
      if (env.qm.log[i].flow == flow) return env.cycle_of(env.qm.log[i].cycle);
    return -1;
  endfunction

endclass
