// ============================================================================
// nmt_test_sc_sched.svh : class key lag, classes, pause and deferral tests
// ============================================================================

// ----------------------------------------------------------------------------
// test-top-dv-lag
// ----------------------------------------------------------------------------
// Back-to-back decisions of one class with weights over a 64:1 range and
// lengths from 64 to 9,216 bytes, so that the class key seen D_V decisions
// late changes which tenants are eligible.
class nmt_test_sc_dv_lag extends nmt_scenario_base;

  localparam int unsigned CLASS_TENANTS = 40;

  function new(nmt_tb_env env);
    super.new(env, "dv_lag");
  endfunction

  virtual task body();
    int unsigned tenant_inv[$];
    int unsigned flows[$];
    int unsigned flow_inv[$];
    longint unsigned sum;
    int unsigned len_max;

    bring_up();
    sum = 0;
    for (int t = 0; t < CLASS_TENANTS; t++) begin
      tenant_inv.push_back((INV_WEIGHT_ONE / 8) << env.rng.below(7));
      sum += scenario_weight(tenant_inv[t]);
    end
    set_class_sigma(4, scenario_sigma(sum));
    for (int t = 0; t < CLASS_TENANTS; t++) begin
      flows    = '{4 * t + 200, 4 * t + 201};
      flow_inv = '{INV_WEIGHT_ONE << env.rng.below(3), INV_WEIGHT_ONE << env.rng.below(3)};
      setup_tenant(t + 10, 4, tenant_inv[t], flows, flow_inv);
    end
    collect();

    // Each tenant keeps its own length range, short to jumbo
    foreach (flow_tenant[flow]) begin
      len_max = (flow_tenant[flow] % 3 == 0) ? 256 : (flow_tenant[flow] % 3 == 1) ? 2048 : LEN_MAX;
      frames(flow, 40, LEN_MIN, len_max);
    end
    env.cycles(200);
    enable(1'b1);
    env.watchdog.expect_progress("mixed decisions", 4000);
    env.cycles(8000);
    enable(1'b0);
    env.cycles(N_VIS + 200);
    nmt_tb_log::check(grants_seen() > 2 * D_V, $sformatf(
                      "only %0d grants, too few for the class key lag to matter", grants_seen()));
    close_checks();
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-class
// ----------------------------------------------------------------------------
// Strict priority over four busy classes, a class disabled and enabled again,
// a low in-flight limit with slow completions, and completions beyond the
// bytes in flight. Classes 0 to 2 hold a few frames per flow, so that each
// lower class is served once the ones above it run dry, whatever the decision
// rate.
class nmt_test_sc_class extends nmt_scenario_base;

  function new(nmt_tb_env env);
    super.new(env, "class");
  endfunction

  // Class enable write, returning the cycle in which it takes effect
  task automatic write_class_enable(int unsigned cls, bit on, output longint effect);
    axil_result_t result;
    env.master.write(class_reg(cls, CLASS_CTRL), 32'(on), '1, result);
    nmt_tb_log::check(result.done && result.resp == AXI_RESP_OKAY, "CLASS_CTRL write");
    effect = env.cycle_of(result.rise_edge);
  endtask

  // Waits until no flow of the class has a frame left
  task automatic wait_class_dry(int unsigned cls, int unsigned limit);
    longint deadline;
    bit busy;
    deadline = env.cycle_now() + longint'(limit);
    env.watchdog.expect_progress($sformatf("class %0d running dry", cls), limit + 100);
    forever begin
      busy = 1'b0;
      foreach (flow_tenant[flow])
        if (tenant_class[flow_tenant[flow]] == cls && env.qm.frames[flow].size() != 0) busy = 1'b1;
      if (!busy) return;
      if (env.cycle_now() > deadline) begin
        nmt_tb_log::error($sformatf("class %0d still backlogged after %0d cycles", cls, limit));
        return;
      end
      env.cycles(16);
    end
  endtask

  virtual task body();
    longint disabled;
    longint enabled;
    longint decision;
    int unsigned class_grants[CLASSES];
    int unsigned tenant;
    int unsigned prior;
    grant_rec_t grant;
    reg_data_t value;

    bring_up();
    tenant = 0;
    for (int c = 0; c < 4; c++) begin
      set_class_sigma(c, scenario_sigma(3 * scenario_weight(INV_WEIGHT_ONE)));
      for (int t = 0; t < 3; t++) begin
        setup_tenant(tenant, c, INV_WEIGHT_ONE, '{8 * tenant, 8 * tenant + 1}, '{INV_WEIGHT_ONE,
                     INV_WEIGHT_ONE * 2});
        tenant++;
      end
    end
    collect();
    foreach (flow_tenant[flow])
      frames(flow, (tenant_class[flow_tenant[flow]] < 3) ? 6 : 400, LEN_MIN, 3000);
    env.dma.cpl_delay_min = 4;
    env.dma.cpl_delay_max = 64;
    env.dma.split_percent = 30;
    env.cycles(100);

    // Class 0 off from the start, then on again: no decision of class 0
    // between the two writes' visibility cycles
    write_class_enable(0, 1'b0, disabled);
    enable(1'b1);
    env.watchdog.expect_progress("class 0 disabled", 4000);
    env.cycles(1500);
    write_class_enable(0, 1'b1, enabled);

    // Strict priority until classes 0 to 2 run dry, then class 3
    wait_class_dry(0, 30000);
    wait_class_dry(1, 30000);
    wait_class_dry(2, 30000);
    env.cycles(1500);
    consume_grants();
    foreach (class_grants[c]) class_grants[c] = 0;
    foreach (env.monitor.grants[i]) begin
      grant    = env.monitor.grants[i];
      decision = decision_of(grant);
      class_grants[grant.cls]++;
      if (grant.cls == 0 && decision >= disabled + longint'(N_VIS) &&
          decision < enabled + longint'(N_VIS))
        nmt_tb_log::error($sformatf("class 0 decision in cycle %0d while disabled from %0d to %0d",
                                    decision, disabled + longint'(N_VIS),
                                    enabled + longint'(N_VIS)));
    end
    for (int c = 0; c < 4; c++)
      nmt_tb_log::check(class_grants[c] != 0, $sformatf("no grant of class %0d", c));

    // In-flight limit of a few frames on class 3, completions slow
    env.master.write_ok(class_reg(3, CLASS_INFLIGHT), 32'd5000);
    env.dma.cpl_delay_min = 300;
    env.dma.cpl_delay_max = 500;
    env.cycles(3000);
    env.master.write_ok(class_reg(3, CLASS_INFLIGHT), 32'h00FF_FFFF);
    env.dma.cpl_delay_min = 4;
    env.dma.cpl_delay_max = 64;
    env.cycles(1000);

    // Global disable stops every class, and completions beyond the bytes in
    // flight clamp with an error once everything has come back
    enable(1'b0);
    env.cycles(N_VIS + 800);
    env.dma.inject(5, 1000);
    env.dma.inject(3, 40000);
    env.cycles(N_VIS + 20);
    expected_errors |= reg_data_t'(1) << ERR_CPL_UNDERFLOW;
    env.master.read_ok(class_reg(3, CLASS_STATUS), value);
    nmt_tb_log::check_eq(64'(value), 64'(0), "CLASS_STATUS of class 3");
    prior = grants_seen();
    env.cycles(300);
    nmt_tb_log::check_eq(64'(grants_seen()), 64'(prior), "grants after the global disable");
    close_checks();
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-xoff
// ----------------------------------------------------------------------------
// Pause edges at every offset from the decisions of a busy class. Decisions
// up to c + 2 still go ahead and none of the class from c + N_XOFF to the
// release is seen. Grants of a paused class already in the grant FIFO are
// delivered.
class nmt_test_sc_xoff extends nmt_scenario_base;

  typedef struct {
    longint from;
    longint to;
  } window_t;

  window_t paused[$];

  function new(nmt_tb_env env);
    super.new(env, "xoff");
  endfunction

  // Drives a pause and returns the cycle from which the root sees it
  task automatic pause_edge(bit value, output longint seen);
    set_pause(0, value);
    seen = env.cycle_now() + 1 + longint'(N_XOFF);
  endtask

  virtual task body();
    longint from;
    longint to;
    longint decision;
    int unsigned held_class0;
    grant_rec_t grant;

    bring_up();
    for (int c = 0; c < 2; c++) begin
      set_class_sigma(c, scenario_sigma(16 * scenario_weight(INV_WEIGHT_ONE)));
      for (int t = 0; t < 16; t++)
        setup_tenant(16 * c + t, c, INV_WEIGHT_ONE, '{64 * c + 2 * t, 64 * c + 2 * t + 1}, '{
                     INV_WEIGHT_ONE, INV_WEIGHT_ONE});
    end
    collect();
    foreach (flow_tenant[flow]) frames(flow, 100, LEN_MIN, 2000);
    env.cycles(100);
    enable(1'b1);
    env.cycles(400);

    // Pause and release at each offset from an edge, holding from one cycle
    // to a few refills
    for (int round = 0; round < 40; round++) begin
      env.watchdog.expect_progress("pause edges", 4000);
      env.cycles(round % 7);
      pause_edge(1'b1, from);
      env.cycles((round % 5 == 0) ? 1 + round % 3 : env.rng.range(8, 200));
      pause_edge(1'b0, to);
      paused.push_back('{from: from, to: to});
      env.cycles(env.rng.range(30, 150));
    end

    // Grant FIFO full of class 0 grants, then the pause: every held grant is
    // still delivered
    env.dma.pattern = READY_NEVER;
    env.cycles(300);
    pause_edge(1'b1, from);
    env.cycles(200);
    held_class0 = 0;
    env.dma.pattern = READY_ALWAYS;
    env.cycles(300);
    pause_edge(1'b0, to);
    paused.push_back('{from: from, to: to});
    env.cycles(300);
    enable(1'b0);
    env.cycles(N_VIS + 100);
    consume_grants();

    foreach (env.monitor.grants[i]) begin
      grant    = env.monitor.grants[i];
      decision = decision_of(grant);
      if (grant.cls != 0) continue;
      foreach (paused[k])
        if (decision >= paused[k].from && decision < paused[k].to)
          nmt_tb_log::error($sformatf("class 0 decision in cycle %0d, paused from %0d to %0d",
                                      decision, paused[k].from, paused[k].to));
      if (decision < from && longint'(grant.cycle) > longint'(env.cycle0_edge) + from)
        held_class0++;
    end
    nmt_tb_log::check(held_class0 != 0, "no class 0 grant delivered from the FIFO after the pause");
    nmt_tb_log::info($sformatf("%0d class 0 grants delivered after the pause was seen",
                               held_class0));
    close_checks();
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-deferral
// ----------------------------------------------------------------------------
// The tenant's next-head choice waits for the granted flow's post-grant event
// when that flow could win: the flow then wins again with its new length, or
// goes empty and another flow is chosen, and flows arriving meanwhile take
// part. When it could not win, the next head is chosen at once and the
// tenant comes back N_REFILL cycles after its grant however late the event is.
class nmt_test_sc_deferral extends nmt_scenario_base;

  function new(nmt_tb_env env);
    super.new(env, "deferral");
  endfunction

  // Grants of one tenant in order
  function void tenant_grants(int unsigned tenant, ref grant_rec_t out[$]);
    out.delete();
    foreach (env.monitor.grants[i])
      if (flow_tenant[env.monitor.grants[i].flow] == tenant) out.push_back(env.monitor.grants[i]);
  endfunction

  virtual task body();
    grant_rec_t grants[$];
    longint reply;
    int unsigned repeats;
    int unsigned prompt;
    int unsigned late_arrivals;
    longint deadline;

    bring_up();
    set_class_sigma(0, scenario_sigma(3 * scenario_weight(INV_WEIGHT_ONE)));

    // Tenant 1: heavy flow 10 and light flow 11. Tenant 2: light flow 20
    // granted first, heavy flow 21. Tenant 3: heavy flow 30, light flow 31,
    // and heavy flow 32 arriving during the deferrals.
    setup_tenant(1, 0, INV_WEIGHT_ONE, '{10, 11}, '{INV_WEIGHT_ONE / 4, INV_WEIGHT_ONE * 4});
    setup_tenant(2, 0, INV_WEIGHT_ONE, '{20, 21}, '{INV_WEIGHT_ONE * 4, INV_WEIGHT_ONE / 4});
    setup_tenant(3, 0, INV_WEIGHT_ONE, '{30, 31, 32}, '{INV_WEIGHT_ONE / 4, INV_WEIGHT_ONE * 4,
                 INV_WEIGHT_ONE / 4});
    collect();
    enable(1'b1);
    env.cycles(N_VIS);

    // Heavy flow wins again after each post-grant event, then goes empty
    env.qm.reply_delay_min = 30;
    env.qm.reply_delay_max = 60;
    frames(10, 6, LEN_MIN, LEN_MAX);
    env.cycles(4);
    frames(11, 4, LEN_MIN, LEN_MAX);
    drain(20000, "tenant 1");
    tenant_grants(1, grants);
    repeats = 0;
    for (int i = 1; i < grants.size(); i++) begin
      reply = reply_of(grants[i-1]);
      if (grants[i].flow == grants[i-1].flow) begin
        repeats++;
        nmt_tb_log::check(decision_of(grants[i]) >= reply + longint'(N_VIS + N_REFILL), $sformatf(
                          "flow %0d granted again in cycle %0d, its post-grant event was visible in %0d",
                          grants[i].flow, decision_of(grants[i]), reply + longint'(N_VIS)));
      end
    end
    nmt_tb_log::check(repeats != 0, "heavy flow never granted twice in a row");

    // Light flow granted with a late reply: the heavy flow is chosen at once
    env.qm.reply_delay_min = 300;
    env.qm.reply_delay_max = 300;
    frames(20, 3, LEN_MAX - 200, LEN_MAX);
    env.cycles(4);
    frames(21, 12, LEN_MIN, 200);
    drain(30000, "tenant 2");
    tenant_grants(2, grants);
    prompt = 0;
    for (int i = 1; i < grants.size(); i++) begin
      if (grants[i-1].flow != 20) continue;
      reply = reply_of(grants[i-1]);
      if (decision_of(grants[i]) < reply + longint'(N_VIS + N_REFILL)) prompt++;
    end
    nmt_tb_log::check(prompt != 0, "no next head chosen prior a light flow's post-grant event");

    // Arrivals during the deferrals of the heavy flow
    env.qm.reply_delay_min = 80;
    env.qm.reply_delay_max = 80;
    frames(30, 5, LEN_MIN, LEN_MAX);
    env.cycles(4);
    frames(31, 3, LEN_MIN, LEN_MAX);
    late_arrivals = 0;
    for (int k = 0; k < 3; k++) begin
      deadline = env.cycle_now() + 3000;
      while ((reply_of(env.monitor.grants[$]) >= 0 || env.monitor.grants[$].flow != 30) &&
             env.cycle_now() < deadline)
        @(env.sys.cb);
      if (env.cycle_now() >= deadline) break;
      env.cycles(10 + 15 * k);
      if (env.qm.frames.exists(32) && env.qm.frames[32].size() != 0) continue;
      frames(32, 2, LEN_MIN, LEN_MAX);
      late_arrivals++;
    end
    drain(30000, "tenant 3");
    nmt_tb_log::check(late_arrivals != 0, "no arrival during a deferral");
    close_checks(1'b1);
  endtask

endclass
