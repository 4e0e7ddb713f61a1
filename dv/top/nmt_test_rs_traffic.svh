// ============================================================================
// nmt_test_rs_traffic.svh : reset in mid-traffic, then checked traffic
// ============================================================================
class nmt_test_rs_traffic extends nmt_rs_base;

  localparam int unsigned RESETS = 2;
  localparam int unsigned PAUSED_CLASS = 7;
  localparam reg_addr_t REG_CYCLE0 = REG_CMD_ARG0 + 12'h014;
  localparam reg_data_t CYCLE0_FIELDS = 32'h00FF_FFFF;

  // Post-grant events of grants taken after the hold are sent only after
  // the reset, which discards them
  localparam int unsigned REPLY_HOLD = 1_000_000;
  localparam int unsigned HOLD_LIMIT = 20_000;

  // Paced flow at 800 ns per byte (UQ10.22), in a tenant of weight 64
  localparam int unsigned PACED_INV_RATE = 32'd3_355_443_200;
  localparam int unsigned PACED_TENANT_INV = INV_WEIGHT_ONE / 64;

  // Walk end after a reset with no traffic, from find_walk_end
  longint      walk_idle;
  // Grants the model had not checked when a reset discarded them
  int unsigned grants_unchecked = 0;
  // First monitor index after the last reset
  int unsigned epoch_start = 0;
  longint      walk_end = -1;
  int unsigned idle_flows[$];
  int unsigned paced_flow;

  // With a paced flow, a flow waits in the release list at each reset
  bit          with_paced;

  function new(nmt_tb_env env, string name, bit with_paced);
    super.new(env, name);
    this.with_paced = with_paced;
  endfunction

  // --------------------------------------------------------------------------
  // Configuration and traffic
  // --------------------------------------------------------------------------
  // Class 0 holds six tenants with one to four flows, so that one-flow
  // tenants defer and the others refill. The tenant of the paused class
  // keeps a committed head and listed flows. Two flows per round stay idle.
  // They belong to tenant 2, whose sigma counts them. In the paced variant a
  // heavy tenant of class 0 holds one flow paced at 10 Mb/s, which its first
  // grant sends to the release list for far longer than the round lasts.
  task automatic configure(int unsigned round);
    int unsigned base;
    int unsigned flows[$];
    int unsigned flow_inv[$];
    int unsigned tenant_inv[6];
    longint unsigned sum;

    base = 256 * round + 16 * env.rng.below(8);
    sum  = 0;
    foreach (tenant_inv[t]) begin
      tenant_inv[t] = INV_WEIGHT_ONE << env.rng.below(3);
      sum += scenario_weight(tenant_inv[t]);
    end
    if (with_paced) sum += scenario_weight(PACED_TENANT_INV);
    set_class_sigma(0, scenario_sigma(sum));
    idle_flows = '{base + 80, base + 81};
    paced_flow = with_paced ? base + 96 : '1;
    for (int t = 0; t < 6; t++) begin
      flows.delete();
      flow_inv.delete();
      for (int f = 0; f < ((t < 2) ? 1 : t - 1); f++) begin
        flows.push_back(base + 8 * t + f);
        flow_inv.push_back((INV_WEIGHT_ONE / 2) << env.rng.below(3));
      end
      if (t == 2)
        foreach (idle_flows[i]) begin
          flows.push_back(idle_flows[i]);
          flow_inv.push_back(INV_WEIGHT_ONE);
        end
      setup_tenant(8 * round + t, 0, tenant_inv[t], flows, flow_inv);
    end
    setup_tenant(8 * round + 6, PAUSED_CLASS, INV_WEIGHT_ONE, '{base + 64, base + 65, base + 66},
                 '{INV_WEIGHT_ONE, INV_WEIGHT_ONE, INV_WEIGHT_ONE});
    if (with_paced) begin
      cfg_tenant(8 * round + 7, 0, PACED_TENANT_INV, scenario_sigma(scenario_weight(
                 INV_WEIGHT_ONE)));
      add_paced_flow(paced_flow, 8 * round + 7, PACED_INV_RATE);
    end
    collect(0);
  endtask

  // Frames for every non-idle flow, answered at first after short delays
  task automatic start_traffic();
    foreach (flow_tenant[flow]) begin
      if (flow == idle_flows[0] || flow == idle_flows[1]) continue;
      if (flow == paced_flow) frames(flow, 3, LEN_MIN, LEN_MIN);
      else frames(flow, env.rng.range(3, 6), LEN_MIN, 1500);
    end
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 40;
    env.dma.pattern        = READY_RANDOM;
    env.dma.ready_percent  = 60;
    enable(1'b1);
  endtask

  // Commands left in the queue by the reset, one of them a flush
  task automatic queue_commands(int unsigned round);
    reg_data_t args[CMD_ARG_WORDS];
    cmd_op_e opcodes[4];
    axil_result_t result;
    opcodes = '{CMD_NOP, CMD_FLUSH_TENANT, CMD_NOP, CMD_NOP};
    args    = '{default: '0};
    args[0] = reg_data_t'(8 * round + 3) << 16;
    for (int i = 0; i < CMD_ARG_WORDS; i++) begin
      env.master.write_ok(cmd_arg(i), args[i]);
      arg_shadow[i] = args[i];
      arg_known[i]  = 1'b1;
    end
    foreach (opcodes[i]) begin
      env.master.write(REG_CMD_DOORBELL, 32'(opcodes[i]), '1, result);
      nmt_tb_log::check(result.done && result.resp == AXI_RESP_OKAY, $sformatf(
                        "round %0d: doorbell %0d before the reset", round, i));
    end
  endtask

  // Waits until the paced flow's post-grant event since the last reset is
  // visible
  task automatic wait_paced_reply(int unsigned round, longint deadline);
    longint paced_reply;
    do begin
      paced_reply = -1;
      foreach (env.qm.log[i])
        if (env.qm.log[i].flow == paced_flow && env.qm.log[i].flags[EVT_FLAG_POST_GRANT] &&
            env.cycle_of(env.qm.log[i].cycle) >= 0)
          paced_reply = env.cycle_of(env.qm.log[i].cycle);
      if (paced_reply < 0) @(env.sys.cb);
    end while (paced_reply < 0 && env.cycle_now() < deadline);
    nmt_tb_log::check(paced_reply >= 0, $sformatf(
                      "round %0d: paced flow %0d not granted and answered", round, paced_flow));
    if (paced_reply >= 0) env.until_cycle(paced_reply + longint'(N_VIS) + 1);
  endtask

  // --------------------------------------------------------------------------
  // Reset in traffic
  // --------------------------------------------------------------------------
  task automatic reset_in_traffic(int unsigned round);
    int unsigned reset_cycles;
    int unsigned grants_at_hold;
    int unsigned grants_at_reset;
    int unsigned replies_owed;
    int found;
    longint deadline;
    longint low;
    longint high;
    int unsigned free_flow;
    int unsigned cpl_class;
    axil_result_t write_result;
    axil_result_t read_result;
    logic [AXI_DATA_W-1:0] value;

    // Grants are taken for a while. Then the post-grant events of new
    // grants are held back, so that a granted flow is still in service at
    // the reset, and the channel is closed after the first such grant so
    // that the grant FIFO holds the next decision.
    env.watchdog.expect_progress("traffic before the reset", 6000);
    env.cycles(env.rng.range(200, 1200));

    // The paced flow waits in the release list once its post-grant event
    // with a length is visible
    if (with_paced) begin
      env.watchdog.expect_progress("paced flow in the release list", HOLD_LIMIT + 100);
      deadline = env.cycle_now() + longint'(HOLD_LIMIT);
      wait_paced_reply(round, deadline);
    end
    grants_at_hold = env.monitor.grants.size();
    env.qm.reply_delay_min = REPLY_HOLD;
    env.qm.reply_delay_max = REPLY_HOLD;
    env.watchdog.expect_progress("grant with its post-grant event held", HOLD_LIMIT + 100);
    deadline = env.cycle_now() + longint'(HOLD_LIMIT);
    while (env.monitor.grants.size() == grants_at_hold && env.cycle_now() < deadline)
      @(env.sys.cb);
    env.dma.pattern = READY_NEVER;
    env.watchdog.expect_progress("grant waiting in the FIFO", HOLD_LIMIT + 100);
    deadline = env.cycle_now() + longint'(HOLD_LIMIT);
    do @(env.sys.cb);
    while (!(env.gnt.cb.valid && !env.gnt.cb.ready) && env.cycle_now() < deadline);
    env.cycles(env.rng.range(0, 40));
    queue_commands(round);

    // States at the reset, as far as the ports show them
    replies_owed = env.qm.replies.size();
    nmt_tb_log::check(env.gnt.cb.valid, $sformatf("round %0d: no grant waiting in the FIFO",
                                                  round));
    nmt_tb_log::check(env.monitor.grants.size() > grants_at_hold, $sformatf(
                      "round %0d: no grant taken after the hold", round));
    nmt_tb_log::check(replies_owed != 0, $sformatf(
                      "round %0d: no granted flow waiting for its post-grant event", round));
    nmt_tb_log::info($sformatf(
                     "round %0d: reset at cycle %0d with a grant of flow %0d in the FIFO, %0d post-grant events owed, %0d flows backlogged",
                     round, env.cycle_now(), env.gnt.cb.flow, replies_owed,
                     env.qm.backlogged_flows()));

    // Every grant taken so far is checked before the model restarts
    found = nmt_model_check();
    nmt_tb_log::check(found <= 0, $sformatf("model before reset %0d: %0d failures, last: %s",
                                            round, found, nmt_model_message()));
    grants_at_reset  = env.monitor.grants.size();
    grants_unchecked = env.scoreboard.grants_seen - 32'(nmt_model_grants_checked());
    nmt_tb_log::info($sformatf("round %0d: %0d grants taken, %0d of them never checked", round,
                               grants_at_reset, grants_unchecked));

    // Reset. The pause is lowered while the block ignores it.
    env.watchdog.expect_progress("reset and walk", WALK_LIMIT + 2000);
    reset_cycles = env.rng.range(1, 12);
    nmt_tb_log::info($sformatf("round %0d: reset for %0d cycles", round, reset_cycles));
    env.qm.enabled = 1'b0;
    fork
      env.reset(reset_cycles);
      begin
        @(env.sys.cb);
        env.sys.xoff = '0;
      end
    join

    // Cycle 0: a write and a read offered at once, the queue manager and
    // the transmit path forget the old traffic and probe the walk end
    free_flow = env.rng.range(FLOWS / 2, FLOWS - 1);
    cpl_class = env.rng.below(CLASSES);
    value     = env.rng.word();
    env.qm.frames.delete();
    env.qm.on_reset();
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 8;
    env.qm.inject(free_flow, env.rng.range(LEN_MIN, LEN_MAX), 2'b00);
    env.qm.enabled  = 1'b1;
    env.dma.pattern = READY_ALWAYS;
    env.dma.inject(cpl_class, env.rng.range(LEN_MIN, LEN_MAX));
    forget_configuration();
    epoch_start = grants_at_reset;
    fork
      env.master.write(REG_CYCLE0, value, '1, write_result, AXIL_ORDER_TOGETHER);
      env.master.read(REG_STATUS, read_result);
    join
    nmt_tb_log::check(write_result.done && write_result.resp == AXI_RESP_OKAY,
                      "write offered in cycle 0");
    nmt_tb_log::check(read_result.done && read_result.resp == AXI_RESP_OKAY,
                      "read offered in cycle 0");
    if (write_result.done) begin
      nmt_tb_log::check_cycle(env.cycle_of(write_result.addr_edge), 1, "AW offered in cycle 0");
      nmt_tb_log::check_cycle(env.cycle_of(write_result.data_edge), 1, "W offered in cycle 0");
    end
    if (read_result.done)
      nmt_tb_log::check_cycle(env.cycle_of(read_result.addr_edge), 1, "AR offered in cycle 0");
    // Reserved bits read zero
    env.master.read_check(REG_CYCLE0, value & CYCLE0_FIELDS, '1, "register written in cycle 0");

    // Registers at reset values, while the walk still keeps the event port
    // closed
    if (walk_idle > 1000) check_reset_values($sformatf("after reset %0d", round), REG_CYCLE0);

    // Walk end, and the event and completion held since cycle 0 taken in
    // its first cycle
    poll_walk(low, high);
    walk_end = high;
    env.cycles(4);
    nmt_tb_log::check(env.first_evt_ready != '1 && env.first_cpl_ready != '1,
                      "event and completion ports open after the walk");
    if (env.first_evt_ready != '1 && env.first_cpl_ready != '1) begin
      nmt_tb_log::check(env.cycle_of(env.first_evt_ready) > low &&
                        env.cycle_of(env.first_evt_ready) <= high, $sformatf(
                        "evt_ready first high in cycle %0d, walk ended in %0d < W <= %0d",
                        env.cycle_of(env.first_evt_ready), low, high));
      nmt_tb_log::check_cycle(env.cycle_of(env.first_cpl_ready), env.cycle_of(env.first_evt_ready),
                              "cpl_ready first high, against evt_ready");
      nmt_tb_log::check_cycle(env.cycle_of(env.first_evt_ready), walk_idle,
                              "walk end after a reset in traffic, against an idle reset");
      nmt_tb_log::check_eq(64'(env.qm.accepted_in_reset), 0, "events taken in reset");
      nmt_tb_log::check_eq(64'(env.dma.cpl_accepted_in_reset), 0, "completions taken in reset");
      if (env.qm.log.size() != 0)
        nmt_tb_log::check_cycle(env.cycle_of(env.qm.log[$].cycle),
                                env.cycle_of(env.first_evt_ready), "event held since cycle 0");
      if (env.dma.log.size() != 0)
        nmt_tb_log::check_cycle(env.cycle_of(env.dma.log[$].due),
                                env.cycle_of(env.first_cpl_ready), "completion held since cycle 0");
      walk_end = env.cycle_of(env.first_evt_ready);
    end
    expected_errors  = (reg_data_t'(1) << ERR_EVT_FLOW) | (reg_data_t'(1) << ERR_CPL_UNDERFLOW);
    expected_dropped = 1;

    // No grant of the old traffic may come out while nothing is configured
    env.cycles(N_VIS + 200);
    nmt_tb_log::check_eq(64'(env.monitor.grants.size()), 64'(grants_at_reset), $sformatf(
                         "grants after reset %0d with no flow added", round));
  endtask

  // --------------------------------------------------------------------------
  // Closing checks of the last epoch
  // --------------------------------------------------------------------------
  task automatic close_epoch();
    reg_data_t value;
    longint unsigned bytes[CLASSES];
    int found;
    int unsigned grants;

    collect(0);
    env.cycles(N_VIS + N_REFILL + 16);
    consume_grants();
    grants = env.monitor.grants.size() - epoch_start;

    // Every grant since the reset was decided after the walk
    for (int i = epoch_start; i < env.monitor.grants.size(); i++)
      nmt_tb_log::check(decision_of(env.monitor.grants[i]) >= walk_end &&
                        decision_of(env.monitor.grants[i]) <
                        env.cycle_of(env.monitor.grants[i].cycle), $sformatf(
                        "grant %0d of flow %0d: time %0d ns is no decision cycle between the walk end %0d and its transfer %0d",
                        i, env.monitor.grants[i].flow, env.monitor.grants[i].time_ns, walk_end,
                        env.cycle_of(env.monitor.grants[i].cycle)));

    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value), 64'(expected_errors), "error status at the end");
    env.master.read_ok(REG_CNT_DROPPED, value);
    nmt_tb_log::check_eq(64'(value), 64'(expected_dropped), "CNT_DROPPED at the end");
    nmt_tb_log::check_eq(64'(env.scoreboard.model_dropped()), 64'(expected_dropped),
                         "events dropped by the model");
    env.master.read_ok(REG_CNT_GRANTS, value);
    nmt_tb_log::check_eq(64'(value), 64'(grants), "CNT_GRANTS since the reset");
    foreach (bytes[c]) bytes[c] = 0;
    for (int i = epoch_start; i < env.monitor.grants.size(); i++)
      bytes[env.monitor.grants[i].cls] += longint'(env.monitor.grants[i].len);
    for (int c = 0; c < CLASSES; c++) begin
      env.master.read_ok(REG_CNT_BYTES + reg_addr_t'(4 * c), value);
      nmt_tb_log::check_eq(64'(value), 64'(32'(bytes[c])), $sformatf("CNT_BYTES[%0d] since the reset",
                                                                    c));
    end

    // The model has no decision left and no backlog, and saw every grant
    // except those a reset discarded before it could check them
    found = nmt_model_final(longint'(tb_cycle()));
    nmt_tb_log::check(found <= 0, $sformatf("model at the end: %0d failures, last: %s", found,
                                            nmt_model_message()));
    nmt_tb_log::check_eq(64'(nmt_model_grants_checked()) + 64'(grants_unchecked),
                         64'(env.scoreboard.grants_seen), "grants checked against the model");
    nmt_tb_log::info($sformatf("%0d grants since the last reset, %0d in all, %0d checked by the model",
                               grants, env.scoreboard.grants_seen, nmt_model_grants_checked()));
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  virtual task body();
    longint low;
    longint high;

    env.scoreboard.require_model(name);
    env.master.bready_percent = 100;
    env.master.rready_percent = 100;
    env.master.max_gap = 1;
    env.scoreboard.set_wait_bound(256);
    trace_grants = $test$plusargs("trace_grants");

    // Walk length after an idle reset, the reference for the resets below
    find_walk_end(env.rng.range(2, 8), walk_idle);
    env.reset(env.rng.range(2, 8));
    poll_walk(low, high);
    walk_end = walk_idle;
    forget_configuration();

    for (int unsigned round = 0; round < RESETS; round++) begin
      configure(round);
      set_pause(PAUSED_CLASS, 1'b1);
      start_traffic();
      reset_in_traffic(round);
    end

    // Fresh configuration and traffic after the last reset, grant by grant
    configure(RESETS);
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 40;
    foreach (flow_tenant[flow]) begin
      if (flow == idle_flows[0] || flow == idle_flows[1] || flow == paced_flow) continue;
      frames(flow, env.rng.range(2, 5), LEN_MIN, LEN_MAX);
    end
    env.dma.pattern = READY_RANDOM;
    enable(1'b1);
    drain(60000, "traffic after the last reset");
    close_epoch();
  endtask

endclass
