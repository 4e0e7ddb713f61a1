// ============================================================================
// nmt_test_evt_alarm_backlog.svh : alarm of a class listed by a new backlog
// ============================================================================

// ----------------------------------------------------------------------------
// test-top-alarm-new-backlog
// ----------------------------------------------------------------------------
// Eight tenants of class 0 with two flows each stay backlogged, and class 1
// holds one tenant of one flow. With CLASS_AGE of class 1 at 60, a burst of
// new backlogs in paused class 3 is followed at once by the first frame of
// the class-1 flow. Its unflagged event lists the tenant in its visibility
// cycle v (Normanton-TM Block Specification, section 6.7), class 0 passes
// it over, and the count of class 1 runs from v, so ALARM and
// ERR_STARVATION must be set in cycle v + 60 and irq must rise one cycle
// later (sections 9.2 and 9.4). The limit is written while class 1 has
// nothing listed, so that its count is zero when the limit becomes visible.
class nmt_test_alarm_backlog extends nmt_alarm_base;

  localparam int unsigned LIMIT = 60;
  localparam int unsigned BUSY_TENANTS = 8;
  localparam int unsigned BUSY_GRANTS = 16;
  localparam string LISTED_BY = "victim listed by its first backlog";

  function new(nmt_tb_env env);
    super.new(env, "alarm_new_backlog");
  endfunction

  task automatic setup_busy(int unsigned first_tenant, int unsigned first_flow);
    int unsigned flows[$];
    set_class_sigma(0, scenario_sigma(BUSY_TENANTS * scenario_weight(INV_WEIGHT_ONE)));
    flood_flows.delete();
    for (int unsigned t = 0; t < BUSY_TENANTS; t++) begin
      flows = '{first_flow + 2 * t, first_flow + 2 * t + 1};
      setup_tenant(first_tenant + t, 0, INV_WEIGHT_ONE, flows, '{INV_WEIGHT_ONE, INV_WEIGHT_ONE});
      foreach (flows[i]) flood_flows.push_back(flows[i]);
    end
  endtask

  // First decision of a class from the given cycle on, -1 when none
  function longint first_decision(int unsigned cls, longint from);
    longint first = -1;
    foreach (env.monitor.grants[i])
      if (env.monitor.grants[i].cls == cls && decision_of(env.monitor.grants[i]) >= from &&
          (first < 0 || decision_of(env.monitor.grants[i]) < first))
        first = decision_of(env.monitor.grants[i]);
    return first;
  endfunction

  virtual task body();
    int unsigned first_tenant;
    int unsigned first_flow;
    int unsigned victim;
    int unsigned victim_flow;
    longint accepted;
    longint visible;
    longint effect;
    longint watch_to;
    longint clear_seen;
    longint set_seen;
    longint span_start;
    longint due;
    string span_what;
    int unsigned passed;
    reg_data_t value;

    error_limit_from_plusargs();
    bring_up();
    start_pause_log();
    first_tenant = env.rng.below(TENANTS - BUSY_TENANTS - 1 - LOAD_TENANTS);
    first_flow   = env.rng.below((FLOWS - 2 * BUSY_TENANTS - 1 - LOAD_FLOWS) / 16) * 16;
    victim       = first_tenant + BUSY_TENANTS;
    victim_flow  = first_flow + 2 * BUSY_TENANTS;
    setup_busy(first_tenant, first_flow);
    setup_tenant(victim, 1, INV_WEIGHT_ONE, '{victim_flow}, '{INV_WEIGHT_ONE});
    setup_load(victim + 1, victim_flow + 1);
    collect();
    set_pause(LOAD_CLASS, 1'b1);
    write_at(REG_IRQ_ENABLE, 1 << ERR_STARVATION, '1, effect, "starvation enable");

    // Class 0 busy first, then the limit with class 1 empty
    start_flood();
    write_at(REG_CTRL, 32'h1, '1, effect, "enable");
    enable_seen = effect + longint'(N_VIS);
    env.watchdog.expect_progress("class 0 grants", 20_000);
    while (class_grants(0) < BUSY_GRANTS && env.cycle_now() < enable_seen + 20_000)
      @(env.sys.cb);
    write_at(class_reg(1, CLASS_AGE), LIMIT, '1, effect, "age limit");
    env.cycles(N_VIS + 1);

    // New backlogs, the victim's last
    load_burst();
    backlog_one(victim_flow, accepted, "victim flow", LEN_MIN);
    visible = accepted + longint'(N_VIS);
    listed(visible, -1, LISTED_BY);
    watch_to = visible + longint'(LIMIT) + 2000;
    poll_alarm(1, watch_to, clear_seen, set_seen);
    nmt_tb_log::check(set_seen >= 0, $sformatf("class 1: alarm not set by cycle %0d", watch_to));

    // The victim is served once class 0 stops, which ends its listing
    stop_flood();
    set_pause(LOAD_CLASS, 1'b0);
    drain(80_000, "class 0, the victim and the class 3 burst");
    listings[0].ended = first_decision(1, visible);
    alarm_due(1, visible - 1, watch_to, LIMIT, due, span_start, span_what);
    nmt_tb_log::info($sformatf(
                     "class 1: listed in %0d, decided in %0d, count from %0d (%s), alarm due in %0d, read clear in %0d and set in %0d",
                     visible, listings[0].ended, span_start, span_what, due, clear_seen,
                     set_seen));

    // Case reached: the count that reaches the limit starts at the listing,
    // and class 0 is decided while class 1 waits
    passed = 0;
    foreach (env.monitor.grants[i])
      if (env.monitor.grants[i].cls == 0 && decision_of(env.monitor.grants[i]) >= visible &&
          (listings[0].ended < 0 || decision_of(env.monitor.grants[i]) < listings[0].ended))
        passed++;
    nmt_tb_log::info($sformatf("%0d class-0 decisions while class 1 waited", passed));
    if (due < 0 || span_what != LISTED_BY || passed == 0) begin
      nmt_tb_log::error($sformatf(
                        "class 1: case not reached, count from '%s' due in %0d, %0d class-0 decisions while it waited",
                        span_what, due, passed));
    end else begin
      nmt_tb_log::check(clear_seen >= 0 && clear_seen < due && due <= set_seen, $sformatf(
                        "class 1: alarm due in cycle %0d, read clear in %0d and set in %0d", due,
                        clear_seen, set_seen));
      check_alarm_reads(1, due);
      check_irq_edge(due + 1, 1'b1, "class 1: irq from ERR_STARVATION");
    end
    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value), 64'(1 << ERR_STARVATION), "ERR_STATUS after the alarm");
    env.master.read_ok(class_reg(1, CLASS_STATUS), value);
    nmt_tb_log::check_eq(64'(value[1]), 64'(1), "CLASS_STATUS.ALARM after the alarm");
    write_at(class_reg(1, CLASS_STATUS), 32'h2, '1, effect, "alarm clear");
    write_at(REG_ERR_STATUS, 1 << ERR_STARVATION, '1, effect, "starvation clear");
    write_at(REG_IRQ_ENABLE, 32'h0, '1, effect, "interrupts off");
    close_checks(1'b1);
  endtask

endclass
