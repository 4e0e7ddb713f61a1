// ============================================================================
// nmt_test_rt_rebase.svh : moves rebased at the post-grant event or release
// ============================================================================

// ----------------------------------------------------------------------------
// test-top-move-rebase
// ----------------------------------------------------------------------------
// A runner flow drives the old tenant's virtual time far ahead of the new
// tenant's. A flow in service and a waiting flow of the old tenant are then
// moved to the new tenant, which serves two flows of its own, and each is
// rebased at its post-grant event or release (block specification, section
// 6.12). The rebased start tag lies within one frame of the new tenant's
// virtual time, so the moved flow is granted after at most REBASE_LOCAL_BOUND
// grants of the new tenant's own flows. Kept at its old tags it would wait
// behind every one of them. Every grant is also checked against the model.
class nmt_test_rt_move_rebase extends nmt_cmd_test_base;

  localparam int unsigned OLD_CLASS = 2;
  localparam int unsigned NEW_CLASS = 3;
  localparam int unsigned OLD_TENANT = 10;
  localparam int unsigned NEW_TENANT = 11;
  localparam int unsigned RUNNER = 200;
  localparam int unsigned SERVED_MOVER = 201;
  localparam int unsigned WAITING_MOVER = 202;
  localparam int unsigned LOCAL_FIRST = 203;
  localparam int unsigned LOCALS = 2;

  // Sigma of both tenants, a quarter, which holds the rule for four flows of
  // weight one
  localparam int unsigned TENANT_SIGMA = 32'h0040_0000;

  // Equal frames, so that each local flow's finish tag moves by one frame a
  // grant. A moved flow starts at most one frame past the new tenant's
  // virtual time and finishes one frame later, so each local flow passes its
  // finish tag within three grants.
  localparam int unsigned FRAME = 9000;
  localparam int unsigned LOCAL_FRAMES = 16;
  localparam int unsigned REBASE_LOCAL_BOUND = 3 * LOCALS + 2;

  // Pacing of the waiting flow, 0.8 ns per byte (10 Gb/s), so that one frame
  // keeps it in the release list for about 3,000 cycles
  localparam int unsigned PACE_INV_RATE = 32'd3_355_443;
  localparam int unsigned RELEASE_WAIT = 4_500;

  int unsigned reached = 0;

  function new(nmt_tb_env env);
    super.new(env, "move_rebase");
  endfunction

  function int reply_index(int unsigned flow);
    foreach (env.qm.replies[i]) if (env.qm.replies[i].flow == flow) return i;
    return -1;
  endfunction

  // Next grant of the flow, with the grants of the new tenant's own flows
  // decided before it counted
  task automatic await_mover(int unsigned flow, input longint after, string what,
                             output grant_rec_t grant, output int unsigned locals_before,
                             output bit ok);
    ok = 1'b0;
    locals_before = 0;
    for (int k = 0; k < 200; k++) begin
      env.watchdog.expect_progress(what, 40_100);
      next_grant(grant, 40_000, what, ok);
      if (!ok) return;
      if (grant.flow == flow) begin
        return;
      end
      if (grant.flow >= LOCAL_FIRST && grant.flow < LOCAL_FIRST + LOCALS &&
          decision_of(grant) >= after)
        locals_before++;
    end
    ok = 1'b0;
    nmt_tb_log::error({what, ": flow not granted"});
  endtask

  task automatic local_backlog();
    for (int unsigned k = 0; k < LOCALS; k++)
      frames(LOCAL_FIRST + k, LOCAL_FRAMES, FRAME, FRAME);
  endtask

  // --------------------------------------------------------------------------
  // Flow in service
  // --------------------------------------------------------------------------
  task automatic in_service();
    grant_rec_t grant;
    longint effect;
    longint visible;
    longint accepted;
    int unsigned log_from;
    int unsigned locals_before;
    int reply;
    bit ok;
    string what = "flow moved in service";

    frames(RUNNER, 8, FRAME, FRAME);
    env.qm.reply_held[SERVED_MOVER] = 1'b1;
    frames(SERVED_MOVER, 3, FRAME, FRAME);
    await_mover(SERVED_MOVER, 0, {what, ": first grant"}, grant, locals_before, ok);
    if (!ok) return;
    env.qm.reply_held[SERVED_MOVER] = 1'b0;
    env.cycles(2);
    if (reply_index(SERVED_MOVER) < 0) begin
      nmt_tb_log::error({what, ": no post-grant event owed"});
      return;
    end

    move(SERVED_MOVER, NEW_TENANT, CMD_OK, {what, ": move"});
    collect();
    effect = last_effect;
    local_backlog();
    env.cycles(N_VIS + 2 * N_REFILL);

    // Post-grant event sent, with the next frame's length
    log_from = env.qm.log.size();
    reply = reply_index(SERVED_MOVER);
    if (reply < 0) begin
      nmt_tb_log::error({what, ": post-grant event lost"});
      return;
    end
    env.qm.replies[reply].due = tb_cycle();
    accepted = -1;
    for (int k = 0; k < 4000 && accepted < 0; k++) begin
      for (int i = log_from; i < env.qm.log.size(); i++)
        if (env.qm.log[i].flow == SERVED_MOVER && env.qm.log[i].flags[EVT_FLAG_POST_GRANT])
          accepted = env.cycle_of(env.qm.log[i].cycle);
      if (accepted < 0) @(env.sys.cb);
    end
    if (accepted < 0) begin
      nmt_tb_log::error({what, ": post-grant event not sent"});
      return;
    end
    visible = accepted + longint'(N_VIS);
    nmt_tb_log::check(effect < visible, $sformatf(
                      "%s: move effect %0d before the post-grant event's visibility %0d", what,
                      effect, visible));

    await_mover(SERVED_MOVER, visible, what, grant, locals_before, ok);
    if (!ok) return;
    nmt_tb_log::info($sformatf(
                     "%s: effect %0d, post-grant event visible %0d, next grant decided %0d after %0d local grants",
                     what, effect, visible, decision_of(grant), locals_before));
    nmt_tb_log::check_eq(64'(grant.cls), 64'(NEW_CLASS), {what, ": class of the next grant"});
    nmt_tb_log::check(locals_before <= REBASE_LOCAL_BOUND, $sformatf(
                      "%s: %0d grants of the new tenant's flows before the moved flow, bound %0d",
                      what, locals_before, REBASE_LOCAL_BOUND));
    reached++;
    drain(200_000, what);
  endtask

  // --------------------------------------------------------------------------
  // Waiting flow
  // --------------------------------------------------------------------------
  // The new class is paused over the release, so that the release bound of
  // specification section 6.11 does not apply, and resumed with the moved
  // flow and the local flows listed together.
  task automatic waiting();
    grant_rec_t grant;
    longint decision;
    longint effect;
    longint reply_seen;
    longint resume;
    int unsigned locals_before;
    bit ok;
    string what = "flow moved while waiting";

    frames(RUNNER, 8, FRAME, FRAME);
    frames(WAITING_MOVER, 3, FRAME, FRAME);
    await_mover(WAITING_MOVER, 0, {what, ": first grant"}, grant, locals_before, ok);
    if (!ok) return;
    decision = decision_of(grant);

    // Its post-grant event puts it in the release list
    reply_seen = -1;
    for (int k = 0; k < 400 && reply_seen < 0; k++) begin
      reply_seen = reply_of(grant);
      if (reply_seen < 0) @(env.sys.cb);
    end
    if (reply_seen < 0) begin
      nmt_tb_log::error({what, ": post-grant event not sent"});
      return;
    end
    set_pause(NEW_CLASS, 1'b1);
    env.until_cycle(reply_seen + longint'(N_VIS) + 2);
    move(WAITING_MOVER, NEW_TENANT, CMD_OK, {what, ": move"});
    collect();
    effect = last_effect;
    local_backlog();
    env.until_cycle(decision + longint'(RELEASE_WAIT));
    resume = tb_cycle();
    set_pause(NEW_CLASS, 1'b0);
    nmt_tb_log::check(effect < decision + 2_000, $sformatf(
                      "%s: move effect %0d well before the release, decision %0d", what, effect,
                      decision));

    await_mover(WAITING_MOVER, resume, what, grant, locals_before, ok);
    if (!ok) return;
    nmt_tb_log::info($sformatf(
                     "%s: decision %0d, effect %0d, class resumed %0d, next grant decided %0d after %0d local grants",
                     what, decision, effect, resume, decision_of(grant), locals_before));
    nmt_tb_log::check_eq(64'(grant.cls), 64'(NEW_CLASS), {what, ": class of the next grant"});
    nmt_tb_log::check(locals_before <= REBASE_LOCAL_BOUND, $sformatf(
                      "%s: %0d grants of the new tenant's flows before the moved flow, bound %0d",
                      what, locals_before, REBASE_LOCAL_BOUND));
    reached++;
    drain(200_000, what);
  endtask

  virtual task body();
    error_limit_from_plusargs();
    bring_up();
    configure(OLD_TENANT, OLD_CLASS, INV_WEIGHT_ONE, TENANT_SIGMA, CMD_OK, "old tenant");
    configure(NEW_TENANT, NEW_CLASS, INV_WEIGHT_ONE, TENANT_SIGMA, CMD_OK, "new tenant");
    add(RUNNER, OLD_TENANT, INV_WEIGHT_ONE, CMD_OK, "runner");
    add(SERVED_MOVER, OLD_TENANT, INV_WEIGHT_ONE, CMD_OK, "flow to move in service");
    add(WAITING_MOVER, OLD_TENANT, INV_WEIGHT_ONE, CMD_OK, "flow to move while waiting",
        PACE_INV_RATE);
    for (int unsigned k = 0; k < LOCALS; k++)
      add(LOCAL_FIRST + k, NEW_TENANT, INV_WEIGHT_ONE, CMD_OK, "flow of the new tenant");
    collect();
    env.dma.pattern = READY_ALWAYS;
    enable(1'b1);

    // Old tenant's virtual time run far ahead
    frames(RUNNER, 40, FRAME, FRAME);
    drain(200_000, "runner");

    in_service();
    waiting();
    nmt_tb_log::check_eq(64'(reached), 64'd2, "cases reached");
    close_checks(1'b1);
  endtask

endclass
