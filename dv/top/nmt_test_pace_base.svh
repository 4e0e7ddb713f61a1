// ============================================================================
// nmt_test_pace_base.svh : pacing and shaping test helpers
// ============================================================================

// ----------------------------------------------------------------------------
// Rates
// ----------------------------------------------------------------------------
localparam longint unsigned PACE_RAW_MIN = 64'd83_886;
localparam longint unsigned PACE_RAW_MAX = 64'd3_355_443_200;
localparam longint unsigned RATE_PRODUCT_ONE = 64'h1_0000_0000_0000;
localparam int unsigned TIME_INC_ONE_NS = 32'h0001_0000;

// Raw UQ10.22 ns per byte for a rate in Mb/s, inside the pacing range
function automatic int unsigned pace_inv_rate(real mbps);
  longint unsigned raw;
  raw = 64'(longint'(8000.0 / mbps * real'(64'd1 << RELEASE_FRAC_W)));
  if (raw < PACE_RAW_MIN) return 32'(PACE_RAW_MIN);
  if (raw > PACE_RAW_MAX) return 32'(PACE_RAW_MAX);
  return 32'(raw);
endfunction

// Raw UQ6.26 bytes per ns for a rate in Mb/s. The lowest raw rate whose
// reciprocal is still a legal inverse rate is one above the range floor.
function automatic int unsigned tenant_rate(real mbps);
  longint unsigned raw;
  raw = 64'(longint'(mbps / 8000.0 * real'(64'd1 << RATE_FRAC_W)));
  if (raw < PACE_RAW_MIN + 1) return 32'(PACE_RAW_MIN + 1);
  if (raw > PACE_RAW_MAX) return 32'(PACE_RAW_MAX);
  return 32'(raw);
endfunction

// Smallest inverse rate whose product with the rate reaches 2^48
function automatic int unsigned tenant_inv_rate(int unsigned rate);
  return 32'((RATE_PRODUCT_ONE + 64'(rate) - 1) / 64'(rate));
endfunction

