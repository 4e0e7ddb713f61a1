// ============================================================================
// nmt_test_pace_random.svh : random traffic with paced flows and shaped tenants
// ============================================================================

// ----------------------------------------------------------------------------
// test-top-pace-random
// ----------------------------------------------------------------------------
// Mixed traffic on fixed seeds. A share of the flows is paced and a share of
// the tenants is shaped, grants see random back-pressure, completions come
// late and in pieces, and pause edges fall at random. Half of the flows are
// added during traffic. Every grant is checked against the model, the
// pacing and token-bucket checker and the release bound.
class nmt_test_pace_random extends nmt_pace_base;

  localparam int unsigned TENANT_COUNT = 16;
  localparam int unsigned FLOWS_PER_TENANT = 6;
  localparam int unsigned CLASS_COUNT = 4;
  localparam int unsigned RUN_CYCLES = 50_000;
  localparam int unsigned ARRIVAL_PERCENT = 30;
  localparam int unsigned QUEUE_LIMIT = 3;
  localparam int unsigned PACED_PERCENT = 30;
  localparam int unsigned SHAPED_PERCENT = 25;

  int unsigned planned_tenant[int unsigned];
  int unsigned planned_inv_rate[int unsigned];
  int unsigned tenant_ids[$];
  int unsigned added[$];
  int unsigned waiting_adds[$];
  int unsigned shaped_count;
  bit          traffic_on;
  int unsigned streams_done;

  function new(nmt_tb_env env, string name);
    super.new(env, name);
  endfunction

  function int unsigned pick_len();
    int unsigned draw = env.rng.below(100);
    if (draw < 50) return env.rng.range(LEN_MIN, 256);
    if (draw < 85) return env.rng.range(257, 1500);
    return env.rng.range(1501, LEN_MAX);
  endfunction

  function int unsigned pick_pacing();
    real rates[4] = '{1000.0, 10_000.0, 100_000.0, 400_000.0};
    if (!env.rng.chance(PACED_PERCENT)) return 0;
    return pace_inv_rate(rates[env.rng.below(4)]);
  endfunction

  // --------------------------------------------------------------------------
  // Set-up
  // --------------------------------------------------------------------------
  task automatic configure();
    real rates[3] = '{1000.0, 10_000.0, 100_000.0};
    int unsigned tenant;
    int unsigned flow;
    int unsigned cls;
    int unsigned rate;
    longint unsigned class_sum[CLASSES];
    longint unsigned sum;

    foreach (class_sum[c]) class_sum[c] = 0;
    for (int unsigned k = 0; k < TENANT_COUNT; k++) begin
      do tenant = env.rng.below(TENANTS); while (taken(tenant_ids, tenant));
      tenant_ids.push_back(tenant);
      tenant_class[tenant] = env.rng.below(CLASS_COUNT);
      class_sum[tenant_class[tenant]] += scenario_weight(INV_WEIGHT_ONE);
      for (int unsigned f = 0; f < FLOWS_PER_TENANT; f++) begin
        do flow = env.rng.below(FLOWS); while (planned_tenant.exists(flow));
        planned_tenant[flow]   = tenant;
        planned_inv_rate[flow] = pick_pacing();
        if (f < FLOWS_PER_TENANT / 2) added.push_back(flow);
        else waiting_adds.push_back(flow);
      end
    end
    for (int unsigned c = 0; c < CLASSES; c++)
      if (class_sum[c] != 0) set_class_sigma(c, scenario_sigma(class_sum[c]));

    start_collector();
    shaped_count = 0;
    sum = longint'(FLOWS_PER_TENANT) * scenario_weight(INV_WEIGHT_ONE);
    foreach (tenant_ids[k]) begin
      tenant = tenant_ids[k];
      cls    = tenant_class[tenant];
      rate   = 0;
      if (env.rng.chance(SHAPED_PERCENT)) begin
        rate = tenant_rate(rates[env.rng.below(3)]);
        shaped_count++;
      end
      cfg_shaped_tenant(tenant, cls, INV_WEIGHT_ONE, scenario_sigma(sum), rate,
                        env.rng.range(1500, 20_000));
    end
    foreach (added[k])
      add_paced_flow(added[k], planned_tenant[added[k]], INV_WEIGHT_ONE,
                     planned_inv_rate[added[k]]);
    stop_collector();
  endtask

  // --------------------------------------------------------------------------
  // Traffic
  // --------------------------------------------------------------------------
  task automatic arrivals();
    int unsigned flow;
    while (traffic_on) begin
      @(env.sys.cb);
      if (added.size() == 0 || !env.rng.chance(ARRIVAL_PERCENT)) continue;
      flow = added[env.rng.below(added.size())];
      if (env.qm.frames.exists(flow) && env.qm.frames[flow].size() >= QUEUE_LIMIT) continue;
      env.qm.add_frame(flow, pick_len());
    end
  endtask

  // The other flows join one by one, with a no-op between them
  task automatic command_stream();
    int unsigned flow;
    while (traffic_on) begin
      env.cycles(env.rng.range(500, 1500));
      if (!traffic_on) break;
      if (waiting_adds.size() != 0 && env.rng.chance(60)) begin
        flow = waiting_adds.pop_front();
        add_paced_flow(flow, planned_tenant[flow], INV_WEIGHT_ONE, planned_inv_rate[flow]);
        collect(0);
        added.push_back(flow);
      end else begin
        nop();
        collect(0);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Body
  // --------------------------------------------------------------------------
  virtual task body();
    longint unsigned quiet_since;
    reg_data_t value;
    int unsigned paced = 0;

    bring_up();
    configure();
    env.dma.pattern          = READY_RANDOM;
    env.dma.split_percent    = 20;
    env.qm.reply_delay_min   = 1;
    env.qm.reply_delay_max   = 40;
    env.qm.unflagged_percent = 5;
    enable(1'b1);

    traffic_on = 1'b1;
    env.pause.toggle_per_mille = 2;
    env.watchdog.expect_progress("random paced traffic", 40_000);
    streams_done = 0;
    fork
      begin
        arrivals();
        streams_done++;
      end
      begin
        command_stream();
        streams_done++;
      end
    join_none
    env.cycles(RUN_CYCLES);
    traffic_on = 1'b0;
    env.pause.toggle_per_mille = 0;
    wait (streams_done == 2);
    for (int unsigned c = 0; c < CLASSES; c++)
      if (env.sys.xoff[c]) env.pause.set(class_id_t'(c), 0);

    // Drain with the grant channel always ready
    env.dma.pattern = READY_ALWAYS;
    env.watchdog.expect_progress("drain", 200_000);
    quiet_since = tb_cycle();
    while (tb_cycle() - quiet_since < 2000) begin
      env.cycles(100);
      if (!env.qm.drained() || env.dma.pending.size() != 0) quiet_since = tb_cycle();
    end
    env.scoreboard.final_check(tb_cycle(), "after the drain");

    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value), 64'(env.scoreboard.model_error_bits()), "ERR_STATUS");
    env.master.read_ok(REG_CNT_GRANTS, value);
    nmt_tb_log::check_eq(64'(value), 64'(env.monitor.grants.size()), "CNT_GRANTS");
    foreach (planned_inv_rate[flow]) if (planned_inv_rate[flow] != 0) paced++;
    nmt_tb_log::check(env.scoreboard.paced_grants() > 0, "no grant of a paced flow");
    nmt_tb_log::check(shaped_count > 0, "no shaped tenant in the plan");
    nmt_tb_log::info($sformatf(
                     "%0d grants (%0d of paced flows), %0d events, %0d pause edges, %0d of %0d flows paced, %0d of %0d tenants shaped",
                     env.monitor.grants.size(), env.scoreboard.paced_grants(), env.qm.accepted,
                     env.pause.edges, paced, planned_tenant.size(), shaped_count, TENANT_COUNT));
    expect_bound_checks(1, "random paced traffic");
  endtask

endclass

// ----------------------------------------------------------------------------
// rate-top-paced
// ----------------------------------------------------------------------------
// The uniform rate scenario with every fourth flow paced at 10 Gb/s, which
// is above the rate a flow gets there, so pacing adds release-list traffic
// without lowering the offered load much.
class nmt_test_pace_rate extends nmt_test_sc_rate;

  function new(nmt_tb_env env, string name);
    super.new(env, name, RATE_UNIFORM, "paced");
  endfunction

  virtual task automatic configure();
    reg_data_t args[CMD_ARG_WORDS];
    longint unsigned sum[CLASSES];
    int unsigned per_tenant;
    int unsigned next_flow;
    int unsigned inv_rate;

    per_tenant = flows_in_use / TENANTS;
    inv_rate   = pace_inv_rate(10_000.0);
    foreach (sum[c]) sum[c] = 0;
    for (int t = 0; t < TENANTS; t++) sum[t % CLASSES] += scenario_weight(INV_WEIGHT_ONE);
    for (int c = 0; c < CLASSES; c++) if (sum[c] != 0) set_class_sigma(c, scenario_sigma(sum[c]));

    start_collector();
    next_flow = 0;
    for (int t = 0; t < TENANTS; t++) begin
      cfg_tenant(t, t % CLASSES, INV_WEIGHT_ONE,
                 scenario_sigma(longint'(per_tenant) * scenario_weight(INV_WEIGHT_ONE)));
      for (int f = 0; f < per_tenant; f++) begin
        args = arg_shadow;
        for (int i = 0; i < CMD_ARG_WORDS; i++) if (!arg_known[i]) args[i] = '0;
        paced_add_words(next_flow, t, INV_WEIGHT_ONE, (next_flow % 4 == 0) ? inv_rate : 0, args);
        issue(CMD_ADD_FLOW, args, CMD_OK, $sformatf("add flow %0d", next_flow));
        flow_tenant[next_flow]     = t;
        flow_inv_weight[next_flow] = INV_WEIGHT_ONE;
        next_flow++;
      end
    end
    stop_collector();
  endtask

endclass
