// ============================================================================
// nmt_test_rt_grants.svh : grant timing, early events and tenant commands
// ============================================================================

// ----------------------------------------------------------------------------
// test-top-grant-time
// ----------------------------------------------------------------------------
// Traffic in four classes with the grant channel always ready. Every gnt_time
// must be the whole ns of one cycle's time base, and that cycle may lie at
// most GRANT_BOUND cycles before the grant transfer.
class nmt_test_rt_grant_time extends nmt_scenario_base;

  localparam int unsigned CLASSES_USED = 4;
  localparam int unsigned TENANTS_PER_CLASS = 8;
  localparam int unsigned FLOWS_PER_TENANT = 3;
  localparam int unsigned FRAMES_PER_FLOW = 8;

  // The grant is written to the grant FIFO 22 cycles after its decision
  // (Normanton-TM Scheduler Design, section 2.2). A decision issues only
  // while the FIFO has room for every decision in flight and itself, one per
  // slot (section 2.1), so the FIFO holds 12 slots of grants. With the
  // channel always ready, a grant can wait no longer than the pipeline and a
  // full FIFO ahead of it.
  localparam int unsigned DECISION_PIPELINE = 22;
  localparam int unsigned FIFO_SLOTS = DECISION_PIPELINE / 2 + 1;
  localparam int unsigned GRANT_BOUND = DECISION_PIPELINE + 2 * FIFO_SLOTS;

  function new(nmt_tb_env env);
    super.new(env, "grant_time");
  endfunction

  virtual task body();
    int unsigned flows[$];
    int unsigned flow_inv[$];
    int unsigned class_grants[CLASSES];
    int unsigned next_flow;
    int unsigned tenant;
    int unsigned late;
    int unsigned untimed;
    int unsigned used_classes;
    int unsigned unflagged;
    longint leave;
    longint decision;
    longint delay;
    longint worst;
    longint total;

    bring_up();
    for (int c = 0; c < CLASSES_USED; c++)
      set_class_sigma(c, scenario_sigma(TENANTS_PER_CLASS * scenario_weight(INV_WEIGHT_ONE / 2)));
    start_collector();
    next_flow = 0;
    for (int c = 0; c < CLASSES_USED; c++)
      for (int t = 0; t < TENANTS_PER_CLASS; t++) begin
        tenant = c * TENANTS_PER_CLASS + t;
        flows.delete();
        flow_inv.delete();
        for (int f = 0; f < FLOWS_PER_TENANT; f++) begin
          flows.push_back(next_flow);
          flow_inv.push_back(INV_WEIGHT_ONE << env.rng.below(3));
          next_flow++;
        end
        setup_tenant(tenant, c, INV_WEIGHT_ONE << env.rng.below(2), flows, flow_inv);
      end
    stop_collector();

    foreach (flow_tenant[flow]) frames(flow, FRAMES_PER_FLOW, LEN_MIN, LEN_MAX);
    if (!$value$plusargs("grant_time_unflagged=%d", unflagged)) unflagged = 100;
    env.qm.unflagged_percent = unflagged;
    env.qm.reply_delay_min   = 1;
    env.qm.reply_delay_max   = 8;
    env.dma.pattern          = READY_ALWAYS;
    enable(1'b1);
    drain(400_000, "all frames");
    enable(1'b0);

    // Decision cycle of every grant against its transfer
    late    = 0;
    untimed = 0;
    worst   = 0;
    total   = 0;
    foreach (class_grants[c]) class_grants[c] = 0;
    foreach (env.monitor.grants[i]) begin
      leave    = env.cycle_of(env.monitor.grants[i].cycle);
      decision = decision_of(env.monitor.grants[i]);
      class_grants[env.monitor.grants[i].cls]++;
      if (decision < 0) begin
        untimed++;
        if (untimed <= 4)
          nmt_tb_log::error($sformatf(
                            "grant %0d (flow %0d) left in cycle %0d with time %0d ns, the time of no cycle",
                            i, env.monitor.grants[i].flow, leave, env.monitor.grants[i].time_ns));
        continue;
      end
      delay = leave - decision;
      total += delay;
      if (delay > worst) worst = delay;
      if (delay >= 0 && delay <= longint'(GRANT_BOUND)) continue;
      late++;
      if (late <= 4)
        nmt_tb_log::error($sformatf(
                          "grant %0d (flow %0d, class %0d) left in cycle %0d with the time of cycle %0d, %0d cycles, bound 0 to %0d",
                          i, env.monitor.grants[i].flow, env.monitor.grants[i].cls, leave,
                          decision, delay, GRANT_BOUND));
    end
    used_classes = 0;
    foreach (class_grants[c]) if (class_grants[c] != 0) used_classes++;
    nmt_tb_log::info($sformatf(
                     "%0d grants over %0d classes, decision to transfer %0d cycles at most and %0d on average, bound %0d",
                     grants_seen(), used_classes, worst,
                     (grants_seen() == 0) ? 0 : total / longint'(grants_seen()), GRANT_BOUND));
    nmt_tb_log::check(untimed == 0, $sformatf("%0d grants carry the time of no cycle", untimed));
    nmt_tb_log::check(late == 0, $sformatf("%0d of %0d grants left more than %0d cycles after their decision",
                                           late, grants_seen(), GRANT_BOUND));
    nmt_tb_log::check_eq(64'(used_classes), 64'(CLASSES_USED), "classes granted");
    close_checks(1'b1);
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-early-event
// ----------------------------------------------------------------------------
// Class 0 holds 24 tenants, each with a heavy flow and three light flows that
// go idle after every frame. The queue manager answers each grant in the cycle
// after its transfer, while the light flows' new backlogs and the other
// tenants' refills keep the flow list busy. Each granted flow is in service
// from its decision, so its answer always finds it in service and every flow
// goes on being granted.
class nmt_test_rt_early_event extends nmt_scenario_base;

  localparam int unsigned TENANTS_USED = 24;
  localparam int unsigned LIGHT_FLOWS = 3;
  localparam int unsigned HEAVY_FRAMES = 40;
  localparam int unsigned RUN_CYCLES = 40_000;

  // Share of answers that must come in the cycle after their grant, and of
  // those that must fall within N_REF of their decision
  localparam int unsigned PROMPT_PERCENT = 95;
  localparam int unsigned IN_REFILL_PERCENT = 25;

  function new(nmt_tb_env env);
    super.new(env, "early_event");
  endfunction

  virtual task body();
    int unsigned flows[$];
    int unsigned flow_inv[$];
    int unsigned light[$];
    bit is_light[int unsigned];
    int unsigned sent[int unsigned];
    int unsigned granted[int unsigned];
    int unsigned next_flow;
    int unsigned prompt;
    int unsigned replies;
    int unsigned in_refill;
    int unsigned short_flows;
    int unsigned flow;
    longint stop;
    longint grant_edge;
    longint visible;

    bring_up();
    set_class_sigma(0, scenario_sigma(TENANTS_USED * scenario_weight(INV_WEIGHT_ONE / 2)));
    start_collector();
    next_flow = 0;
    for (int t = 0; t < TENANTS_USED; t++) begin
      flows    = '{next_flow};
      flow_inv = '{INV_WEIGHT_ONE / 4};
      next_flow++;
      for (int f = 0; f < LIGHT_FLOWS; f++) begin
        flows.push_back(next_flow);
        flow_inv.push_back(INV_WEIGHT_ONE << env.rng.below(3));
        light.push_back(next_flow);
        is_light[next_flow] = 1'b1;
        next_flow++;
      end
      setup_tenant(t, 0, INV_WEIGHT_ONE << env.rng.below(2), flows, flow_inv);
    end
    stop_collector();

    foreach (flow_tenant[f]) sent[f] = 0;
    foreach (flow_tenant[f])
      if (!is_light.exists(f)) begin
        frames(f, HEAVY_FRAMES, LEN_MIN, LEN_MAX);
        sent[f] += HEAVY_FRAMES;
      end
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 1;
    env.dma.pattern        = READY_ALWAYS;
    enable(1'b1);

    // A light flow that has gone idle gets one more frame now and then
    stop = env.cycle_now() + longint'(RUN_CYCLES);
    env.watchdog.expect_progress("light-flow traffic", 4000);
    while (env.cycle_now() < stop) begin
      env.cycles(env.rng.range(4, 24));
      flow = light[env.rng.below(light.size())];
      if (!env.qm.is_idle(flow)) continue;
      env.qm.add_frame(flow, env.rng.range(LEN_MIN, LEN_MAX));
      sent[flow]++;
      consume_grants();
    end
    drain(400_000, "all frames");

    // Every frame granted, flow by flow
    foreach (env.monitor.grants[i]) begin
      flow = env.monitor.grants[i].flow;
      granted[flow] = granted.exists(flow) ? granted[flow] + 1 : 1;
    end
    short_flows = 0;
    foreach (sent[f]) begin
      if ((granted.exists(f) ? granted[f] : 0) == sent[f]) continue;
      short_flows++;
      if (short_flows <= 4)
        nmt_tb_log::error($sformatf("flow %0d: %0d frames sent, %0d granted", f, sent[f],
                                    granted.exists(f) ? granted[f] : 0));
    end
    nmt_tb_log::check(short_flows == 0, $sformatf("%0d flows not granted every frame",
                                                  short_flows));

    // Answers in the cycle after the grant, and those visible while the
    // grant's own refill is still open
    prompt    = 0;
    replies   = 0;
    in_refill = 0;
    foreach (env.monitor.grants[i]) begin
      grant_edge = longint'(env.monitor.grants[i].cycle);
      foreach (env.qm.log[k])
        if (env.qm.log[k].flow == env.monitor.grants[i].flow &&
            env.qm.log[k].flags[EVT_FLAG_POST_GRANT] && longint'(env.qm.log[k].cycle) > grant_edge)
        begin
          replies++;
          if (longint'(env.qm.log[k].cycle) == grant_edge + 1) prompt++;
          visible = env.cycle_of(env.qm.log[k].cycle) + longint'(N_VIS);
          if (visible < decision_of(env.monitor.grants[i]) + longint'(N_REFILL)) in_refill++;
          break;
        end
    end
    nmt_tb_log::info($sformatf(
                     "%0d grants, %0d post-grant events, %0d in the cycle after the grant, %0d visible within N_REF of the decision",
                     grants_seen(), replies, prompt, in_refill));
    nmt_tb_log::check_eq(64'(replies), 64'(grants_seen()), "post-grant events, one per grant");
    nmt_tb_log::check(100 * prompt >= PROMPT_PERCENT * replies, $sformatf(
                      "%0d of %0d post-grant events in the cycle after the grant, needed %0d%%",
                      prompt, replies, PROMPT_PERCENT));
    nmt_tb_log::check(100 * in_refill >= IN_REFILL_PERCENT * replies, $sformatf(
                      "%0d of %0d post-grant events visible within N_REF of the decision, needed %0d%%",
                      in_refill, replies, IN_REFILL_PERCENT));
    void'(rt_tenant_spacing(env, flow_tenant, "early event"));
    close_checks(1'b1);
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-tenant-cmd, test-top-tenant-cmd-slots
// ----------------------------------------------------------------------------
// Class 0 holds 48 backlogged tenants, enough to be decided in every slot.
// Every COMMAND_INTERVAL cycles one of them is reweighted or re-rated, in
// turn. Every grant is checked against the model. The slot variant also
// reads the counters around a window and needs CNT_COMMAND_SLOTS to stay
// still and a class-0 decision in every slot around each command.
class nmt_test_rt_tenant_cmd extends nmt_scenario_base;

  localparam int unsigned TENANTS_USED = 48;
  localparam int unsigned FLOWS_PER_TENANT = 4;
  localparam int unsigned FRAMES_PER_FLOW = 100;
  localparam int unsigned COMMAND_INTERVAL = 500;
  localparam int unsigned RUN_CYCLES = 30_000;

  // Slots checked around each effect cycle E, from E - SLOTS_BEFORE slots
  // to E + N_REF
  localparam int unsigned SLOTS_BEFORE = 16;

  // Two unthrottled rates with their inverses, raw product within 2^48 to
  // 2^48 + 2^36, and a burst that no run can empty
  localparam int unsigned RATE_FULL = 32'd3_355_443_200;
  localparam int unsigned INV_RATE_FULL = 32'd83_887;
  localparam int unsigned RATE_HALF = 32'd1_677_721_600;
  localparam int unsigned INV_RATE_HALF = 32'd167_773;
  localparam int unsigned BURST = 1_000_000;

  bit          check_slots;
  longint      effects[$];
  cmd_op_e     effect_op[$];
  int unsigned reweights;
  int unsigned rerates;

  nmt_tb_perf_window counters;

  function new(nmt_tb_env env, string name, bit check_slots);
    super.new(env, name);
    this.check_slots = check_slots;
    counters = new();
  endfunction

  task automatic reweight(int unsigned tenant, int unsigned inv_weight);
    reg_data_t args[CMD_ARG_WORDS];
    args = arg_shadow;
    for (int i = 0; i < CMD_ARG_WORDS; i++) if (!arg_known[i]) args[i] = '0;
    args[0] = reg_data_t'(tenant) << 16;
    args[1] = inv_weight;
    issue(CMD_SET_TENANT_WEIGHT, args, CMD_OK, $sformatf("reweight of tenant %0d", tenant));
  endtask

  task automatic rerate(int unsigned tenant, bit full);
    reg_data_t args[CMD_ARG_WORDS];
    args = arg_shadow;
    for (int i = 0; i < CMD_ARG_WORDS; i++) if (!arg_known[i]) args[i] = '0;
    args[0] = reg_data_t'(tenant) << 16;
    args[3] = full ? RATE_FULL : RATE_HALF;
    args[4] = full ? INV_RATE_FULL : INV_RATE_HALF;
    args[5] = BURST;
    issue(CMD_SET_TENANT_RATE, args, CMD_OK, $sformatf("re-rate of tenant %0d", tenant));
  endtask

  task automatic wait_first_events();
    longint deadline;
    bit missing;
    deadline = env.cycle_now() + 64 * longint'(TENANTS_USED * FLOWS_PER_TENANT);
    forever begin
      missing = 1'b0;
      foreach (flow_tenant[flow])
        if (!(env.qm.announced.exists(flow) && env.qm.announced[flow]) &&
            !(env.qm.in_service.exists(flow) && env.qm.in_service[flow]))
          missing = 1'b1;
      if (!missing) return;
      if (env.cycle_now() > deadline) begin
        nmt_tb_log::error("flows still without a first event at the end of the warm-up");
        return;
      end
      env.cycles(16);
    end
  endtask

  virtual task body();
    int unsigned flows[$];
    int unsigned flow_inv[$];
    int unsigned next_flow;
    int unsigned tenant;
    int unsigned inv_choice[3];
    bit decided[longint];
    longint stop;
    longint window_start;
    longint window_end;
    longint from;
    int unsigned missing;
    int unsigned short_commands;
    int unsigned checked;

    bring_up();
    set_class_sigma(0, scenario_sigma(TENANTS_USED * scenario_weight(INV_WEIGHT_ONE / 2)));
    start_collector();
    next_flow = 0;
    for (int t = 0; t < TENANTS_USED; t++) begin
      flows.delete();
      flow_inv.delete();
      for (int f = 0; f < FLOWS_PER_TENANT; f++) begin
        flows.push_back(next_flow);
        flow_inv.push_back(INV_WEIGHT_ONE << env.rng.below(2));
        next_flow++;
      end
      setup_tenant(t, 0, INV_WEIGHT_ONE, flows, flow_inv);
    end
    stop_collector();

    foreach (flow_tenant[flow]) frames(flow, FRAMES_PER_FLOW, LEN_MIN, 408);
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 8;
    env.dma.pattern        = READY_ALWAYS;
    enable(1'b1);

    // Commands start once every flow's first event has been taken and its
    // tenant has had time to refill
    env.watchdog.expect_progress("warm-up", 4000);
    wait_first_events();
    env.cycles(N_VIS + N_REFILL);

    // Reweight and re-rate in turn, each on a tenant drawn from the class
    inv_choice   = '{INV_WEIGHT_ONE / 2, INV_WEIGHT_ONE, INV_WEIGHT_ONE * 2};
    reweights    = 0;
    rerates      = 0;
    window_start = env.cycle_now() + longint'(N_VIS);
    stop         = env.cycle_now() + longint'(RUN_CYCLES);
    counters.start.read(env);
    env.watchdog.expect_progress("tenant commands", 4000);
    while (env.cycle_now() < stop) begin
      env.cycles(COMMAND_INTERVAL - env.rng.below(COMMAND_INTERVAL / 4));
      tenant = env.rng.below(TENANTS_USED);
      if ((reweights + rerates) % 2 == 0) begin
        reweight(tenant, inv_choice[env.rng.below(3)]);
        effect_op.push_back(CMD_SET_TENANT_WEIGHT);
        reweights++;
      end else begin
        rerate(tenant, env.rng.chance(50));
        effect_op.push_back(CMD_SET_TENANT_RATE);
        rerates++;
      end
      collect(0);
      effects.push_back(last_effect);
      consume_grants();
    end
    window_end = env.cycle_now();
    env.cycles(N_VIS + N_REFILL + 8);
    counters.stop.read(env);
    enable(1'b0);
    env.cycles(N_VIS + 200);
    consume_grants();

    nmt_tb_log::info($sformatf("%0d reweights and %0d re-rates of class-0 tenants, %0d grants",
                               reweights, rerates, grants_seen()));
    $display("TENANT-CMD counters from cycle %0d to %0d: %s", counters.start.first_cycle(),
             counters.stop.first_cycle(), counters.all_text());

    if (check_slots) begin
      // Class-0 decisions by cycle
      foreach (env.monitor.grants[i])
        if (env.monitor.grants[i].cls == 0) decided[decision_of(env.monitor.grants[i])] = 1'b1;

      // Every slot from SLOTS_BEFORE slots ahead of E to N_REF after it holds
      // a decision in one of its two cycles
      short_commands = 0;
      checked        = 0;
      foreach (effects[i]) begin
        if (effects[i] < window_start || effects[i] + longint'(N_REFILL) > window_end) continue;
        checked++;
        from    = effects[i] - 2 * longint'(SLOTS_BEFORE);
        missing = 0;
        for (longint c = from; c < effects[i] + longint'(N_REFILL); c += 2)
          if (!decided.exists(c) && !decided.exists(c + 1)) missing++;
        if (missing == 0) continue;
        short_commands++;
        if (short_commands <= 4)
          nmt_tb_log::error($sformatf(
                            "command %0d (%s), effect cycle %0d: %0d of %0d slots around it without a class-0 decision",
                            i, effect_op[i].name(), effects[i], missing,
                            SLOTS_BEFORE + N_REFILL / 2));
      end
      nmt_tb_log::info($sformatf("%0d commands checked, %0d with slots lost around them", checked,
                                 short_commands));
      nmt_tb_log::check(checked != 0, "no command inside the counter window");
      nmt_tb_log::check(short_commands == 0, $sformatf(
                        "%0d of %0d commands with class-0 slots lost around them", short_commands,
                        checked));
      nmt_tb_log::check(counters.present(PERF_COMMAND_SLOTS), "CNT_COMMAND_SLOTS not present");
      nmt_tb_log::check_eq(counters.delta(PERF_COMMAND_SLOTS), 0, $sformatf(
                           "CNT_COMMAND_SLOTS over %0d commands", effects.size()));
    end
    close_checks();
  endtask

endclass