// Rate in Mb/s of a raw tenant rate
function automatic real tenant_mbps(int unsigned rate);
  return real'(rate) * 8000.0 / real'(64'd1 << RATE_FRAC_W);
endfunction

// Whole ns that a raw UQ.16 time or UQ.22 release time rounds up to
function automatic longint unsigned ceil_time(longint unsigned raw);
  return (raw + 64'hFFFF) >> TIME_FRAC_W;
endfunction

function automatic longint unsigned ceil_release(longint unsigned raw);
  return (raw + ((64'd1 << RELEASE_FRAC_W) - 1)) >> RELEASE_FRAC_W;
endfunction

// Argument words of an add with pacing
function automatic void paced_add_words(int unsigned flow, int unsigned tenant,
                                        int unsigned inv_weight, int unsigned inv_rate,
                                        ref reg_data_t args[CMD_ARG_WORDS]);
  args[0] = (reg_data_t'(tenant) << 16) | reg_data_t'(flow);
  args[1] = inv_weight;
  args[4] = inv_rate;
endfunction

// ----------------------------------------------------------------------------
// Base of the pacing and shaping tests
// ----------------------------------------------------------------------------
class nmt_pace_base extends nmt_scenario_base;

  int unsigned flow_inv_rate[int unsigned];
  int unsigned tenant_rate_raw[int unsigned];
  int unsigned increment = TIME_INC_RESET;

  function new(nmt_tb_env env, string name);
    super.new(env, name);
  endfunction

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  task automatic cfg_shaped_tenant(int unsigned tenant, int unsigned cls, int unsigned inv_weight,
                                   int unsigned sigma, int unsigned rate, int unsigned burst);
    reg_data_t args[CMD_ARG_WORDS];
    args[0] = (reg_data_t'(cls) << 28) | (reg_data_t'(tenant) << 16);
    args[1] = inv_weight;
    args[2] = sigma;
    args[3] = rate;
    args[4] = (rate == 0) ? '0 : tenant_inv_rate(rate);
    args[5] = burst;
    issue(CMD_CFG_TENANT, args, CMD_OK, $sformatf("configure shaped tenant %0d", tenant));
    tenant_class[tenant]    = cls;
    tenant_rate_raw[tenant] = rate;
  endtask

  task automatic add_paced_flow(int unsigned flow, int unsigned tenant, int unsigned inv_weight,
                                int unsigned inv_rate);
    reg_data_t args[CMD_ARG_WORDS];
    args = arg_shadow;
    for (int i = 0; i < CMD_ARG_WORDS; i++) if (!arg_known[i]) args[i] = '0;
    paced_add_words(flow, tenant, inv_weight, inv_rate, args);
    issue(CMD_ADD_FLOW, args, CMD_OK, $sformatf("add paced flow %0d", flow));
    flow_tenant[flow]     = tenant;
    flow_inv_weight[flow] = inv_weight;
    flow_inv_rate[flow]   = inv_rate;
  endtask

  // Tenant with equal-weight flows at the given pacing inverse rates, the
  // tenant sigma at the sigma rule's limit
  task automatic setup_paced_tenant(int unsigned tenant, int unsigned cls, int unsigned rate,
                                    int unsigned burst, int unsigned flows[$],
                                    int unsigned inv_rates[$]);
    longint unsigned sum;
    sum = longint'(flows.size()) * scenario_weight(INV_WEIGHT_ONE);
    cfg_shaped_tenant(tenant, cls, INV_WEIGHT_ONE, scenario_sigma(sum), rate, burst);
    foreach (flows[i]) add_paced_flow(flows[i], tenant, INV_WEIGHT_ONE, inv_rates[i]);
  endtask

  // --------------------------------------------------------------------------
  // Time base
  // --------------------------------------------------------------------------
  task automatic set_increment(int unsigned value);
    env.master.write_ok(REG_TIME_INC, value);
    increment = value;
  endtask

  // Time base now, raw UQ48.16, from the increments the scoreboard has seen
  function longint unsigned time_raw_now();
    longint value;
    value = env.scoreboard.time_raw(tb_cycle());
    if (value < 0) nmt_tb_log::error($sformatf("time base of edge %0d not known", tb_cycle()));
    return longint'(value);
  endfunction

  function longint unsigned time_ns_now();
    return time_raw_now() >> TIME_FRAC_W;
  endfunction

  // Brings the time base to within a few cycles of target_ns, never past
  // it, by raising the increment and lowering it again in rounds. Each
  // round stops 24 cycles of its increment short, which covers the write
  // latency. The increment is left at the reset value.
  task automatic advance_time(longint unsigned target_ns);
    longint unsigned now;
    longint unsigned remain;
    longint unsigned step;
    env.watchdog.expect_progress("time base advance", 200_000);
    forever begin
      now = time_ns_now();
      if (now >= target_ns) break;
      remain = target_ns - now;
      if (remain < 64'd20_000) break;
      step = remain / 400;
      if (step > 64'd65_535) step = 64'd65_535;
      if (step < 64'd4) break;
      set_increment(32'(step << TIME_FRAC_W));
      while (time_ns_now() + 24 * step < target_ns) env.cycles(1);
      set_increment(TIME_INC_RESET);
      env.watchdog.progress();
    end
    while (time_ns_now() + 64 < target_ns) begin
      env.cycles(1);
      env.watchdog.progress();
    end
  endtask

  task automatic wait_time(longint unsigned target_ns, string what);
    env.watchdog.expect_progress(what, 2_000_000);
    while (time_ns_now() < target_ns) env.cycles(16);
  endtask

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  // The release bound must have been applied to at least the given number
  // of decisions, so that a test cannot pass without exercising it
  function void expect_bound_checks(int unsigned least, string what);
    longint checked;
    checked = env.scoreboard.bound_checked();
    nmt_tb_log::check(checked >= longint'(least), $sformatf(
                      "%s: release bound applied to %0d decisions, at least %0d expected", what,
                      checked, least));
    nmt_tb_log::info($sformatf("%s: release bound applied to %0d decisions, %0d late", what,
                               checked, env.scoreboard.bound_late()));
  endfunction

  static function bit taken(int unsigned list[$], int unsigned value);
    foreach (list[i]) if (list[i] == value) return 1'b1;
    return 1'b0;
  endfunction

  // Grants of one flow, in order
  function void flow_grants(int unsigned flow, ref grant_rec_t list[$]);
    list.delete();
    foreach (env.monitor.grants[i]) if (env.monitor.grants[i].flow == flow) list.push_back(
        env.monitor.grants[i]);
  endfunction

  // Measured rate of a tenant over its own grants, in Mb/s, from the first
  // grant to the last, without the last grant's bytes
  function real measured_mbps(int unsigned tenant);
    longint unsigned first_ns;
    longint unsigned last_ns;
    longint unsigned bytes;
    int unsigned last_len;
    int unsigned count;
    count = 0;
    bytes = 0;
    foreach (env.monitor.grants[i]) begin
      if (!flow_tenant.exists(env.monitor.grants[i].flow) ||
          flow_tenant[env.monitor.grants[i].flow] != tenant)
        continue;
      if (count == 0) first_ns = env.monitor.grants[i].time_ns;
      else bytes += longint'(last_len);
      last_ns  = env.monitor.grants[i].time_ns;
      last_len = env.monitor.grants[i].len;
      count++;
    end
    if (count < 2 || last_ns == first_ns) return 0.0;
    return real'(bytes) * 8000.0 / real'(last_ns - first_ns);
  endfunction

endclass
