// ============================================================================
// nmt_test_effect_decision.svh : command effect cycle against a decision
// ============================================================================
class nmt_test_effect_decision extends nmt_cmd_test_base;

  typedef enum int {
    KIND_REMOVE,
    KIND_FLUSH,
    KIND_MOVE,
    KIND_CLASS
  } kind_e;

  // --------------------------------------------------------------------------
  // Layout
  // --------------------------------------------------------------------------
  localparam int unsigned MOVE_CLASS = 1;
  localparam int unsigned HOME_CLASS = 2;
  localparam int unsigned OLD_CLASS = 3;
  localparam int unsigned SIGMA_ROOMY = 32'h0010_0000;

  // One home tenant per kind, so that each starts with its tags at V_c
  localparam int unsigned HOME_FIRST = 14;
  localparam int unsigned WITNESS = 20;
  localparam int unsigned MOVE_TARGET = 21;
  localparam int unsigned CHANGER = 22;

  localparam int unsigned HEAD_FIRST = 720;
  localparam int unsigned WITNESS_FLOW = 730;
  localparam int unsigned CHANGER_FLOW = 731;

  // The witness loses every tie-break on rank, so that it is granted only
  // when the home tenant is out of the class
  localparam int unsigned WITNESS_INV = INV_WEIGHT_ONE * 64;
  localparam int unsigned HEAD_LEN = 300;
  localparam int unsigned LISTED_LEN = 400;

  // Aimed offsets of the effect cycle from the first cycle that sees the
  // class resume
  int          offset_from       = -6;
  int          offset_to         = 6;

  int unsigned home;
  int unsigned head;
  int unsigned listed;
  int unsigned changer_class     = OLD_CLASS;

  // Rounds with a decision in the effect cycle, and the offset of the
  // effect cycle from the first decision after the resume, per kind
  int unsigned met          [4];
  string       offsets_seen [4];

  function new(nmt_tb_env env);
    super.new(env, "effect_decision");
  endfunction

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  task automatic backlog_visible(int unsigned flow, int unsigned len, string what);
    longint accepted;
    backlog_one(flow, accepted, what, len);
    env.until_cycle(accepted + longint'(N_VIS) + 1);
  endtask

  function cmd_op_e opcode_of(kind_e kind);
    case (kind)
      KIND_REMOVE: return CMD_REMOVE_FLOW;
      KIND_FLUSH:  return CMD_FLUSH_TENANT;
      KIND_MOVE:   return CMD_MOVE_FLOW;
      default:     return CMD_CFG_TENANT;
    endcase
  endfunction

  function cmd_words_t args_of(kind_e kind);
    case (kind)
      KIND_REMOVE: return words(head);
      KIND_FLUSH:  return words(0, home);
      KIND_MOVE:   return words(head, MOVE_TARGET);
      default:     return words(0, CHANGER, HOME_CLASS, INV_WEIGHT_ONE, SIGMA_ROOMY);
    endcase
  endfunction

  function int unsigned paused_class(kind_e kind);
    return (kind == KIND_CLASS) ? OLD_CLASS : HOME_CLASS;
  endfunction

  // --------------------------------------------------------------------------
  // One round
  // --------------------------------------------------------------------------
  // The class of the tenant under test is paused while its committed head
  // and the flow behind it are keyed. The command's doorbell is rung, and
  // the pause is lifted so that the first cycle that sees the class again
  // lies at the aimed offset from the effect cycle.
  task automatic round(kind_e kind, int aim);
    cmd_op_e      opcode;
    axil_result_t result;
    longint       doorbell;
    longint       effect;
    longint       resume;
    longint       first_decision;
    int unsigned  grant_from;
    int unsigned  cls;
    bit           in_effect;
    string        what;

    what = $sformatf("%s, aimed offset %0d", kind.name(), aim);
    env.watchdog.expect_progress(what, 40_000);
    cls = paused_class(kind);

    // State before the command
    case (kind)
      KIND_CLASS: begin
        if (changer_class != OLD_CLASS)
          configure(CHANGER, OLD_CLASS, INV_WEIGHT_ONE, SIGMA_ROOMY, CMD_OK, "changer back");
        changer_class = OLD_CLASS;
        collect();
        set_pause(cls, 1'b1);
        env.cycles(N_XOFF + 2);
        backlog_visible(CHANGER_FLOW, HEAD_LEN, "flow of the changing tenant");
      end
      default: begin
        add(head, home, INV_WEIGHT_ONE, CMD_OK, "committed head");
        if (kind == KIND_FLUSH) add(listed, home, INV_WEIGHT_ONE, CMD_OK, "flow behind it");
        collect();
        set_pause(cls, 1'b1);
        env.cycles(N_XOFF + 2);
        backlog_visible(head, HEAD_LEN, "committed head");
        backlog_visible(listed, LISTED_LEN, "listed flow");
        if (kind == KIND_FLUSH) backlog_visible(WITNESS_FLOW, HEAD_LEN, "witness");
      end
    endcase
    opcode = opcode_of(kind);
    preload(args_of(kind));
    collect();

    // Doorbell, then the resume aimed from its effect cycle
    grant_from = grants_seen();
    env.master.write(REG_CMD_DOORBELL, 32'(opcode), '1, result, AXIL_ORDER_TOGETHER);
    nmt_tb_log::check(result.done && result.resp == AXI_RESP_OKAY, {what, ": doorbell"});
    owed.push_back('{opcode: opcode, status: CMD_OK, what: what});
    commands_issued++;
    doorbell = env.cycle_of(result.rise_edge);
    case (kind)
      KIND_REMOVE: env.qm.withdraw(head);
      KIND_FLUSH: begin
        env.qm.withdraw(head);
        env.qm.withdraw(listed);
      end
      default:     ;
    endcase
    env.until_cycle(doorbell + longint'(N_VIS) - longint'(aim) - longint'(N_XOFF) - 1);
    set_pause(cls, 1'b0);
    resume = env.cycle_of(tb_cycle() + 1) + longint'(N_XOFF);
    collect();
    effect = last_effect;
    nmt_tb_log::check_cycle(effect, doorbell + longint'(N_VIS), {what, ": effect cycle"});

    drain(20_000, what);
    env.cycles(N_VIS + N_REFILL + 16);
    consume_grants();
    if (grants_seen() == grant_from) begin
      nmt_tb_log::error({what, ": no grant after the resume"});
      return;
    end
    first_decision = decision_of(env.monitor.grants[grant_from]);
    check_round(kind, what, grant_from, effect, in_effect);
    if (in_effect) met[kind]++;
    offsets_seen[kind] = {offsets_seen[kind], $sformatf(" %0d", effect - first_decision)};
    nmt_tb_log::info($sformatf(
                     "%s: doorbell %0d, effect %0d, resume seen %0d, first decision %0d%s",
                     what,
                     doorbell,
                     effect,
                     resume,
                     first_decision,
                     in_effect ? ", decision in the effect cycle" : ""
                     ));

    // State for the next round
    case (kind)
      KIND_MOVE: begin
        remove(head, CMD_OK, "moved head, idle in the new tenant");
        collect();
        qm_forget(head);
      end
      KIND_CLASS: changer_class = HOME_CLASS;
      default:    ;
    endcase
    env.qm.withdrawn.delete();
  endtask

  // Grants of the round against the command. The model checks every grant;
  // these checks name the fault of a decision in the effect cycle.
  function void check_round(kind_e kind, string what, int unsigned grant_from, longint effect,
                            output bit in_effect);
    grant_rec_t grant;
    longint     decision;
    in_effect = 1'b0;
    for (int i = grant_from; i < grants_seen(); i++) begin
      grant    = env.monitor.grants[i];
      decision = decision_of(grant);
      if (decision == effect) in_effect = 1'b1;
      if (decision < effect) continue;
      case (kind)
        KIND_REMOVE:
        nmt_tb_log::check(grant.flow != head, $sformatf(
                          "%s: removed head %0d granted by the decision of cycle %0d, effect cycle %0d",
                          what,
                          head,
                          decision,
                          effect
                          ));
        KIND_FLUSH:
        nmt_tb_log::check(grant.flow != head && grant.flow != listed, $sformatf(
                          "%s: flushed flow %0d granted by the decision of cycle %0d, effect cycle %0d",
                          what,
                          grant.flow,
                          decision,
                          effect
                          ));
        KIND_MOVE:
        nmt_tb_log::check(grant.flow != head || grant.cls == MOVE_CLASS, $sformatf(
                          "%s: moved head %0d granted in class %0d by the decision of cycle %0d, effect cycle %0d",
                          what,
                          head,
                          grant.cls,
                          decision,
                          effect
                          ));
        default:
        nmt_tb_log::check(grant.flow != CHANGER_FLOW || grant.cls == HOME_CLASS, $sformatf(
                          "%s: tenant %0d granted in class %0d by the decision of cycle %0d, effect cycle %0d",
                          what,
                          CHANGER,
                          grant.cls,
                          decision,
                          effect
                          ));
      endcase
    end
  endfunction

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  virtual task body();
    kind_e kinds[4] = '{KIND_REMOVE, KIND_FLUSH, KIND_MOVE, KIND_CLASS};

    foreach (met[k]) begin
      met[k]          = 0;
      offsets_seen[k] = "";
    end
    error_limit_from_plusargs();
    void'($value$plusargs("effect_from=%d", offset_from));
    void'($value$plusargs("effect_to=%d", offset_to));
    bring_up();
    for (int c = MOVE_CLASS; c <= OLD_CLASS; c++) set_class_sigma(c, SIGMA_ROOMY);
    configure(WITNESS, HOME_CLASS, WITNESS_INV, SIGMA_ROOMY, CMD_OK, "witness tenant");
    configure(MOVE_TARGET, MOVE_CLASS, INV_WEIGHT_ONE, SIGMA_ROOMY, CMD_OK, "move target");
    configure(CHANGER, OLD_CLASS, INV_WEIGHT_ONE, SIGMA_ROOMY, CMD_OK, "changing tenant");
    add(WITNESS_FLOW, WITNESS, INV_WEIGHT_ONE, CMD_OK, "witness flow");
    add(CHANGER_FLOW, CHANGER, INV_WEIGHT_ONE, CMD_OK, "flow of the changing tenant");
    collect();
    env.qm.reply_delay_min = 1;
    env.qm.reply_delay_max = 8;
    env.dma.pattern        = READY_ALWAYS;
    enable(1'b1);

    foreach (kinds[k]) begin
      home   = HOME_FIRST + k;
      head   = HEAD_FIRST + 2 * k;
      listed = head + 1;
      if (kinds[k] != KIND_CLASS) begin
        configure(home, HOME_CLASS, INV_WEIGHT_ONE, SIGMA_ROOMY, CMD_OK, "home tenant");
        if (kinds[k] != KIND_FLUSH) add(listed, home, INV_WEIGHT_ONE, CMD_OK, "flow behind");
        collect();
      end
      for (int aim = offset_from; aim <= offset_to; aim++) round(kinds[k], aim);
    end

    // Every kind must have met a decision in its effect cycle
    foreach (kinds[k]) begin
      nmt_tb_log::info(
          $sformatf(
          "%s: effect cycle minus first decision by round:%s", kinds[k].name(), offsets_seen[k]));
      nmt_tb_log::check(met[k] != 0, $sformatf(
                        "%s: no round with a decision in the effect cycle", kinds[k].name()));
    end
    close_checks(1'b1);
  endtask

endclass
