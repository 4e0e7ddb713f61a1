// ============================================================================
// nmt_test_rs_base.svh : cycle-exact stimulus for reset and visibility tests
// ============================================================================
class nmt_rs_base extends nmt_scenario_base;

  function new(nmt_tb_env env, string name);
    super.new(env, name);
  endfunction

  // --------------------------------------------------------------------------
  // Exact cycles
  // --------------------------------------------------------------------------
  // Returns half a cycle into cycle n. Anything driven there is sampled at
  // the edge that ends cycle n, away from the order in which processes wake
  // at an edge.
  task automatic mid_cycle(longint n, string what, output bit ok);
    ok = env.cycle_now() < n - 1;
    if (!ok) begin
      nmt_tb_log::info($sformatf("%s: cycle %0d already past (now %0d)", what, n, env.cycle_now()));
      return;
    end
    do @(env.sys.cb); while (env.cycle_now() < n - 1);
    // verilator lint_off ZERODLY
    #(CLK_PERIOD_PS / 2);
    // verilator lint_on ZERODLY
  endtask

  // The queue manager model picks the frame at the edge that ends cycle
  // n - 1 and offers the event in cycle n. The caller reads the acceptance
  // cycle back from the log, because the port may be busy.
  task automatic event_at(int unsigned flow, int unsigned len, longint n, string what,
                          output bit ok);
    mid_cycle(n - 1, what, ok);
    if (ok) env.qm.add_frame(flow, len);
  endtask

  // Pause level changed inside cycle n, so that it is seen from n + N_XOFF
  task automatic pause_at(int unsigned cls, bit value, longint n, string what, output bit ok);
    mid_cycle(n, what, ok);
    if (ok) pause_now(cls, value);
  endtask

  // Called half a cycle into a cycle
  function void pause_now(int unsigned cls, bit value);
    env.sys.xoff[cls] = value;
    env.pause.edges++;
    env.scoreboard.on_xoff(tb_cycle() + 1, env.sys.xoff);
  endfunction

  // --------------------------------------------------------------------------
  // Log lookups
  // --------------------------------------------------------------------------
  // Acceptance cycle of the first event of the flow logged at or after the
  // given log index, -1 when none
  function longint accepted_from(int unsigned flow, int unsigned from, bit post_grant);
    for (int i = from; i < env.qm.log.size(); i++)
      if (env.qm.log[i].flow == flow && env.qm.log[i].flags[EVT_FLAG_POST_GRANT] == post_grant)
        return env.cycle_of(env.qm.log[i].cycle);
    return -1;
  endfunction

  // Waits for an event of the flow logged at or after the given index
  task automatic wait_event_of(int unsigned flow, int unsigned from, bit post_grant,
                               int unsigned limit, string what, output longint cycle);
    longint deadline;
    deadline = env.cycle_now() + longint'(limit);
    forever begin
      cycle = accepted_from(flow, from, post_grant);
      if (cycle >= 0) return;
      if (env.cycle_now() > deadline) begin
        nmt_tb_log::error($sformatf("%s: no event of flow %0d within %0d cycles", what, flow,
                                    limit));
        return;
      end
      @(env.sys.cb);
    end
  endtask

  // Index of the first grant of the flow at or after the given monitor index
  task automatic wait_grant_of(int unsigned flow, int unsigned from, int unsigned limit,
                               string what, output int index);
    longint deadline;
    deadline = env.cycle_now() + longint'(limit);
    index = -1;
    forever begin
      for (int i = from; i < env.monitor.grants.size(); i++)
        if (env.monitor.grants[i].flow == flow) begin
          index = i;
          return;
        end
      if (env.cycle_now() > deadline) begin
        nmt_tb_log::error($sformatf("%s: no grant of flow %0d within %0d cycles", what, flow,
                                    limit));
        return;
      end
      @(env.sys.cb);
    end
  endtask

  task automatic wait_reply(int unsigned flow, int unsigned from, int unsigned limit, string what,
                            output longint cycle);
    wait_event_of(flow, from, 1'b1, limit, what, cycle);
  endtask

  // First grant of the class whose decision is at or after the given cycle
  function int first_decision_from(int unsigned cls, longint cycle, int unsigned from);
    int found = -1;
    for (int i = from; i < env.monitor.grants.size(); i++)
      if (env.monitor.grants[i].cls == cls && decision_of(env.monitor.grants[i]) >= cycle)
        if (found < 0 || decision_of(env.monitor.grants[i]) < decision_of(env.monitor.grants[found]))
          found = i;
    return found;
  endfunction

  // Paced flow of weight one, added with the arguments last written
  task automatic add_paced_flow(int unsigned flow, int unsigned tenant, int unsigned inv_rate);
    reg_data_t args[CMD_ARG_WORDS];
    args = arg_shadow;
    for (int i = 0; i < CMD_ARG_WORDS; i++) if (!arg_known[i]) args[i] = '0;
    args[0] = (reg_data_t'(tenant) << 16) | reg_data_t'(flow);
    args[1] = INV_WEIGHT_ONE;
    args[4] = inv_rate;
    issue(CMD_ADD_FLOW, args, CMD_OK, $sformatf("add paced flow %0d", flow));
    flow_tenant[flow]     = tenant;
    flow_inv_weight[flow] = INV_WEIGHT_ONE;
  endtask

  // --------------------------------------------------------------------------
  // Bookkeeping after a reset
  // --------------------------------------------------------------------------
  // Everything the scenario base knows about the configuration is lost with
  // the block state.
  function void forget_configuration();
    tenant_class.delete();
    flow_tenant.delete();
    flow_inv_weight.delete();
    foreach (arg_known[i]) arg_known[i] = 1'b0;
    owed.delete();
    last_effect      = -1;
    refused_commands = 0;
    expected_errors  = '0;
    expected_dropped = 0;
    grant_cursor     = env.monitor.grants.size();
  endfunction

endclass
