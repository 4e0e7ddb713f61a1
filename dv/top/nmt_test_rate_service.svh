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
