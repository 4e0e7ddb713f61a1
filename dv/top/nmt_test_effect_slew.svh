// ============================================================================
// nmt_test_effect_slew.svh : release of a moved flow across a slew
// ============================================================================
class nmt_test_effect_slew extends nmt_cmd_test_base;

  localparam int unsigned HOME_CLASS = 1;
  localparam int unsigned NEW_CLASS = 0;
  localparam int unsigned HOME = 1;
  localparam int unsigned TARGET = 2;
  localparam int unsigned PACED = 1001;
  localparam int unsigned OTHER = 1002;
  localparam int unsigned PACED_LEN = 64;

  // 800 ns per byte, the slowest pacing rate, so that the flow waits about
  // 21,800 cycles at the reset increment
  localparam int unsigned PACE_SLOWEST = 32'd3_355_443_200;

  // The slewed increment is a whole multiple of the reset one, close to the
  // largest value. Every cycle then keeps a time base on the reset grid, so
  // grant and result times still give cycles, shifted by SLEW_STEPS - 1 for
  // each slewed cycle.
  localparam int unsigned SLEW_STEPS = 27_852;
  localparam int unsigned SLEW_INC = TIME_INC_RESET * SLEW_STEPS;

  // Aimed offsets of the other flow's visibility from the release
  int offset_from = -2;
  int offset_to   = 14;
  int move_gap    = 12;
  localparam int REACH_LOW = 0;
  localparam int REACH_HIGH = 15;

  // Cycles by which times of the reset grid run ahead of the cycle count
  longint      shift         = 0;
  longint      write_latency = 2;
  longint      event_latency = 1;
  int unsigned reached       = 0;

  function new(nmt_tb_env env);
    super.new(env, "release_slew");
  endfunction

  // Time base of cycle n after every slew so far, raw UQ.16
  function longint unsigned time_of(longint n);
    return longint'(n - 1 + shift) * longint'(TIME_INC_RESET);
  endfunction

  function longint cycle_of_grant(grant_rec_t grant);
    return decision_of(grant) - shift;
  endfunction

  // --------------------------------------------------------------------------
  // One round
  // --------------------------------------------------------------------------
  // The paced flow is granted once and waits for its next release. It is
  // moved to the inactive target tenant, and the time increment is raised
  // for a few cycles so that the flow falls due in the second cycle after
  // the first increment write. The other flow of the target tenant gets an
  // event whose visibility lies at the aimed offset after the release.
  task automatic round(int aim);
    grant_rec_t      grant;
    axil_result_t    result;
    longint          accepted;
    longint          visible;
    longint          start;
    longint          moved;
    longint          slew_on;
    longint          slew_off;
    longint          due;
    longint          released;
    longint          other_accepted;
    longint          other_visible;
    longint          deadline;
    longint unsigned release_time;
    int unsigned     log_from;
    int unsigned     grant_from;
    int              first_paced;
    int              first_other;
    longint          event_start;
    bit              due_ok;
    bit              ok;
    string           note;
    string           what;

    what = $sformatf("release aimed %0d cycles before the other flow's event", aim);
    env.watchdog.expect_progress(what, 60_000);

    add(PACED, HOME, INV_WEIGHT_ONE, CMD_OK, "paced flow", PACE_SLOWEST);
    collect();

    // First grant, then the flow waits. A new backlog's time base has a
    // fraction, so the flow is released once first, with its class paused
    // to leave that release unbounded.
    set_pause(HOME_CLASS, 1'b1);
    log_from = env.qm.log.size();
    env.qm.add_frame(PACED, PACED_LEN);
    env.qm.add_frame(PACED, PACED_LEN);
    wait_flow_event(PACED, log_from, {what, ": first event"}, accepted);
    visible = accepted + longint'(N_VIS);
    env.until_cycle(visible + longint'(N_REL) + 8);
    set_pause(HOME_CLASS, 1'b0);
    await_grant(grant, {what, ": first grant"});
    release_time = (time_of(visible) << (RELEASE_FRAC_W - TIME_FRAC_W)) +
        longint'(PACED_LEN) * longint'(PACE_SLOWEST);
    deadline = env.cycle_now() + 4000;
    while (reply_of(grant) < 0 && env.cycle_now() < deadline) @(env.sys.cb);
    accepted = reply_of(grant);
    if (accepted < 0) begin
      nmt_tb_log::error({what, ": no post-grant event"});
      return;
    end
    env.until_cycle(accepted + longint'(N_VIS) + 2);

    // Move with only its doorbell left. The new class is paused across the
    // release and the event, so that the release is not bounded and only
    // the order of the two decides the head.
    preload(words(PACED, TARGET));
    collect();
    set_pause(NEW_CLASS, 1'b1);
    start = env.cycle_now() + 2;
    env.until_cycle(start);
    env.master.write(REG_CMD_DOORBELL, 32'(CMD_MOVE_FLOW), '1, result, AXIL_ORDER_TOGETHER);
    nmt_tb_log::check(result.done && result.resp == AXI_RESP_OKAY, {what, ": doorbell"});
    owed.push_back('{opcode: CMD_MOVE_FLOW, status: CMD_OK, what: {what, ": move"}});
    commands_issued++;
    moved              = env.cycle_of(result.rise_edge) + longint'(N_VIS);
    write_latency      = env.cycle_of(result.rise_edge) - start;
    flow_tenant[PACED] = TARGET;

    // Slew, and the other flow's event, aimed at the expected release
    slew_on            = moved + longint'(move_gap);
    released           = slew_on + 2 + longint'(N_REL);
    log_from           = env.qm.log.size();
    grant_from         = grants_seen();
    fork
      begin
        axil_result_t slew_result;
        env.until_cycle(slew_on - write_latency);
        env.master.write(REG_TIME_INC, SLEW_INC, '1, slew_result, AXIL_ORDER_TOGETHER);
        slew_on = env.cycle_of(slew_result.rise_edge);
        env.master.write(REG_TIME_INC, TIME_INC_RESET, '1, slew_result, AXIL_ORDER_TOGETHER);
        slew_off = env.cycle_of(slew_result.rise_edge);
      end
      begin
        env.until_cycle(released + longint'(aim) - longint'(N_VIS) - event_latency);
        event_start = env.cycle_now() + 1;
        env.qm.add_frame(OTHER, env.rng.range(LEN_MIN, 1024));
      end
    join
    wait_flow_event(OTHER, log_from, {what, ": event of the other flow"}, other_accepted);
    event_latency = other_accepted - event_start;
    other_visible = other_accepted + longint'(N_VIS);
    collect();
    nmt_tb_log::check_cycle(last_effect - shift, moved, {what, ": move effect cycle"});
    env.until_cycle(((other_visible > released + 4) ? other_visible : released + 4) + 4);
    set_pause(NEW_CLASS, 1'b0);

    // Where the flow fell due: the second cycle after the first write, when
    // one slewed cycle covers what was left of its wait
    due_ok = (time_of(slew_on + 1) >> TIME_FRAC_W) < ceil_release(release_time) &&
        ((time_of(slew_on + 1) + longint'(SLEW_INC)) >> TIME_FRAC_W) >= ceil_release(release_time);
    due = slew_on + 2;
    released = due + longint'(N_REL);
    shift += longint'(slew_off - slew_on) * longint'(SLEW_STEPS - 1);
    ok = due_ok && other_visible - released >= REACH_LOW && other_visible - released <= REACH_HIGH;
    if (ok) reached++;
    note = "";
    if (!ok) note = ", case not met";

    // Both flows served, the released one first
    deadline = env.cycle_now() + 20_000;
    while (!env.qm.is_idle(
        PACED
    ) || !env.qm.is_idle(
        OTHER
    )) begin
      if (env.cycle_now() > deadline) begin
        nmt_tb_log::error({what, ": flows of the target tenant not served in 20,000 cycles"});
        break;
      end
      @(env.sys.cb);
    end
    first_paced = -1;
    first_other = -1;
    for (int i = grant_from; i < grants_seen(); i++) begin
      if (env.monitor.grants[i].flow == PACED && first_paced < 0) first_paced = i;
      if (env.monitor.grants[i].flow == OTHER && first_other < 0) first_other = i;
    end
    nmt_tb_log::info($sformatf(
                     "%s: move effect %0d, slew %0d to %0d, due %0d, release visible %0d, other event visible %0d (offset %0d)%s",
                     what,
                     moved,
                     slew_on,
                     slew_off,
                     due,
                     released,
                     other_visible,
                     other_visible - released,
                     note
                     ));
    if (first_paced < 0 || first_other < 0) begin
      nmt_tb_log::error({what, ": flows of the target tenant not granted"});
    end else if (due_ok && other_visible >= released) begin
      nmt_tb_log::check(first_paced < first_other, $sformatf(
                        "%s: flow %0d granted at decision %0d ahead of the released flow %0d (release visible %0d, event visible %0d)",
                        what,
                        OTHER,
                        cycle_of_grant(
                            env.monitor.grants[first_other]
                        ),
                        PACED,
                        released,
                        other_visible
                        ));
    end

    // The moved flow leaves again, idle, so that the next round adds it
    env.cycles(N_VIS + N_REFILL + 16);
    consume_grants();
    remove(PACED, CMD_OK, "moved flow, idle");
    collect();
    flow_tenant.delete(PACED);
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  virtual task body();
    error_limit_from_plusargs();
    void'($value$plusargs("slew_from=%d", offset_from));
    void'($value$plusargs("slew_to=%d", offset_to));
    void'($value$plusargs("slew_gap=%d", move_gap));
    bring_up();
    configure(HOME, HOME_CLASS, INV_WEIGHT_ONE, scenario_sigma(scenario_weight(INV_WEIGHT_ONE)),
              CMD_OK, "home tenant");
    configure(TARGET, NEW_CLASS, INV_WEIGHT_ONE, scenario_sigma(2 * scenario_weight(INV_WEIGHT_ONE)
              ), CMD_OK, "target tenant");
    add(OTHER, TARGET, INV_WEIGHT_ONE, CMD_OK, "other flow of the target tenant");
    collect();
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 8;
    env.dma.pattern        = READY_ALWAYS;
    enable(1'b1);

    for (int aim = offset_from; aim <= offset_to; aim++) round(aim);

    nmt_tb_log::info($sformatf(
                     "%0d rounds with the event %0d to %0d cycles after the release",
                     reached,
                     REACH_LOW,
                     REACH_HIGH
                     ));
    nmt_tb_log::check(reached >= 8, $sformatf(
                      "event %0d to %0d cycles after the release reached %0d times, needed 8",
                      REACH_LOW,
                      REACH_HIGH,
                      reached
                      ));
    close_checks(1'b1);
  endtask

endclass
