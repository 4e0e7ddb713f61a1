// ============================================================================
// nmt_test_rate_service.svh : pacing rate set on a flow in service
// ============================================================================

// ----------------------------------------------------------------------------
// test-top-rate-in-service
// ----------------------------------------------------------------------------
// An unpaced flow is granted with its post-grant event held 600 cycles, and
// a pacing rate is set while it is in service. The rate applies from the
// flow's next grant, so the granted frame advances no release time, the flow
// is due at its post-grant event and is granted again within a refill or a
// few. A second flow of the tenant is backlogged meanwhile. It was served a
// long frame first, so that its start tag lies past the first flow's. The
// case runs at 2 ns a byte (rate_in_service) and at 16 ns a byte
// (rate_in_service_slow).
class nmt_test_rate_in_service extends nmt_cmd_test_base;

  localparam int unsigned CLS = 1;
  localparam int unsigned TENANT = 20;
  localparam int unsigned SERVED = 200;
  localparam int unsigned RIVAL = 201;
  localparam int unsigned FIRST_LEN = 1724;
  localparam int unsigned SECOND_LEN = 1954;
  localparam int unsigned RIVAL_LEN = 809;
  localparam int unsigned RIVAL_FRAMES = 3;
  localparam int unsigned LEAD_LEN = 9000;
  localparam int unsigned HOLD_CYCLES = 600;

  // Grants of the tenant after the post-grant event: the rival's three
  // frames at most, one refill each, with room for the answers
  localparam longint GRANT_WITHIN = (RIVAL_FRAMES + 1) * N_REFILL + 200;

  int unsigned inv_rate;

  function new(nmt_tb_env env, string name, int unsigned inv_rate);
    super.new(env, name);
    this.inv_rate = inv_rate;
  endfunction

  function int reply_index(int unsigned flow);
    foreach (env.qm.replies[i]) if (env.qm.replies[i].flow == flow) return i;
    return -1;
  endfunction

  // First grant of a flow from a monitor index on, waiting up to limit
  task automatic grant_of(int unsigned flow, int unsigned from, int unsigned limit,
                          output grant_rec_t grant, output bit found);
    longint deadline;
    int unsigned at;
    deadline = env.cycle_now() + longint'(limit);
    at       = from;
    found    = 1'b0;
    while (!found && env.cycle_now() <= deadline) begin
      while (!found && at < env.monitor.grants.size()) begin
        grant = env.monitor.grants[at];
        found = grant.flow == flow;
        at++;
      end
      if (!found) @(env.sys.cb);
    end
  endtask

  task automatic served_case();
    grant_rec_t grant;
    grant_rec_t next;
    longint accepted;
    longint decision;
    longint rate_effect;
    longint visible;
    int unsigned log_from;
    int unsigned grant_index;
    int reply;
    bit found;
    string what;

    what = $sformatf("inverse rate 0x%08h", inv_rate);
    env.watchdog.expect_progress(what, 40_000);

    // Rival served ahead of the served flow
    backlog_one(RIVAL, accepted, {what, ": lead frame of the rival"}, LEAD_LEN);
    drain(20_000, {what, ": lead frame of the rival"});

    // Served flow granted unpaced, its post-grant event held
    env.qm.reply_held[SERVED] = 1'b1;
    grant_index = env.monitor.grants.size();
    env.qm.add_frame(SERVED, FIRST_LEN);
    env.qm.add_frame(SERVED, SECOND_LEN);
    await_grant(grant, {what, ": first grant of the served flow"});
    env.qm.reply_held[SERVED] = 1'b0;
    nmt_tb_log::check(grant.flow == SERVED && grant.len == FIRST_LEN, $sformatf(
                      "%s: grant of flow %0d with %0d bytes, expected flow %0d with %0d", what,
                      grant.flow, grant.len, SERVED, FIRST_LEN));
    decision = decision_of(grant);

    // Rival backlogged, then the rate set while the flow is in service
    log_from = env.qm.log.size();
    frames(RIVAL, RIVAL_FRAMES, RIVAL_LEN, RIVAL_LEN);
    wait_flow_event(RIVAL, log_from, {what, ": event of the rival"}, accepted);
    set_flow_rate(SERVED, inv_rate, CMD_OK, {what, ": rate of the flow in service"});
    collect();
    rate_effect = last_effect;

    // Post-grant event with the second frame
    while (env.cycle_now() < longint'(grant.cycle - env.cycle0_edge) + HOLD_CYCLES)
      @(env.sys.cb);
    reply = reply_index(SERVED);
    if (reply < 0) begin
      nmt_tb_log::error({what, ": no post-grant event owed"});
      return;
    end
    log_from = env.qm.log.size();
    env.qm.replies[reply].due = tb_cycle();
    wait_flow_event(SERVED, log_from, {what, ": post-grant event"}, accepted);
    visible = accepted + longint'(N_VIS);

    nmt_tb_log::info($sformatf(
                     "%s: flow %0d decided in cycle %0d, rate command effect %0d, post-grant event visible %0d",
                     what, SERVED, decision, rate_effect, visible));
    nmt_tb_log::check(decision < rate_effect && rate_effect < visible, $sformatf(
                      "%s: not reached: rate command effect %0d not between the decision %0d and the post-grant event %0d",
                      what, rate_effect, decision, visible));

    // The flow is due at once, because its granted frame was not paced
    env.watchdog.expect_progress({what, ": second grant"}, 41_000);
    grant_of(SERVED, grant_index + 1, 40_000, next, found);
    if (!found) begin
      nmt_tb_log::error($sformatf("%s: no second grant of flow %0d", what, SERVED));
    end else begin
      nmt_tb_log::info($sformatf("%s: second grant of flow %0d decided in cycle %0d",
                                 what, SERVED, decision_of(next)));
      nmt_tb_log::check(next.len == SECOND_LEN &&
                        decision_of(next) <= visible + GRANT_WITHIN, $sformatf(
                        "%s: second grant of flow %0d (%0d bytes) decided in cycle %0d, %0d cycles after its post-grant event, expected within %0d",
                        what, SERVED, next.len, decision_of(next), decision_of(next) - visible,
                        GRANT_WITHIN));
    end
    drain(40_000, {what, ": frames of the case"});
  endtask

  virtual task body();
    nmt_tb_log::error_limit = 200;
    error_limit_from_plusargs();
    bring_up();
    configure(TENANT, CLS, INV_WEIGHT_ONE, scenario_sigma(2 * scenario_weight(INV_WEIGHT_ONE)),
              CMD_OK, "tenant");
    add(SERVED, TENANT, INV_WEIGHT_ONE, CMD_OK, "served flow");
    add(RIVAL, TENANT, INV_WEIGHT_ONE, CMD_OK, "rival flow");
    collect();
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 8;
    env.dma.pattern        = READY_ALWAYS;
    enable(1'b1);

    served_case();
    close_checks(1'b1);
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-rate-paced-in-service, test-top-rate-paced-release
// ----------------------------------------------------------------------------
// A paced flow is granted with its post-grant event held 600 cycles (400 in
// the waiting case), and a slower rate is set while it is in service. The granted frame advances R at
// the old rate. In the due case (flow 200, 0.5 ns to 16 ns a byte) R is past
// at the post-grant event, so the flow is granted in the tenant's order, and
// its second frame advances R at the new rate. The post-grant event of the
// second grant is held until that R is due (rate_paced_due), or let go at
// once, so that the third frame waits for it in the release list
// (rate_paced_release). In the waiting case (flow 202, 1 ns to 2 ns a byte,
// rate_paced_release only) R is still ahead at the post-grant event, so the
// flow is released at it.
class nmt_test_rate_paced_service extends nmt_test_rate_in_service;

  localparam int unsigned WAITER = 202;
  localparam int unsigned THIRD_LEN = 64;
  localparam int unsigned DUE_OLD_RATE = 32'h0020_0000;
  localparam int unsigned DUE_NEW_RATE = 32'h0400_0000;
  localparam int unsigned WAIT_OLD_RATE = 32'h0040_0000;
  localparam int unsigned WAIT_NEW_RATE = 32'h0080_0000;
  localparam int unsigned RELEASE_FRAC_W = 22;

  // The waiting flow's own first frame comes from the release list, so its
  // post-grant event is held for less, to keep R ahead of it with margin
  localparam int unsigned WAIT_HOLD_CYCLES = 400;

  // Margin past R before the held event is let go
  localparam longint unsigned DUE_MARGIN_NS = 20;

  bit release_third;
  bit wait_case;

  function new(nmt_tb_env env, string name, bit release_third, bit wait_case);
    super.new(env, name, DUE_NEW_RATE);
    this.release_third = release_third;
    this.wait_case     = wait_case;
  endfunction

  // Time base of cycle n at the reset increment, UQ64.16
  function longint unsigned time_raw(longint n);
    return (n < 1) ? 0 : longint'(n - 1) * longint'(TIME_INC_RESET);
  endfunction

  function longint unsigned whole_ns(longint n);
    return time_raw(n) >> TIME_FRAC_W;
  endfunction

  // ceil of a UQ64.22 release time
  function longint unsigned release_ns(longint unsigned release_time);
    return (release_time + (64'd1 << RELEASE_FRAC_W) - 1) >> RELEASE_FRAC_W;
  endfunction

  // A grant from the release list is decided no earlier than ceil(R), and
  // before the R that the new rate would have given the first frame. The
  // release bound itself is the model's check.
  function void check_release(grant_rec_t grant, longint unsigned release_time,
                              longint unsigned wrong_time, string what);
    longint unsigned due_ns;
    longint unsigned wrong_ns;
    due_ns   = release_ns(release_time);
    wrong_ns = release_ns(wrong_time);
    nmt_tb_log::info($sformatf("%s: due at %0d ns, granted at %0d ns (decision %0d)", what,
                               due_ns, grant.time_ns, decision_of(grant)));
    nmt_tb_log::check(grant.time_ns >= due_ns && grant.time_ns < wrong_ns, $sformatf(
                      "%s: granted at %0d ns, expected from %0d ns and before %0d ns", what,
                      grant.time_ns, due_ns, wrong_ns));
  endfunction

  // Lets the held post-grant event of a flow go, and returns its visibility
  task automatic let_go(int unsigned flow, string what, output longint visible);
    longint accepted;
    int unsigned log_from;
    int reply;
    reply = -1;
    foreach (env.qm.replies[i]) if (env.qm.replies[i].flow == flow) reply = i;
    if (reply < 0) begin
      nmt_tb_log::error({what, ": no post-grant event owed"});
      visible = -1;
      return;
    end
    log_from = env.qm.log.size();
    env.qm.replies[reply].due = tb_cycle();
    wait_flow_event(flow, log_from, what, accepted);
    visible = (accepted < 0) ? -1 : accepted + longint'(N_VIS);
  endtask

  // First grant of a paced flow whose post-grant event is held, then the new
  // rate while it is in service and the post-grant event the given number of
  // cycles after the grant. Returns R after the first grant at the old rate and at the new
  // one, and the cycle in which the post-grant event is visible.
  task automatic paced_grant(int unsigned flow, int unsigned old_rate, int unsigned new_rate,
                             int unsigned frame_count, int unsigned hold, bit rival_frames,
                             string what,
                             output int unsigned grant_index,
                             output longint unsigned release_time,
                             output longint unsigned wrong_time, output longint visible);
    grant_rec_t grant;
    longint accepted;
    longint decision;
    longint rate_effect;
    longint unsigned backlog_time;
    int unsigned log_from;

    set_flow_rate(flow, old_rate, CMD_OK, {what, ": rate of the idle flow"});
    collect();

    env.qm.reply_held[flow] = 1'b1;
    grant_index = env.monitor.grants.size();
    log_from = env.qm.log.size();
    env.qm.add_frame(flow, FIRST_LEN);
    env.qm.add_frame(flow, SECOND_LEN);
    if (frame_count > 2) env.qm.add_frame(flow, THIRD_LEN);
    await_grant(grant, {what, ": first grant"});
    env.qm.reply_held[flow] = 1'b0;
    nmt_tb_log::check(grant.flow == flow && grant.len == FIRST_LEN, $sformatf(
                      "%s: grant of flow %0d with %0d bytes, expected flow %0d with %0d", what,
                      grant.flow, grant.len, flow, FIRST_LEN));
    decision = decision_of(grant);
    wait_flow_event(flow, log_from, {what, ": new backlog"}, accepted);

    // New backlog of an idle flow, R from the time base at its visibility
    backlog_time = time_raw(accepted + longint'(N_VIS)) << (RELEASE_FRAC_W - TIME_FRAC_W);
    release_time = backlog_time + longint'(FIRST_LEN) * longint'(old_rate);
    wrong_time   = backlog_time + longint'(FIRST_LEN) * longint'(new_rate);

    if (rival_frames) begin
      log_from = env.qm.log.size();
      frames(RIVAL, RIVAL_FRAMES, RIVAL_LEN, RIVAL_LEN);
      wait_flow_event(RIVAL, log_from, {what, ": event of the rival"}, accepted);
    end
    set_flow_rate(flow, new_rate, CMD_OK, {what, ": rate of the flow in service"});
    collect();
    rate_effect = last_effect;

    while (env.cycle_now() < longint'(grant.cycle - env.cycle0_edge) + hold) @(env.sys.cb);
    let_go(flow, {what, ": post-grant event"}, visible);
    if (visible < 0) return;

    nmt_tb_log::info($sformatf(
                     "%s: flow %0d decided in cycle %0d, rate command effect %0d, post-grant event visible %0d (%0d ns), R after the grant %0d ns",
                     what, flow, decision, rate_effect, visible, whole_ns(visible),
                     release_ns(release_time)));
    nmt_tb_log::check(decision < rate_effect && rate_effect < visible, $sformatf(
                      "%s: not reached: rate command effect %0d not between the decision %0d and the post-grant event %0d",
                      what, rate_effect, decision, visible));
  endtask

  // R past at the post-grant event
  task automatic due_phase();
    grant_rec_t next;
    grant_rec_t third;
    longint unsigned release_time;
    longint unsigned wrong_time;
    longint visible;
    longint accepted;
    int unsigned grant_index;
    bit found;
    string what;

    what = "due case";
    env.watchdog.expect_progress(what, 40_000);
    backlog_one(RIVAL, accepted, {what, ": lead frame of the rival"}, LEAD_LEN);
    drain(20_000, {what, ": lead frame of the rival"});

    paced_grant(SERVED, DUE_OLD_RATE, DUE_NEW_RATE, 3, HOLD_CYCLES, 1'b1, what, grant_index, release_time,
                wrong_time, visible);
    if (visible < 0) return;
    env.qm.reply_held[SERVED] = !release_third;
    nmt_tb_log::check(release_ns(release_time) <= whole_ns(visible), $sformatf(
                      "%s: not reached: R %0d ns not due at the post-grant event (%0d ns)",
                      what, release_ns(release_time), whole_ns(visible)));

    // Second grant in the tenant's order
    env.watchdog.expect_progress({what, ": second grant"}, 41_000);
    grant_of(SERVED, grant_index + 1, 40_000, next, found);
    env.qm.reply_held[SERVED] = 1'b0;
    if (!found) begin
      nmt_tb_log::error($sformatf("%s: no second grant of flow %0d", what, SERVED));
      return;
    end
    nmt_tb_log::info($sformatf("%s: second grant of flow %0d decided in cycle %0d", what, SERVED,
                               decision_of(next)));
    nmt_tb_log::check(next.len == SECOND_LEN &&
                      decision_of(next) <= visible + GRANT_WITHIN, $sformatf(
                      "%s: second grant of flow %0d (%0d bytes) decided in cycle %0d, %0d cycles after its post-grant event, expected within %0d",
                      what, SERVED, next.len, decision_of(next), decision_of(next) - visible,
                      GRANT_WITHIN));

    // Second frame advances R at the new rate
    release_time += longint'(SECOND_LEN) * longint'(DUE_NEW_RATE);
    wrong_time   += longint'(SECOND_LEN) * longint'(DUE_NEW_RATE);
    env.watchdog.expect_progress({what, ": third grant"}, 41_000);
    if (!release_third) begin
      while (whole_ns(env.cycle_now()) < release_ns(release_time) + DUE_MARGIN_NS)
        @(env.sys.cb);
      let_go(SERVED, {what, ": second post-grant event"}, visible);
      if (visible < 0) return;
      nmt_tb_log::check(release_ns(release_time) <= whole_ns(visible) &&
                        whole_ns(visible) < release_ns(wrong_time), $sformatf(
                        "%s: not reached: second post-grant event at %0d ns, R %0d ns",
                        what, whole_ns(visible), release_ns(release_time)));
    end
    grant_of(SERVED, grant_index + 2, 40_000, third, found);
    if (!found) begin
      nmt_tb_log::error($sformatf("%s: no third grant of flow %0d", what, SERVED));
      return;
    end
    nmt_tb_log::check_eq(64'(third.len), 64'(THIRD_LEN), {what, ": length of the third grant"});
    if (release_third) begin
      check_release(third, release_time, wrong_time, {what, ": third grant"});
    end else begin
      nmt_tb_log::info($sformatf("%s: third grant of flow %0d decided in cycle %0d", what,
                                 SERVED, decision_of(third)));
      nmt_tb_log::check(decision_of(third) <= visible + GRANT_WITHIN, $sformatf(
                        "%s: third grant of flow %0d decided in cycle %0d, %0d cycles after its post-grant event, expected within %0d",
                        what, SERVED, decision_of(third), decision_of(third) - visible,
                        GRANT_WITHIN));
    end
    drain(40_000, {what, ": frames of the case"});
  endtask

  // R still ahead at the post-grant event
  task automatic wait_phase();
    grant_rec_t next;
    longint unsigned release_time;
    longint unsigned wrong_time;
    longint visible;
    int unsigned grant_index;
    bit found;
    string what;

    // Tenant inactive again, so that the flow is decided soon after its event
    env.cycles(N_VIS + N_REFILL + 32);

    what = "waiting case";
    env.watchdog.expect_progress(what, 40_000);
    paced_grant(WAITER, WAIT_OLD_RATE, WAIT_NEW_RATE, 2, WAIT_HOLD_CYCLES, 1'b0, what, grant_index, release_time,
                wrong_time, visible);
    if (visible < 0) return;
    nmt_tb_log::check(release_ns(release_time) > whole_ns(visible), $sformatf(
                      "%s: not reached: R %0d ns already due at the post-grant event (%0d ns)",
                      what, release_ns(release_time), whole_ns(visible)));

    env.watchdog.expect_progress({what, ": second grant"}, 41_000);
    grant_of(WAITER, grant_index + 1, 40_000, next, found);
    if (!found) begin
      nmt_tb_log::error($sformatf("%s: no second grant of flow %0d", what, WAITER));
      return;
    end
    nmt_tb_log::check_eq(64'(next.len), 64'(SECOND_LEN), {what, ": length of the second grant"});
    check_release(next, release_time, wrong_time, {what, ": second grant"});
    drain(40_000, {what, ": frames of the case"});
  endtask

  virtual task body();
    nmt_tb_log::error_limit = 200;
    error_limit_from_plusargs();
    bring_up();
    configure(TENANT, CLS, INV_WEIGHT_ONE, scenario_sigma(3 * scenario_weight(INV_WEIGHT_ONE)),
              CMD_OK, "tenant");
    add(SERVED, TENANT, INV_WEIGHT_ONE, CMD_OK, "paced flow");
    add(RIVAL, TENANT, INV_WEIGHT_ONE, CMD_OK, "rival flow");
    add(WAITER, TENANT, INV_WEIGHT_ONE, CMD_OK, "waiting flow");
    collect();
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 8;
    env.dma.pattern        = READY_ALWAYS;
    enable(1'b1);

    due_phase();
    if (wait_case) wait_phase();
    close_checks(1'b1);
  endtask

endclass
