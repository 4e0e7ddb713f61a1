// ============================================================================
// nmt_test_sc_ties.svh : equal finish keys settled by listing time
// ============================================================================
// Each part runs in a class of its own, with the class paused while its
// backlog is set up. Flow ids run against the listing order, so that a
// choice by id would show.
class nmt_test_sc_ties extends nmt_scenario_base;

  localparam int unsigned FLOW_CLASS = 1;
  localparam int unsigned TENANT_CLASS = 2;
  localparam int unsigned PARK_CLASS = 3;
  localparam int unsigned DEFER_CLASS = 4;

  localparam int unsigned FLOW_TENANT = 11;
  localparam int unsigned EARLY_TENANT = 21;
  localparam int unsigned LATE_TENANT = 20;
  localparam int unsigned PARK_TENANT = 31;
  localparam int unsigned DEFER_TENANT = 41;

  localparam int unsigned PART_LIMIT = 20000;

  function new(nmt_tb_env env);
    super.new(env, "ties");
  endfunction

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  // Queues one frame and waits until its event is visible
  task automatic backlog(int unsigned flow, int unsigned len, string what);
    int unsigned log_from;
    longint arrival;
    log_from = env.qm.log.size();
    env.qm.add_frame(flow, len);
    wait_flow_event(flow, log_from, what, arrival);
    env.until_cycle(arrival + longint'(N_VIS) + 2);
  endtask

  // Grants of the given flows from a monitor index on, in decision order,
  // compared with the expected order once all of them have come
  task automatic expect_order(int unsigned expected[$], int unsigned from, string what);
    int unsigned seen[$];
    longint deadline;
    deadline = env.cycle_now() + longint'(PART_LIMIT);
    env.watchdog.expect_progress(what, PART_LIMIT + 100);
    forever begin
      seen.delete();
      for (int i = from; i < env.monitor.grants.size(); i++)
        foreach (expected[k])
          if (env.monitor.grants[i].flow == expected[k]) begin
            seen.push_back(env.monitor.grants[i].flow);
            break;
          end
      if (seen.size() >= expected.size()) break;
      if (env.cycle_now() > deadline) begin
        nmt_tb_log::error($sformatf("%s: %0d of %0d grants within %0d cycles", what, seen.size(),
                                    expected.size(), PART_LIMIT));
        return;
      end
      @(env.sys.cb);
    end
    foreach (expected[k])
      nmt_tb_log::check_eq(64'(seen[k]), 64'(expected[k]), $sformatf("%s: grant %0d", what, k));
    nmt_tb_log::info($sformatf("%s: order %p", what, seen));
  endtask

  // Index of the first grant of the flow at or after a monitor index
  task automatic wait_grant_of(int unsigned flow, int unsigned from, int unsigned limit,
                               string what, output int index);
    longint deadline;
    deadline = env.cycle_now() + longint'(limit);
    index = -1;
    forever begin
      for (int i = from; i < env.monitor.grants.size(); i++)
        if (env.monitor.grants[i].flow == flow) begin
          index = i;
          return;
        end
      if (env.cycle_now() > deadline) begin
        nmt_tb_log::error($sformatf("%s: no grant of flow %0d within %0d cycles", what, flow,
                                    limit));
        return;
      end
      @(env.sys.cb);
    end
  endtask

  // The part's flows granted and answered, and every tenant back to inactive
  task automatic settle(string what);
    drain(PART_LIMIT, what);
    env.cycles(N_VIS + N_REFILL + 16);
  endtask

  // --------------------------------------------------------------------------
  // Flow level: one tenant, four flows listed with equal tags
  // --------------------------------------------------------------------------
  // Flow 1100 becomes the committed head, and 1104 down to 1101 are listed
  // in that order with S = V_t and the same length, so their F keys are
  // equal and each refill takes the earliest listed.
  task automatic flow_tie();
    int unsigned from;
    int unsigned tied[4];
    tied = '{1104, 1103, 1102, 1101};
    set_pause(FLOW_CLASS, 1'b1);
    backlog(1100, 300, "flow tie head");
    foreach (tied[k]) backlog(tied[k], 700, "flow tie");
    from = env.monitor.grants.size();
    set_pause(FLOW_CLASS, 1'b0);
    expect_order('{1100, 1104, 1103, 1102, 1101}, from, "flow tie");
    settle("flow tie");
  endtask

  // --------------------------------------------------------------------------
  // Class level: two tenants with equal tags
  // --------------------------------------------------------------------------
  // Both tenants were configured at the same V_c of a class that has made
  // no decision, and their heads have one length, so S_t = V_c and the F_t
  // keys are equal. The tenant listed first wins.
  task automatic tenant_tie();
    int unsigned from;
    set_pause(TENANT_CLASS, 1'b1);
    backlog(1200, 800, "tenant tie, first");
    backlog(1201, 800, "tenant tie, second");
    from = env.monitor.grants.size();
    set_pause(TENANT_CLASS, 1'b0);
    expect_order('{1200, 1201}, from, "tenant tie");
    settle("tenant tie");
  endtask

  // --------------------------------------------------------------------------
  // Parked flow against a flow listed after the refill
  // --------------------------------------------------------------------------
  // Head 1300 and listed 1301 have S = 0. The grant of 1300 starts a refill
  // that takes 1301. Flow 1303 becomes visible during that refill (it is
  // parked) and 1302 after its outcome, both with S = V_t after the charge
  // and the same length. The refill at the grant of 1301 finds their F keys
  // equal and takes 1303, listed first, whenever it was merged.
  task automatic park_tie();
    int unsigned from;
    int head_index;
    longint decision;
    longint visible;
    int unsigned log_from;

    set_pause(PARK_CLASS, 1'b1);
    backlog(1300, 1000, "park tie head");
    backlog(1301, 1000, "park tie listed flow");
    from = env.monitor.grants.size();
    log_from = env.qm.log.size();
    set_pause(PARK_CLASS, 1'b0);
    wait_grant_of(1300, from, PART_LIMIT, "park tie head", head_index);
    if (head_index < 0) return;

    // The tenant refills until decision + N_REF, so the pause is seen before
    // any decision could take it again
    decision = decision_of(env.monitor.grants[head_index]);
    env.qm.add_frame(1303, 600);
    set_pause(PARK_CLASS, 1'b1);
    wait_flow_event(1303, log_from, "parked flow", visible);
    visible += longint'(N_VIS);
    nmt_tb_log::check(visible > decision && visible < decision + longint'(N_REFILL), $sformatf(
                      "park tie: flow 1303 visible in %0d, outside the refill from %0d", visible,
                      decision));
    env.until_cycle(decision + longint'(N_REFILL) + 2);
    backlog(1302, 600, "flow listed after the outcome");
    set_pause(PARK_CLASS, 1'b0);
    expect_order('{1300, 1301, 1303, 1302}, from, "park tie");
    settle("park tie");
  endtask

  // --------------------------------------------------------------------------
  // Flow left listed by a deferral
  // --------------------------------------------------------------------------
  // First 1402 and 1401 take one 9,000-byte frame each from S = 0, so both
  // end with F = 9,000 and V_t near 6,000. Then head 1400 (64 bytes) and
  // 1402 and 1401 (500 bytes) arrive in that order. 1402 and 1401 have S =
  // 9,000 and equal F keys, beyond V_t, so the grant of 1400 is deferred.
  // Both keep their listing times, so the refill at 1400's post-grant EMPTY
  // clamps to 9,000 and takes 1402, still the earlier listed.
  task automatic defer_tie();
    int unsigned from;
    set_pause(DEFER_CLASS, 1'b1);
    backlog(1402, 9000, "deferral tie, first pass");
    backlog(1401, 9000, "deferral tie, first pass");
    from = env.monitor.grants.size();
    set_pause(DEFER_CLASS, 1'b0);
    expect_order('{1402, 1401}, from, "deferral tie, first pass");
    set_pause(DEFER_CLASS, 1'b1);
    settle("deferral tie, first pass");

    backlog(1400, LEN_MIN, "deferral tie head");
    backlog(1402, 500, "deferral tie");
    backlog(1401, 500, "deferral tie");
    from = env.monitor.grants.size();
    set_pause(DEFER_CLASS, 1'b0);
    expect_order('{1400, 1402, 1401}, from, "deferral tie");
    settle("deferral tie");
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  virtual task body();
    int unsigned one[$];
    bring_up();
    one = '{INV_WEIGHT_ONE};
    setup_tenant(FLOW_TENANT, FLOW_CLASS, INV_WEIGHT_ONE, '{1100, 1101, 1102, 1103, 1104}, '{
                 INV_WEIGHT_ONE, INV_WEIGHT_ONE, INV_WEIGHT_ONE, INV_WEIGHT_ONE, INV_WEIGHT_ONE});
    set_class_sigma(TENANT_CLASS, scenario_sigma(2 * scenario_weight(INV_WEIGHT_ONE)));
    setup_tenant(EARLY_TENANT, TENANT_CLASS, INV_WEIGHT_ONE, '{1200}, one);
    setup_tenant(LATE_TENANT, TENANT_CLASS, INV_WEIGHT_ONE, '{1201}, one);
    setup_tenant(PARK_TENANT, PARK_CLASS, INV_WEIGHT_ONE, '{1300, 1301, 1302, 1303}, '{
                 INV_WEIGHT_ONE, INV_WEIGHT_ONE, INV_WEIGHT_ONE, INV_WEIGHT_ONE});
    setup_tenant(DEFER_TENANT, DEFER_CLASS, INV_WEIGHT_ONE, '{1400, 1401, 1402}, '{
                 INV_WEIGHT_ONE, INV_WEIGHT_ONE, INV_WEIGHT_ONE});
    collect(0);
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 8;
    env.dma.pattern = READY_ALWAYS;
    enable(1'b1);

    flow_tie();
    tenant_tie();
    park_tie();
    defer_tie();
    close_checks(1'b1);
  endtask

endclass
