// ============================================================================
// nmt_test_alarm_move.svh : starvation alarm of a class entered by a class change
// ============================================================================
class nmt_test_alarm_move extends nmt_cmd_test_base;

  localparam int unsigned LIMIT = 1500;
  localparam int unsigned PAUSE_HOLD = 300;

  // Classes of the test: the movers start in SOURCE, paused for the whole
  // test, so that they stay listed with their committed heads until moved
  localparam int unsigned SOURCE = 5;
  localparam int unsigned PAUSED_TARGET = 6;
  localparam int unsigned OPEN_TARGET = 7;

  function new(nmt_tb_env env);
    super.new(env, "alarm_move");
  endfunction

  // The alarm must read clear before the due cycle and set from it on
  task automatic expect_alarm(int unsigned cls, longint due, string what);
    longint clear_seen;
    longint set_seen;
    env.until_cycle(due - 40);
    watch_alarm(cls, due + 200, clear_seen, set_seen);
    nmt_tb_log::check(set_seen >= 0, {what, ": alarm rose"});
    nmt_tb_log::check(clear_seen < due && due <= set_seen, $sformatf(
                      "%s: alarm due in cycle %0d, read clear in %0d and set in %0d", what, due,
                      clear_seen, set_seen));
    nmt_tb_log::info($sformatf("%s: alarm due in cycle %0d, read clear in %0d and set in %0d",
                               what, due, clear_seen, set_seen));
  endtask

  task automatic expect_status(int unsigned cls, reg_data_t expected, string what);
    reg_data_t value;
    env.master.read_ok(class_reg(cls, CLASS_STATUS), value);
    nmt_tb_log::check_eq(64'(value), 64'(expected), $sformatf("%s: CLASS_STATUS[%0d]", what, cls));
  endtask

  // Class change of a listed tenant, returning its effect cycle
  task automatic change_class(int unsigned tenant, int unsigned cls, int unsigned sigma,
                              output longint effect, input string what);
    configure(tenant, cls, INV_WEIGHT_ONE, sigma, CMD_OK, what);
    collect();
    effect = last_effect;
    nmt_tb_log::info($sformatf("%s: effect cycle %0d", what, effect));
  endtask

  virtual task body();
    int unsigned first_tenant;
    int unsigned first_flow;
    int unsigned mover;
    int unsigned open_mover;
    int unsigned mover_flows[$];
    int unsigned open_flows[$];
    int unsigned sigma;
    longint accepted;
    longint moved;
    longint open_moved;
    longint resumed;
    longint effect;
    reg_data_t value;

    bring_up();
    first_tenant = env.rng.below(TENANTS - FLOOD_TENANTS - 2);
    first_flow   = env.rng.below((FLOWS - FLOOD_FLOWS - 16) / 16) * 16;
    mover        = first_tenant + FLOOD_TENANTS;
    open_mover   = first_tenant + FLOOD_TENANTS + 1;
    mover_flows  = '{first_flow + FLOOD_FLOWS, first_flow + FLOOD_FLOWS + 1};
    open_flows   = '{first_flow + FLOOD_FLOWS + 2, first_flow + FLOOD_FLOWS + 3};
    sigma        = scenario_sigma(2 * scenario_weight(INV_WEIGHT_ONE));
    setup_flood(first_tenant, first_flow);
    set_class_sigma(SOURCE, sigma);
    setup_tenant(mover, SOURCE, INV_WEIGHT_ONE, mover_flows, '{INV_WEIGHT_ONE, INV_WEIGHT_ONE});
    setup_tenant(open_mover, SOURCE, INV_WEIGHT_ONE, open_flows, '{
                 INV_WEIGHT_ONE, INV_WEIGHT_ONE});
    collect();

    // Age limits on the source and both targets, which hold no tenant yet
    env.master.write_ok(class_reg(SOURCE, CLASS_AGE), LIMIT);
    env.master.write_ok(class_reg(PAUSED_TARGET, CLASS_AGE), LIMIT);
    env.master.write_ok(class_reg(OPEN_TARGET, CLASS_AGE), LIMIT);
    set_pause(SOURCE, 1'b1);
    set_pause(PAUSED_TARGET, 1'b1);

    // Class 0 floods, and the movers get their backlog in the paused source
    start_flood();
    enable(1'b1);
    env.watchdog.expect_progress("first flood grant", 5000);
    while (grants_seen() == 0) @(env.sys.cb);
    foreach (mover_flows[i]) backlog_one(mover_flows[i], accepted, "mover backlog");
    foreach (open_flows[i]) backlog_one(open_flows[i], accepted, "open mover backlog");
    env.cycles(N_VIS + 8);

    // Move into the paused target: no count while the pause is seen
    change_class(mover, PAUSED_TARGET, sigma, moved, "class change into the paused class");
    env.cycles(PAUSE_HOLD);
    expect_status(PAUSED_TARGET, 32'h1, "paused target after the class change");
    expect_status(SOURCE, 32'h1, "source left paused");

    // From the cycle the resume is seen the class may take part, and with
    // class 0 taking every decision the alarm rises LIMIT cycles later
    set_pause(PAUSED_TARGET, 1'b0);
    resumed = env.cycle_now() + 1 + longint'(N_XOFF);
    expect_alarm(PAUSED_TARGET, resumed + longint'(LIMIT), "class change into a paused class");
    nmt_tb_log::check(class_grants(PAUSED_TARGET) == 0, "paused target not served before its alarm");
    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value), 64'(1 << ERR_STARVATION), "ERR_STATUS after the alarm");
    write_at(REG_ERR_STATUS, 1 << ERR_STARVATION, '1, effect, "starvation clear");

    // Move into a class that may take part at once: the count starts in the
    // effect cycle
    change_class(open_mover, OPEN_TARGET, sigma, open_moved, "class change into an open class");
    expect_alarm(OPEN_TARGET, open_moved + longint'(LIMIT), "class change into an open class");
    nmt_tb_log::check(class_grants(OPEN_TARGET) == 0, "open target not served before its alarm");
    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value), 64'(1 << ERR_STARVATION), "ERR_STATUS after the second alarm");
    expect_status(SOURCE, 32'h1, "source emptied while paused");

    // The flood ends and both movers are served in their new classes
    stop_flood();
    drain(60_000, "flood and movers");
    nmt_tb_log::check(class_grants(PAUSED_TARGET) == mover_flows.size() &&
                      class_grants(OPEN_TARGET) == open_flows.size() &&
                      class_grants(SOURCE) == 0, $sformatf(
                      "grants of classes %0d, %0d and %0d: %0d, %0d and %0d", SOURCE,
                      PAUSED_TARGET, OPEN_TARGET, class_grants(SOURCE),
                      class_grants(PAUSED_TARGET), class_grants(OPEN_TARGET)));
    set_pause(SOURCE, 1'b0);

    write_at(class_reg(PAUSED_TARGET, CLASS_STATUS), 32'h2, '1, effect, "alarm clear");
    write_at(class_reg(OPEN_TARGET, CLASS_STATUS), 32'h2, '1, effect, "alarm clear");
    write_at(REG_ERR_STATUS, 1 << ERR_STARVATION, '1, effect, "starvation clear");
    expect_status(PAUSED_TARGET, 32'h0, "paused target at the end");
    expect_status(OPEN_TARGET, 32'h0, "open target at the end");
    close_checks(1'b1);
  endtask

endclass
