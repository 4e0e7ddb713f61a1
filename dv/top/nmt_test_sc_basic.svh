// ============================================================================
// nmt_test_sc_basic.svh : smoke, event table, crossing and in-service tests
// ============================================================================

// ----------------------------------------------------------------------------
// test-top-smoke
// ----------------------------------------------------------------------------
class nmt_test_sc_smoke extends nmt_scenario_base;

  function new(nmt_tb_env env);
    super.new(env, "smoke");
  endfunction

  // One grant of the flow, checked field by field against its event
  task automatic expect_grant(int unsigned flow, int unsigned cls, int unsigned len,
                              longint visible, string what, output longint decision);
    grant_rec_t grant;
    bit ok;
    decision = -1;
    next_grant(grant, 4000, what, ok);
    if (!ok) return;
    nmt_tb_log::check_eq(64'(grant.flow), 64'(flow), {what, ": flow"});
    nmt_tb_log::check_eq(64'(grant.cls), 64'(cls), {what, ": class"});
    nmt_tb_log::check_eq(64'(grant.len), 64'(len), {what, ": length"});
    decision = decision_of(grant);
    nmt_tb_log::check(decision >= 0, $sformatf("%s: grant time %0d ns is no cycle's time", what,
                                               grant.time_ns));
    nmt_tb_log::check(decision >= visible, $sformatf(
                      "%s: decision in cycle %0d, before the input it needs is visible (%0d)",
                      what, decision, visible));
    nmt_tb_log::check(env.cycle_of(grant.cycle) > decision, $sformatf(
                      "%s: grant transfer in cycle %0d, not after its decision %0d", what,
                      env.cycle_of(grant.cycle), decision));
    nmt_tb_log::info($sformatf("%s: decision in cycle %0d, %0d cycles after the input was visible",
                               what, decision, decision - visible));
  endtask

  virtual task body();
    int unsigned tenant;
    int unsigned flow;
    int unsigned cls;
    int unsigned first_len;
    int unsigned second_len;
    longint accepted;
    longint decision;
    longint reply;
    int unsigned prior;

    bring_up();
    tenant = env.rng.below(TENANTS);
    flow   = env.rng.below(FLOWS);
    cls    = env.rng.below(CLASSES);
    setup_tenant(tenant, cls, INV_WEIGHT_ONE, '{flow}, '{INV_WEIGHT_ONE});
    collect();
    enable(1'b1);
    env.cycles(N_VIS + 2);

    // Single frame: event, grant, post-grant EMPTY, idle
    first_len = env.rng.range(LEN_MIN, LEN_MAX);
    env.qm.add_frame(flow, first_len);
    env.watchdog.expect_progress("first grant", 5000);
    wait_accepted(1, "first event");
    accepted = event_cycle(flow, 1'b0);
    expect_grant(flow, cls, first_len, accepted + longint'(N_VIS), "first grant", decision);
    drain(2000, "first post-grant event");
    reply = event_cycle(flow, 1'b1);
    nmt_tb_log::check(reply > decision, "post-grant event of the first grant accepted");
    nmt_tb_log::check_eq(64'(env.qm.log[$].flags), 64'(3), "first post-grant event is EMPTY");

    // Two frames: the second is granted only after the post-grant event, and
    // the lone flow's tenant refills from that event
    env.cycles(env.rng.range(1, 40));
    first_len  = env.rng.range(LEN_MIN, LEN_MAX);
    second_len = env.rng.range(LEN_MIN, LEN_MAX);
    prior     = env.qm.accepted;
    env.qm.add_frame(flow, first_len);
    env.qm.add_frame(flow, second_len);
    wait_accepted(prior + 1, "second backlog");
    accepted = event_cycle(flow, 1'b0);
    expect_grant(flow, cls, first_len, accepted + longint'(N_VIS), "second backlog", decision);
    wait_accepted(prior + 2, "post-grant event with a length");
    reply = event_cycle(flow, 1'b1);
    nmt_tb_log::check_eq(64'(env.qm.log[$].flags), 64'(1), "post-grant event with a length");
    expect_grant(flow, cls, second_len, reply + longint'(N_VIS + N_REFILL), "continued backlog",
                 decision);
    drain(2000, "second post-grant event");

    // Idle: nothing more may be granted
    env.watchdog.expect_progress("idle", 2000);
    env.cycles(600);
    nmt_tb_log::check_eq(64'(grants_seen()), 64'(3), "grants after the idle period");
    close_checks(1'b1);
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-events
// ----------------------------------------------------------------------------
// Rows of the event table that need no pacing and no removal: idle, listed,
// committed head and in service, with every flag form, plus the checks that
// come prior the state (flow, EMPTY alone, length) and their order.
class nmt_test_sc_events extends nmt_scenario_base;

  int unsigned tenant;
  int unsigned head;
  int unsigned listed;
  int unsigned idle_flow;
  int unsigned free_flow;

  function new(nmt_tb_env env);
    super.new(env, "events");
  endfunction

  // Offers one raw event, waits until it is applied, and checks that it
  // set exactly the given error bit (or none) and the dropped count
  task automatic probe(int unsigned flow, int unsigned len, logic [EVT_FLAGS_W-1:0] flags,
                       int error_bit, string what);
    reg_data_t value;
    int unsigned prior;
    prior = env.qm.accepted;
    env.watchdog.expect_progress(what, 2000);
    env.qm.inject(flow, len, flags);
    wait_accepted(prior + 1, what);
    nmt_tb_log::info($sformatf("%s: accepted in cycle %0d", what, env.cycle_of(env.qm.log[$].cycle)));
    env.cycles(N_VIS + 4);
    env.master.read_ok(REG_ERR_STATUS, value);
    if (error_bit >= 0) begin
      expected_dropped++;
      nmt_tb_log::check_eq(64'(value), 64'(reg_data_t'(1) << error_bit), {what, ": error status"});
      env.master.write_ok(REG_ERR_STATUS, value);
    end else begin
      nmt_tb_log::check_eq(64'(value), 64'(0), {what, ": error status"});
    end
    env.master.read_ok(REG_CNT_DROPPED, value);
    nmt_tb_log::check_eq(64'(value), 64'(expected_dropped), {what, ": CNT_DROPPED"});
  endtask

  localparam logic [1:0] UNFLAGGED = 2'b00;
  localparam logic [1:0] POST_GRANT = 2'b01;
  localparam logic [1:0] EMPTY_ONLY = 2'b10;
  localparam logic [1:0] POST_EMPTY = 2'b11;

  virtual task body();
    grant_rec_t grant;
    bit ok;
    int unsigned len;
    int unsigned flows[$];

    bring_up();
    tenant    = env.rng.below(TENANTS);
    flows     = '{};
    for (int i = 0; i < 4; i++) flows.push_back(env.rng.below(FLOWS / 4) * 4 + i);
    head      = flows[0];
    listed    = flows[1];
    idle_flow = flows[2];
    free_flow = flows[3];
    setup_tenant(tenant, 0, INV_WEIGHT_ONE, '{head, listed, idle_flow}, '{INV_WEIGHT_ONE,
                 INV_WEIGHT_ONE, INV_WEIGHT_ONE});
    collect();

    // Checks ahead of the flow state, in their order
    probe(FLOWS, 1000, UNFLAGGED, ERR_EVT_FLOW, "flow id at NUM_FLOWS");
    probe(16'hFFFF, 1000, POST_GRANT, ERR_EVT_FLOW, "flow id 0xFFFF");
    probe(free_flow, 1000, UNFLAGGED, ERR_EVT_FLOW, "free flow");
    probe(free_flow, 0, EMPTY_ONLY, ERR_EVT_FLOW, "free flow with EMPTY alone");
    probe(idle_flow, 1000, EMPTY_ONLY, ERR_EVT_UNEXPECTED, "EMPTY without POST_GRANT");
    probe(idle_flow, 5, EMPTY_ONLY, ERR_EVT_UNEXPECTED, "EMPTY alone with a bad length");
    probe(idle_flow, LEN_MIN - 1, UNFLAGGED, ERR_EVT_LEN, "length 63");
    probe(idle_flow, LEN_MAX + 1, UNFLAGGED, ERR_EVT_LEN, "length 9,217");
    probe(idle_flow, 0, UNFLAGGED, ERR_EVT_LEN, "length 0");
    probe(idle_flow, 16383, POST_GRANT, ERR_EVT_LEN, "post-grant length 16,383");

    // Idle flow
    probe(idle_flow, 1000, POST_GRANT, ERR_EVT_UNEXPECTED, "idle flow, post-grant");
    probe(idle_flow, 0, POST_EMPTY, ERR_EVT_UNEXPECTED, "idle flow, post-grant EMPTY");

    // Committed head and listed flow, with the block disabled so that
    // neither is granted. The first arrival of an inactive tenant becomes
    // its head, the second is listed.
    env.qm.add_frame(head, env.rng.range(LEN_MIN, LEN_MAX));
    wait_accepted(env.qm.accepted + 1, "backlog of the head");
    env.qm.add_frame(listed, env.rng.range(LEN_MIN, LEN_MAX));
    wait_accepted(env.qm.accepted + 1, "backlog of the listed flow");
    env.cycles(N_VIS + 2);
    probe(head, LEN_MIN, UNFLAGGED, -1, "committed head, unflagged");
    probe(head, LEN_MAX, POST_GRANT, ERR_EVT_UNEXPECTED, "committed head, post-grant");
    probe(head, 0, POST_EMPTY, ERR_EVT_UNEXPECTED, "committed head, post-grant EMPTY");
    probe(listed, 700, UNFLAGGED, -1, "listed flow, unflagged");
    probe(listed, 700, POST_GRANT, ERR_EVT_UNEXPECTED, "listed flow, post-grant");
    probe(listed, 0, POST_EMPTY, ERR_EVT_UNEXPECTED, "listed flow, post-grant EMPTY");
    probe(listed, 20, POST_GRANT, ERR_EVT_LEN, "listed flow, post-grant with a bad length");

    // In service: the grant waits in the FIFO, then the queue manager
    // answers late, so that raw events meet the flow in service first
    env.dma.pattern = READY_NEVER;
    env.qm.reply_delay_min = 400;
    env.qm.reply_delay_max = 400;
    enable(1'b1);
    env.watchdog.expect_progress("grant held in the FIFO", 3000);
    wait_grant_valid("grant held in the FIFO");
    nmt_tb_log::check_eq(64'(env.gnt.cb.flow), 64'(head), "first grant is the committed head");
    probe(head, 1234, UNFLAGGED, -1, "in service, grant in the FIFO, unflagged");
    env.dma.pattern = READY_ALWAYS;
    next_grant(grant, 200, "held grant", ok);
    probe(head, 4321, UNFLAGGED, -1, "in service, unflagged");
    probe(head, 10, POST_GRANT, ERR_EVT_LEN, "in service, post-grant with a bad length");

    // The queue manager's own post-grant event still ends the service
    len = env.rng.range(LEN_MIN, LEN_MAX);
    env.qm.add_frame(head, len);
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 8;
    drain(8000, "drain after the in-service probes");
    nmt_tb_log::check_eq(64'(grants_seen()), 64'(3), "grants of the two flows");
    close_checks(1'b1);
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-crossing
// ----------------------------------------------------------------------------
// The queue manager reports an arrival while the grant is still in the
// grant FIFO. The unflagged event is coalesced, only the post-grant event
// ends service, and a post-grant event for a flow not in service is an error.
class nmt_test_sc_crossing extends nmt_scenario_base;

  function new(nmt_tb_env env);
    super.new(env, "crossing");
  endfunction

  virtual task body();
    int unsigned tenant;
    int unsigned flow;
    int unsigned other;
    int unsigned len;
    int unsigned prior;

    bring_up();
    tenant = env.rng.below(TENANTS);
    flow   = env.rng.below(FLOWS / 2) * 2;
    other  = flow + 1;
    setup_tenant(tenant, 2, INV_WEIGHT_ONE, '{flow, other}, '{INV_WEIGHT_ONE, INV_WEIGHT_ONE});
    collect();
    env.dma.pattern = READY_NEVER;
    enable(1'b1);
    env.cycles(N_VIS);

    for (int round = 0; round < 6; round++) begin
      // One frame, granted and held in the FIFO
      env.qm.add_frame(flow, env.rng.range(LEN_MIN, LEN_MAX));
      env.watchdog.expect_progress("grant held in the FIFO", 3000);
      wait_grant_valid("grant held in the FIFO");
      nmt_tb_log::check_eq(64'(env.gnt.cb.flow), 64'(flow), "held grant");

      // Arrivals cross the grant: each is coalesced
      len = env.rng.range(LEN_MIN, LEN_MAX);
      env.qm.add_frame(flow, len);
      for (int k = 0; k < 1 + round % 3; k++) begin
        prior = env.qm.accepted;
        env.qm.inject(flow, len, 2'b00);
        wait_accepted(prior + 1, "crossing event");
        env.cycles(env.rng.range(0, 6));
      end

      // A post-grant event for the other flow, which is not in service
      if (round % 2 == 0) begin
        prior = env.qm.accepted;
        env.qm.inject(other, 500, 2'b01);
        wait_accepted(prior + 1, "post-grant event for a flow not in service");
        expected_dropped++;
        expected_errors |= reg_data_t'(1) << ERR_EVT_UNEXPECTED;
      end

      // The grant stays valid and alone while it waits
      env.cycles(N_VIS + env.rng.range(10, 60));
      nmt_tb_log::check(env.gnt.cb.valid && env.gnt.cb.flow == flow, "grant still held");
      env.dma.pattern = READY_ALWAYS;

      // The post-grant event carries the crossed frame, which is granted
      // once, then the queue goes empty
      drain(6000, "crossed frame");
      env.dma.pattern = READY_NEVER;
      env.cycles(env.rng.range(1, 30));
    end
    env.dma.pattern = READY_ALWAYS;
    nmt_tb_log::check_eq(64'(grants_seen()), 64'(12), "grants, two per round");
    foreach (env.monitor.grants[i])
      nmt_tb_log::check_eq(64'(env.monitor.grants[i].flow), 64'(flow), $sformatf(
                           "grant %0d names the crossed flow", i));
    close_checks(1'b1);
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-inservice
// ----------------------------------------------------------------------------
// The queue manager answers in the cycle after each grant transfer, with an
// empty grant FIFO, while many tenants refill at once.
class nmt_test_sc_inservice extends nmt_scenario_base;

  function new(nmt_tb_env env);
    super.new(env, "inservice");
  endfunction

  virtual task body();
    int unsigned tenants[$];
    int unsigned tenant_inv[$];
    int unsigned flows[$];
    int unsigned flow_inv[$];
    int unsigned next_flow;
    int unsigned prompt;
    int unsigned replies;
    longint grant_cycle;

    bring_up();
    for (int t = 0; t < 16; t++) begin
      tenants.push_back(t * (TENANTS / 16));
      tenant_inv.push_back(INV_WEIGHT_ONE << env.rng.below(3));
    end
    set_class_sigma(0, scenario_sigma(16 * scenario_weight(INV_WEIGHT_ONE)));
    next_flow = env.rng.below(FLOWS / 2);
    foreach (tenants[t]) begin
      flows.delete();
      flow_inv.delete();
      for (int f = 0; f < 1 + t % 4; f++) begin
        flows.push_back(next_flow);
        flow_inv.push_back((INV_WEIGHT_ONE / 2) << env.rng.below(4));
        next_flow++;
      end
      setup_tenant(tenants[t], 0, tenant_inv[t], flows, flow_inv);
    end
    collect();

    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 1;
    env.dma.pattern = READY_ALWAYS;
    foreach (flow_tenant[flow]) frames(flow, env.rng.range(4, 12), LEN_MIN, LEN_MAX);
    enable(1'b1);
    drain(60000, "all frames");

    // Every grant is answered, and most answers come in the very next cycle
    prompt  = 0;
    replies = 0;
    foreach (env.monitor.grants[i]) begin
      grant_cycle = longint'(env.monitor.grants[i].cycle);
      foreach (env.qm.log[k])
        if (env.qm.log[k].flow == env.monitor.grants[i].flow &&
            env.qm.log[k].flags[EVT_FLAG_POST_GRANT] && longint'(env.qm.log[k].cycle) > grant_cycle)
        begin
          replies++;
          if (longint'(env.qm.log[k].cycle) == grant_cycle + 1) prompt++;
          break;
        end
    end
    nmt_tb_log::check_eq(64'(replies), 64'(grants_seen()), "post-grant events, one per grant");
    nmt_tb_log::check(prompt != 0, "no post-grant event came in the cycle after its grant");
    nmt_tb_log::info($sformatf("%0d of %0d post-grant events in the cycle after the grant",
                               prompt, replies));
    close_checks(1'b1);
  endtask

endclass
