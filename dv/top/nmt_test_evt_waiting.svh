// ============================================================================
// nmt_test_evt_waiting.svh : events for a waiting flow with removal pending
// ============================================================================

// ----------------------------------------------------------------------------
// test-top-waiting-removal-events
// ----------------------------------------------------------------------------
// A flow paced at 800 ns a byte waits in the release list after its first
// grant and is removed there, so its removal is pending until its release.
// The flow is added unpaced and its rate is set while it is the committed
// head, so that its first grant needs no release.
// Row "Waiting, removal pending" of the event table (Normanton-TM Block
// Specification, section 3.2): an unflagged event is coalesced with no
// error and no count, and a post-grant event, with a length or EMPTY, is
// dropped with ERR_EVT_UNEXPECTED. The release then frees the flow without
// listing it, and the id can be added again.
class nmt_test_waiting_removal_events extends nmt_cmd_test_base;

  // 64 bytes at 800 ns a byte hold the flow for 51,200 ns, about 21,800 cycles
  localparam int unsigned FIRST_LEN = LEN_MIN;
  localparam longint RELEASE_CYCLES = 21_800;

  function new(nmt_tb_env env);
    super.new(env, "waiting_removal_events");
  endfunction

  virtual task body();
    int unsigned tenant;
    int unsigned paced;
    int unsigned other;
    grant_rec_t grant;
    longint reply;
    longint decision;
    int unsigned log_from;

    error_limit_from_plusargs();
    bring_up();
    tenant = env.rng.below(TENANTS);
    paced  = env.rng.below(FLOWS / 2) * 2;
    other  = paced + 1;
    configure(tenant, 0, INV_WEIGHT_ONE, scenario_sigma(2 * scenario_weight(INV_WEIGHT_ONE)),
              CMD_OK, "tenant");
    add(paced, tenant, INV_WEIGHT_ONE, CMD_OK, "flow to pace");
    add(other, tenant, INV_WEIGHT_ONE, CMD_OK, "unpaced flow");
    collect();

    // First grant at once, then the post-grant event with a length sends the
    // flow to the release list
    env.qm.add_frame(paced, FIRST_LEN);
    env.qm.add_frame(paced, 1000);
    wait_flow_event(paced, 0, "backlog of the flow to pace", reply);
    env.until_cycle(reply + longint'(N_VIS) + 1);
    set_flow_rate(paced, CMD_RATE_MAX, CMD_OK, "pacing of the committed head");
    collect();
    enable(1'b1);
    await_grant(grant, "first grant of the paced flow");
    nmt_tb_log::check_eq(64'(grant.flow), 64'(paced), "first grant");
    decision = decision_of(grant);
    log_from = env.qm.log.size();
    wait_flow_event(paced, log_from, "post-grant event of the paced flow", reply);
    env.until_cycle(reply + longint'(N_VIS) + 2);

    remove(paced, CMD_OK, "remove of the waiting flow");
    collect();
    qm_forget(paced);
    nmt_tb_log::check(last_effect < decision + RELEASE_CYCLES - 2000, $sformatf(
                      "remove in cycle %0d, too close to the release near cycle %0d",
                      last_effect, decision + RELEASE_CYCLES));

    // The three event forms while the removal waits for the release
    probe_event(paced, 1000, 2'b00, -1, "unflagged event, waiting with removal pending");
    probe_event(paced, 1000, 2'b01, ERR_EVT_UNEXPECTED,
                "post-grant event with a length, waiting with removal pending");
    probe_event(paced, 0, 2'b11, ERR_EVT_UNEXPECTED,
                "post-grant event with EMPTY, waiting with removal pending");
    probe_event(paced, 1000, 2'b00, -1, "second unflagged event, waiting with removal pending");
    add(paced, tenant, INV_WEIGHT_ONE, CMD_ERR_NOT_IDLE, "add before the release");
    collect();
    nmt_tb_log::check(env.cycle_now() < decision + RELEASE_CYCLES - 500, $sformatf(
                      "events done in cycle %0d, too close to the release near cycle %0d",
                      env.cycle_now(), decision + RELEASE_CYCLES));

    // The release makes the flow free, and the other flow is still served
    env.qm.add_frame(other, 700);
    env.watchdog.expect_progress("release of the removed flow", int'(RELEASE_CYCLES) + 4000);
    env.until_cycle(decision + RELEASE_CYCLES + 600);
    drain(4000, "other flow of the tenant");
    add(paced, tenant, INV_WEIGHT_ONE, CMD_OK, "add after the release");
    collect();
    env.qm.add_frame(paced, 300);
    drain(40_000, "paced flow added again");
    foreach (env.monitor.grants[i])
      if (env.monitor.grants[i].flow == paced && env.monitor.grants[i].len == 1000)
        nmt_tb_log::error("frame of the removed flow granted after its release");
    close_checks(1'b1);
  endtask

endclass
