// ============================================================================
// nmt_test_effect_readd.svh : re-add of a flow removed while idle
// ============================================================================
class nmt_test_effect_readd extends nmt_cmd_test_base;

  localparam int unsigned CLS = 0;
  localparam int unsigned TENANT = 1;
  localparam int unsigned PENDING_FLOW = 5;
  localparam int unsigned IDLE_FLOW = 31;
  localparam int unsigned HOLD_CYCLES = 300;

  // Offsets of the remove's effect cycle from the visibility of the
  // pending flow's post-grant event, and the window of the known case
  int offset_from = 0;
  int offset_to   = 40;
  int offset_step = 2;
  localparam int WINDOW_LOW = 10;
  localparam int WINDOW_HIGH = 20;

  longint      write_latency = 2;
  int unsigned in_window     = 0;
  bit          stopped       = 1'b0;

  function new(nmt_tb_env env);
    super.new(env, "effect_readd");
  endfunction

  function int reply_index(int unsigned flow);
    foreach (env.qm.replies[i]) if (env.qm.replies[i].flow == flow) return i;
    return -1;
  endfunction

  // Rings one doorbell with the argument words already written and returns
  // the cycle in which the write took effect
  task automatic doorbell(cmd_op_e opcode, string what, output longint accepted);
    axil_result_t result;
    env.master.write(REG_CMD_DOORBELL, 32'(opcode), '1, result, AXIL_ORDER_TOGETHER);
    nmt_tb_log::check(result.done && result.resp == AXI_RESP_OKAY, {what, ": doorbell"});
    owed.push_back('{opcode: opcode, status: CMD_OK, what: what});
    commands_issued++;
    accepted = env.cycle_of(result.rise_edge);
  endtask

  // --------------------------------------------------------------------------
  // One round
  // --------------------------------------------------------------------------
  // The pending flow is granted alone, so its tenant defers, and its
  // post-grant event is held while its remove makes the removal pending.
  // The event is then let go, and the idle flow is removed and added again
  // at the aimed offset after the event's visibility.
  task automatic round(int aim);
    grant_rec_t  grant;
    int          reply;
    int unsigned log_from;
    longint      reply_accepted;
    longint      visible;
    longint      start;
    longint      remove_rung;
    longint      add_rung;
    longint      remove_effect;
    longint      readd_accepted;
    bit          waited;
    int unsigned refused;
    longint      add_effect;
    string       what;

    what = $sformatf("re-add at aimed offset %0d", aim);
    env.watchdog.expect_progress(what, 40_000);
    add(PENDING_FLOW, TENANT, INV_WEIGHT_ONE, CMD_OK, "flow whose removal is pending");
    collect();

    env.qm.reply_held[PENDING_FLOW] = 1'b1;
    frames(PENDING_FLOW, 1, LEN_MIN, LEN_MAX);
    await_grant(grant, {what, ": grant of the pending flow"});
    env.qm.reply_held[PENDING_FLOW] = 1'b0;
    if (grant.flow != PENDING_FLOW) begin
      nmt_tb_log::error($sformatf(
                        "%s: grant of flow %0d, expected %0d", what, grant.flow, PENDING_FLOW));
      return;
    end
    env.cycles(2);
    reply = reply_index(PENDING_FLOW);
    if (reply < 0) begin
      nmt_tb_log::error({what, ": no post-grant event owed"});
      return;
    end
    remove(PENDING_FLOW, CMD_OK, "flow in service, removal pending");
    collect();

    // Both later commands need only their doorbells
    preload(words(IDLE_FLOW, TENANT, 0, INV_WEIGHT_ONE));
    collect();
    while (env.cycle_now() < longint'(grant.cycle - env.cycle0_edge) + HOLD_CYCLES) @(env.sys.cb);

    // Post-grant event let go, then the idle flow removed and added again
    log_from = env.qm.log.size();
    reply    = reply_index(PENDING_FLOW);
    if (reply < 0) begin
      nmt_tb_log::error({what, ": post-grant event no longer owed"});
      return;
    end
    env.qm.replies[reply].due = tb_cycle();
    wait_flow_event(PENDING_FLOW, log_from, {what, ": post-grant event"}, reply_accepted);
    visible = reply_accepted + longint'(N_VIS);
    start   = visible - longint'(N_VIS) + longint'(aim) - write_latency;
    waited  = start > env.cycle_now();
    if (waited) env.until_cycle(start);
    doorbell(CMD_REMOVE_FLOW, "idle flow removed", remove_rung);
    doorbell(CMD_ADD_FLOW, "idle flow added again", add_rung);
    if (waited) write_latency = remove_rung - start;
    collect(1);
    remove_effect = last_effect;
    refused       = refused_commands;
    collect();
    add_effect = last_effect;
    refused    = refused_commands - refused;

    nmt_tb_log::info($sformatf(
                     "%s: post-grant event visible %0d, remove effect %0d (offset %0d), add rung %0d, add effect %0d",
                     what,
                     visible,
                     remove_effect,
                     remove_effect - visible,
                     add_rung,
                     last_effect
                     ));
    if (remove_effect - visible >= WINDOW_LOW && remove_effect - visible <= WINDOW_HIGH)
      in_window++;

    // A refused add leaves the flow free here and added in the model, so
    // the sweep stops at the first refusal
    if (refused != 0) begin
      nmt_tb_log::error($sformatf(
                        "%s: add of flow %0d refused, %0d cycles after its remove took effect %0d cycles after the post-grant event of flow %0d",
                        what,
                        IDLE_FLOW,
                        add_effect - remove_effect,
                        remove_effect - visible,
                        PENDING_FLOW
                        ));
      stopped = 1'b1;
      return;
    end

    // The flow added again is scheduled as a new flow
    backlog_one(IDLE_FLOW, readd_accepted, {what, ": event of the flow added again"});
    drain(20_000, what);
    env.cycles(N_VIS + N_REFILL + 16);
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  virtual task body();
    error_limit_from_plusargs();
    void'($value$plusargs("readd_from=%d", offset_from));
    void'($value$plusargs("readd_to=%d", offset_to));
    void'($value$plusargs("readd_step=%d", offset_step));
    bring_up();
    configure(TENANT, CLS, INV_WEIGHT_ONE, scenario_sigma(2 * scenario_weight(INV_WEIGHT_ONE)),
              CMD_OK, "tenant of both flows");
    add(IDLE_FLOW, TENANT, INV_WEIGHT_ONE, CMD_OK, "idle flow");
    collect();
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 8;
    env.dma.pattern        = READY_ALWAYS;
    enable(1'b1);

    for (int aim = offset_from; aim <= offset_to && !stopped; aim += offset_step) round(aim);

    nmt_tb_log::info($sformatf(
                     "%0d rounds with the remove %0d to %0d cycles after the event",
                     in_window,
                     WINDOW_LOW,
                     WINDOW_HIGH
                     ));
    if (!stopped)
      nmt_tb_log::check(in_window >= 3, $sformatf(
                        "remove %0d to %0d cycles after the post-grant event reached %0d times, needed 3",
                        WINDOW_LOW,
                        WINDOW_HIGH,
                        in_window
                        ));
    close_checks(1'b1);
  endtask

endclass
