// ============================================================================
// nmt_test_pending_end.svh : commands just after a pending removal ends
// ============================================================================

// ----------------------------------------------------------------------------
// test-top-pending-end
// ----------------------------------------------------------------------------
// A flow granted alone is removed while its post-grant event is held, so its
// removal is pending. The event, with EMPTY, is let go, and a move of the
// flow or an add of it is rung from 4 cycles before to 30 cycles after. From
// the cycle
// after the event's visibility the flow is free, so the move must answer
// CMD_ERR_IDLE and the add CMD_OK. Up to and including that cycle the
// removal still waits, which gives CMD_ERR_NOT_READY and CMD_ERR_NOT_IDLE.
class nmt_test_pending_end extends nmt_cmd_lag_base;

  localparam int unsigned CLS = 0;
  localparam int unsigned TENANT = 1;
  localparam int unsigned FLOW = 5;
  localparam int unsigned FRAME_LEN = 100;
  localparam int unsigned HOLD_CYCLES = 300;

  // Effect cycles up to this many cycles after the event's visibility count
  // as just after the end of the removal
  localparam longint NEAR = 16;
  localparam int unsigned NEAR_LEAST = 3;

  bit          flow_added = 1'b0;
  bit          stopped = 1'b0;
  int unsigned move_near = 0;
  int unsigned add_near = 0;

  function new(nmt_tb_env env);
    super.new(env, "pending_end");
  endfunction

  function int reply_index(int unsigned flow);
    foreach (env.qm.replies[i]) if (env.qm.replies[i].flow == flow) return i;
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // Pending removal
  // --------------------------------------------------------------------------
  // Leaves the flow in service with its removal pending and its post-grant
  // event owed, and the argument words set for both the move and the add
  task automatic pending_removal(string what, output grant_rec_t grant, output bit ok);
    longint accepted;
    ok = 1'b0;
    if (!flow_added) begin
      ring(CMD_ADD_FLOW, words(FLOW, TENANT, 0, INV_WEIGHT_ONE), CMD_OK, {what, ": add"},
           accepted);
      collect_timed(0);
      flow_added = 1'b1;
    end

    env.qm.reply_held[FLOW] = 1'b1;
    env.qm.add_frame(FLOW, FRAME_LEN);
    await_grant(grant, {what, ": grant"});
    env.qm.reply_held[FLOW] = 1'b0;
    if (grant.flow != FLOW) begin
      nmt_tb_log::error($sformatf("%s: grant of flow %0d, expected %0d", what, grant.flow, FLOW));
      return;
    end
    env.cycles(2);
    if (reply_index(FLOW) < 0) begin
      nmt_tb_log::error({what, ": no post-grant event owed"});
      return;
    end

    ring(CMD_REMOVE_FLOW, words(FLOW), CMD_OK, {what, ": remove in service"}, accepted);
    collect_timed(0);
    flow_added = 1'b0;
    ring(CMD_NOP, words(FLOW, TENANT, 0, INV_WEIGHT_ONE), CMD_OK, "argument preload", accepted);
    collect_timed(0);
    while (env.cycle_now() < longint'(grant.cycle - env.cycle0_edge) + HOLD_CYCLES)
      @(env.sys.cb);
    ok = 1'b1;
  endtask

  // Lets the post-grant event go, rings the command the given number of
  // cycles later (earlier when negative), and returns the event's visibility
  // and the effect cycle
  task automatic command_after_event(cmd_op_e opcode, cmd_status_e status_free,
                                     cmd_status_e status_pending, int after, string what,
                                     output longint visible, output longint effect);
    int unsigned log_from;
    int reply;
    longint accepted;
    longint reply_accepted;
    visible = -1;
    effect  = -1;
    reply   = reply_index(FLOW);
    if (reply < 0) begin
      nmt_tb_log::error({what, ": post-grant event no longer owed"});
      return;
    end
    log_from = env.qm.log.size();
    if (after < 0) begin
      env.qm.replies[reply].due = tb_cycle() + longint'(-after);
    end else begin
      env.qm.replies[reply].due = tb_cycle();
      env.cycles(after);
    end

    // The flow is free from the cycle after the event's visibility, because
    // a command is applied before an event of the same cycle
    ring(opcode, words(FLOW, TENANT, 0, INV_WEIGHT_ONE), status_free, what, accepted, 0,
         status_pending);
    wait_flow_event(FLOW, log_from, {what, ": post-grant event"}, reply_accepted);
    visible = reply_accepted + longint'(N_VIS);
    rung[rung.size()-1].free_from = visible + 1;
    collect_timed(0);
    effect = done[done.size()-1].effect;
    nmt_tb_log::info($sformatf(
                     "%s: post-grant event visible in cycle %0d, doorbell accepted in %0d, effect in %0d (%0d after the event)",
                     what, visible, accepted, effect, effect - visible));
  endtask

  // --------------------------------------------------------------------------
  // Rounds
  // --------------------------------------------------------------------------
  task automatic move_round(int after);
    grant_rec_t grant;
    longint visible;
    longint effect;
    bit ok;
    string what;
    what = $sformatf("move rung %0d cycles from the event", after);
    env.watchdog.expect_progress(what, 20_000);
    pending_removal(what, grant, ok);
    if (!ok) return;
    command_after_event(CMD_MOVE_FLOW, CMD_ERR_IDLE, CMD_ERR_NOT_READY, after, what, visible,
                        effect);
    if (effect > visible && effect <= visible + NEAR) move_near++;
    env.cycles(N_VIS + N_REFILL);
  endtask

  // A refused add leaves the flow free here and added in the model, so the
  // rounds stop at the first wrong refusal
  task automatic add_round(int after);
    grant_rec_t grant;
    longint visible;
    longint effect;
    bit ok;
    string what;
    int unsigned refused;
    what = $sformatf("add rung %0d cycles from the event", after);
    env.watchdog.expect_progress(what, 20_000);
    pending_removal(what, grant, ok);
    if (!ok) return;
    refused = refused_commands;
    command_after_event(CMD_ADD_FLOW, CMD_OK, CMD_ERR_NOT_IDLE, after, what, visible, effect);
    if (effect > visible && effect <= visible + NEAR) add_near++;
    if (effect > visible) begin
      flow_added = refused_commands == refused;
      if (!flow_added) begin
        nmt_tb_log::error($sformatf(
                          "%s: add of flow %0d refused with its effect %0d cycles after the post-grant event, rounds stopped",
                          what, FLOW, effect - visible));
        stopped = 1'b1;
      end
    end
    env.cycles(N_VIS + N_REFILL);
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  virtual task body();
    longint accepted;

    nmt_tb_log::error_limit = 200;
    error_limit_from_plusargs();
    bring_up();
    configure(TENANT, CLS, INV_WEIGHT_ONE, scenario_sigma(scenario_weight(INV_WEIGHT_ONE)),
              CMD_OK, "tenant of the flow");
    collect();
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 8;
    env.dma.pattern        = READY_ALWAYS;
    enable(1'b1);

    for (int after = -4; after <= 20; after++) move_round(after);
    for (int after = -4; after <= 30 && !stopped; after += 2) add_round(after);

    // The flow added again is scheduled as a new flow
    if (!flow_added && !stopped) begin
      ring(CMD_ADD_FLOW, words(FLOW, TENANT, 0, INV_WEIGHT_ONE), CMD_OK, "last add", accepted);
      collect_timed(0);
      flow_added = 1'b1;
    end
    if (flow_added) begin
      backlog_one(FLOW, accepted, "event of the flow added again", FRAME_LEN);
      drain(20_000, "frame of the flow added again");
    end

    nmt_tb_log::info($sformatf(
                     "%0d moves and %0d adds took effect 1 to %0d cycles after the event's visibility",
                     move_near, add_near, NEAR));
    nmt_tb_log::check(move_near >= NEAR_LEAST && (add_near >= NEAR_LEAST || stopped && add_near != 0),
                      $sformatf(
                      "not reached: %0d moves and %0d adds 1 to %0d cycles after the event, needed %0d each",
                      move_near, add_near, NEAR, NEAR_LEAST));
    close_checks(1'b1);
  endtask

endclass
