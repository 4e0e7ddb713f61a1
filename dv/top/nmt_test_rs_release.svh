// ============================================================================
// nmt_test_rs_release.svh : release list after a one-cycle reset
// ============================================================================
class nmt_test_rs_release extends nmt_rs_base;

  // Cycles run before the reset, so that the cycle count at the reset lies
  // far beyond the walk and the traffic after it
  localparam int unsigned IDLE_CYCLES = 6000;

  // Paced flow at 10 Gb/s (0.8 ns per byte, UQ10.22) and an unpaced rival,
  // each in its own tenant of class 0
  localparam int unsigned PACED_INV_RATE = 32'd3_355_443;
  localparam int unsigned PACED_TENANT = 1;
  localparam int unsigned RIVAL_TENANT = 2;
  localparam int unsigned PACED_FLOW = 40;
  localparam int unsigned RIVAL_FLOW = 48;

  // Cycles from the paced flow's event to the rival's frame, well past the
  // paced flow's release and the decision after it
  localparam int unsigned RIVAL_GAP = 300;
  localparam int unsigned GRANT_LIMIT = 4000;

  function new(nmt_tb_env env);
    super.new(env, "reset_short_release");
  endfunction

  // A new backlog of a paced flow sets its release time to the time base,
  // whose fraction puts it just ahead of the whole ns, so the flow passes
  // through the release list on its first frame. The rival's frame comes
  // after that release is visible, and its longer frame ranks behind.
  virtual task body();
    longint low;
    longint high;
    longint accepted;
    int paced_index;
    int rival_index;
    int unsigned from;

    bring_up();
    env.watchdog.expect_progress("idle before the one-cycle reset", IDLE_CYCLES + 200);
    env.cycles(IDLE_CYCLES);
    nmt_tb_log::info($sformatf("one-cycle reset in cycle %0d", env.cycle_now()));

    // Reset
    env.watchdog.expect_progress("reset and walk", WALK_LIMIT + 2000);
    env.reset(1);
    poll_walk(low, high);
    forget_configuration();

    // Configuration
    set_class_sigma(0, scenario_sigma(2 * scenario_weight(INV_WEIGHT_ONE)));
    cfg_tenant(PACED_TENANT, 0, INV_WEIGHT_ONE, scenario_sigma(scenario_weight(INV_WEIGHT_ONE)));
    add_paced_flow(PACED_FLOW, PACED_TENANT, PACED_INV_RATE);
    setup_tenant(RIVAL_TENANT, 0, INV_WEIGHT_ONE, '{RIVAL_FLOW}, '{INV_WEIGHT_ONE});
    collect(0);
    enable(1'b1);

    // Paced flow first, then the rival
    env.watchdog.expect_progress("paced flow and rival", 2 * GRANT_LIMIT);
    from = env.monitor.grants.size();
    env.qm.add_frame(PACED_FLOW, LEN_MIN);
    wait_event_of(PACED_FLOW, 0, 1'b0, GRANT_LIMIT, "paced flow", accepted);
    nmt_tb_log::info($sformatf("paced flow %0d: event accepted in cycle %0d", PACED_FLOW,
                               accepted));
    env.until_cycle(accepted + longint'(RIVAL_GAP));
    env.qm.add_frame(RIVAL_FLOW, LEN_MAX);
    wait_grant_of(RIVAL_FLOW, from, GRANT_LIMIT, "rival flow", rival_index);

    // The paced flow's release leaves the list in its due cycle after the
    // reset, not at the cycle count before it
    paced_index = -1;
    for (int i = from; i < env.monitor.grants.size(); i++)
      if (env.monitor.grants[i].flow == PACED_FLOW && paced_index < 0) paced_index = i;
    nmt_tb_log::check(paced_index >= 0 && (rival_index < 0 || paced_index < rival_index),
                      $sformatf("paced flow %0d granted before rival flow %0d", PACED_FLOW,
                                RIVAL_FLOW));
    if (paced_index >= 0 && rival_index >= 0)
      nmt_tb_log::info($sformatf("paced flow decided in cycle %0d, rival in cycle %0d",
                                 decision_of(env.monitor.grants[paced_index]),
                                 decision_of(env.monitor.grants[rival_index])));

    drain(20_000, "both flows");
    close_checks(1'b1);
  endtask

endclass
