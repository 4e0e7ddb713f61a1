// ============================================================================
// nmt_test_cmd_states.svh : flow and tenant commands in every state
// ============================================================================
class nmt_test_cmd_states extends nmt_cmd_test_base;

  localparam int unsigned SIGMA_ROOMY = 32'h0010_0000;

  int unsigned tenant_main;
  int unsigned tenant_target;
  int unsigned tenant_cmd;
  int unsigned tenant_refill;
  int unsigned tenant_deferred;
  int unsigned base;

  function new(nmt_tb_env env);
    super.new(env, "cmd_states");
  endfunction

  task automatic tenant_with(int unsigned tenant, int unsigned cls, int unsigned flows[$]);
    configure(tenant, cls, INV_WEIGHT_ONE, SIGMA_ROOMY, CMD_OK, "tenant");
    foreach (flows[i]) add(flows[i], tenant, INV_WEIGHT_ONE, CMD_OK, "flow");
    collect();
  endtask

  // One frame for each flow in turn, each visible before the next
  task automatic backlog_in_order(int unsigned flows[$], int unsigned count = 1);
    longint accepted;
    foreach (flows[i]) begin
      backlog_one(flows[i], accepted, "backlog");
      for (int k = 1; k < count; k++) env.qm.add_frame(flows[i], env.rng.range(LEN_MIN, LEN_MAX));
      env.until_cycle(accepted + longint'(N_VIS) + 1);
    end
  endtask

  // --------------------------------------------------------------------------
  // Idle, listed and committed head
  // --------------------------------------------------------------------------
  // The block is disabled, so no decision moves a flow between states.
  task automatic stable_states();
    int unsigned idle_flow;
    int unsigned listed;
    int unsigned head;
    int unsigned moved;
    idle_flow = base;
    listed    = base + 1;
    head      = base + 2;
    moved     = base + 3;
    tenant_with(tenant_main, 0, '{idle_flow, listed, head, moved});
    configure(tenant_target, 1, INV_WEIGHT_ONE, SIGMA_ROOMY, CMD_OK, "move target");
    backlog_in_order('{head, listed, moved}, 2);

    // Idle
    first_unbuilt(CMD_REMOVE_FLOW, words(idle_flow), "remove of an idle flow");
    probe_event(idle_flow, 1000, 2'b00, ERR_EVT_FLOW, "event of a removed idle flow");
    add(idle_flow, tenant_main, INV_WEIGHT_ONE, CMD_OK, "free flow added again at once");
    set_flow_weight(idle_flow, INV_WEIGHT_ONE * 2, CMD_OK, "weight of an idle flow");
    set_flow_rate(idle_flow, 0, CMD_OK, "pacing of an idle flow");
    move(idle_flow, tenant_target, CMD_OK, "move of an idle flow");
    move(idle_flow, tenant_target, CMD_OK, "move of a flow to its own tenant");

    // Listed
    set_flow_weight(listed, INV_WEIGHT_ONE / 2, CMD_OK, "weight of a listed flow");
    set_flow_rate(listed, 0, CMD_OK, "pacing of a listed flow");
    move(moved, tenant_target, CMD_OK, "move of a listed flow into an inactive tenant");

    // Committed head
    set_flow_weight(head, INV_WEIGHT_ONE * 3, CMD_OK, "weight of a committed head");
    set_flow_rate(head, 0, CMD_OK, "pacing of a committed head");
    remove(head, CMD_OK, "remove of a committed head");
    collect();
    qm_forget(head);
    probe_event(head, 1000, 2'b00, ERR_EVT_FLOW, "event of a removed head");

    // Decisions from here: the listed flow and the moved flow are granted
    enable(1'b1);
    drain(20_000, "flows left after the commands");
    enable(1'b0);
  endtask

  // --------------------------------------------------------------------------
  // In service, with removal pending
  // --------------------------------------------------------------------------
  task automatic in_service_states();
    int unsigned served;
    served = base + 4;
    add(served, tenant_main, INV_WEIGHT_ONE, CMD_OK, "flow to serve");
    collect();
    env.dma.pattern = READY_NEVER;
    env.qm.add_frame(served, env.rng.range(LEN_MIN, LEN_MAX));
    enable(1'b1);
    wait_grant_valid("grant of the flow to serve");
    nmt_tb_log::check_eq(64'(env.gnt.cb.flow), 64'(served), "held grant");

    set_flow_weight(served, INV_WEIGHT_ONE * 2, CMD_OK, "weight of a flow in service");
    set_flow_rate(served, 0, CMD_OK, "pacing of a flow in service");
    move(served, tenant_target, CMD_OK, "move of a flow in service");
    remove(served, CMD_OK, "remove of a flow in service");
    add(served, tenant_main, INV_WEIGHT_ONE, CMD_ERR_NOT_IDLE, "add while the removal waits");
    remove(served, CMD_ERR_NOT_READY, "remove while the removal waits");
    move(served, tenant_main, CMD_ERR_NOT_READY, "move while the removal waits");
    set_flow_weight(served, INV_WEIGHT_ONE, CMD_ERR_NOT_READY, "weight while the removal waits");
    set_flow_rate(served, 0, CMD_ERR_NOT_READY, "pacing while the removal waits");
    collect();

    // The post-grant event makes the flow free
    env.dma.pattern = READY_ALWAYS;
    drain(10_000, "post-grant event of the removed flow");
    env.cycles(N_VIS + 4);
    add(served, tenant_main, INV_WEIGHT_ONE, CMD_OK, "add after the post-grant event");
    collect();
  endtask

  // --------------------------------------------------------------------------
  // Tenant commands: inactive, listed, refilling, deferred
  // --------------------------------------------------------------------------
  task automatic tenant_states();
    int unsigned solo;
    int unsigned head;
    int unsigned listed;
    int unsigned refill_a;
    int unsigned refill_b;
    int unsigned deferred_flow;
    grant_rec_t grant;
    longint decision;
    longint accepted;
    cmd_words_t args;

    solo          = base + 5;
    head          = base + 6;
    listed        = base + 7;
    refill_a      = base + 8;
    refill_b      = base + 9;
    deferred_flow = base + 10;

    // Inactive
    tenant_with(tenant_cmd, 2, '{solo});
    set_tenant_weight(tenant_cmd, INV_WEIGHT_ONE * 2, CMD_OK, "weight of an inactive tenant");
    set_tenant_rate(tenant_cmd, 0, 0, 0, CMD_OK, "rate of an inactive tenant");
    flush(tenant_cmd, CMD_OK, "flush of an inactive tenant");
    collect();
    probe_event(solo, 1000, 2'b00, ERR_EVT_FLOW, "event of a flushed idle flow");
    configure(tenant_cmd, 2, INV_WEIGHT_ONE, SIGMA_ROOMY, CMD_OK, "flushed tenant configured again");

    // Listed, with the block disabled
    enable(1'b0);
    add(head, tenant_cmd, INV_WEIGHT_ONE, CMD_OK, "head of the listed tenant");
    add(listed, tenant_cmd, INV_WEIGHT_ONE, CMD_OK, "listed flow of the listed tenant");
    collect();
    backlog_in_order('{head, listed}, 2);
    // Doubling the weight needs room under the sigma rule of class 2
    set_class_sigma(2, scenario_sigma(scenario_weight(INV_WEIGHT_ONE / 2)));
    set_tenant_weight(tenant_cmd, INV_WEIGHT_ONE / 2, CMD_OK, "weight of a listed tenant");
    set_tenant_rate(tenant_cmd, 0, 0, 0, CMD_OK, "rate of a listed tenant");
    flush(tenant_cmd, CMD_OK, "flush of a listed tenant");
    collect();
    qm_forget(head);
    qm_forget(listed);
    enable(1'b1);
    env.cycles(N_VIS + 400);
    nmt_tb_log::check_eq(64'(class_grants(2)), 64'(0), "no grant of the flushed tenant");

    // Refilling: the weight changes between a grant and its refill outcome
    // The head's long frame keeps the short listed frame ahead of any next
    // frame of the head, so the grant refills at once instead of deferring.
    tenant_with(tenant_refill, 3, '{refill_a, refill_b});
    args = words(0, tenant_refill, 0, INV_WEIGHT_ONE * 4);
    preload(args);
    collect();
    enable(1'b0);
    backlog_one(refill_a, accepted, "head of the refilling tenant", LEN_MAX);
    env.until_cycle(accepted + longint'(N_VIS) + 1);
    backlog_one(refill_b, accepted, "listed flow of the refilling tenant", LEN_MIN);
    env.until_cycle(accepted + longint'(N_VIS) + 1);
    frames(refill_a, 2, LEN_MIN, LEN_MAX);
    frames(refill_b, 2, LEN_MIN, LEN_MAX);
    enable(1'b1);
    await_grant(grant, "first grant of the refilling tenant");
    decision = decision_of(grant);
    set_tenant_weight(tenant_refill, INV_WEIGHT_ONE * 4, CMD_OK, "weight of a refilling tenant");
    collect();
    nmt_tb_log::info($sformatf("refill from cycle %0d, weight command in cycle %0d", decision,
                               last_effect));
    if (last_effect >= decision + longint'(N_REFILL))
      nmt_tb_log::info("NOTE: the weight command fell after the refill outcome");
    drain(20_000, "refilling tenant");

    // Deferred: the only flow is granted and its answer comes late
    tenant_with(tenant_deferred, 4, '{deferred_flow});
    env.qm.reply_delay_min = 300;
    env.qm.reply_delay_max = 300;
    preload(words(0, tenant_deferred, 0, INV_WEIGHT_ONE * 2));
    collect();
    env.qm.add_frame(deferred_flow, env.rng.range(LEN_MIN, LEN_MAX));
    env.qm.add_frame(deferred_flow, env.rng.range(LEN_MIN, LEN_MAX));
    await_grant(grant, "grant of the deferred tenant's flow");
    set_tenant_weight(tenant_deferred, INV_WEIGHT_ONE * 2, CMD_OK, "weight of a deferred tenant");
    flush(tenant_deferred, CMD_OK, "flush of a deferred tenant");
    add(deferred_flow, tenant_deferred, INV_WEIGHT_ONE, CMD_ERR_NOT_IDLE,
        "add of the flushed flow before its post-grant event");
    collect();
    qm_empty(deferred_flow);
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 8;
    drain(10_000, "post-grant event of the flushed flow");
    env.cycles(N_VIS + 4);
    add(deferred_flow, tenant_deferred, INV_WEIGHT_ONE, CMD_OK,
        "add of the flushed flow after its post-grant event");
    collect();
  endtask

  // --------------------------------------------------------------------------
  // Waiting flow and waiting tenant
  // --------------------------------------------------------------------------
  // A paced flow waits after its grant. It is removed while waiting, then
  // added before and after its release. A shaped tenant waits for tokens
  // and loses its last flow meanwhile.
  task automatic waiting_states();
    int unsigned paced;
    int unsigned shaped_a;
    int unsigned shaped_b;
    int unsigned shaped_tenant;
    grant_rec_t grant;
    paced         = base + 11;
    shaped_a      = base + 12;
    shaped_b      = base + 13;
    shaped_tenant = tenant_cmd;

    // 800 ns per byte: a 1,000-byte frame holds the flow for 800,000 ns
    add(paced, tenant_main, INV_WEIGHT_ONE, CMD_OK, "paced flow", CMD_RATE_MAX);
    collect();
    env.qm.add_frame(paced, 1000);
    env.qm.add_frame(paced, 1000);
    await_grant(grant, "first grant of the paced flow");
    env.cycles(N_VIS + 40);
    remove(paced, CMD_OK, "remove of a waiting flow");
    add(paced, tenant_main, INV_WEIGHT_ONE, CMD_ERR_NOT_IDLE, "add before the release");
    set_flow_weight(paced, INV_WEIGHT_ONE, CMD_ERR_NOT_READY, "weight before the release");
    collect();
    qm_forget(paced);
    env.watchdog.expect_progress("release of the waiting flow", 410_000);
    env.cycles(400_000);
    add(paced, tenant_main, INV_WEIGHT_ONE, CMD_OK, "add after the release");
    collect();

    // Tenant at 0.25 bytes per ns with a burst of 64 bytes
    configure(shaped_tenant, 2, INV_WEIGHT_ONE, SIGMA_ROOMY, CMD_OK, "shaped tenant",
              32'h0100_0000, 32'h0100_0000, 64);
    add(shaped_a, shaped_tenant, INV_WEIGHT_ONE, CMD_OK, "first flow of the shaped tenant");
    add(shaped_b, shaped_tenant, INV_WEIGHT_ONE, CMD_OK, "second flow of the shaped tenant");
    collect();
    env.qm.add_frame(shaped_a, LEN_MAX);
    env.qm.add_frame(shaped_b, LEN_MAX);
    await_grant(grant, "grant that empties the bucket");
    env.cycles(N_REFILL + N_VIS + 100);
    remove((grant.flow == shaped_a) ? shaped_b : shaped_a, CMD_OK,
           "withdrawal of the last flow of a waiting tenant");
    collect();
    qm_forget((grant.flow == shaped_a) ? shaped_b : shaped_a);
    drain(40_000, "waiting tenant released with no head");
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  virtual task body();
    int unsigned tenants[$];
    int unsigned pick;
    error_limit_from_plusargs();
    bring_up();
    while (tenants.size() < 5) begin
      pick = env.rng.below(TENANTS);
      if (!(pick inside {tenants})) tenants.push_back(pick);
    end
    tenant_main     = tenants[0];
    tenant_target   = tenants[1];
    tenant_cmd      = tenants[2];
    tenant_refill   = tenants[3];
    tenant_deferred = tenants[4];
    base            = env.rng.below(FLOWS / 16) * 16;

    stable_states();
    in_service_states();
    tenant_states();
    waiting_states();
    // The tenant flushed while waiting stays in the release list until its
    // release, about 15,600 cycles after its last grant.
    env.cycles(16_000);
    close_checks(1'b1);
  endtask

endclass
