// ============================================================================
// nmt_test_pending_end.svh : commands just after a pending removal ends
// ============================================================================

// ----------------------------------------------------------------------------
// test-top-pending-end
// ----------------------------------------------------------------------------
// Flow 5 of tenant 1 (class 0) is granted a 100-byte frame alone and removed
// while its post-grant event is held, so its removal is pending. A few
// random commands on other flows and on flow 5 follow, each rung with the
// command queue empty. The post-grant event, with EMPTY, is then let go so
// that it is visible in cycle v, and a move or an add of flow 5 is rung so
// that its effect cycle E = A + N_VIS falls at a chosen offset from v, from
// v - 2 to v + 10. A command is applied before an event of its own cycle, so
// up to E = v the removal still waits (CMD_ERR_NOT_READY for the move,
// CMD_ERR_NOT_IDLE for the add) and from E = v + 1 the flow is free
// (CMD_ERR_IDLE for the move, CMD_OK for the add). Every status is also
// checked against the model.
class nmt_test_pending_end extends nmt_cmd_lag_base;

  localparam int unsigned CLS = 0;
  localparam int unsigned TENANT = 1;
  localparam int unsigned FLOW = 5;
  localparam int unsigned FRAME_LEN = 100;

  // Tenant and flows of the random commands
  localparam int unsigned OTHER_CLASS = 1;
  localparam int unsigned OTHER_TENANT = 2;
  localparam int unsigned OTHER_FIRST = 100;
  localparam int unsigned OTHER_FLOWS = 4;
  localparam int unsigned FREE_FLOW = 200;
  localparam int unsigned PACE_ONE = 32'd4_194_304;

  // Offsets of E from the event's visibility, and tries of each
  localparam int OFFSET_FIRST = -2;
  localparam int OFFSET_LAST = 10;
  localparam int unsigned TRIES = 4;
  localparam int unsigned DOORBELL_LEAD = 16;

  bit          flow_added = 1'b0;
  bit          reached_move[int];
  bit          reached_add[int];

  // Aim of the doorbell and the event, corrected after every round, and the
  // cycles by which the last effect cycle followed A + N_VIS
  longint      write_latency = 2;
  longint      event_lead = 1;
  longint      effect_bias = 0;

  function new(nmt_tb_env env);
    super.new(env, "pending_end");
  endfunction

  function int reply_index(int unsigned flow);
    foreach (env.qm.replies[i]) if (env.qm.replies[i].flow == flow) return i;
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // Random commands
  // --------------------------------------------------------------------------
  // One command whose status the specification fixes: a NOP, a weight or
  // rate of an idle flow of the other tenant, the other tenant's weight, a
  // remove of a free flow, or a weight or rate of flow 5 while its removal
  // is pending
  task automatic random_command(string what);
    longint accepted;
    int unsigned other;
    int unsigned inv;
    other = OTHER_FIRST + env.rng.below(OTHER_FLOWS);
    inv   = env.rng.chance(50) ? INV_WEIGHT_ONE : 2 * INV_WEIGHT_ONE;
    case (env.rng.below(7))
      0: ring(CMD_NOP, words(), CMD_OK, {what, ": nop"}, accepted);
      1: ring(CMD_SET_FLOW_WEIGHT, words(other, 0, 0, inv), CMD_OK, $sformatf(
              "%s: weight of idle flow %0d", what, other), accepted);
      2: ring(CMD_SET_FLOW_RATE, words(other, 0, 0, 0, 0, 0, env.rng.chance(50) ? PACE_ONE : 0),
              CMD_OK, $sformatf("%s: rate of idle flow %0d", what, other), accepted);
      3: ring(CMD_SET_TENANT_WEIGHT, words(0, OTHER_TENANT, 0, inv), CMD_OK, {
              what, ": weight of the other tenant"}, accepted);
      4: ring(CMD_REMOVE_FLOW, words(FREE_FLOW), CMD_ERR_IDLE, {what, ": remove of a free flow"},
              accepted);
      5: ring(CMD_SET_FLOW_WEIGHT, words(FLOW, 0, 0, inv), CMD_ERR_NOT_READY, {
              what, ": weight of the removal-pending flow"}, accepted);
      default:
        ring(CMD_SET_FLOW_RATE, words(FLOW, 0, 0, 0, 0, 0, PACE_ONE), CMD_ERR_NOT_READY, {
             what, ": rate of the removal-pending flow"}, accepted);
    endcase
    collect_timed(0);
  endtask

  // --------------------------------------------------------------------------
  // Pending removal
  // --------------------------------------------------------------------------
  // Leaves the flow in service with its removal pending and its post-grant
  // event owed, then random commands, and the argument words set for both
  // the move and the add
  task automatic pending_removal(string what, output bit ok);
    grant_rec_t grant;
    longint accepted;
    int unsigned commands;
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
    commands = env.rng.range(1, 3);
    for (int unsigned k = 0; k < commands; k++) random_command(what);
    ring(CMD_NOP, words(FLOW, TENANT, 0, INV_WEIGHT_ONE), CMD_OK, "argument preload", accepted);
    collect_timed(0);
    ok = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Aimed command
  // --------------------------------------------------------------------------
  // Lets the post-grant event go and rings the command so that its effect
  // cycle falls target cycles after the event's visibility. Returns the
  // offset reached and the status that the specification gives there.
  task automatic aimed(cmd_op_e opcode, cmd_status_e status_free, cmd_status_e status_pending,
                       int target, string what, output longint offset,
                       output int unsigned status_due);
    axil_result_t result;
    int unsigned log_from;
    int reply;
    longint start;
    longint goal_accept;
    longint goal_event;
    longint accepted;
    longint event_accepted;
    longint visible;
    bit exact;

    offset      = -1000;
    status_due  = '1;
    reply       = reply_index(FLOW);
    if (reply < 0) begin
      nmt_tb_log::error({what, ": post-grant event no longer owed"});
      return;
    end
    log_from    = env.qm.log.size();
    exact       = owed.size() == 0;
    start       = env.cycle_now() + 4;
    goal_accept = start + longint'(DOORBELL_LEAD) + write_latency;
    goal_event  = goal_accept - longint'(target) + effect_bias;
    env.until_cycle(start);
    fork
      begin
        env.cycles(DOORBELL_LEAD);
        env.master.write(REG_CMD_DOORBELL, 32'(opcode), '1, result, AXIL_ORDER_TOGETHER);
      end
      begin
        env.until_cycle(goal_event - event_lead);
        reply = reply_index(FLOW);
        if (reply >= 0) env.qm.replies[reply].due = tb_cycle();
      end
    join
    nmt_tb_log::check(result.done && result.resp == AXI_RESP_OKAY, {what, ": doorbell"});
    accepted = env.cycle_of(result.rise_edge);
    wait_flow_event(FLOW, log_from, {what, ": post-grant event"}, event_accepted);
    visible = event_accepted + longint'(N_VIS);

    // The flow is free from the cycle after the event's visibility, because
    // a command is applied before an event of the same cycle
    owed.push_back('{opcode: opcode, status: status_free, what: what});
    rung.push_back('{accepted: accepted, exact: exact, free_from: visible + 1,
                     status_before: status_pending});
    commands_issued++;
    collect_timed(0);
    if (done.size() == 0) return;
    offset = done[done.size()-1].effect - visible;
    status_due  = (offset > 0) ? status_free : status_pending;
    write_latency += accepted - goal_accept;
    event_lead    += event_accepted - goal_event;
    effect_bias    = offset - (accepted - event_accepted);
    nmt_tb_log::info($sformatf(
                     "%s: post-grant event visible in cycle %0d, doorbell accepted in %0d, effect in %0d (%0d after the event)",
                     what, visible, accepted, done[done.size()-1].effect, offset));
  endtask

  // --------------------------------------------------------------------------
  // Rounds
  // --------------------------------------------------------------------------
  task automatic move_round(int target);
    longint offset;
    int unsigned status;
    bit ok;
    string what;
    for (int unsigned t = 0; t < TRIES && !reached_move.exists(target); t++) begin
      what = $sformatf("move aimed %0d cycles after the event", target);
      env.watchdog.expect_progress(what, 20_000);
      pending_removal(what, ok);
      if (!ok) return;
      aimed(CMD_MOVE_FLOW, CMD_ERR_IDLE, CMD_ERR_NOT_READY, target, what, offset, status);
      if (offset >= OFFSET_FIRST && offset <= OFFSET_LAST) reached_move[int'(offset)] = 1'b1;
      env.cycles(N_VIS + N_REFILL);
    end
  endtask

  // An add that the block answers otherwise than the specification leaves
  // the flow added in one of the block and the model and free in the other.
  // A remove then makes it free in both, so that the next round starts from
  // the same state, and its own status is judged by the model's state.
  task automatic add_round(int target);
    longint offset;
    int unsigned status;
    int unsigned refused;
    bit ok;
    longint accepted;
    string what;
    for (int unsigned t = 0; t < TRIES && !reached_add.exists(target); t++) begin
      what = $sformatf("add aimed %0d cycles after the event", target);
      env.watchdog.expect_progress(what, 20_000);
      pending_removal(what, ok);
      if (!ok) return;
      refused = refused_commands;
      aimed(CMD_ADD_FLOW, CMD_OK, CMD_ERR_NOT_IDLE, target, what, offset, status);
      if (offset >= OFFSET_FIRST && offset <= OFFSET_LAST) reached_add[int'(offset)] = 1'b1;
      flow_added = status == CMD_OK;
      if ((refused_commands == refused) != flow_added) begin
        ring(CMD_REMOVE_FLOW, words(FLOW), flow_added ? CMD_OK : CMD_ERR_IDLE, {
             what, ": remove after a wrong answer"}, accepted);
        collect_timed(0);
        flow_added = 1'b0;
      end
      env.cycles(N_VIS + N_REFILL);
    end
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  virtual task body();
    longint accepted;
    string missing;

    nmt_tb_log::error_limit = 200;
    error_limit_from_plusargs();
    bring_up();
    configure(TENANT, CLS, INV_WEIGHT_ONE, scenario_sigma(scenario_weight(INV_WEIGHT_ONE)),
              CMD_OK, "tenant of the flow");
    configure(OTHER_TENANT, OTHER_CLASS, INV_WEIGHT_ONE,
              scenario_sigma(OTHER_FLOWS * scenario_weight(INV_WEIGHT_ONE)), CMD_OK,
              "tenant of the random commands");
    for (int unsigned k = 0; k < OTHER_FLOWS; k++)
      add(OTHER_FIRST + k, OTHER_TENANT, INV_WEIGHT_ONE, CMD_OK, "idle flow of the other tenant");
    collect();
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 8;
    env.dma.pattern        = READY_ALWAYS;
    enable(1'b1);

    for (int target = OFFSET_FIRST; target <= OFFSET_LAST; target++) move_round(target);
    for (int target = OFFSET_FIRST; target <= OFFSET_LAST; target++) add_round(target);

    // The flow added again is scheduled as a new flow
    if (!flow_added) begin
      ring(CMD_ADD_FLOW, words(FLOW, TENANT, 0, INV_WEIGHT_ONE), CMD_OK, "last add", accepted);
      collect_timed(0);
      flow_added = 1'b1;
    end
    backlog_one(FLOW, accepted, "event of the flow added again", FRAME_LEN);
    drain(20_000, "frame of the flow added again");

    missing = "";
    for (int offset = OFFSET_FIRST; offset <= OFFSET_LAST; offset++) begin
      if (!reached_move.exists(offset)) missing = {missing, $sformatf(" move %0d", offset)};
      if (!reached_add.exists(offset)) missing = {missing, $sformatf(" add %0d", offset)};
    end
    nmt_tb_log::info($sformatf("%0d move and %0d add offsets reached from %0d to %0d",
                               reached_move.size(), reached_add.size(), OFFSET_FIRST,
                               OFFSET_LAST));
    nmt_tb_log::check(missing == "", {"not reached, effect cycle offsets:", missing});
    model_checks();
    close_checks(1'b1);
  endtask

endclass
