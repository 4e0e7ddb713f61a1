// ============================================================================
// nmt_test_rs_visibility.svh : inputs that meet at exact visibility cycles
// ============================================================================
class nmt_test_rs_visibility extends nmt_rs_base;

  localparam int unsigned DECISION_CLASS = 1;
  localparam int unsigned REFILL_CLASS = 2;
  localparam int unsigned ADD_CLASS = 3;
  localparam int unsigned OUTCOME_CLASS = 4;

  // Rounds are repeated until the offsets they aim at are reached, or the
  // round limit is used up, because the block chooses its decision cycles
  localparam int unsigned DECISION_ROUNDS = 16;
  localparam int unsigned ADD_PROBES = 24;
  localparam int unsigned OUTCOME_ROUNDS = 4;
  localparam int unsigned OUTCOME_ATTEMPTS = 16;

  // Cycles from the start of an add probe to its doorbell
  localparam int unsigned DOORBELL_LEAD = 6;

  // Tenant and flow ids of each part
  localparam int unsigned LONG_TENANT = 0;
  localparam int unsigned SHORT_TENANT = 1;
  localparam int unsigned LONG_FLOW = 100;
  localparam int unsigned SHORT_FLOW = 200;
  localparam int unsigned ADD_TENANT = 20;
  localparam int unsigned REFILL_TENANT = 21;
  localparam int unsigned RIVAL_TENANT = 22;
  localparam int unsigned EMPTY_TENANT = 26;
  localparam int unsigned DEFER_TENANT = 32;
  localparam int unsigned HEAVY_INV = INV_WEIGHT_ONE / 64;

  // How often an event became visible at each offset from the cycle it
  // meets, offsets -8 to 8
  localparam int OFFSET_SPAN = 8;
  int unsigned decision_hits[2*OFFSET_SPAN+1];
  int unsigned add_hits[2*OFFSET_SPAN+1];
  int unsigned outcome_hits = 0;
  int unsigned defer_hits = 0;

  int unsigned rival_flows[$];

  function new(nmt_tb_env env);
    super.new(env, "visibility");
  endfunction

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------
  task automatic configure();
    longint unsigned sum;

    // Two one-flow tenants serve every decision round
    set_class_sigma(DECISION_CLASS, scenario_sigma(2 * scenario_weight(INV_WEIGHT_ONE)));
    setup_tenant(LONG_TENANT, DECISION_CLASS, INV_WEIGHT_ONE, '{LONG_FLOW}, '{INV_WEIGHT_ONE});
    setup_tenant(SHORT_TENANT, DECISION_CLASS, INV_WEIGHT_ONE, '{SHORT_FLOW}, '{INV_WEIGHT_ONE});

    // Flows of the add probes are added one by one later
    cfg_tenant(ADD_TENANT, ADD_CLASS, INV_WEIGHT_ONE, scenario_sigma(
               ADD_PROBES * scenario_weight(INV_WEIGHT_ONE)));

    setup_tenant(REFILL_TENANT, REFILL_CLASS, INV_WEIGHT_ONE, '{400, 401, 402}, '{INV_WEIGHT_ONE,
                 INV_WEIGHT_ONE, INV_WEIGHT_ONE});

    // Three rivals keep the outcome class busy, and the heavy tenants under
    // test win every decision they take part in
    sum = 3 * scenario_weight(INV_WEIGHT_ONE) + 2 * OUTCOME_ROUNDS * scenario_weight(HEAVY_INV);
    set_class_sigma(OUTCOME_CLASS, scenario_sigma(sum));
    rival_flows = '{500, 501, 502, 503, 504, 505};
    for (int r = 0; r < 3; r++)
      setup_tenant(RIVAL_TENANT + r, OUTCOME_CLASS, INV_WEIGHT_ONE, '{500 + 2 * r, 501 + 2 * r},
                   '{INV_WEIGHT_ONE, INV_WEIGHT_ONE});
    for (int j = 0; j < OUTCOME_ROUNDS; j++) begin
      setup_tenant(EMPTY_TENANT + j, OUTCOME_CLASS, HEAVY_INV, '{600 + 2 * j, 601 + 2 * j}, '{
                   INV_WEIGHT_ONE, INV_WEIGHT_ONE});
      setup_tenant(DEFER_TENANT + j, OUTCOME_CLASS, HEAVY_INV, '{700 + j}, '{INV_WEIGHT_ONE});
    end
    collect(0);
  endtask

  // --------------------------------------------------------------------------
  // Event against a decision
  // --------------------------------------------------------------------------
  // The long tenant holds a 9,000-byte frame in the paused class, and the
  // short tenant gets a 64-byte frame timed around the first decision after
  // the pause is lifted. A decision that sees the short frame takes it,
  // because the short tenant's tags never trail the long one's. Each round
  // aims at an offset not yet reached, from the decision latency of the last
  // round whose decision did not wait for the event.
  task automatic event_against_decision();
    int targets[3];
    longint latency;
    longint lift;
    longint arrival;
    longint lag;
    longint visible;
    longint decision;
    longint base;
    int unsigned log_from;
    int unsigned grant_from;
    int index;
    int aim;
    int jitter;
    int unsigned expected;
    bit ok;

    targets = '{-1, 0, 1};
    set_pause(DECISION_CLASS, 1'b1);

    // Decision latency after the pause is lifted, with no event near it
    env.watchdog.expect_progress("decision calibration", 8000);
    log_from = env.qm.log.size();
    env.qm.add_frame(LONG_FLOW, 9000);
    wait_event_of(LONG_FLOW, log_from, 1'b0, 2000, "long frame", arrival);
    env.cycles(N_VIS + 4);
    grant_from = env.monitor.grants.size();
    base = env.cycle_now() + 40;
    pause_at(DECISION_CLASS, 1'b0, base, "lift", ok);
    lift = base + longint'(N_XOFF);
    wait_grant_of(LONG_FLOW, grant_from, 4000, "calibration", index);
    if (index < 0) return;
    latency = decision_of(env.monitor.grants[index]) - lift;
    nmt_tb_log::info($sformatf("decision %0d cycles after the pause is seen", latency));
    nmt_tb_log::check(latency >= 0, "decision before the lifted pause is seen");
    round_rest();

    for (int k = 0; k < DECISION_ROUNDS && !offsets_reached(decision_hits); k++) begin
      env.watchdog.expect_progress($sformatf("decision round %0d", k), 8000);
      aim = targets[0];
      foreach (targets[i])
        if (decision_hits[targets[i]+OFFSET_SPAN] == 0) begin
          aim = targets[i];
          if (env.rng.below(2) == 0) break;
        end
      jitter   = (k < 3) ? 0 : int'(env.rng.range(0, 6)) - 3;
      log_from = env.qm.log.size();
      env.qm.add_frame(LONG_FLOW, 9000);
      wait_event_of(LONG_FLOW, log_from, 1'b0, 2000, "long frame", arrival);
      env.cycles(N_VIS + 4);
      base       = env.cycle_now() + 40;
      grant_from = env.monitor.grants.size();

      // Event acceptance and pause lift in cycle order. The event is driven
      // one cycle ahead of its acceptance, the pause in its own cycle.
      lag     = longint'(N_XOFF) + latency + longint'(aim) + longint'(jitter) - longint'(N_VIS);
      lift    = (lag >= 0) ? base : base - lag;
      arrival = (lag >= 0) ? base + lag : base;
      if (arrival - 1 <= lift) begin
        mid_cycle(arrival - 1, "short frame", ok);
        env.qm.add_frame(SHORT_FLOW, LEN_MIN);
        if (lift > arrival - 1) mid_cycle(lift, "lift", ok);
        pause_now(DECISION_CLASS, 1'b0);
      end else begin
        mid_cycle(lift, "lift", ok);
        pause_now(DECISION_CLASS, 1'b0);
        mid_cycle(arrival - 1, "short frame", ok);
        env.qm.add_frame(SHORT_FLOW, LEN_MIN);
      end
      lift += longint'(N_XOFF);

      wait_grant_of(SHORT_FLOW, grant_from, 4000, "short frame", index);
      wait_grant_of(LONG_FLOW, grant_from, 4000, "long frame", index);
      index   = first_decision_from(DECISION_CLASS, lift, grant_from);
      arrival = accepted_from(SHORT_FLOW, log_from, 1'b0);
      if (index < 0 || arrival < 0) begin
        nmt_tb_log::error($sformatf("decision round %0d: grant or event missing", k));
        continue;
      end

      // The first decision takes the short frame exactly when it sees it
      decision = decision_of(env.monitor.grants[index]);
      visible  = arrival + longint'(N_VIS);
      expected = (visible <= decision) ? SHORT_FLOW : LONG_FLOW;
      nmt_tb_log::check_eq(64'(env.monitor.grants[index].flow), 64'(expected), $sformatf(
                           "decision round %0d: first decision %0d, short frame visible in %0d",
                           k, decision, visible));
      count_hit(decision_hits, visible - decision);
      nmt_tb_log::info($sformatf(
                       "decision round %0d: aimed at %0d, event visible %0d cycles from the decision, %0d cycles after the pause is seen",
                       k, aim + jitter, visible - decision, decision - lift));
      if (expected == LONG_FLOW) latency = decision - lift;
      round_rest();
    end
    set_pause(DECISION_CLASS, 1'b0);
  endtask

  // Both one-flow tenants inactive again, with the class paused
  task automatic round_rest();
    drain(4000, "decision round");
    set_pause(DECISION_CLASS, 1'b1);
    env.cycles(N_VIS + N_REFILL + 16);
  endtask

  // --------------------------------------------------------------------------
  // Add flow and its first event
  // --------------------------------------------------------------------------
  // The doorbell follows the start of a probe by a fixed lead, and the event
  // is aimed at an offset from the doorbell's effect, with the doorbell
  // latency of the probe before. The offset between the event's visibility
  // and the effect cycle E is read back from the result. Before E the flow is
  // free and the event dropped.
  task automatic add_against_event();
    int targets[3];
    int aim;
    int unsigned flow;
    int unsigned len;
    int unsigned log_from;
    longint start;
    longint arrival;
    longint offset;
    longint doorbell;
    longint write_latency;
    axil_result_t result;
    reg_data_t value;
    reg_data_t args[CMD_ARG_WORDS];
    bit ok;

    targets       = '{-1, 0, 1};
    write_latency = 3;
    for (int p = 0; p < ADD_PROBES && !offsets_reached(add_hits); p++) begin
      flow = 300 + p;
      len  = env.rng.range(LEN_MIN, LEN_MAX);
      aim  = targets[p%3];
      if (p >= 3)
        foreach (targets[i])
          if (add_hits[targets[i]+OFFSET_SPAN] == 0) begin
            aim = targets[i];
            break;
          end
      env.watchdog.expect_progress($sformatf("add probe %0d", p), 6000);
      args    = '{default: '0};
      args[0] = (reg_data_t'(ADD_TENANT) << 16) | reg_data_t'(flow);
      args[1] = INV_WEIGHT_ONE;
      for (int i = 0; i < CMD_ARG_WORDS; i++)
        if (!arg_known[i] || arg_shadow[i] != args[i]) begin
          env.master.write_ok(cmd_arg(i), args[i]);
          arg_shadow[i] = args[i];
          arg_known[i]  = 1'b1;
        end

      log_from = env.qm.log.size();
      start    = env.cycle_now();
      fork
        begin
          env.cycles(DOORBELL_LEAD);
          env.master.write(REG_CMD_DOORBELL, 32'(CMD_ADD_FLOW), '1, result, AXIL_ORDER_TOGETHER);
        end
        event_at(flow, len, start + longint'(DOORBELL_LEAD) + write_latency + longint'(aim),
                 "first event", ok);
      join
      nmt_tb_log::check(result.done && result.resp == AXI_RESP_OKAY, "add flow doorbell");
      doorbell      = env.cycle_of(result.rise_edge);
      write_latency = doorbell - start - longint'(DOORBELL_LEAD);
      owed.push_back('{opcode: CMD_ADD_FLOW, status: CMD_OK, what: $sformatf("add flow %0d", flow)});
      flow_tenant[flow]     = ADD_TENANT;
      flow_inv_weight[flow] = INV_WEIGHT_ONE;
      collect(0);
      wait_event_of(flow, log_from, 1'b0, 2000, "first event", arrival);
      offset = arrival + longint'(N_VIS) - last_effect;
      count_hit(add_hits, offset);
      nmt_tb_log::info($sformatf(
                       "add probe %0d: aimed at %0d, doorbell effect in %0d, effect cycle %0d, event visible %0d cycles from it",
                       p, aim, doorbell, last_effect, offset));

      // Dropped before E, a new backlog from E on
      env.until_cycle(arrival + longint'(N_VIS) + 4);
      env.master.read_ok(REG_ERR_STATUS, value);
      if (offset < 0) begin
        expected_dropped++;
        nmt_tb_log::check_eq(64'(value), 64'(reg_data_t'(1) << ERR_EVT_FLOW), $sformatf(
                             "add probe %0d: event before E, error status", p));
        env.master.write_ok(REG_ERR_STATUS, value);

        // The queue manager reports the frame again, now for an added flow
        env.qm.announced[flow] = 1'b0;
        env.qm.frames[flow] = {};
        env.qm.add_frame(flow, len);
      end else begin
        nmt_tb_log::check_eq(64'(value), 64'(0), $sformatf(
                             "add probe %0d: event at or after E, error status", p));
      end
      env.master.read_ok(REG_CNT_DROPPED, value);
      nmt_tb_log::check_eq(64'(value), 64'(expected_dropped), $sformatf(
                           "add probe %0d: CNT_DROPPED", p));
      drain(4000, $sformatf("add probe %0d", p));
    end
  endtask

  // --------------------------------------------------------------------------
  // Event for a flow of a refilling tenant
  // --------------------------------------------------------------------------
  // Flow 400 (9,000 bytes) is the head and flow 402 (4,000 bytes) is listed
  // while the class is paused. The grant of 400 starts a refill that takes
  // 402. Flow 401 (64 bytes) arrives during that refill and would win it, so
  // the order 400, 402, 401 shows that the refill did not see it.
  task automatic event_during_refill();
    int unsigned log_from;
    int unsigned grant_from;
    int head_index;
    int listed_index;
    int late_index;
    longint decision;
    longint visible;

    env.watchdog.expect_progress("refill", 6000);
    set_pause(REFILL_CLASS, 1'b1);
    log_from = env.qm.log.size();
    env.qm.add_frame(400, 9000);
    wait_event_of(400, log_from, 1'b0, 2000, "refill head", visible);
    env.cycles(N_VIS + 2);
    env.qm.add_frame(402, 4000);
    wait_event_of(402, log_from, 1'b0, 2000, "refill listed flow", visible);
    env.cycles(N_VIS + 2);

    grant_from = env.monitor.grants.size();
    set_pause(REFILL_CLASS, 1'b0);
    wait_grant_of(400, grant_from, 4000, "refill head", head_index);
    if (head_index < 0) return;
    env.qm.add_frame(401, LEN_MIN);
    wait_event_of(401, log_from, 1'b0, 2000, "flow arriving during the refill", visible);
    decision = decision_of(env.monitor.grants[head_index]);
    visible += longint'(N_VIS);
    nmt_tb_log::check(visible > decision && visible < decision + longint'(N_REFILL), $sformatf(
                      "refill: event visible in %0d, outside the refill from %0d", visible,
                      decision));

    wait_grant_of(402, grant_from, 4000, "refill listed flow", listed_index);
    wait_grant_of(401, grant_from, 4000, "flow arriving during the refill", late_index);
    nmt_tb_log::check(listed_index >= 0 && late_index > listed_index,
                      "refill: the flow listed before the refill is granted first");
    if (listed_index >= 0)
      nmt_tb_log::check(decision_of(env.monitor.grants[listed_index]) >= decision +
                        longint'(N_REFILL), "refill: next head granted before the outcome");
    drain(4000, "refill");
  endtask

  // --------------------------------------------------------------------------
  // Outcome class
  // --------------------------------------------------------------------------
  // Keeps every rival flow backlogged
  function void top_up_rivals();
    foreach (rival_flows[i])
      if (!env.qm.frames.exists(rival_flows[i]) || env.qm.frames[rival_flows[i]].size() < 3)
        frames(rival_flows[i], 6, 1000, 1500);
  endfunction

  // A one-frame flow is granted, its tenant defers, and the post-grant
  // EMPTY at s starts a refill with nothing listed. The second flow's event
  // is visible at s + N_REF, so the outcome first makes the tenant inactive
  // and the event then makes the flow its head at once. The outcome tags the
  // tenant as a new backlog against the lagged V_c, so the tenant need not
  // win the first decision from then on. The grant order against the rivals
  // is left to the model, and the test checks that the flow is not granted
  // before the outcome.
  task automatic event_at_outcome();
    int unsigned first;
    int unsigned second;
    int unsigned log_from;
    int unsigned grant_from;
    int index;
    longint reply;
    longint start;
    longint arrival;
    longint decision;
    bit ok;

    for (int j = 0; j < OUTCOME_ATTEMPTS && outcome_hits < OUTCOME_ROUNDS; j++) begin
      first  = 600 + 2 * (j % OUTCOME_ROUNDS);
      second = first + 1;
      env.watchdog.expect_progress($sformatf("outcome round %0d", j), 8000);
      top_up_rivals();
      log_from   = env.qm.log.size();
      grant_from = env.monitor.grants.size();
      env.qm.add_frame(first, LEN_MIN);
      wait_grant_of(first, grant_from, 6000, "one-frame flow", index);
      if (index < 0) continue;
      wait_reply(first, log_from, 2000, "one-frame flow", reply);
      if (reply < 0) continue;
      start = reply + longint'(N_VIS);
      event_at(second, LEN_MIN, reply + longint'(N_REFILL), "second flow", ok);
      if (!ok) begin
        env.qm.add_frame(second, LEN_MIN);
      end
      wait_grant_of(second, grant_from, 6000, "second flow", index);
      if (index < 0) continue;
      arrival = accepted_from(second, log_from, 1'b0);
      decision = decision_of(env.monitor.grants[index]);
      if (arrival != reply + longint'(N_REFILL)) begin
        nmt_tb_log::info($sformatf("outcome round %0d: event visible in %0d, not at the outcome %0d",
                                   j, arrival + longint'(N_VIS), start + longint'(N_REFILL)));
        env.cycles(N_VIS + N_REFILL);
        continue;
      end
      outcome_hits++;
      nmt_tb_log::check(decision >= start + longint'(N_REFILL), $sformatf(
                        "outcome round %0d: second flow decided in %0d, before the outcome %0d", j,
                        decision, start + longint'(N_REFILL)));
      nmt_tb_log::info($sformatf(
                       "outcome round %0d: event visible at the outcome %0d, second flow decided in %0d",
                       j, start + longint'(N_REFILL), decision));
      env.cycles(N_VIS + N_REFILL);
    end
  endtask

  // A two-frame flow alone in its tenant: the tenant defers at the first
  // grant, and the post-grant event at v places the flow before the refill
  // it starts, so that the flow is the outcome's head at v + N_REF. As above,
  // which decision takes it is left to the model.
  task automatic deferred_reply();
    int unsigned flow;
    int unsigned log_from;
    int unsigned grant_from;
    int first_index;
    int second_index;
    longint reply;
    longint outcome;
    longint decision;

    for (int j = 0; j < OUTCOME_ROUNDS; j++) begin
      flow = 700 + j;
      env.watchdog.expect_progress($sformatf("deferral round %0d", j), 8000);
      top_up_rivals();
      log_from   = env.qm.log.size();
      grant_from = env.monitor.grants.size();
      env.qm.add_frame(flow, LEN_MIN);
      env.qm.add_frame(flow, LEN_MIN + 8);
      wait_grant_of(flow, grant_from, 6000, "first frame", first_index);
      if (first_index < 0) continue;
      wait_reply(flow, log_from, 2000, "first frame", reply);
      wait_grant_of(flow, first_index + 1, 6000, "second frame", second_index);
      if (second_index < 0 || reply < 0) continue;
      defer_hits++;
      outcome  = reply + longint'(N_VIS) + longint'(N_REFILL);
      decision = decision_of(env.monitor.grants[second_index]);
      nmt_tb_log::check(decision >= outcome, $sformatf(
                        "deferral round %0d: second frame decided in %0d, before the outcome %0d",
                        j, decision, outcome));
    end
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  function void count_hit(ref int unsigned hits[2*OFFSET_SPAN+1], input longint offset);
    if (offset >= -longint'(OFFSET_SPAN) && offset <= longint'(OFFSET_SPAN))
      hits[int'(offset)+OFFSET_SPAN]++;
  endfunction

  function bit offsets_reached(const ref int unsigned hits[2*OFFSET_SPAN+1]);
    for (int offset = -1; offset <= 1; offset++) if (hits[offset+OFFSET_SPAN] == 0) return 1'b0;
    return 1'b1;
  endfunction

  function void check_hits(string what, const ref int unsigned hits[2*OFFSET_SPAN+1]);
    string reached = "";
    for (int offset = -OFFSET_SPAN; offset <= OFFSET_SPAN; offset++)
      if (hits[offset+OFFSET_SPAN] != 0)
        reached = {reached, $sformatf(" %0d (%0dx)", offset, hits[offset+OFFSET_SPAN])};
    nmt_tb_log::info($sformatf("%s: offsets reached:%s", what, reached));
    for (int offset = -1; offset <= 1; offset++)
      nmt_tb_log::check(hits[offset+OFFSET_SPAN] != 0, $sformatf(
                        "%s: no event visible at offset %0d", what, offset));
  endfunction

  virtual task body();
    foreach (decision_hits[i]) decision_hits[i] = 0;
    foreach (add_hits[i]) add_hits[i] = 0;
    bring_up();
    configure();
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 6;
    env.dma.pattern = READY_ALWAYS;
    enable(1'b1);

    event_against_decision();
    add_against_event();
    event_during_refill();

    top_up_rivals();
    env.cycles(N_VIS + 200);
    event_at_outcome();
    deferred_reply();

    check_hits("event against a decision", decision_hits);
    check_hits("add flow against an event", add_hits);
    nmt_tb_log::check(outcome_hits != 0, "no event visible exactly at a refill outcome");
    nmt_tb_log::info($sformatf("%0d events visible exactly at a refill outcome", outcome_hits));
    nmt_tb_log::check(defer_hits != 0, "no post-grant event of a deferred tenant");
    drain(60000, "rivals");
    close_checks(1'b1);
  endtask

endclass
