// ============================================================================
// nmt_test_stress.svh : random pipeline stress on two classes
// ============================================================================
class nmt_test_stress extends nmt_cmd_test_base;

  // --------------------------------------------------------------------------
  // Profile
  // --------------------------------------------------------------------------
  localparam int unsigned LIGHT_TENANTS = 6;
  localparam int unsigned BUSY_TENANTS = 34;
  localparam int unsigned FLOWS_PER_TENANT = 4;
  localparam int unsigned SPARE_PER_TENANT = 2;
  localparam int unsigned MOVE_ROOM = 4;
  localparam int unsigned LIGHT_CLASS = 0;
  localparam int unsigned BUSY_CLASS = 1;
  localparam int unsigned QUEUE_LIMIT = 2;

  // Raw UQ16.16 inverse weights
  localparam int unsigned FlowInv[4] = '{32'h0000_8000, 32'h0001_0000, 32'h0002_0000,
                                         32'h0004_0000};
  localparam int unsigned TenantInv[5] = '{32'h0000_4000, 32'h0000_8000, 32'h0001_0000,
                                           32'h0002_0000, 32'h0004_0000};

  bit              flow_commands;
  int unsigned     run_cycles;
  int unsigned     arrival_percent;
  int unsigned     command_gap;

  // --------------------------------------------------------------------------
  // State as commanded
  // --------------------------------------------------------------------------
  int unsigned     tenant_total;
  int unsigned     tenant_sigma_raw[int unsigned];
  longint unsigned tenant_sum[int unsigned];
  int unsigned     active[$];
  int unsigned     spare[$];
  int unsigned     never_added[$];
  bit              traffic_on;
  int unsigned     streams_done;

  // Counts for the closing report
  int unsigned     command_count[int];
  int unsigned     exact_returns = 0;

  function new(nmt_tb_env env, string name, bit flow_commands);
    super.new(env, name);
    this.flow_commands = flow_commands;
    run_cycles         = 12_000;
    arrival_percent    = 60;
    command_gap        = 500;
    tenant_total       = LIGHT_TENANTS + BUSY_TENANTS;
  endfunction

  // --------------------------------------------------------------------------
  // Sigma rule
  // --------------------------------------------------------------------------
  static function bit sigma_holds(int unsigned sigma, longint unsigned weight_sum);
    return longint'(sigma) * weight_sum <= SIGMA_RULE_LIMIT;
  endfunction

  function int unsigned pick_len();
    int unsigned draw = env.rng.below(100);
    if (draw < 55) return env.rng.range(LEN_MIN, 256);
    if (draw < 85) return env.rng.range(257, 1500);
    return env.rng.range(1501, LEN_MAX);
  endfunction

  function int unsigned class_of(int unsigned tenant);
    return (tenant < LIGHT_TENANTS) ? LIGHT_CLASS : BUSY_CLASS;
  endfunction

  function void drop_active(int unsigned flow);
    foreach (active[i])
      if (active[i] == flow) begin
        active.delete(i);
        return;
      end
  endfunction

  // --------------------------------------------------------------------------
  // Set-up
  // --------------------------------------------------------------------------
  // Class sigmas allow every tenant at the heaviest tenant weight and tenant
  // sigmas a few flows moved in at the heaviest flow weight, so that the
  // commands of the run pass the sigma rule unless the test means them not to.
  task automatic setup();
    int unsigned flow;
    int unsigned inv;
    longint unsigned room;

    set_class_sigma(LIGHT_CLASS, scenario_sigma(LIGHT_TENANTS * scenario_weight(TenantInv[0])));
    set_class_sigma(BUSY_CLASS, scenario_sigma(BUSY_TENANTS * scenario_weight(TenantInv[0])));
    room = (FLOWS_PER_TENANT + SPARE_PER_TENANT + MOVE_ROOM) * scenario_weight(FlowInv[0]);
    flow = env.rng.below(FLOWS / 2);
    start_collector();
    for (int unsigned t = 0; t < tenant_total; t++) begin
      tenant_sigma_raw[t] = scenario_sigma(room);
      tenant_sum[t]       = 0;
      configure(t, class_of(t), TenantInv[env.rng.below(5)], tenant_sigma_raw[t], CMD_OK,
                "tenant");
      for (int unsigned k = 0; k < FLOWS_PER_TENANT + SPARE_PER_TENANT; k++) begin
        flow++;
        inv = FlowInv[env.rng.below(4)];
        if (k < FLOWS_PER_TENANT) begin
          add(flow, t, inv, CMD_OK, "flow");
          tenant_sum[t] += scenario_weight(inv);
          active.push_back(flow);
        end else begin
          flow_tenant[flow]     = t;
          flow_inv_weight[flow] = inv;
          spare.push_back(flow);
        end
      end
    end
    for (int k = 0; k < 8; k++) never_added.push_back(FLOWS - 1 - k);
    stop_collector();
  endtask

  // --------------------------------------------------------------------------
  // Traffic
  // --------------------------------------------------------------------------
  task automatic arrivals();
    int unsigned flow;
    while (traffic_on) begin
      @(env.sys.cb);
      if (active.size() == 0 || !env.rng.chance(arrival_percent)) continue;
      flow = active[env.rng.below(active.size())];
      if (env.qm.frames.exists(flow) && env.qm.frames[flow].size() >= QUEUE_LIMIT) continue;
      env.qm.add_frame(flow, pick_len());
    end
  endtask

  // Post-grant events mostly in the next few cycles, with spells of slow
  // answers that keep tenants deferred
  task automatic reply_spells();
    while (traffic_on) begin
      env.qm.reply_delay_max = env.rng.chance(70) ? 3 : 80;
      env.cycles(env.rng.range(500, 2000));
    end
    env.qm.reply_delay_max = 3;
  endtask

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  task automatic command_stream();
    int unsigned draw;
    while (traffic_on) begin
      env.cycles(env.rng.range(command_gap / 2, command_gap * 3 / 2));
      if (!traffic_on) break;
      draw = env.rng.below(100);
      if (!flow_commands) draw = draw % 40;
      if (draw < 15) add_spare();
      else if (draw < 22) reconfigure();
      else if (draw < 28) refused_add();
      else if (draw < 34) refused_class();
      else if (draw < 40) begin
        nop();
        command_count[CMD_NOP]++;
      end
      else if (draw < 52) reweight_flow();
      else if (draw < 66) move_flow();
      else if (draw < 71) begin
        set_flow_rate(active[env.rng.below(active.size())], 0, CMD_OK, "pacing off");
        command_count[CMD_SET_FLOW_RATE]++;
      end
      else if (draw < 77) reweight_tenant();
      else if (draw < 81) begin
        set_tenant_rate(env.rng.below(tenant_total), 0, 0, 0, CMD_OK, "shaping off");
        command_count[CMD_SET_TENANT_RATE]++;
      end
      else if (draw < 90) remove_flow();
      else if (draw < 93) flush_tenant();
      else refused_flow_command();
      collect(0);
    end
  endtask

  task automatic add_spare();
    int unsigned flow;
    int unsigned t;
    if (spare.size() == 0) begin
      refused_add();
      return;
    end
    flow = spare.pop_front();
    t    = flow_tenant[flow];
    if (!sigma_holds(tenant_sigma_raw[t], tenant_sum[t] + scenario_weight(flow_inv_weight[flow])))
    begin
      add(flow, t, flow_inv_weight[flow], CMD_ERR_SIGMA, "add past the sigma rule");
      spare.push_back(flow);
    end else begin
      add(flow, t, flow_inv_weight[flow], CMD_OK, "add of a spare flow");
      tenant_sum[t] += scenario_weight(flow_inv_weight[flow]);
      active.push_back(flow);
    end
    command_count[CMD_ADD_FLOW]++;
  endtask

  task automatic reconfigure();
    int unsigned t = env.rng.below(tenant_total);
    configure(t, class_of(t), TenantInv[env.rng.below(5)], tenant_sigma_raw[t], CMD_OK,
              "reconfiguration in the same class");
    command_count[CMD_CFG_TENANT]++;
  endtask

  task automatic refused_add();
    int unsigned flow = active[env.rng.below(active.size())];
    add(flow, flow_tenant[flow], flow_inv_weight[flow], CMD_ERR_NOT_IDLE, "add of an added flow");
    command_count[CMD_ADD_FLOW]++;
  endtask

  task automatic refused_class();
    configure(env.rng.below(tenant_total), 8, INV_WEIGHT_ONE, SIGMA_SMALL, CMD_ERR_CLASS,
              "configure with class 8");
    command_count[CMD_CFG_TENANT]++;
  endtask

  task automatic reweight_flow();
    int unsigned flow = active[env.rng.below(active.size())];
    int unsigned t = flow_tenant[flow];
    int unsigned inv = FlowInv[env.rng.below(4)];
    longint unsigned sum;
    sum = tenant_sum[t] - scenario_weight(flow_inv_weight[flow]) + scenario_weight(inv);
    if (sigma_holds(tenant_sigma_raw[t], sum)) begin
      set_flow_weight(flow, inv, CMD_OK, "reweight under traffic");
      tenant_sum[t] = sum;
    end else begin
      set_flow_weight(flow, inv, CMD_ERR_SIGMA, "reweight past the sigma rule");
    end
    command_count[CMD_SET_FLOW_WEIGHT]++;
  endtask

  // Into either class, so that the granted frame and the next one can differ
  // in class
  task automatic move_flow();
    int unsigned flow = active[env.rng.below(active.size())];
    int unsigned from = flow_tenant[flow];
    int unsigned to = env.rng.below(tenant_total);
    longint unsigned weight = scenario_weight(flow_inv_weight[flow]);
    if (to == from) begin
      move(flow, to, CMD_OK, "move to its own tenant");
    end else if (sigma_holds(tenant_sigma_raw[to], tenant_sum[to] + weight)) begin
      move(flow, to, CMD_OK, "move under traffic");
      tenant_sum[from] -= weight;
      tenant_sum[to] += weight;
    end else begin
      command(CMD_MOVE_FLOW, words(flow, to), CMD_ERR_SIGMA, "move past the sigma rule");
    end
    command_count[CMD_MOVE_FLOW]++;
  endtask

  task automatic reweight_tenant();
    set_tenant_weight(env.rng.below(tenant_total), TenantInv[env.rng.below(5)], CMD_OK,
                      "tenant reweight under traffic");
    command_count[CMD_SET_TENANT_WEIGHT]++;
  endtask

  // The queue manager drops the flow's queue when the command is sent. A
  // grant decided before the effect cycle is still answered, with EMPTY.
  task automatic remove_flow();
    int unsigned flow;
    if (active.size() <= tenant_total) begin
      nop();
      return;
    end
    flow = active[env.rng.below(active.size())];
    drop_active(flow);
    env.qm.withdraw(flow);
    remove(flow, CMD_OK, "remove under traffic");
    tenant_sum[flow_tenant[flow]] -= scenario_weight(flow_inv_weight[flow]);
    command_count[CMD_REMOVE_FLOW]++;
  endtask

  // A busy tenant keeps its spare flows, which can be added again later
  task automatic flush_tenant();
    int unsigned t = LIGHT_TENANTS + env.rng.below(BUSY_TENANTS);
    int unsigned kept[$];
    foreach (active[i])
      if (flow_tenant[active[i]] == t) env.qm.withdraw(active[i]);
      else kept.push_back(active[i]);
    active = kept;
    flush(t, CMD_OK, "flush under traffic");
    tenant_sum[t] = 0;
    command_count[CMD_FLUSH_TENANT]++;
  endtask

  task automatic refused_flow_command();
    int unsigned flow = never_added[env.rng.below(never_added.size())];
    case (env.rng.below(4))
      0: remove(flow, CMD_ERR_IDLE, "remove of a free flow");
      1: set_flow_rate(flow, 0, CMD_ERR_IDLE, "pacing of a free flow");
      2: command(CMD_SET_FLOW_WEIGHT, words(active[0], 0, 0, 0), CMD_ERR_WEIGHT,
                 "zero weight");
      default: command(CMD_REMOVE_FLOW, words(FLOWS + flow), CMD_ERR_FLOW_ID,
                       "remove of a flow out of range");
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Body
  // --------------------------------------------------------------------------
  virtual task body();
    longint unsigned quiet_since;
    longint last_decision[int unsigned];
    longint decision;
    int unsigned t;
    reg_data_t value;
    cmd_op_e opcode;
    string counts;

    error_limit_from_plusargs();
    bring_up();
    setup();
    env.qm.reply_delay_min   = 1;
    env.qm.reply_delay_max   = 3;
    env.qm.unflagged_percent = 20;
    env.dma.split_percent    = 20;
    env.dma.pattern          = env.rng.chance(50) ? READY_BURSTS : READY_RANDOM;
    env.dma.ready_percent    = 80;
    env.dma.burst_on_max     = 48;
    env.dma.burst_off_max    = 6;
    enable(1'b1);

    traffic_on = 1'b1;
    env.pause.class_mask       = CLASSES'(1) << BUSY_CLASS;
    env.pause.toggle_per_mille = 16;
    env.watchdog.expect_progress("pipeline stress", 20_000);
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
      begin
        reply_spells();
        streams_done++;
      end
    join_none
    env.cycles(run_cycles);
    traffic_on = 1'b0;
    env.pause.toggle_per_mille = 0;
    wait (streams_done == 3);
    if (env.sys.xoff[BUSY_CLASS]) env.pause.set(class_id_t'(BUSY_CLASS), 0);

    // Drain with the grant channel always ready
    env.dma.pattern = READY_ALWAYS;
    env.watchdog.expect_progress("drain", 20_000);
    quiet_since = tb_cycle();
    while (tb_cycle() - quiet_since < 1000) begin
      env.cycles(100);
      if (!env.qm.drained() || env.dma.pending.size() != 0) quiet_since = tb_cycle();
    end
    consume_grants();
    env.scoreboard.final_check(tb_cycle(), "after the drain");

    // Errors and counters against the model
    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value), 64'(env.scoreboard.model_error_bits()), "ERR_STATUS");
    env.master.read_ok(REG_CNT_DROPPED, value);
    nmt_tb_log::check_eq(64'(value), 64'(env.scoreboard.model_dropped()), "CNT_DROPPED");
    env.master.read_ok(REG_CNT_REFUSED, value);
    nmt_tb_log::check_eq(64'(value), 64'(refused_commands), "CNT_REFUSED");
    env.master.read_ok(REG_CNT_GRANTS, value);
    nmt_tb_log::check_eq(64'(value), 64'(grants_seen()), "CNT_GRANTS");
    nmt_tb_log::check(grants_seen() > 0, "no grant in the run");

    // Tenants taken again by the first decision that could see them, N_REF
    // cycles after their last grant
    foreach (env.monitor.grants[i]) begin
      t        = flow_tenant.exists(env.monitor.grants[i].flow) ?
          flow_tenant[env.monitor.grants[i].flow] : 0;
      decision = decision_of(env.monitor.grants[i]);
      if (last_decision.exists(t) && decision == last_decision[t] + longint'(N_REFILL))
        exact_returns++;
      last_decision[t] = decision;
    end
    counts = "";
    foreach (command_count[op]) begin
      opcode = cmd_op_e'(op);
      counts = {counts, $sformatf(" %s %0d", opcode.name(), command_count[op])};
    end
    nmt_tb_log::info($sformatf(
                     "%0d grants, %0d events, %0d commands (%0d refused), %0d pause edges, %0d grants at an exact refill return",
                     grants_seen(), env.qm.accepted, commands_issued, refused_commands,
                     env.pause.edges, exact_returns));
    nmt_tb_log::info({"commands:", counts});
  endtask

endclass
