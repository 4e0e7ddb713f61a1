// ============================================================================
// nmt_test_cmd_move.svh : move, re-add, reweight in flight and flush
// ============================================================================
class nmt_test_cmd_move extends nmt_cmd_test_base;

  localparam int unsigned SIGMA_ROOMY = 32'h0010_0000;

  int unsigned tenant_from;
  int unsigned tenant_to;
  int unsigned next_flow;

  function new(nmt_tb_env env);
    super.new(env, "move");
  endfunction

  function int unsigned fresh_flow();
    next_flow++;
    return next_flow - 1;
  endfunction

  // --------------------------------------------------------------------------
  // Committed head removed and added to another tenant
  // --------------------------------------------------------------------------
  // Both tenants must grant it once at most: the old tenant never, the new
  // one after the queue manager announces it again.
  task automatic readd_head();
    int unsigned head;
    int unsigned listed;
    longint accepted;
    head   = fresh_flow();
    listed = fresh_flow();
    enable(1'b0);
    add(head, tenant_from, INV_WEIGHT_ONE, CMD_OK, "head to re-add");
    add(listed, tenant_from, INV_WEIGHT_ONE, CMD_OK, "flow behind it");
    collect();
    backlog_one(head, accepted, "head");
    env.until_cycle(accepted + longint'(N_VIS) + 1);
    backlog_one(listed, accepted, "listed flow");
    env.until_cycle(accepted + longint'(N_VIS) + 1);

    first_unbuilt(CMD_REMOVE_FLOW, words(head), "remove of a committed head");
    add(head, tenant_to, INV_WEIGHT_ONE, CMD_OK, "removed head added to another tenant");
    collect();
    qm_forget(head);
    env.qm.add_frame(head, env.rng.range(LEN_MIN, LEN_MAX));
    enable(1'b1);
    drain(20_000, "re-added head");
    foreach (env.monitor.grants[i])
      if (env.monitor.grants[i].flow == head)
        nmt_tb_log::check_eq(64'(env.monitor.grants[i].cls), 64'(tenant_class[tenant_to]),
                             "re-added head granted in its new tenant's class");
  endtask

  // --------------------------------------------------------------------------
  // Parked flow
  // --------------------------------------------------------------------------
  // A flow that arrives while its tenant refills is moved before the refill
  // outcome. The move words are written ahead, so only the doorbell waits.
  task automatic move_parked();
    int unsigned first;
    int unsigned second;
    int unsigned parked;
    grant_rec_t grant;
    longint accepted;
    longint decision;
    first  = fresh_flow();
    second = fresh_flow();
    parked = fresh_flow();
    add(first, tenant_from, INV_WEIGHT_ONE, CMD_OK, "granted flow");
    add(second, tenant_from, INV_WEIGHT_ONE, CMD_OK, "listed flow");
    add(parked, tenant_from, INV_WEIGHT_ONE, CMD_OK, "flow to park");
    preload(words(parked, tenant_to));
    collect();
    env.qm.reply_delay_min = 100;
    env.qm.reply_delay_max = 100;
    backlog_one(first, accepted, "granted flow", LEN_MIN);
    backlog_one(second, accepted, "listed flow", LEN_MAX);
    await_grant(grant, "grant that starts the refill");
    decision = decision_of(grant);
    backlog_one(parked, accepted, "flow to park");
    move(parked, tenant_to, CMD_OK, "move of a parked flow");
    collect();
    nmt_tb_log::info($sformatf("refill from cycle %0d, arrival visible in %0d, move in %0d",
                               decision, accepted + longint'(N_VIS), last_effect));
    if (last_effect <= accepted + longint'(N_VIS) || last_effect >= decision + longint'(N_REFILL))
      nmt_tb_log::info("NOTE: the move fell outside the refill window");
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 8;
    drain(20_000, "parked flow in its new tenant");
  endtask

  // --------------------------------------------------------------------------
  // Move and reweight while the grant is in the grant FIFO
  // --------------------------------------------------------------------------
  // The granted frame keeps the old tenant, and the next one is granted in
  // the new tenant's class.
  task automatic move_in_flight();
    int unsigned flow;
    grant_rec_t grant;
    flow = fresh_flow();
    add(flow, tenant_from, INV_WEIGHT_ONE, CMD_OK, "flow to move in flight");
    collect();
    env.dma.pattern = READY_NEVER;
    frames(flow, 2, LEN_MIN, LEN_MAX);
    wait_grant_valid("grant held in the FIFO");
    move(flow, tenant_to, CMD_OK, "move with the grant in the FIFO");
    set_flow_weight(flow, INV_WEIGHT_ONE / 4, CMD_OK, "reweight with the grant in the FIFO");
    collect();
    env.dma.pattern = READY_ALWAYS;
    await_grant(grant, "held grant");
    nmt_tb_log::check(grant.flow == flow && grant.cls == tenant_class[tenant_from],
                      "held grant keeps the old tenant's class");
    await_grant(grant, "grant after the post-grant event");
    nmt_tb_log::check(grant.flow == flow && grant.cls == tenant_class[tenant_to],
                      "next grant in the new tenant's class");
    drain(20_000, "moved flow");
  endtask

  // --------------------------------------------------------------------------
  // Rebase
  // --------------------------------------------------------------------------
  // The old tenant's virtual time runs far ahead of the new one's, then
  // listed flows move across while the new tenant serves its own flows.
  // The model gives the order that the rebased tags must produce.
  task automatic rebase();
    int unsigned runner;
    int unsigned movers[$];
    int unsigned locals[$];
    runner = fresh_flow();
    add(runner, tenant_from, INV_WEIGHT_ONE / 8, CMD_OK, "flow that runs the old tenant");
    for (int k = 0; k < 3; k++) begin
      movers.push_back(fresh_flow());
      add(movers[k], tenant_from, INV_WEIGHT_ONE << k, CMD_OK, "flow to move");
      locals.push_back(fresh_flow());
      add(locals[k], tenant_to, INV_WEIGHT_ONE << k, CMD_OK, "flow of the new tenant");
    end
    collect();
    frames(runner, 30, LEN_MAX - 1000, LEN_MAX);
    drain(40_000, "old tenant running ahead");
    enable(1'b0);
    foreach (movers[k]) frames(movers[k], 4, LEN_MIN, LEN_MAX);
    foreach (locals[k]) frames(locals[k], 4, LEN_MIN, LEN_MAX);
    env.cycles(N_VIS + 200);
    foreach (movers[k]) move(movers[k], tenant_to, CMD_OK, "move of a listed flow");
    collect();
    enable(1'b1);
    drain(60_000, "rebased flows");
  endtask

  // --------------------------------------------------------------------------
  // Tenant class change
  // --------------------------------------------------------------------------
  task automatic class_change();
    int unsigned flows[$];
    for (int k = 0; k < 3; k++) begin
      flows.push_back(fresh_flow());
      add(flows[k], tenant_from, INV_WEIGHT_ONE, CMD_OK, "flow of the tenant that changes class");
    end
    collect();
    foreach (flows[k]) frames(flows[k], 6, LEN_MIN, LEN_MAX);
    env.cycles(N_VIS + 300);
    configure(tenant_from, 6, INV_WEIGHT_ONE, SIGMA_ROOMY, CMD_OK, "listed tenant to class 6");
    collect();
    tenant_class[tenant_from] = 6;
    drain(60_000, "tenant in its new class");
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  virtual task body();
    error_limit_from_plusargs();
    bring_up();
    tenant_from = env.rng.below(TENANTS / 2) * 2;
    tenant_to   = tenant_from + 1;
    next_flow   = env.rng.below(FLOWS / 64) * 64;
    configure(tenant_from, 2, INV_WEIGHT_ONE, SIGMA_ROOMY, CMD_OK, "old tenant");
    configure(tenant_to, 3, INV_WEIGHT_ONE, SIGMA_ROOMY, CMD_OK, "new tenant");
    collect();
    readd_head();
    move_parked();
    move_in_flight();
    rebase();
    class_change();
    close_checks(1'b1);
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-flush
// ----------------------------------------------------------------------------
class nmt_test_cmd_flush extends nmt_cmd_test_base;

  localparam int unsigned SIGMA_FULL = 32'h0000_2000;

  int unsigned tenant;
  int unsigned other_tenant;
  int unsigned block;
  int unsigned spare_block;

  function new(nmt_tb_env env);
    super.new(env, "flush");
  endfunction

  // --------------------------------------------------------------------------
  // Tenant of 1,024 flows in every state without pacing
  // --------------------------------------------------------------------------
  // One flow in service with its grant held, a committed head, listed flows
  // and idle ones. After the flush the tenant takes 1,024 new flows at once,
  // since the flow in service no longer counts.
  task automatic full_tenant();
    int unsigned served;
    int unsigned backlogged[$];
    grant_rec_t grant;
    configure(tenant, 0, INV_WEIGHT_ONE, SIGMA_FULL, CMD_OK, "tenant of 1,024 flows");
    configure(other_tenant, 1, INV_WEIGHT_ONE, SIGMA_FULL, CMD_OK, "other tenant");
    start_collector();
    for (int unsigned k = 0; k < 1024; k++)
      add(block + k, tenant, INV_WEIGHT_ONE, CMD_OK, "flow of the full tenant");
    stop_collector();

    env.dma.pattern = READY_NEVER;
    for (int k = 0; k < 16; k++) backlogged.push_back(block + 64 * k + env.rng.below(64));
    foreach (backlogged[k]) env.qm.add_frame(backlogged[k], env.rng.range(LEN_MIN, LEN_MAX));
    enable(1'b1);
    wait_grant_valid("grant held in the FIFO");
    served = 32'(env.gnt.cb.flow);

    // Disabled before the refill outcome, so that one grant waits in the
    // FIFO and the refill leaves a committed head and listed flows
    enable(1'b0);
    env.cycles(N_VIS + N_REFILL + 200);

    first_unbuilt(CMD_FLUSH_TENANT, words(0, tenant), "flush of a tenant of 1,024 flows");
    foreach (backlogged[k]) if (backlogged[k] != served) qm_forget(backlogged[k]);
    add(served, other_tenant, INV_WEIGHT_ONE, CMD_ERR_NOT_IDLE,
        "add of the flow in service before its post-grant event");
    probe_event(backlogged[0] == served ? backlogged[1] : backlogged[0], 1000, 2'b00,
                ERR_EVT_FLOW, "event of a flushed listed flow");

    // The count restarts at zero
    start_collector();
    for (int unsigned k = 0; k < 1024; k++)
      add(spare_block + k, tenant, INV_WEIGHT_ONE, CMD_OK, "new flow of the flushed tenant");
    stop_collector();
    add(block + ((served - block + 1) % 1024), tenant, INV_WEIGHT_ONE, CMD_ERR_TENANT_ID,
        "flow beyond 1,024 after the flush");

    // The grant in the FIFO is delivered, and its post-grant event frees the flow
    enable(1'b1);
    env.dma.pattern = READY_ALWAYS;
    await_grant(grant, "grant held across the flush");
    nmt_tb_log::check_eq(64'(grant.flow), 64'(served), "held grant");
    drain(20_000, "post-grant event of the flushed flow");
    env.cycles(N_VIS + 4);
    add(served, other_tenant, INV_WEIGHT_ONE, CMD_OK,
        "add of the flow in service after its post-grant event");
    collect();
    env.cycles(2000);
    nmt_tb_log::check_eq(64'(grants_seen()), 64'(1), "no grant of a flushed flow");
  endtask

  // --------------------------------------------------------------------------
  // Waiting flows and a waiting tenant
  // --------------------------------------------------------------------------
  // A paced flow waits after its grant when it is flushed, and is added
  // back before and after its release. A shaped tenant that waits for
  // tokens is flushed and stays waiting with no head until its release.
  task automatic waiting_states();
    int unsigned shaped_tenant;
    int unsigned paced;
    int unsigned drain_flow;
    int unsigned head;
    grant_rec_t grant;
    longint accepted;
    shaped_tenant = other_tenant;
    paced         = (block + 2048) % FLOWS;
    drain_flow    = paced + 1;
    head          = paced + 2;

    flush(tenant, CMD_OK, "flush of the refilled tenant");
    add(paced, tenant, INV_WEIGHT_ONE, CMD_OK, "paced flow", CMD_RATE_MAX);
    collect();
    env.qm.add_frame(paced, 1000);
    env.qm.add_frame(paced, 1000);
    await_grant(grant, "first grant of the paced flow");
    env.cycles(N_VIS + 40);
    flush(tenant, CMD_OK, "flush of a tenant with a waiting flow");
    add(paced, tenant, INV_WEIGHT_ONE, CMD_ERR_NOT_IDLE, "add before the release");
    collect();
    qm_forget(paced);
    env.watchdog.expect_progress("release of the waiting flow", 410_000);
    env.cycles(400_000);
    add(paced, tenant, INV_WEIGHT_ONE, CMD_OK, "add after the release");
    collect();

    configure(shaped_tenant, 1, INV_WEIGHT_ONE, SIGMA_FULL, CMD_OK, "shaped tenant",
              32'h0100_0000, 32'h0100_0000, 64);
    add(drain_flow, shaped_tenant, INV_WEIGHT_ONE, CMD_OK, "flow that empties the bucket");
    add(head, shaped_tenant, INV_WEIGHT_ONE, CMD_OK, "head of the waiting tenant");
    collect();
    env.qm.reply_delay_min = 200;
    env.qm.reply_delay_max = 200;
    env.qm.add_frame(drain_flow, LEN_MAX);
    await_grant(grant, "grant that empties the bucket");
    backlog_one(head, accepted, "head", LEN_MIN);
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 8;
    env.cycles(200 + N_VIS + N_REFILL + 20);
    flush(shaped_tenant, CMD_OK, "flush of a waiting tenant");
    collect();
    qm_forget(head);
    drain(60_000, "waiting tenant released with no head");
  endtask

  virtual task body();
    error_limit_from_plusargs();
    bring_up();
    tenant       = env.rng.below(TENANTS / 2) * 2;
    other_tenant = tenant + 1;
    block        = env.rng.below(FLOWS / 2048) * 2048;
    spare_block  = block + 1024;
    full_tenant();
    waiting_states();
    // The tenant flushed while waiting stays in the release list until its
    // release, about 15,600 cycles after its last grant.
    env.cycles(16_000);
    close_checks(1'b1);
  endtask

endclass
