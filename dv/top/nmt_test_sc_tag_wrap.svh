// ============================================================================
// nmt_test_sc_tag_wrap.svh : tags across the 24-bit key wrap
// ============================================================================
// Every flow and tenant has the largest legal inverse weight and every frame
// is 9,216 bytes, so one frame moves a flow's tags by just under 2^22 key
// units and its tenant's virtual time by about 2^20.4. Flows 1501 and 1502
// stay backlogged, so their F keys cross the wrap every four frames, and
// flow 1500 sends one frame and stays idle until its tenant has served past
// 2^23 tag units beyond its finish tag.
class nmt_test_sc_tag_wrap extends nmt_scenario_base;

  localparam int unsigned CLASS_ID = 5;
  localparam int unsigned WRAP_TENANT = 50;
  localparam int unsigned OTHER_TENANT = 51;
  localparam int unsigned IDLE_FLOW = 1500;
  localparam int unsigned BUSY_FLOW_A = 1501;
  localparam int unsigned BUSY_FLOW_B = 1502;
  localparam int unsigned INV_WEIGHT_LIMIT = 29_826_161;
  localparam int unsigned BUSY_FRAMES = 40;
  localparam int unsigned IDLE_RETURN_FRAMES = 2;

  // Raw UQ48.16 tag of one full frame, and the key range in raw units
  localparam longint unsigned FRAME_TAG = 64'(LEN_MAX) * 64'(INV_WEIGHT_LIMIT);
  localparam longint unsigned KEY_WRAP = 64'h100_0000_0000;
  localparam longint unsigned HALF_RANGE = 64'h80_0000_0000;

  int unsigned busy_grants[int unsigned];
  int unsigned straddles = 0;
  longint unsigned tenant_bytes = 0;
  longint unsigned class_bytes = 0;

  function new(nmt_tb_env env);
    super.new(env, "tag_wrap");
  endfunction

  // --------------------------------------------------------------------------
  // Grant bookkeeping
  // --------------------------------------------------------------------------
  // The busy flows are backlogged from S = 0 without a break, so the F of
  // the frame a flow waits with is (grants + 1) x FRAME_TAG exactly. A grant
  // after which the two waiting F keys lie on either side of a wrap counts.
  function void account(grant_rec_t grant);
    longint unsigned finish_a;
    longint unsigned finish_b;
    class_bytes += longint'(grant.len);
    if (flow_tenant[grant.flow] != WRAP_TENANT) return;
    tenant_bytes += longint'(grant.len);
    if (grant.flow != BUSY_FLOW_A && grant.flow != BUSY_FLOW_B) return;
    busy_grants[grant.flow]++;
    if (busy_grants[BUSY_FLOW_A] >= BUSY_FRAMES || busy_grants[BUSY_FLOW_B] >= BUSY_FRAMES) return;
    finish_a = 64'(busy_grants[BUSY_FLOW_A] + 1) * FRAME_TAG;
    finish_b = 64'(busy_grants[BUSY_FLOW_B] + 1) * FRAME_TAG;
    if (finish_a / KEY_WRAP != finish_b / KEY_WRAP) straddles++;
  endfunction

  task automatic take_grant(string what, output bit ok);
    grant_rec_t grant;
    next_grant(grant, 6000, what, ok);
    if (ok) account(grant);
  endtask

  // Lower bound of the tenant's virtual time in raw units: sigma times the
  // bytes granted, as clamps only raise it
  function longint unsigned tenant_vtime_floor(longint unsigned bytes, int unsigned sigma);
    return (bytes * longint'(sigma)) >> 8;
  endfunction

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  virtual task body();
    int unsigned wrap_sigma;
    int unsigned class_sigma;
    int unsigned idle_frames;
    longint unsigned bytes_at_idle;
    longint unsigned idle_finish;
    longint unsigned class_floor;
    bit ok;

    bring_up();
    wrap_sigma  = scenario_sigma(3 * scenario_weight(INV_WEIGHT_LIMIT));
    class_sigma = scenario_sigma(2 * scenario_weight(INV_WEIGHT_LIMIT));
    set_class_sigma(CLASS_ID, class_sigma);
    setup_tenant(WRAP_TENANT, CLASS_ID, INV_WEIGHT_LIMIT, '{IDLE_FLOW, BUSY_FLOW_A, BUSY_FLOW_B}, '{
                 INV_WEIGHT_LIMIT, INV_WEIGHT_LIMIT, INV_WEIGHT_LIMIT});
    setup_tenant(OTHER_TENANT, CLASS_ID, INV_WEIGHT_LIMIT, '{1510, 1511}, '{INV_WEIGHT_LIMIT,
                 INV_WEIGHT_LIMIT});
    collect(0);
    busy_grants[BUSY_FLOW_A] = 0;
    busy_grants[BUSY_FLOW_B] = 0;

    // All flows visible from S = 0 before the first decision
    frames(IDLE_FLOW, 1, LEN_MAX, LEN_MAX);
    frames(BUSY_FLOW_A, BUSY_FRAMES, LEN_MAX, LEN_MAX);
    frames(BUSY_FLOW_B, BUSY_FRAMES, LEN_MAX, LEN_MAX);
    frames(1510, BUSY_FRAMES, LEN_MAX, LEN_MAX);
    frames(1511, BUSY_FRAMES, LEN_MAX, LEN_MAX);
    wait_accepted(5, "first events");
    env.cycles(N_VIS + 40);
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 8;
    env.dma.pattern = READY_ALWAYS;
    enable(1'b1);

    // The idle flow's one frame, S = 0 and F = FRAME_TAG at most
    env.watchdog.expect_progress("idle flow", 20000);
    idle_frames = 0;
    while (idle_frames == 0) begin
      take_grant("idle flow", ok);
      if (!ok) return;
      if (env.monitor.grants[grant_cursor-1].flow == IDLE_FLOW) idle_frames++;
    end
    bytes_at_idle = tenant_bytes;
    idle_finish   = FRAME_TAG;

    // Idle until the tenant's virtual time leads its F by more than 2^23
    env.watchdog.expect_progress("tenant past 2^23 tag units", 40000);
    while (tenant_vtime_floor(tenant_bytes - bytes_at_idle + 64'(LEN_MAX), wrap_sigma) <=
           idle_finish + HALF_RANGE) begin
      take_grant("tenant past 2^23 tag units", ok);
      if (!ok) return;
    end
    nmt_tb_log::info($sformatf("idle flow returns after %0d bytes of its tenant",
                               tenant_bytes - bytes_at_idle));
    frames(IDLE_FLOW, IDLE_RETURN_FRAMES, LEN_MAX, LEN_MAX);

    // Every frame granted and answered, each grant counted on the way
    env.watchdog.expect_progress("tag wrap traffic", 20000);
    while (!env.qm.drained() || grant_cursor < env.monitor.grants.size()) begin
      if (grant_cursor < env.monitor.grants.size()) take_grant("tag wrap traffic", ok);
      else @(env.sys.cb);
    end

    // The busy flows' keys met across the wrap, and the virtual times of the
    // tenant and the class went past two wraps
    class_floor = tenant_vtime_floor(class_bytes, class_sigma);
    nmt_tb_log::info($sformatf(
                     "%0d grants with the busy flows' keys across the wrap, tenant %0d bytes, class %0d bytes",
                     straddles, tenant_bytes, class_bytes));
    nmt_tb_log::check(straddles != 0, "busy flows never listed on both sides of the key wrap");
    nmt_tb_log::check(tenant_vtime_floor(tenant_bytes, wrap_sigma) >= 2 * KEY_WRAP,
                      "tenant virtual time did not pass two key wraps");
    nmt_tb_log::check(class_floor >= 2 * KEY_WRAP, "class virtual time did not pass two key wraps");
    close_checks(1'b1);
  endtask

endclass
