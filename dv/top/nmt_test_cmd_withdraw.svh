// ============================================================================
// nmt_test_cmd_withdraw.svh : withdrawal of an ungranted committed head
// ============================================================================
class nmt_test_cmd_withdraw extends nmt_cmd_test_base;

  typedef enum int {
    GATE_PAUSE,
    GATE_DISABLE,
    GATE_TOKENS
  } gate_e;

  typedef enum int {
    ACTION_REMOVE,
    ACTION_MOVE,
    ACTION_FLUSH
  } action_e;

  localparam int unsigned SIGMA_ROOMY = 32'h0010_0000;
  localparam int unsigned GATED_CLASS = 4;
  localparam int unsigned OPEN_CLASS = 5;
  localparam int unsigned SHAPED_CLASS = 6;

  int unsigned tenant_gated;
  int unsigned tenant_open;
  int unsigned tenant_shaped;
  int unsigned next_flow;
  bit          first_done = 1'b0;

  function new(nmt_tb_env env);
    super.new(env, "withdraw");
  endfunction

  task automatic gate(gate_e kind, bit closed);
    case (kind)
      GATE_PAUSE: set_pause(GATED_CLASS, closed);
      GATE_DISABLE: env.master.write_ok(class_reg(GATED_CLASS, CLASS_CTRL), 32'(!closed));
      default: ;
    endcase
    env.cycles(N_VIS + 2);
  endtask

  task automatic act(action_e action, int unsigned tenant, int unsigned head, string what);
    cmd_op_e opcode;
    cmd_words_t args;
    case (action)
      ACTION_REMOVE: begin
        opcode = CMD_REMOVE_FLOW;
        args   = words(head);
      end
      ACTION_MOVE: begin
        opcode = CMD_MOVE_FLOW;
        args   = words(head, tenant_open);
      end
      default: begin
        opcode = CMD_FLUSH_TENANT;
        args   = words(0, tenant);
      end
    endcase
    if (!first_done) first_unbuilt(opcode, args, what);
    else command(opcode, args, CMD_OK, what);
    first_done = 1'b1;
    collect();
  endtask

  // --------------------------------------------------------------------------
  // Class paused or disabled
  // --------------------------------------------------------------------------
  task automatic closed_class(gate_e kind, action_e action);
    int unsigned head;
    int unsigned listed;
    longint accepted;
    grant_rec_t grant;
    int unsigned gated_before;
    string what;
    what   = $sformatf("%s of a committed head, gate %s", action.name(), kind.name());
    head   = next_flow;
    listed = next_flow + 1;
    next_flow += 2;
    add(head, tenant_gated, INV_WEIGHT_ONE, CMD_OK, "head to withdraw");
    add(listed, tenant_gated, INV_WEIGHT_ONE, CMD_OK, "flow behind it");
    collect();
    gate(kind, 1'b1);
    backlog_one(head, accepted, "head");
    env.until_cycle(accepted + longint'(N_VIS) + 1);
    backlog_one(listed, accepted, "listed flow");
    env.until_cycle(accepted + longint'(N_VIS) + 1);
    gated_before = class_grants(GATED_CLASS);

    act(action, tenant_gated, head, what);
    if (action != ACTION_MOVE) qm_forget(head);
    if (action == ACTION_FLUSH) qm_forget(listed);
    if (action != ACTION_MOVE)
      probe_event(head, 1000, 2'b00, ERR_EVT_FLOW, {what, ": event of the withdrawn head"});

    // A moved head is placed in the open class and granted there at once
    if (action == ACTION_MOVE) begin
      await_grant(grant, {what, ": grant in the new tenant"});
      nmt_tb_log::check(grant.flow == head && grant.cls == OPEN_CLASS, $sformatf(
                        "%s: grant of flow %0d in class %0d, expected flow %0d in class %0d",
                        what, grant.flow, grant.cls, head, OPEN_CLASS));
    end
    nmt_tb_log::check_eq(64'(class_grants(GATED_CLASS)), 64'(gated_before), {
                         what, ": no grant while the gate is closed"});

    gate(kind, 1'b0);
    drain(20_000, {what, ": after the gate opens"});
    nmt_tb_log::check_eq(64'(class_grants(GATED_CLASS)),
                         64'(gated_before + ((action == ACTION_FLUSH) ? 0 : 1)), {
                         what, ": grants of the gated class"});
  endtask

  // --------------------------------------------------------------------------
  // Tenant waiting for tokens
  // --------------------------------------------------------------------------
  // A large frame empties the bucket of 64 bytes. Two flows arrive during
  // the deferral that follows, so the refill outcome gives the tenant a
  // head while its tokens are negative, and it waits about 36 us.
  task automatic waiting_tenant(action_e action);
    int unsigned drain_flow;
    int unsigned head;
    int unsigned other;
    grant_rec_t grant;
    longint accepted;
    string what;
    what       = $sformatf("%s of the head of a tenant waiting for tokens", action.name());
    drain_flow = next_flow;
    head       = next_flow + 1;
    other      = next_flow + 2;
    next_flow += 3;
    add(drain_flow, tenant_shaped, INV_WEIGHT_ONE, CMD_OK, "flow that empties the bucket");
    add(head, tenant_shaped, INV_WEIGHT_ONE, CMD_OK, "head to withdraw");
    add(other, tenant_shaped, INV_WEIGHT_ONE, CMD_OK, "flow behind it");
    collect();
    env.qm.reply_delay_min = 200;
    env.qm.reply_delay_max = 200;
    env.qm.add_frame(drain_flow, LEN_MAX);
    await_grant(grant, {what, ": grant that empties the bucket"});
    backlog_one(head, accepted, "head", LEN_MIN);
    env.until_cycle(accepted + longint'(N_VIS) + 1);
    backlog_one(other, accepted, "flow behind", LEN_MAX);
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 8;
    env.cycles(200 + N_VIS + N_REFILL + 20);

    act(action, tenant_shaped, head, what);
    if (action != ACTION_MOVE) qm_forget(head);
    if (action == ACTION_FLUSH) qm_forget(other);
    drain(60_000, {what, ": after the release"});
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  virtual task body();
    action_e actions[3] = '{ACTION_REMOVE, ACTION_MOVE, ACTION_FLUSH};
    error_limit_from_plusargs();
    bring_up();
    tenant_gated  = env.rng.below(TENANTS / 4) * 4;
    tenant_open   = tenant_gated + 1;
    tenant_shaped = tenant_gated + 2;
    next_flow     = env.rng.below(FLOWS / 64) * 64;
    configure(tenant_gated, GATED_CLASS, INV_WEIGHT_ONE, SIGMA_ROOMY, CMD_OK, "gated tenant");
    configure(tenant_open, OPEN_CLASS, INV_WEIGHT_ONE, SIGMA_ROOMY, CMD_OK, "open tenant");
    collect();
    enable(1'b1);

    foreach (actions[a]) closed_class(GATE_PAUSE, actions[a]);
    foreach (actions[a]) closed_class(GATE_DISABLE, actions[a]);

    // Shaping: 0.25 bytes per ns, 4 ns per byte, 64-byte burst
    configure(tenant_shaped, SHAPED_CLASS, INV_WEIGHT_ONE, SIGMA_ROOMY, CMD_OK, "shaped tenant",
              32'h0100_0000, 32'h0100_0000, 64);
    collect();
    foreach (actions[a]) waiting_tenant(actions[a]);
    // The tenant flushed while waiting stays in the release list until its
    // release, about 15,700 cycles after its last grant.
    env.cycles(16_000);
    close_checks(1'b1);
  endtask

endclass
