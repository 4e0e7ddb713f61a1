// ============================================================================
// nmt_tb_scenario_util.svh : shared helpers of the scenario and rate tests
// ============================================================================
`ifndef NMT_TB_FLUID_IMPORTS
`define NMT_TB_FLUID_IMPORTS
import "DPI-C" function int nmt_fluid_init(
  input int unsigned flows,
  input int unsigned tenants
);
import "DPI-C" function int nmt_fluid_flow(
  input int unsigned flow,
  input int unsigned tenant,
  input int unsigned inv_weight
);
import "DPI-C" function int nmt_fluid_backlog(
  input int unsigned flow,
  input int          on
);
import "DPI-C" function int nmt_fluid_grant(
  input int unsigned flow,
  input int unsigned len
);
import "DPI-C" function longint unsigned nmt_fluid_violations();
import "DPI-C" function int nmt_fluid_final(input int unsigned worst_count);
`endif

// ----------------------------------------------------------------------------
// Fixed-point helpers
// ----------------------------------------------------------------------------
localparam int unsigned INV_WEIGHT_ONE = 32'h0001_0000;
localparam longint unsigned SIGMA_RULE_LIMIT = 64'h100_0000_0000;

// Refill delay N_REF, cycles from a refill's start to its outcome
localparam int unsigned N_REFILL = 64;

// w = ceil(2^32 / w^-1), raw UQ17.16
function automatic longint unsigned scenario_weight(int unsigned inv_weight);
  return (64'h1_0000_0000 + longint'(inv_weight) - 1) / longint'(inv_weight);
endfunction

// Largest sigma that keeps sigma x W within 2^40
function automatic int unsigned scenario_sigma(longint unsigned weight_sum);
  longint unsigned sigma;
  sigma = SIGMA_RULE_LIMIT / weight_sum;
  return (sigma > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(sigma);
endfunction

// ----------------------------------------------------------------------------
// Scenario base
// ----------------------------------------------------------------------------
class nmt_scenario_base extends nmt_test_base;

  typedef struct {
    cmd_op_e     opcode;
    cmd_status_e status;
    string       what;
  } owed_command_t;

  // Configuration as commanded
  int unsigned     tenant_class[int unsigned];
  int unsigned     flow_tenant[int unsigned];
  int unsigned     flow_inv_weight[int unsigned];

  // Command queue bookkeeping
  owed_command_t   owed[$];
  reg_data_t       arg_shadow[CMD_ARG_WORDS];
  bit              arg_known[CMD_ARG_WORDS];
  longint          last_effect = -1;
  int unsigned     refused_commands = 0;
  bit              collector_on = 1'b0;

  // Grants consumed by the test, as an index into the monitor queue
  int unsigned     grant_cursor = 0;
  bit              fluid_on = 1'b0;
  bit              trace_grants = 1'b0;
  int unsigned     fluid_fed = 0;

  // Error bits the test provoked on purpose
  reg_data_t       expected_errors = '0;
  int unsigned     expected_dropped = 0;

  function new(nmt_tb_env env, string name);
    super.new(env, name);
    foreach (arg_known[i]) arg_known[i] = 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Bring-up
  // --------------------------------------------------------------------------
  // Reset, walk, fast register timing. The block stays disabled so that
  // tests can queue backlog before the first decision.
  task automatic bring_up();
    longint low;
    longint high;
    env.scoreboard.require_model(name);
    env.master.bready_percent = 100;
    env.master.rready_percent = 100;
    env.master.max_gap = 1;
    env.reset(env.rng.range(2, 8));
    poll_walk(low, high);
    // The specification bounds no decision delay, so 256 cycles with a
    // decision possible and none issued is a testbench limit
    env.scoreboard.set_wait_bound(256);
    trace_grants = $test$plusargs("trace_grants");
    tenant_class.delete();
    flow_tenant.delete();
    flow_inv_weight.delete();
    foreach (arg_known[i]) arg_known[i] = 1'b0;
    owed.delete();
    last_effect = -1;
  endtask

  task automatic enable(bit on);
    env.master.write_ok(REG_CTRL, 32'(on));
  endtask

  task automatic set_class_sigma(int unsigned cls, int unsigned sigma);
    env.master.write_ok(class_reg(cls, CLASS_SIGMA), sigma);
  endtask

  // Pause change driven half a cycle after an edge, clear of the capture
  // window, so that it is seen exactly N_XOFF cycles after the next edge
  task automatic set_pause(int unsigned cls, bit value);
    // verilator lint_off ZERODLY
    @(env.sys.cb);
    #(CLK_PERIOD_PS / 2);
    // verilator lint_on ZERODLY
    if (env.sys.xoff[cls] == value) return;
    env.sys.xoff[cls] = value;
    env.pause.edges++;
    env.scoreboard.on_xoff(tb_cycle() + 1, env.sys.xoff);
  endtask

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  // Argument words are written only when they change, the doorbell queues
  // the command, and results are collected while at most a full queue of
  // commands is owed.
  task automatic issue(cmd_op_e opcode, reg_data_t args[CMD_ARG_WORDS], cmd_status_e status,
                       string what);
    axil_result_t result;
    if (collector_on) while (owed.size() >= CMD_QUEUE_DEPTH) @(env.sys.cb);
    else if (owed.size() >= CMD_QUEUE_DEPTH) collect(CMD_QUEUE_DEPTH - 1);
    for (int i = 0; i < CMD_ARG_WORDS; i++)
      if (!arg_known[i] || arg_shadow[i] != args[i]) begin
        env.master.write_ok(cmd_arg(i), args[i]);
        arg_shadow[i] = args[i];
        arg_known[i]  = 1'b1;
      end
    env.master.write(REG_CMD_DOORBELL, 32'(opcode), '1, result);
    nmt_tb_log::check(result.done && result.resp == AXI_RESP_OKAY, {what, ": doorbell"});
    owed.push_back('{opcode: opcode, status: status, what: what});
  endtask

  // Results read by a background loop while the doorbells go on, so that
  // reads and writes overlap during a long configuration
  task automatic start_collector();
    collector_on = 1'b1;
    fork
      while (collector_on || owed.size() != 0) begin
        if (owed.size() != 0) collect(owed.size() - 1);
        else @(env.sys.cb);
      end
    join_none
  endtask

  task automatic stop_collector();
    collector_on = 1'b0;
    while (owed.size() != 0) @(env.sys.cb);
  endtask

  // Reads results until no more than the given number are owed. Each result
  // and its time go to the scoreboard, which pairs them with the doorbell.
  task automatic collect(int unsigned keep = 0);
    axil_result_t access;
    reg_data_t result;
    reg_data_t result_time;
    owed_command_t expected;
    longint effect;
    int unsigned polls;
    env.watchdog.expect_progress("command results", 4000);
    polls = 0;
    while (owed.size() > keep) begin
      env.master.read(REG_CMD_RESULT, access);
      result = access.data;
      if (!access.done || access.resp != AXI_RESP_OKAY || !result[RESULT_VALID]) begin
        polls++;
        if (polls > 2000) begin
          nmt_tb_log::error($sformatf("%s: no command result", owed[0].what));
          owed.delete();
          return;
        end
        continue;
      end
      polls    = 0;
      expected = owed.pop_front();
      env.master.read_ok(REG_CMD_RESULT_TIME, result_time);
      env.scoreboard.on_cmd_result(access.addr_edge, result, result_time);
      env.watchdog.progress();
      effect = cycle_of_time(longint'(result_time));
      nmt_tb_log::check_eq(64'(result[3:0]), 64'(expected.opcode), {expected.what, ": opcode"});
      nmt_tb_log::check_eq(64'(result[RESULT_STATUS_SHIFT+:4]), 64'(expected.status), {
                           expected.what, ": status"});
      nmt_tb_log::check(effect > last_effect, $sformatf(
                        "%s: effect cycle %0d not after %0d", expected.what, effect, last_effect));
      if (result[RESULT_STATUS_SHIFT+:4] != CMD_OK) refused_commands++;
      last_effect = effect;
    end
  endtask

  task automatic cfg_tenant(int unsigned tenant, int unsigned cls, int unsigned inv_weight,
                            int unsigned sigma, cmd_status_e status = CMD_OK);
    reg_data_t args[CMD_ARG_WORDS];
    args[0] = (reg_data_t'(cls) << 28) | (reg_data_t'(tenant) << 16);
    args[1] = inv_weight;
    args[2] = sigma;
    args[3] = '0;
    args[4] = '0;
    args[5] = '0;
    issue(CMD_CFG_TENANT, args, status, $sformatf("configure tenant %0d", tenant));
    if (status != CMD_OK) return;
    tenant_class[tenant] = cls;
  endtask

  task automatic add_flow(int unsigned flow, int unsigned tenant, int unsigned inv_weight,
                          cmd_status_e status = CMD_OK);
    reg_data_t args[CMD_ARG_WORDS];
    args    = arg_shadow;
    args[0] = (reg_data_t'(tenant) << 16) | reg_data_t'(flow);
    args[1] = inv_weight;
    args[4] = '0;
    for (int i = 0; i < CMD_ARG_WORDS; i++) if (!arg_known[i]) args[i] = '0;
    issue(CMD_ADD_FLOW, args, status, $sformatf("add flow %0d", flow));
    if (status != CMD_OK) return;
    flow_tenant[flow]     = tenant;
    flow_inv_weight[flow] = inv_weight;
  endtask

  task automatic nop();
    reg_data_t args[CMD_ARG_WORDS];
    args = arg_shadow;
    for (int i = 0; i < CMD_ARG_WORDS; i++) if (!arg_known[i]) args[i] = '0;
    issue(CMD_NOP, args, CMD_OK, "nop");
  endtask

  // Tenant with its flows. The tenant sigma is set at the sigma rule's limit
  // for exactly these flows.
  task automatic setup_tenant(int unsigned tenant, int unsigned cls, int unsigned inv_weight,
                              int unsigned flows[$], int unsigned flow_inv[$]);
    longint unsigned sum = 0;
    foreach (flows[i]) sum += scenario_weight(flow_inv[i]);
    cfg_tenant(tenant, cls, inv_weight, scenario_sigma(sum));
    foreach (flows[i]) add_flow(flows[i], tenant, flow_inv[i]);
  endtask

  // --------------------------------------------------------------------------
  // Grants
  // --------------------------------------------------------------------------
  function int unsigned grants_seen();
    return env.monitor.grants.size();
  endfunction

  // Decision cycle of a grant, from its time at the reset increment
  function longint decision_of(grant_rec_t grant);
    return cycle_of_time(grant.time_ns);
  endfunction

  // Waits for the next grant not yet consumed by the test
  task automatic next_grant(output grant_rec_t grant, input int unsigned limit, input string what,
                            output bit ok);
    longint deadline;
    deadline = env.cycle_now() + longint'(limit);
    ok = 1'b0;
    while (grant_cursor >= env.monitor.grants.size()) begin
      if (env.cycle_now() > deadline) begin
        nmt_tb_log::error($sformatf("%s: no grant within %0d cycles", what, limit));
        return;
      end
      @(env.sys.cb);
    end
    grant = env.monitor.grants[grant_cursor];
    grant_cursor++;
    feed_fluid(grant);
    ok = 1'b1;
  endtask

  // Passes every grant not yet consumed to the fluid checker
  function void consume_grants();
    while (grant_cursor < env.monitor.grants.size()) begin
      feed_fluid(env.monitor.grants[grant_cursor]);
      grant_cursor++;
    end
  endfunction

  local function void feed_fluid(grant_rec_t grant);
    int status;
    if (trace_grants)
      nmt_tb_log::info($sformatf("grant: decision %0d, flow %0d, tenant %0d, class %0d, length %0d",
                                 decision_of(grant), grant.flow,
                                 flow_tenant.exists(grant.flow) ? flow_tenant[grant.flow] : -1,
                                 grant.cls, grant.len));
    if (!fluid_on || !flow_tenant.exists(grant.flow)) return;
    status = nmt_fluid_grant(grant.flow, grant.len);
    fluid_fed++;
    nmt_tb_log::check(status == 0, $sformatf(
                      "fluid share: grant %0d of flow %0d (length %0d) breaks the bound (%0d)",
                      fluid_fed, grant.flow, grant.len, status));
  endfunction

  // Every flow in the list holds an unbounded backlog in the fluid reference
  function void fluid_start(int unsigned flows[$]);
    void'(nmt_fluid_init(FLOWS, TENANTS));
    foreach (flows[i]) begin
      nmt_tb_log::check(nmt_fluid_flow(flows[i], flow_tenant[flows[i]],
                                       flow_inv_weight[flows[i]]) == 0, $sformatf(
                        "fluid checker refused flow %0d", flows[i]));
      void'(nmt_fluid_backlog(flows[i], 1));
    end
    fluid_on = 1'b1;
  endfunction

  function void fluid_finish();
    int status;
    consume_grants();
    status = nmt_fluid_final(8);
    nmt_tb_log::check(status == 0, $sformatf(
                      "fluid share: %0d grants checked, %0d violations, status %0d", fluid_fed,
                      nmt_fluid_violations(), status));
    nmt_tb_log::info($sformatf("fluid share: %0d grants checked", fluid_fed));
    fluid_on = 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Traffic
  // --------------------------------------------------------------------------
  function void frames(int unsigned flow, int unsigned count, int unsigned len_min,
                       int unsigned len_max);
    for (int unsigned k = 0; k < count; k++)
      env.qm.add_frame(flow, env.rng.range(len_min, len_max));
  endfunction

  // Waits until every queued frame has been granted and answered
  task automatic drain(int unsigned limit, string what);
    longint deadline;
    deadline = env.cycle_now() + longint'(limit);
    env.watchdog.expect_progress(what, limit + 100);
    while (!env.qm.drained()) begin
      if (env.cycle_now() > deadline) begin
        nmt_tb_log::error($sformatf("%s: %0d flows still backlogged after %0d cycles", what,
                                    env.qm.backlogged_flows(), limit));
        return;
      end
      @(env.sys.cb);
    end
    consume_grants();
  endtask

  // Waits until the queue manager model has had the given number of events
  // accepted in all
  task automatic wait_accepted(int unsigned count, string what, int unsigned limit = 4000);
    longint deadline;
    deadline = env.cycle_now() + longint'(limit);
    while (env.qm.accepted < count) begin
      if (env.cycle_now() > deadline) begin
        nmt_tb_log::error($sformatf("%s: event not accepted within %0d cycles", what, limit));
        return;
      end
      @(env.sys.cb);
    end
  endtask

  // Waits for an event of the flow accepted after the given number of events
  // in all, and returns its acceptance cycle
  task automatic wait_flow_event(int unsigned flow, int unsigned after, string what,
                                 output longint cycle, input int unsigned limit = 4000);
    longint deadline;
    deadline = env.cycle_now() + longint'(limit);
    cycle    = -1;
    forever begin
      for (int i = after; i < env.qm.log.size(); i++)
        if (env.qm.log[i].flow == flow) begin
          cycle = env.cycle_of(env.qm.log[i].cycle);
          return;
        end
      if (env.cycle_now() > deadline) begin
        nmt_tb_log::error($sformatf("%s: no event of flow %0d within %0d cycles", what, flow,
                                    limit));
        return;
      end
      @(env.sys.cb);
    end
  endtask

  // Waits for gnt_valid
  task automatic wait_grant_valid(string what, int unsigned limit = 4000);
    longint deadline;
    deadline = env.cycle_now() + longint'(limit);
    while (!env.gnt.cb.valid) begin
      if (env.cycle_now() > deadline) begin
        nmt_tb_log::error($sformatf("%s: no grant offered within %0d cycles", what, limit));
        return;
      end
      @(env.sys.cb);
    end
  endtask

  // Acceptance cycle of the post-grant event that answered a grant, -1 when
  // none yet
  function longint reply_of(grant_rec_t grant);
    foreach (env.qm.log[k])
      if (env.qm.log[k].flow == grant.flow && env.qm.log[k].flags[EVT_FLAG_POST_GRANT] &&
          env.qm.log[k].cycle > grant.cycle)
        return env.cycle_of(env.qm.log[k].cycle);
    return -1;
  endfunction

  // Acceptance cycle of the latest accepted event of a flow, -1 when none
  function longint event_cycle(int unsigned flow, bit post_grant);
    for (int i = env.qm.log.size() - 1; i >= 0; i--)
      if (env.qm.log[i].flow == flow && env.qm.log[i].flags[EVT_FLAG_POST_GRANT] == post_grant)
        return env.cycle_of(env.qm.log[i].cycle);
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // Closing checks
  // --------------------------------------------------------------------------
  // Errors, dropped events and grant count as the test expects them. A test
  // that drained every frame also has the model confirm that it has no
  // decision or backlog left.
  task automatic close_checks(bit drained = 1'b0);
    reg_data_t value;
    longint unsigned bytes[CLASSES];
    collect(0);
    env.cycles(N_VIS + N_REFILL + 16);
    consume_grants();
    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value), 64'(expected_errors |
                                          (reg_data_t'(refused_commands != 0) << ERR_CMD_REFUSED)),
                         "error status at the end");
    env.master.read_ok(REG_CNT_DROPPED, value);
    nmt_tb_log::check_eq(64'(value), 64'(expected_dropped), "CNT_DROPPED at the end");
    nmt_tb_log::check_eq(64'(env.scoreboard.model_dropped()), 64'(expected_dropped),
                         "events dropped by the model");
    env.master.read_ok(REG_CNT_GRANTS, value);
    nmt_tb_log::check_eq(64'(value), 64'(env.monitor.grants.size()), "CNT_GRANTS at the end");
    foreach (bytes[c]) bytes[c] = 0;
    foreach (env.monitor.grants[i])
      bytes[env.monitor.grants[i].cls] += longint'(env.monitor.grants[i].len);
    for (int c = 0; c < CLASSES; c++) begin
      env.master.read_ok(REG_CNT_BYTES + reg_addr_t'(4 * c), value);
      nmt_tb_log::check_eq(64'(value), 64'(32'(bytes[c])), $sformatf("CNT_BYTES[%0d]", c));
    end
    if (drained) env.scoreboard.final_check(tb_cycle(), "end of test");
    nmt_tb_log::info($sformatf("%0d grants, %0d events, %0d completions", grants_seen(),
                               env.qm.accepted, env.dma.completions_sent));
  endtask

endclass
