// ============================================================================
// nmt_test_sc_equal_ranks.svh : 1,024 flows of one tenant on one rank
// ============================================================================
// Every flow of the tenant has the same weight and one frame of the same
// length, and all become backlogged at one V_t, so they share one F key
// across 16 sublists. The first becomes the committed head and each refill
// then takes the earliest listed, so the grants follow the order in which
// the events were taken. The command variant reweights and moves flows in
// the middle of the rank while the tenant is being served.
class nmt_test_sc_equal_ranks extends nmt_scenario_base;

  localparam int unsigned TENANT = 9;
  localparam int unsigned MOVE_TENANT = 10;
  localparam int unsigned CLASS_ID = 3;
  localparam int unsigned FLOW_BASE = 2048;
  localparam int unsigned TENANT_FLOWS = 1024;
  localparam int unsigned MOVE_TENANT_FLOW = 3200;
  localparam int unsigned FRAME_LEN = 512;

  // Grants before the commands, and the positions in the listing order of
  // the reweighted and the moved flow
  localparam int unsigned COMMAND_AFTER = 256;
  localparam int unsigned REWEIGHT_AT = 640;
  localparam int unsigned MOVE_AT = 768;

  bit with_commands;

  function new(nmt_tb_env env, string name, bit with_commands);
    super.new(env, name);
    this.with_commands = with_commands;
  endfunction

  task automatic flow_command(cmd_op_e opcode, int unsigned flow, int unsigned tenant,
                              int unsigned inv_weight, string what);
    reg_data_t args[CMD_ARG_WORDS];
    args    = arg_shadow;
    for (int i = 0; i < CMD_ARG_WORDS; i++) if (!arg_known[i]) args[i] = '0;
    args[0] = (reg_data_t'(tenant) << 16) | reg_data_t'(flow);
    args[1] = inv_weight;
    issue(opcode, args, CMD_OK, what);
  endtask

  virtual task body();
    int unsigned flows[$];
    int unsigned flow_inv[$];
    int unsigned order[$];
    int unsigned compared;
    int unsigned reweighted;
    int unsigned moved;
    longint unsigned sum;
    grant_rec_t grant;
    bit ok;

    bring_up();

    // The tenant sigma leaves room for one doubled weight, and the second
    // tenant's for the flow moved into it
    for (int unsigned f = 0; f < TENANT_FLOWS; f++) begin
      flows.push_back(FLOW_BASE + f);
      flow_inv.push_back(INV_WEIGHT_ONE);
    end
    sum = 2 * scenario_weight(INV_WEIGHT_ONE);
    set_class_sigma(CLASS_ID, scenario_sigma(sum));
    start_collector();
    cfg_tenant(TENANT, CLASS_ID, INV_WEIGHT_ONE, scenario_sigma(
               64'(TENANT_FLOWS + 1) * scenario_weight(INV_WEIGHT_ONE)));
    foreach (flows[i]) add_flow(flows[i], TENANT, INV_WEIGHT_ONE);
    cfg_tenant(MOVE_TENANT, CLASS_ID, INV_WEIGHT_ONE, scenario_sigma(sum));
    add_flow(MOVE_TENANT_FLOW, MOVE_TENANT, INV_WEIGHT_ONE);
    stop_collector();

    // Events in a shuffled flow order, all visible before the first decision
    flows.shuffle();
    env.watchdog.expect_progress("backlog", 20000);
    foreach (flows[i]) env.qm.add_frame(flows[i], FRAME_LEN);
    wait_accepted(TENANT_FLOWS, "backlog", TENANT_FLOWS * 400);
    foreach (env.qm.log[i]) order.push_back(env.qm.log[i].flow);
    env.cycles(N_VIS + 40);
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 8;
    env.dma.pattern = READY_ALWAYS;
    enable(1'b1);

    // Grants in listing order, up to the commands when there are any
    reweighted = order[REWEIGHT_AT];
    moved      = order[MOVE_AT];
    compared   = 0;
    for (int unsigned n = 0; n < TENANT_FLOWS; n++) begin
      env.watchdog.expect_progress("equal ranks", 6000);
      next_grant(grant, 4000, "equal ranks", ok);
      if (!ok) break;
      if (!with_commands || n < COMMAND_AFTER) begin
        nmt_tb_log::check_eq(64'(grant.flow), 64'(order[n]), $sformatf(
                             "grant %0d against the listing order", n));
        compared++;
      end
      if (with_commands && n + 1 == COMMAND_AFTER) begin
        flow_command(CMD_SET_FLOW_WEIGHT, reweighted, TENANT, INV_WEIGHT_ONE / 2, $sformatf(
                     "reweight flow %0d", reweighted));
        flow_command(CMD_MOVE_FLOW, moved, MOVE_TENANT, INV_WEIGHT_ONE, $sformatf(
                     "move flow %0d", moved));
        collect(0);
      end
    end
    nmt_tb_log::info($sformatf("%0d grants compared with the listing order", compared));

    drain(200000, "equal ranks");
    close_checks(1'b1);
  endtask

endclass
