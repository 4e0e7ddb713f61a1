// ============================================================================
// nmt_test_starvation.svh : class age limit and starvation alarm
// ============================================================================
class nmt_test_starvation extends nmt_cmd_test_base;

  localparam int unsigned LIMIT = 2000;
  localparam int unsigned PAUSE_EXTRA = 600;

  function new(nmt_tb_env env);
    super.new(env, "starvation");
  endfunction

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

  virtual task body();
    int unsigned first_tenant;
    int unsigned first_flow;
    int unsigned victim;
    int unsigned unlimited;
    int unsigned paused;
    longint victim_at;
    longint unlimited_at;
    longint paused_at;
    longint resumed;
    longint effect;
    longint first_decision;
    reg_data_t value;

    bring_up();
    first_tenant = env.rng.below(TENANTS - FLOOD_TENANTS - 3);
    first_flow   = env.rng.below((FLOWS - FLOOD_FLOWS - 16) / 16) * 16;
    victim       = first_flow + FLOOD_FLOWS;
    unlimited    = first_flow + FLOOD_FLOWS + 1;
    paused       = first_flow + FLOOD_FLOWS + 2;
    setup_flood(first_tenant, first_flow);
    setup_tenant(first_tenant + FLOOD_TENANTS, 1, INV_WEIGHT_ONE, '{victim}, '{INV_WEIGHT_ONE});
    setup_tenant(first_tenant + FLOOD_TENANTS + 1, 2, INV_WEIGHT_ONE, '{unlimited}, '{
                 INV_WEIGHT_ONE});
    setup_tenant(first_tenant + FLOOD_TENANTS + 2, 3, INV_WEIGHT_ONE, '{paused}, '{
                 INV_WEIGHT_ONE});
    collect();

    // Limits: class 1 and 3 at the limit, class 2 at zero, class 7 at one
    // with no tenant, class 0 off
    env.master.write_ok(class_reg(1, CLASS_AGE), LIMIT);
    env.master.write_ok(class_reg(2, CLASS_AGE), 0);
    env.master.write_ok(class_reg(3, CLASS_AGE), LIMIT);
    env.master.write_ok(class_reg(7, CLASS_AGE), 1);
    write_at(REG_IRQ_ENABLE, 1 << ERR_STARVATION, '1, effect, "starvation enable");
    set_pause(3, 1'b1);

    // Class 0 floods, then each victim gets one frame
    start_flood();
    enable(1'b1);
    env.watchdog.expect_progress("first flood grant", 5000);
    while (grants_seen() == 0) @(env.sys.cb);
    backlog_one(victim, victim_at, "class 1 victim");
    backlog_one(unlimited, unlimited_at, "class 2 victim");
    backlog_one(paused, paused_at, "class 3 victim");

    // Class 1: the alarm rises LIMIT cycles after it may first take part
    expect_alarm(1, victim_at + longint'(N_VIS) + longint'(LIMIT), "class 1");
    nmt_tb_log::check(class_grants(1) == 0 && class_grants(2) == 0, "victims not served yet");
    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value), 64'(1 << ERR_STARVATION), "ERR_STATUS after the alarm");
    nmt_tb_log::check(irq_in(env.cycle_now()), "irq after the alarm");
    expect_status(0, 32'h0, "class 0, limit zero and served");
    expect_status(2, 32'h0, "class 2, limit zero");
    expect_status(3, 32'h1, "class 3, paused");
    expect_status(7, 32'h0, "class 7, no tenant");

    // Class 3: the counter stays at zero while the class is paused
    write_at(REG_ERR_STATUS, 1 << ERR_STARVATION, '1, effect, "starvation clear");
    env.cycles(PAUSE_EXTRA);
    set_pause(3, 1'b0);
    resumed = env.cycle_now() + 1 + longint'(N_XOFF);
    nmt_tb_log::check(resumed > paused_at + longint'(N_VIS), "class 3 resumed after its backlog");
    expect_alarm(3, resumed + longint'(LIMIT), "class 3 after its pause");
    nmt_tb_log::check(class_grants(3) == 0, "class 3 not served before its alarm");
    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value), 64'(1 << ERR_STARVATION), "ERR_STATUS after the second alarm");
    expect_status(3, 32'h2, "class 3 alarm, pause over");

    // The flood ends and every victim is served
    stop_flood();
    drain(80_000, "flood and victims");
    foreach (env.monitor.grants[i])
      if (env.monitor.grants[i].cls == 2) begin
        first_decision = decision_of(env.monitor.grants[i]);
        break;
      end
    nmt_tb_log::check(first_decision >= unlimited_at + longint'(N_VIS) + longint'(LIMIT),
                      $sformatf("class 2 waited from cycle %0d to %0d, less than the limit",
                                unlimited_at + longint'(N_VIS), first_decision));
    expect_status(2, 32'h0, "class 2 after starving past the limit with limit zero");

    // The alarm is sticky, and only a one in byte 0 clears it
    expect_status(1, 32'h2, "class 1 alarm after the flood");
    write_at(class_reg(1, CLASS_STATUS), 32'h0, '1, effect, "write of zero");
    write_at(class_reg(1, CLASS_STATUS), 32'h2, 4'b1110, effect, "write without byte 0");
    write_at(class_reg(1, CLASS_STATUS), 32'h1, '1, effect, "write to the pause bit");
    expect_status(1, 32'h2, "class 1 alarm after writes that do not clear");
    write_at(class_reg(1, CLASS_STATUS), 32'h2, 4'b0001, effect, "alarm clear");
    expect_status(1, 32'h0, "class 1 after the clear");
    write_at(class_reg(3, CLASS_STATUS), 32'hFFFF_FFFF, '1, effect, "clear with every bit");
    expect_status(3, 32'h0, "class 3 after the clear");
    env.cycles(1000);
    expect_status(1, 32'h0, "class 1 stays clear");

    write_at(REG_ERR_STATUS, 1 << ERR_STARVATION, '1, effect, "starvation clear");
    env.cycles(3);
    check_irq_edge(effect + 1, 1'b0, "irq fall on the starvation clear");
    close_checks(1'b1);
  endtask

endclass
