// ============================================================================
// nmt_test_random.svh : random traffic against the reference model
// ============================================================================
class nmt_test_random extends nmt_test_base;

  // --------------------------------------------------------------------------
  // Profile
  // --------------------------------------------------------------------------
  int unsigned     tenant_count;
  int unsigned     flows_per_tenant;
  int unsigned     class_count;
  int unsigned     run_cycles;
  int unsigned     arrival_percent;
  int unsigned     queue_limit;
  int unsigned     command_gap;
  int unsigned     pause_per_mille;
  int unsigned     bad_events;
  ready_pattern_e  ready;

  // Raw UQ16.16 inverse weights of flows and tenants
  localparam int unsigned InvWeights[4] = '{32'h0000_8000, 32'h0001_0000, 32'h0002_0000,
                                            32'h0004_0000};
  localparam int unsigned InvWeightMin = 32'h0000_8000;

  // --------------------------------------------------------------------------
  // Plan and state
  // --------------------------------------------------------------------------
  int unsigned     tenant_class[];
  int unsigned     tenant_flows[][$];
  int unsigned     flow_tenant[int unsigned];
  int unsigned     flow_inv[int unsigned];
  bit              flow_added[int unsigned];
  int unsigned     added[$];
  int unsigned     waiting_adds[$];
  int unsigned     refused = 0;
  int unsigned     commands = 0;
  int unsigned     probes = 0;
  bit              traffic_on;
  int unsigned     streams_done;

  function new(nmt_tb_env env, string name, string profile);
    super.new(env, name);
    tenant_count     = 24;
    flows_per_tenant = 12;
    class_count      = 4;
    run_cycles       = 60_000;
    arrival_percent  = 30;
    queue_limit      = 4;
    command_gap      = 1000;
    pause_per_mille  = 2;
    bad_events       = 8;
    ready            = READY_RANDOM;
    case (profile)
      // Many small tenants, grant bursts, more pause edges
      "bursts": begin
        tenant_count     = 48;
        flows_per_tenant = 6;
        class_count      = 6;
        arrival_percent  = 50;
        queue_limit      = 2;
        pause_per_mille  = 5;
        ready            = READY_BURSTS;
      end
      // Full build: a short run over a larger id space
      "full": begin
        tenant_count     = 64;
        flows_per_tenant = 8;
        class_count      = 8;
        run_cycles       = 20_000;
        bad_events       = 5;
      end
      default: ;
    endcase
  endfunction

  // Weight of an inverse weight as the sigma rule counts it, ceil(2^32 / w^-1)
  static function longint unsigned weight_of(int unsigned inv_weight);
    return ((64'd1 << 32) + 64'(inv_weight) - 1) / 64'(inv_weight);
  endfunction

  // Largest sigma with sigma x W at most 2^40
  static function int unsigned sigma_for(longint unsigned weight_sum);
    longint unsigned sigma = (64'd1 << 40) / weight_sum;
    return (sigma > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(sigma);
  endfunction

  function int unsigned pick_inv();
    return InvWeights[env.rng.below(4)];
  endfunction

  // Frame lengths weighted toward small frames, with some jumbo frames
  function int unsigned pick_len();
    int unsigned draw = env.rng.below(100);
    if (draw < 50) return env.rng.range(LEN_MIN, 256);
    if (draw < 80) return env.rng.range(257, 1500);
    return env.rng.range(1501, LEN_MAX);
  endfunction

  // Tenants are spread over the first class_count classes and flows over
  // the flow ids at random, with a few ids left free for probes
  function void plan();
    int unsigned flow;
    tenant_class = new[tenant_count];
    tenant_flows = new[tenant_count];
    for (int unsigned t = 0; t < tenant_count; t++) begin
      tenant_class[t] = env.rng.below(class_count);
      for (int unsigned k = 0; k < flows_per_tenant; k++) begin
        do flow = env.rng.below(FLOWS); while (flow_tenant.exists(flow));
        flow_tenant[flow] = t;
        flow_inv[flow]    = pick_inv();
        tenant_flows[t].push_back(flow);
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Set-up
  // --------------------------------------------------------------------------
  // Class sigmas allow every tenant at its heaviest weight, and tenant sigmas
  // every planned flow, so that later adds and reconfigurations pass.
  task automatic configure();
    longint unsigned class_sum[CLASSES];
    longint unsigned tenant_sum;
    foreach (class_sum[c]) class_sum[c] = 0;
    for (int unsigned t = 0; t < tenant_count; t++)
      class_sum[tenant_class[t]] += weight_of(InvWeightMin);
    for (int unsigned c = 0; c < CLASSES; c++)
      if (class_sum[c] != 0) env.master.write_ok(class_reg(c, CLASS_SIGMA), sigma_for(class_sum[c]));

    for (int unsigned t = 0; t < tenant_count; t++) begin
      tenant_sum = 0;
      foreach (tenant_flows[t][k]) tenant_sum += weight_of(flow_inv[tenant_flows[t][k]]);
      env.configure_tenant(t, tenant_class[t], pick_inv(), sigma_for(tenant_sum));
      commands++;
    end

    // Half of the flows now, the rest by commands during traffic
    for (int unsigned t = 0; t < tenant_count; t++)
      foreach (tenant_flows[t][k])
        if (k < flows_per_tenant / 2) add(tenant_flows[t][k]);
        else waiting_adds.push_back(tenant_flows[t][k]);
  endtask

  task automatic add(int unsigned flow);
    env.add_flow(flow, flow_tenant[flow], flow_inv[flow]);
    flow_added[flow] = 1'b1;
    added.push_back(flow);
    commands++;
  endtask

  // --------------------------------------------------------------------------
  // Traffic
  // --------------------------------------------------------------------------
  task automatic arrivals();
    int unsigned flow;
    while (traffic_on) begin
      @(env.sys.cb);
      if (added.size() == 0 || !env.rng.chance(arrival_percent)) continue;
      flow = added[env.rng.below(added.size())];
      if (env.qm.frames.exists(flow) && env.qm.frames[flow].size() >= queue_limit) continue;
      env.qm.add_frame(flow, pick_len());
    end
  endtask

  // One command per command_gap cycles on average: adds of the remaining
  // flows, reconfigurations in the same class, no-ops, and refused ones
  task automatic command_stream();
    reg_data_t words[CMD_ARG_WORDS];
    cmd_status_e status;
    int unsigned t;
    int unsigned draw;
    while (traffic_on) begin
      env.cycles(env.rng.range(command_gap / 2, command_gap * 3 / 2));
      if (!traffic_on) break;
      draw = env.rng.below(100);
      words = '{default: '0};
      if (draw < 40 && waiting_adds.size() != 0) begin
        add(waiting_adds.pop_front());
        continue;
      end
      if (draw < 60) begin
        t = env.rng.below(tenant_count);
        words[0] = (reg_data_t'(t) << 16) | (reg_data_t'(tenant_class[t]) << 28);
        words[1] = pick_inv();
        words[2] = tenant_sigma(t);
        env.command(CMD_CFG_TENANT, words, status);
      end else if (draw < 70 && added.size() != 0) begin
        // Add of a flow that is not free
        t = added[env.rng.below(added.size())];
        words[0] = reg_data_t'(t) | (reg_data_t'(flow_tenant[t]) << 16);
        words[1] = flow_inv[t];
        env.command(CMD_ADD_FLOW, words, status);
      end else if (draw < 75) begin
        // Class argument above 7
        words[0] = (reg_data_t'(env.rng.below(tenant_count)) << 16) | (reg_data_t'(8) << 28);
        words[1] = pick_inv();
        env.command(CMD_CFG_TENANT, words, status);
      end else begin
        env.command(CMD_NOP, words, status);
      end
      commands++;
      if (status != CMD_OK) refused++;
    end
  endtask

  function int unsigned tenant_sigma(int unsigned t);
    longint unsigned sum = 0;
    foreach (tenant_flows[t][k]) sum += weight_of(flow_inv[tenant_flows[t][k]]);
    return sigma_for(sum);
  endfunction

  // Events that the block must drop, one of each kind in turn
  task automatic probe_stream();
    int unsigned gap = run_cycles / (bad_events + 1);
    int unsigned flow;
    for (int unsigned i = 0; i < bad_events && traffic_on; i++) begin
      env.cycles(env.rng.range(gap / 2, gap));
      case (i % 5)
        0: env.qm.inject(FLOWS + env.rng.below(65536 - FLOWS), pick_len(), '0);
        1: begin
          do flow = env.rng.below(FLOWS); while (flow_tenant.exists(flow));
          env.qm.inject(flow, pick_len(), '0);
        end
        2: env.qm.inject(added[env.rng.below(added.size())],
                         env.rng.chance(50) ? env.rng.below(LEN_MIN) :
                                              env.rng.range(LEN_MAX + 1, (1 << LEN_W) - 1), '0);
        3: env.qm.inject(added[env.rng.below(added.size())], pick_len(), 2'b10);
        default: begin
          flow = added[env.rng.below(added.size())];
          if (env.qm.is_idle(flow)) env.qm.inject(flow, pick_len(), 2'b01);
          else env.qm.inject(flow, pick_len(), 2'b10);
        end
      endcase
      probes++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Body
  // --------------------------------------------------------------------------
  virtual task body();
    longint unsigned quiet_since;
    reg_data_t value;

    env.scoreboard.require_model("random traffic");
    env.scoreboard.set_wait_bound(256);
    plan();
    env.dma.pattern         = ready;
    env.qm.reply_delay_min  = 1;
    env.qm.reply_delay_max  = 40;
    env.qm.unflagged_percent = 5;
    env.dma.split_percent   = 20;

    // Commands are queued from the first cycles, during the walk
    env.reset(env.rng.range(4, 20));
    env.watchdog.expect_progress("set-up", FLOWS + 20_000);
    configure();
    env.wait_walk();
    env.enable();

    // Traffic
    traffic_on = 1'b1;
    env.pause.toggle_per_mille = pause_per_mille;
    env.watchdog.expect_progress("random traffic", 20_000);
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
        probe_stream();
        streams_done++;
      end
    join_none
    env.cycles(run_cycles);
    traffic_on = 1'b0;
    env.pause.toggle_per_mille = 0;
    wait (streams_done == 3);
    for (int unsigned c = 0; c < CLASSES; c++) if (env.sys.xoff[c]) env.pause.set(class_id_t'(c), 0);

    // Drain with the grant channel always ready
    env.dma.pattern = READY_ALWAYS;
    env.watchdog.expect_progress("drain", 20_000);
    quiet_since = tb_cycle();
    while (tb_cycle() - quiet_since < 2000) begin
      env.cycles(100);
      if (!env.qm.drained() || env.dma.pending.size() != 0) quiet_since = tb_cycle();
    end
    env.scoreboard.final_check(tb_cycle(), "after the drain");

    // Errors and counters against the model
    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value), 64'(env.scoreboard.model_error_bits()), "ERR_STATUS");
    env.master.read_ok(REG_CNT_DROPPED, value);
    nmt_tb_log::check_eq(64'(value), 64'(env.scoreboard.model_dropped()), "CNT_DROPPED");
    env.master.read_ok(REG_CNT_REFUSED, value);
    nmt_tb_log::check_eq(64'(value), 64'(refused), "CNT_REFUSED");
    env.master.read_ok(REG_CNT_GRANTS, value);
    nmt_tb_log::check_eq(64'(value), 64'(env.monitor.grants.size()), "CNT_GRANTS");
    env.master.write_ok(REG_ERR_STATUS, ERR_ALL);
    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value), 0, "ERR_STATUS after the clear");

    nmt_tb_log::check(env.monitor.grants.size() > 0, "no grant in the run");
    env.scoreboard.fluid_report(3);
    nmt_tb_log::info($sformatf(
                     "%0d grants, %0d events (%0d probes), %0d commands (%0d refused), %0d pause edges",
                     env.monitor.grants.size(), env.qm.accepted, env.qm.injected_accepted,
                     commands, refused, env.pause.edges));
  endtask

endclass
