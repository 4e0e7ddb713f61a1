// ============================================================================
// nmt_test_inflight.svh : move and reweight while a grant is in flight
// ============================================================================
class nmt_test_inflight extends nmt_cmd_test_base;

  typedef enum int {
    KIND_MOVE,
    KIND_REWEIGHT
  } kind_e;

  localparam int unsigned HOME_CLASS = 2;
  localparam int unsigned AWAY_CLASS = 3;
  localparam int unsigned HOME = 10;
  localparam int unsigned AWAY = 11;
  localparam int unsigned LIGHT_INV = INV_WEIGHT_ONE * 4;
  localparam int unsigned MAX_FLOWS = 80;

  // Offsets of the effect cycle from the post-grant event's visibility
  // cycle. WIDE leaves many cycles on both sides.
  localparam int WIDE = -1000;
  localparam int unsigned DOORBELL_LEAD = 6;
  localparam int unsigned ATTEMPTS = 4;

  int unsigned next_flow;
  int unsigned rival;
  longint      write_latency = 3;
  int unsigned reached = 0;
  int unsigned missed = 0;

  function new(nmt_tb_env env);
    super.new(env, "inflight");
  endfunction

  function int unsigned fresh_flow();
    next_flow++;
    return next_flow - 1;
  endfunction

  // Index of the queue manager's owed post-grant event of a flow, -1 for none
  function int reply_index(int unsigned flow);
    foreach (env.qm.replies[i]) if (env.qm.replies[i].flow == flow) return i;
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // One round
  // --------------------------------------------------------------------------
  // The flow under test is granted with its post-grant event held back. With
  // the rival backlogged in 64-byte frames at the same weight, the rival's
  // finish tag stays within 64 units of the granted one, so the tenant's
  // choice is made at once and the tenant refills. Alone, the flow could win
  // again and the tenant defers.
  // The command's doorbell and the post-grant event are then placed so that
  // the effect cycle falls at the given offset from the event's visibility.
  // Returns 1 when the offset was met.
  task automatic round(kind_e kind, bit deferred, int offset, output bit hit);
    int unsigned flow;
    int unsigned log_from;
    int reply;
    grant_rec_t grant;
    longint decision;
    longint start;
    longint accepted;
    longint visible;
    axil_result_t result;
    cmd_words_t args;
    string what;
    bit ok;

    hit  = 1'b0;
    flow = fresh_flow();
    what = $sformatf("%s, %s tenant, offset %0d", kind.name(), deferred ? "deferred" : "refilling",
                     offset);
    env.watchdog.expect_progress(what, 20_000);
    add(flow, HOME, INV_WEIGHT_ONE, CMD_OK, "flow to act on in flight");
    collect();
    if (!deferred) frames(rival, 24, LEN_MIN, LEN_MIN);
    env.cycles(N_VIS + 4);

    // Grant of the flow, its post-grant event held
    env.qm.reply_held[flow] = 1'b1;
    frames(flow, 3, LEN_MAX - 200, LEN_MAX);
    for (int k = 0; k < 40; k++) begin
      await_grant(grant, {what, ": grant of the flow"});
      if (grant.flow == flow) break;
    end
    env.qm.reply_held[flow] = 1'b0;
    if (grant.flow != flow) begin
      nmt_tb_log::error({what, ": flow not granted"});
      return;
    end
    decision = decision_of(grant);
    env.cycles(2);
    reply = reply_index(flow);
    if (reply < 0) begin
      nmt_tb_log::error({what, ": no post-grant event owed"});
      return;
    end

    // Argument words first, so that only the doorbell remains
    case (kind)
      KIND_MOVE:     args = words(flow, AWAY);
      default:       args = words(flow, 0, 0, LIGHT_INV);
    endcase
    preload(args);
    collect();

    log_from = env.qm.log.size();
    start    = env.cycle_now() + 4;
    env.until_cycle(start);
    fork
      begin
        env.cycles(DOORBELL_LEAD);
        env.master.write(REG_CMD_DOORBELL, 32'((kind == KIND_MOVE) ? CMD_MOVE_FLOW :
                                                                     CMD_SET_FLOW_WEIGHT), '1,
                         result, AXIL_ORDER_TOGETHER);
      end
      begin
        // The reply is picked at the edge that ends the cycle before its
        // acceptance
        longint target;
        target = (offset == WIDE) ? start + longint'(DOORBELL_LEAD) + write_latency + 300 :
            start + longint'(DOORBELL_LEAD) + write_latency - longint'(offset);
        env.qm.replies[reply].due = longint'(env.cycle0_edge) + target - 1;
      end
    join
    ok = result.done && result.resp == AXI_RESP_OKAY;
    nmt_tb_log::check(ok, {what, ": doorbell"});
    owed.push_back('{opcode: (kind == KIND_MOVE) ? CMD_MOVE_FLOW : CMD_SET_FLOW_WEIGHT,
                     status: CMD_OK, what: what});
    commands_issued++;
    collect();

    // The next round aims with the doorbell latency to the effect cycle
    // measured here
    write_latency = last_effect - longint'(N_VIS) - start - longint'(DOORBELL_LEAD);
    if (kind == KIND_MOVE) flow_tenant[flow] = AWAY;
    else flow_inv_weight[flow] = LIGHT_INV;

    // Where the effect cycle fell
    accepted = -1;
    for (int k = 0; k < 2000 && accepted < 0; k++) begin
      for (int i = log_from; i < env.qm.log.size(); i++)
        if (env.qm.log[i].flow == flow && env.qm.log[i].flags[EVT_FLAG_POST_GRANT])
          accepted = env.cycle_of(env.qm.log[i].cycle);
      if (accepted < 0) @(env.sys.cb);
    end
    if (accepted < 0) begin
      nmt_tb_log::error({what, ": post-grant event not sent"});
      return;
    end
    visible = accepted + longint'(N_VIS);
    hit = (last_effect > decision) &&
        ((offset == WIDE) ? (last_effect < visible) : (last_effect - visible == longint'(offset)));
    nmt_tb_log::info($sformatf("%s: decision %0d, effect %0d, post-grant event visible %0d%s",
                               what, decision, last_effect, visible, hit ? "" : ", missed"));

    // The flow's next frames go out as the model gives
    drain(20_000, what);
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  virtual task body();
    int offsets[4];
    bit hit;

    error_limit_from_plusargs();
    bring_up();
    next_flow = 200 + env.rng.below(64) * 16;
    rival     = 100;
    configure(HOME, HOME_CLASS, INV_WEIGHT_ONE, scenario_sigma(MAX_FLOWS * scenario_weight(
              INV_WEIGHT_ONE)), CMD_OK, "home tenant");
    configure(AWAY, AWAY_CLASS, INV_WEIGHT_ONE, scenario_sigma(MAX_FLOWS * scenario_weight(
              INV_WEIGHT_ONE)), CMD_OK, "away tenant");
    add(rival, HOME, INV_WEIGHT_ONE, CMD_OK, "rival flow of the home tenant");
    collect();
    env.dma.pattern = READY_ALWAYS;
    enable(1'b1);

    offsets = '{WIDE, -1, 0, 1};
    foreach (offsets[o])
      for (int k = 0; k < 4; k++) begin
        hit = 1'b0;
        for (int a = 0; a < ATTEMPTS && !hit; a++) begin
          round(kind_e'(k % 2), k >= 2, offsets[o], hit);
          if (!hit) missed++;
        end
        if (hit) reached++;
        else
          nmt_tb_log::error($sformatf("%s with a %s tenant at offset %0d not reached",
                                      kind_e'(k % 2) == KIND_MOVE ? "move" : "reweight",
                                      (k >= 2) ? "deferred" : "refilling", offsets[o]));
      end
    nmt_tb_log::info($sformatf("%0d of 16 cases reached, %0d attempts missed", reached, missed));
    close_checks(1'b1);
  endtask

endclass
