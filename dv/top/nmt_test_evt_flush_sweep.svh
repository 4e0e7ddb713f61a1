// ============================================================================
// nmt_test_evt_flush_sweep.svh : events for flows a flush has just freed
// ============================================================================

// ----------------------------------------------------------------------------
// test-top-flush-event-sweep
// ----------------------------------------------------------------------------
// Tenant t holds flows a, b and c, all idle after a has been served. A flush
// of t takes effect at E = A + N_VIS, and unflagged events for b and c
// become visible g and g + 1 cycles after E, for g from 0 to 60. Both flows
// are free from E (Normanton-TM Block Specification, section 5.6), so both
// events are dropped with ERR_EVT_FLOW and counted (section 3.2, check 1),
// and neither flow is ever granted.
class nmt_test_flush_event_sweep extends nmt_cmd_test_base;

  localparam int unsigned OFFSET_LAST = 60;
  localparam int unsigned EVENT_LEN = 500;
  localparam int unsigned DOORBELL_LEAD = 6;
  localparam int unsigned ATTEMPTS_MAX = 3 * (OFFSET_LAST + 1);

  int unsigned tenant;
  int unsigned flow_a;
  int unsigned flow_b;
  int unsigned flow_c;

  // Aim of the event against the doorbell, corrected after every attempt
  longint      write_latency = 3;
  longint      inject_lead = 1;
  bit          offset_hit[OFFSET_LAST+1];

  function new(nmt_tb_env env);
    super.new(env, "flush_event_sweep");
  endfunction

  // --------------------------------------------------------------------------
  // One attempt
  // --------------------------------------------------------------------------
  // Returns the offset g of the event for b from the flush's effect cycle
  task automatic attempt(int target, output longint offset);
    grant_rec_t grant;
    axil_result_t result;
    longint start;
    longint goal;
    longint accepted_b;
    longint accepted_c;
    int unsigned log_from;
    reg_data_t value;
    reg_data_t expected;
    string what;

    what   = $sformatf("flush with events at offset %0d", target);
    offset = -1000;
    env.watchdog.expect_progress(what, 20_000);

    // a is served to empty, b and c stay idle
    add(flow_a, tenant, INV_WEIGHT_ONE, CMD_OK, {what, ": add a"});
    add(flow_b, tenant, INV_WEIGHT_ONE, CMD_OK, {what, ": add b"});
    add(flow_c, tenant, INV_WEIGHT_ONE, CMD_OK, {what, ": add c"});
    collect();
    env.qm.add_frame(flow_a, env.rng.range(LEN_MIN, LEN_MAX));
    await_grant(grant, {what, ": grant of a"});
    drain(4000, {what, ": post-grant event of a"});
    env.cycles(N_VIS + N_REFILL + 16);

    // Arguments first, so that the flush needs only its doorbell
    preload(words(0, tenant));
    collect();

    log_from = env.qm.log.size();
    start    = env.cycle_now() + 4;
    goal     = start + longint'(DOORBELL_LEAD) + write_latency + longint'(target);
    env.until_cycle(start);
    fork
      begin
        env.cycles(DOORBELL_LEAD);
        env.master.write(REG_CMD_DOORBELL, 32'(CMD_FLUSH_TENANT), '1, result,
                         AXIL_ORDER_TOGETHER);
      end
      begin
        env.until_cycle(goal - inject_lead);
        env.qm.inject(flow_b, EVENT_LEN, 2'b00);
        env.qm.inject(flow_c, EVENT_LEN, 2'b00);
      end
    join
    nmt_tb_log::check(result.done && result.resp == AXI_RESP_OKAY, {what, ": doorbell"});
    owed.push_back('{opcode: CMD_FLUSH_TENANT, status: CMD_OK, what: {what, ": flush"}});
    commands_issued++;
    collect();
    write_latency = last_effect - longint'(N_VIS) - start - longint'(DOORBELL_LEAD);

    // Where the events fell against E
    wait_flow_event(flow_b, log_from, {what, ": event of b"}, accepted_b);
    wait_flow_event(flow_c, log_from, {what, ": event of c"}, accepted_c);
    if (accepted_b < 0 || accepted_c < 0) return;
    inject_lead += accepted_b - goal;
    offset = accepted_b + longint'(N_VIS) - last_effect;
    nmt_tb_log::info($sformatf("%s: flush effect %0d, events of b and c visible %0d and %0d",
                               what, last_effect, accepted_b + longint'(N_VIS),
                               accepted_c + longint'(N_VIS)));

    // An event visible before E would start a backlog, which this test does
    // not expect, so a miss on that side fails
    nmt_tb_log::check(offset >= 0 && accepted_c > accepted_b, $sformatf(
                      "%s: event of b at offset %0d, c accepted %0d cycles after b", what,
                      offset, accepted_c - accepted_b));
    env.until_cycle(accepted_c + longint'(N_VIS) + 4);
    expected = reg_data_t'(1) << ERR_EVT_FLOW;
    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value), 64'(expected), {what, ": ERR_STATUS"});
    env.master.write_ok(REG_ERR_STATUS, value);
    expected_dropped += 2;
    read_counter(REG_CNT_DROPPED, expected_dropped, {what, ": CNT_DROPPED"});
    if (offset >= 0 && offset <= longint'(OFFSET_LAST)) offset_hit[offset] = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  virtual task body();
    longint offset;
    int unsigned attempts;
    int unsigned missing;

    error_limit_from_plusargs();
    bring_up();
    tenant = env.rng.below(TENANTS);
    flow_a = env.rng.below(FLOWS / 4 - 1) * 4;
    flow_b = flow_a + 1;
    flow_c = flow_a + 2;
    foreach (offset_hit[g]) offset_hit[g] = 1'b0;
    configure(tenant, 0, INV_WEIGHT_ONE, scenario_sigma(3 * scenario_weight(INV_WEIGHT_ONE)),
              CMD_OK, "tenant");
    collect();
    enable(1'b1);

    // The first attempt sits well clear of E and calibrates the aim
    attempt(30, offset);
    attempts = 1;
    for (int target = 0; target <= int'(OFFSET_LAST); target++)
      while (!offset_hit[target] && attempts < ATTEMPTS_MAX && nmt_tb_log::errors == 0) begin
        attempt(target, offset);
        attempts++;
      end

    missing = 0;
    foreach (offset_hit[g]) if (!offset_hit[g]) missing++;
    nmt_tb_log::check(missing == 0, $sformatf("%0d offsets of 0 to %0d not reached in %0d attempts",
                                              missing, OFFSET_LAST, attempts));
    nmt_tb_log::info($sformatf("offsets 0 to %0d reached in %0d attempts", OFFSET_LAST, attempts));
    foreach (env.monitor.grants[i])
      nmt_tb_log::check(env.monitor.grants[i].flow == flow_a, $sformatf(
                        "grant of flushed flow %0d", env.monitor.grants[i].flow));

    // The model runs only as far as the grants it checks, so a last grant
    // after the last events brings its drop count up to date
    add(flow_a, tenant, INV_WEIGHT_ONE, CMD_OK, "add of a after the sweep");
    collect();
    env.qm.add_frame(flow_a, LEN_MIN);
    drain(4000, "grant of a after the sweep");
    close_checks(1'b1);
  endtask

endclass
