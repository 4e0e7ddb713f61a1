// ============================================================================
// nmt_test_sc_review.svh : design-review cases at the top level
// ============================================================================

// ----------------------------------------------------------------------------
// test-top-pending-race
// ----------------------------------------------------------------------------
// Class 0 is paused while its tenants refill, so that several of them come
// back together and meet back-to-back decisions as soon as the pause is
// lifted. The class key then lies below every listed start tag while heavy
// tenants coming back from a refill are eligible, which is where the
// pending set must take part in both the choice and the clamp.
class nmt_test_sc_pending_race extends nmt_scenario_base;

  function new(nmt_tb_env env);
    super.new(env, "pending_race");
  endfunction

  virtual task body();
    int unsigned tenant_inv[$];
    int unsigned flows[$];
    int unsigned flow_inv[$];
    int unsigned next_flow;
    int unsigned pause_cycles;
    longint unsigned sum;

    bring_up();

    // Class 0: twelve tenants from heavy to light, class 1 keeps the grant
    // channel busy during the pauses
    tenant_inv = '{INV_WEIGHT_ONE / 8, INV_WEIGHT_ONE / 4, INV_WEIGHT_ONE / 2, INV_WEIGHT_ONE,
                   INV_WEIGHT_ONE, INV_WEIGHT_ONE * 2, INV_WEIGHT_ONE * 2, INV_WEIGHT_ONE * 4,
                   INV_WEIGHT_ONE * 4, INV_WEIGHT_ONE * 8, INV_WEIGHT_ONE * 8,
                   INV_WEIGHT_ONE * 16};
    sum = 0;
    foreach (tenant_inv[t]) sum += scenario_weight(tenant_inv[t]);
    set_class_sigma(0, scenario_sigma(sum));
    set_class_sigma(1, scenario_sigma(4 * scenario_weight(INV_WEIGHT_ONE)));
    next_flow = 64;
    for (int t = 0; t < 16; t++) begin
      flows.delete();
      flow_inv.delete();
      for (int f = 0; f < 3; f++) begin
        flows.push_back(next_flow);
        flow_inv.push_back(INV_WEIGHT_ONE << env.rng.below(3));
        next_flow++;
      end
      if (t < 12) setup_tenant(t, 0, tenant_inv[t], flows, flow_inv);
      else setup_tenant(t, 1, INV_WEIGHT_ONE, flows, flow_inv);
    end
    collect();

    // Mixed lengths keep the tags of the tenants apart
    foreach (flow_tenant[flow]) frames(flow, 60, LEN_MIN, LEN_MAX);
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 12;
    enable(1'b1);

    // Pauses of a few cycles up to two refill times, lifted at every
    // offset from the refill outcomes
    for (int round = 0; round < 32; round++) begin
      env.watchdog.expect_progress("pause rounds", 4000);
      env.cycles(env.rng.range(20, 140));
      set_pause(0, 1'b1);
      pause_cycles = (round % 4 == 0) ? env.rng.range(2, 12) : env.rng.range(N_REFILL / 2,
                                                                            2 * N_REFILL + 16);
      env.cycles(pause_cycles);
      set_pause(0, 1'b0);
      consume_grants();
    end
    enable(1'b0);
    env.cycles(N_VIS + 64);
    close_checks();
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-refill-park
// ----------------------------------------------------------------------------
// A one-flow tenant's flow is granted and goes empty, and a second flow of
// the tenant arrives around that tenant's refill: during the deferral, during
// the refill that the post-grant event starts, in the cycle of its outcome,
// and after it. The second flow must always be granted.
class nmt_test_sc_refill_park extends nmt_scenario_base;

  function new(nmt_tb_env env);
    super.new(env, "refill_park");
  endfunction

  // Grant of the flow no earlier than the given cycle
  task automatic expect_grant_of(int unsigned flow, longint earliest, string what);
    grant_rec_t grant;
    bit ok;
    next_grant(grant, 3000, what, ok);
    if (!ok) return;
    nmt_tb_log::check_eq(64'(grant.flow), 64'(flow), {what, ": flow"});
    nmt_tb_log::check(decision_of(grant) >= earliest, $sformatf(
                      "%s: decision in cycle %0d, earliest allowed %0d", what, decision_of(grant),
                      earliest));
  endtask

  virtual task body();
    int unsigned first;
    int unsigned second;
    int offsets[$];
    longint reply;
    longint arrival;
    longint start;
    grant_rec_t grant;
    bit ok;

    bring_up();
    // Offsets of the second flow's visibility from the refill start
    offsets = '{-30, 8, 40, 61, 62, 63, 64, 65, 66, 67, 90};
    set_class_sigma(3, scenario_sigma(offsets.size() * scenario_weight(INV_WEIGHT_ONE)));
    foreach (offsets[k])
      setup_tenant(k, 3, INV_WEIGHT_ONE, '{2 * k, 2 * k + 1}, '{INV_WEIGHT_ONE, INV_WEIGHT_ONE});
    collect();
    enable(1'b1);
    env.cycles(N_VIS);

    foreach (offsets[k]) begin
      first  = 2 * k;
      second = 2 * k + 1;
      env.watchdog.expect_progress($sformatf("round %0d", k), 4000);
      if (offsets[k] < 0) begin
        // Arrival during the deferral, before the post-grant event
        env.qm.reply_delay_min = 120;
        env.qm.reply_delay_max = 120;
      end else begin
        env.qm.reply_delay_min = 2;
        env.qm.reply_delay_max = 2;
      end
      env.qm.add_frame(first, env.rng.range(LEN_MIN, LEN_MAX));
      next_grant(grant, 3000, "first flow", ok);
      if (offsets[k] < 0) begin
        env.cycles(10);
        env.qm.add_frame(second, env.rng.range(LEN_MIN, LEN_MAX));
        wait_accepted(env.qm.accepted + 1, "second flow");
        drain(3000, "second flow after the deferral");
        reply = event_cycle(first, 1'b1);
        nmt_tb_log::check(reply > event_cycle(second, 1'b0), "second flow arrived first");
        grant = env.monitor.grants[$];
        nmt_tb_log::check_eq(64'(grant.flow), 64'(second), "second flow granted");
        nmt_tb_log::check(decision_of(grant) >= reply + longint'(N_VIS + N_REFILL),
                          "second flow granted no earlier than the refill outcome");
        continue;
      end

      // Post-grant EMPTY starts a refill with no flow listed
      while (event_cycle(first, 1'b1) < 0) @(env.sys.cb);
      reply = event_cycle(first, 1'b1);
      start = reply + longint'(N_VIS);
      env.until_cycle(start + longint'(offsets[k]) - longint'(N_VIS) - 1);
      env.qm.add_frame(second, env.rng.range(LEN_MIN, LEN_MAX));
      wait_accepted(env.qm.accepted + 1, "second flow");
      arrival = event_cycle(second, 1'b0) + longint'(N_VIS);
      nmt_tb_log::info($sformatf("round %0d: second flow visible %0d cycles after the refill start",
                                 k, arrival - start));

      // Listed during the refill: the empty outcome starts a second refill.
      // At or after the outcome: the flow heads the inactive tenant at once.
      if (arrival < start + longint'(N_REFILL))
        expect_grant_of(second, start + 2 * longint'(N_REFILL), $sformatf("round %0d", k));
      else expect_grant_of(second, arrival, $sformatf("round %0d", k));
      drain(3000, $sformatf("round %0d", k));
    end
    close_checks(1'b1);
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-clamp-park
// ----------------------------------------------------------------------------
// Flow a, with a large inverse weight, comes back from its grant with a
// start tag far beyond the tenant's virtual time while flow b is the head.
// b is granted and goes empty, and the tenant must raise its virtual time to
// a's start tag to choose it.
class nmt_test_sc_clamp_park extends nmt_scenario_base;

  function new(nmt_tb_env env);
    super.new(env, "clamp_park");
  endfunction

  virtual task body();
    int unsigned heavy_inv;
    int unsigned flow_a;
    int unsigned flow_b;

    bring_up();
    heavy_inv = INV_WEIGHT_ONE * 32;
    set_class_sigma(0, scenario_sigma(24 * scenario_weight(INV_WEIGHT_ONE)));
    for (int t = 0; t < 24; t++)
      setup_tenant(40 + t, 0, INV_WEIGHT_ONE, '{1000 + 2 * t, 1001 + 2 * t}, '{heavy_inv,
                   INV_WEIGHT_ONE});
    collect();
    enable(1'b1);

    // Each tenant gets its own reply delay, from the next cycle to past the
    // refill time, and its own number of b frames
    for (int t = 0; t < 24; t++) begin
      flow_a = 1000 + 2 * t;
      flow_b = 1001 + 2 * t;
      frames(flow_a, 3, 4000, LEN_MAX);
      frames(flow_b, 1 + t % 5, LEN_MIN, 1500);
    end
    for (int t = 0; t < 24; t++) begin
      env.qm.reply_delay_min = 1 + 4 * t;
      env.qm.reply_delay_max = 1 + 4 * t;
      env.cycles(40);
    end
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 90;
    drain(80000, "every frame of both flows");
    close_checks(1'b1);
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-head-clamp
// ----------------------------------------------------------------------------
// Two flows of equal inverse weight, so sigma_t is half of it, and only one
// backlogged. Without the clamp of a head placed without a choice, its keys
// run ahead of V_t by L x (w^-1 - sigma_t) per frame. The review case needs
// about 17,000 frames of 1,000 bytes at w^-1 = 1 to leave the half range;
// with w^-1 = 64 and frames near 9,216 bytes the same drift passes 2^23 after
// about 30 frames, so 160 frames cover it five times over in a short run.
class nmt_test_sc_head_clamp extends nmt_scenario_base;

  localparam int unsigned ALONE_FRAMES = 160;

  function new(nmt_tb_env env);
    super.new(env, "head_clamp");
  endfunction

  virtual task body();
    int unsigned inv;
    int unsigned tenant;
    int unsigned lone;
    int unsigned late;
    int unsigned lone_grants;
    longint joined;
    int unsigned logged;
    grant_rec_t grant;
    bit ok;
    bit late_served;

    bring_up();
    inv    = INV_WEIGHT_ONE * 64;
    tenant = env.rng.below(TENANTS);
    lone   = env.rng.below(FLOWS / 2);
    late   = lone + FLOWS / 2;
    setup_tenant(tenant, 0, INV_WEIGHT_ONE, '{lone, late}, '{inv, inv});
    collect();
    enable(1'b1);

    frames(lone, ALONE_FRAMES, LEN_MAX - 1024, LEN_MAX);
    env.watchdog.expect_progress("lone flow", 4000);
    for (int n = 0; n < ALONE_FRAMES - 8; n++) begin
      next_grant(grant, 4000, "lone flow", ok);
      if (!ok) break;
      nmt_tb_log::check_eq(64'(grant.flow), 64'(lone), "only the lone flow is backlogged");
    end

    // The second flow joins at V_t and must be served within a few grants
    logged = env.qm.log.size();
    frames(late, 12, LEN_MAX - 1024, LEN_MAX);
    frames(lone, 12, LEN_MAX - 1024, LEN_MAX);
    wait_flow_event(late, logged, "late flow", joined);
    joined += longint'(N_VIS);
    lone_grants = 0;
    late_served = 1'b0;
    while (!late_served && lone_grants < 4) begin
      next_grant(grant, 4000, "after the join", ok);
      if (!ok) break;
      if (grant.flow == late) late_served = 1'b1;
      else if (decision_of(grant) >= joined) lone_grants++;
    end
    nmt_tb_log::check(late_served, $sformatf(
                      "late flow not granted before %0d grants of the lone flow", lone_grants));
    drain(20000, "both flows");
    close_checks(1'b1);
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-heavy-tenant
// ----------------------------------------------------------------------------
// A tenant with sixteen times the weight of a light tenant and short frames,
// among light tenants with jumbo frames. Each refill outcome lists it at the
// class key with a finish tag 32 units later, while a light tenant's finish
// tag lies 36,864 units past its start, so while it is eligible it wins the
// first decision of its class after it is listed again, one slot after the
// decision whose operation pushed it. The scoreboard checks every choice, and
// the test counts the grants won that way so that the case is known to occur.
// At the reduced build a class list holds at most 64 tenants, one sublist, so
// the split of the review case itself is left to the list-engine unit test.
class nmt_test_sc_heavy_tenant extends nmt_scenario_base;

  localparam int unsigned LIGHT_TENANTS = 31;
  localparam int unsigned HEAVY = 7;
  localparam int unsigned HEAVY_LEN = 128;

  function new(nmt_tb_env env);
    super.new(env, "heavy_tenant");
  endfunction

  virtual task body();
    longint unsigned sum;
    longint relisted;
    longint decision;
    int unsigned heavy_grants;
    int unsigned prompt;
    grant_rec_t grant;

    bring_up();
    sum = scenario_weight(INV_WEIGHT_ONE / 4) + LIGHT_TENANTS * scenario_weight(INV_WEIGHT_ONE * 4);
    set_class_sigma(0, scenario_sigma(sum));
    setup_tenant(HEAVY, 0, INV_WEIGHT_ONE / 4, '{0, 1, 2, 3}, '{INV_WEIGHT_ONE, INV_WEIGHT_ONE,
                 INV_WEIGHT_ONE, INV_WEIGHT_ONE});
    for (int t = 0; t < LIGHT_TENANTS; t++)
      setup_tenant(16 + t, 0, INV_WEIGHT_ONE * 4, '{100 + 2 * t, 101 + 2 * t}, '{INV_WEIGHT_ONE,
                   INV_WEIGHT_ONE});
    collect();
    foreach (flow_tenant[flow])
      if (flow_tenant[flow] == HEAVY) frames(flow, 80, HEAVY_LEN, HEAVY_LEN);
      else frames(flow, 120, LEN_MAX, LEN_MAX);
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 1;
    env.cycles(200);
    enable(1'b1);
    env.watchdog.expect_progress("heavy tenant", 4000);
    env.cycles(9000);
    enable(1'b0);
    env.cycles(N_VIS + 200);
    consume_grants();

    // Grants that the heavy tenant won at the first decision of its class
    // after it was listed again. Its choice may be deferred to the granted
    // flow's post-grant event, so it is listed again N_REF cycles after the
    // later of its decision and that event.
    relisted     = -1;
    heavy_grants = 0;
    prompt       = 0;
    foreach (env.monitor.grants[i]) begin
      grant    = env.monitor.grants[i];
      decision = decision_of(grant);
      if (flow_tenant[grant.flow] == HEAVY) begin
        if (relisted >= 0 && decision >= relisted) prompt++;
        relisted = reply_of(grant) + longint'(N_VIS);
        if (relisted < decision) relisted = decision;
        relisted += longint'(N_REFILL);
        heavy_grants++;
      end else if (relisted >= 0 && decision >= relisted) begin
        relisted = -1;
      end
    end
    nmt_tb_log::check(prompt >= 5, $sformatf(
                      "heavy tenant won the first decision after its relisting only %0d times",
                      prompt));
    nmt_tb_log::info($sformatf("heavy tenant: %0d grants, %0d at the first decision after its relisting",
                               heavy_grants, prompt));
    close_checks();
  endtask

endclass
