// ============================================================================
// nmt_test_evt_paced_freed.svh : events for paced flows freed while backlogged
// ============================================================================

// ----------------------------------------------------------------------------
// test-top-paced-removed-listed, test-top-paced-removed-head,
// test-top-paced-flushed
// ----------------------------------------------------------------------------
// A tenant of class 0, paused, holds an unpaced flow and one or two flows
// paced at 40 bytes/ns. Each paced flow gets a 1,500-byte frame and is
// listed, or made the committed head, by its release. A remove of the listed
// flow, a remove of the committed head or a flush of the tenant then frees
// the paced flows at E (Normanton-TM Block Specification, sections 5.4 and
// 5.6), and an event for each becomes visible in the first cycles after E.
// It is dropped with ERR_EVT_FLOW and counted in CNT_DROPPED (section 3.2,
// check 1). Each test has three phases on fresh tenants, with unflagged
// events, with post-grant events carrying a length and with post-grant
// events carrying EMPTY. A second event for each freed flow, well after E,
// must be dropped in the same way.
class nmt_test_paced_freed extends nmt_cmd_test_base;

  typedef enum int {
    FREED_LISTED,
    FREED_HEAD,
    FREED_FLUSH
  } freed_e;

  // 40 bytes/ns, raw UQ10.22 ns per byte
  localparam int unsigned PACE_40 = 32'd104_858;
  localparam int unsigned FRAME_LEN = 1500;
  localparam int unsigned PROBE_LEN = 700;

  // Aimed offset of the events from E, the offsets that make a phase
  // count, and tries of it
  localparam longint OFFSET_AIM = 1;
  localparam longint OFFSET_FIRST = 0;
  localparam longint OFFSET_LAST = 4;
  localparam int unsigned TRIES = 3;
  localparam int unsigned PHASES = 3;
  localparam int unsigned DOORBELL_LEAD = 6;

  freed_e      kind;
  int unsigned next_tenant;
  int unsigned next_flow;
  int unsigned closing_tenant;
  int unsigned closing_flow;

  // Aim of an event against a doorbell, corrected after every aimed command
  longint      write_latency = 3;
  longint      inject_lead = 1;

  function new(nmt_tb_env env, string name, freed_e kind);
    super.new(env, name);
    this.kind = kind;
  endfunction

  // --------------------------------------------------------------------------
  // Release of a new backlog
  // --------------------------------------------------------------------------
  // Time base of cycle n at the reset increment, raw UQ.16
  function longint unsigned time_at(longint n);
    return (n < 1) ? 0 : longint'(n - 1) * longint'(TIME_INC_RESET);
  endfunction

  // Visibility cycle of the release of a paced flow whose new backlog is
  // visible in cycle v with R = T(v), or v when R is due at once. The
  // release list holds nothing else, so no earlier release spaces it.
  function longint release_visible(longint v);
    longint unsigned due_ns;
    longint n;
    due_ns = ceil_time(time_at(v));
    if ((time_at(v) >> TIME_FRAC_W) >= due_ns) return v;
    n = v + 1;
    while ((time_at(n) >> TIME_FRAC_W) < due_ns) n++;
    return n + longint'(N_REL);
  endfunction

  // One frame for the flow, and the cycle from which the flow is listed or
  // the committed head
  task automatic backlog_ready(int unsigned flow, bit paced, string what, output longint ready);
    longint accepted;
    backlog_one(flow, accepted, what, FRAME_LEN);
    ready = accepted + longint'(N_VIS);
    if (paced) ready = release_visible(ready);
    env.until_cycle(ready + 1);
  endtask

  // --------------------------------------------------------------------------
  // Aimed command
  // --------------------------------------------------------------------------
  // Issues the command with its arguments written ahead, and offers one
  // event per flow so that the first becomes visible target cycles after
  // E, the others in the cycles after it. Returns the offset of each event
  // from E.
  task automatic aimed(cmd_op_e opcode, cmd_words_t args, int unsigned flows[$],
                       logic [EVT_FLAGS_W-1:0] flags, longint target, string what,
                       output longint offsets[$]);
    axil_result_t result;
    longint start;
    longint goal;
    longint accepted;
    int unsigned log_from;

    offsets.delete();
    preload(args);
    collect();
    log_from = env.qm.log.size();
    start    = env.cycle_now() + 4;
    goal     = start + longint'(DOORBELL_LEAD) + write_latency + target;
    env.until_cycle(start);
    fork
      begin
        env.cycles(DOORBELL_LEAD);
        env.master.write(REG_CMD_DOORBELL, 32'(opcode), '1, result, AXIL_ORDER_TOGETHER);
      end
      begin
        env.until_cycle(goal - inject_lead);
        foreach (flows[i]) env.qm.inject(flows[i], PROBE_LEN, flags);
      end
    join
    nmt_tb_log::check(result.done && result.resp == AXI_RESP_OKAY, {what, ": doorbell"});
    owed.push_back('{opcode: opcode, status: CMD_OK, what: what});
    commands_issued++;
    collect();
    write_latency = last_effect - longint'(N_VIS) - start - longint'(DOORBELL_LEAD);

    foreach (flows[i]) begin
      wait_flow_event(flows[i], log_from, {what, ": probe event"}, accepted);
      if (accepted < 0) return;
      if (i == 0) inject_lead += accepted - goal;
      offsets.push_back(accepted + longint'(N_VIS) - last_effect);
    end
    foreach (offsets[i])
      nmt_tb_log::info($sformatf("%s: effect cycle %0d, event for flow %0d visible %0d cycles after it",
                                 what, last_effect, flows[i], offsets[i]));
  endtask

  // Event error bits after the events, against the state at each event's
  // visibility cycle. A flow that the command frees gives ERR_EVT_FLOW from
  // E on. Before E, or for a flow that the command leaves backlogged, an
  // unflagged event is coalesced and a post-grant event gives
  // ERR_EVT_UNEXPECTED.
  task automatic check_events(longint offsets[$], logic [EVT_FLAGS_W-1:0] flags, bit freed,
                              string what);
    reg_data_t value;
    reg_data_t expected;
    expected = '0;
    foreach (offsets[i])
      if (freed && offsets[i] >= 0) begin
        expected |= reg_data_t'(1) << ERR_EVT_FLOW;
        expected_dropped++;
      end else if (flags[EVT_FLAG_POST_GRANT]) begin
        expected |= reg_data_t'(1) << ERR_EVT_UNEXPECTED;
        expected_dropped++;
      end
    env.cycles(N_VIS + 4);
    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value & 32'h7), 64'(expected), {what, ": event error bits"});
    env.master.write_ok(REG_ERR_STATUS, 32'h7);
    read_counter(REG_CNT_DROPPED, expected_dropped, {what, ": CNT_DROPPED"});
  endtask

  // A second event for every freed flow, offered once the first ones have
  // been checked. Each is dropped with ERR_EVT_FLOW and counted.
  task automatic later_events(int unsigned probes[$], logic [EVT_FLAGS_W-1:0] flags,
                              string what);
    reg_data_t value;
    int unsigned prior;
    prior = env.qm.accepted;
    for (int i = 0; i < probes.size(); i++) env.qm.inject(probes[i], PROBE_LEN, flags);
    wait_accepted(prior + probes.size(), what);
    expected_dropped += probes.size();
    env.cycles(N_VIS + 4);
    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value & 32'h7), 64'(1 << ERR_EVT_FLOW), {what, ": event error bits"});
    env.master.write_ok(REG_ERR_STATUS, 32'h7);
    read_counter(REG_CNT_DROPPED, expected_dropped, {what, ": CNT_DROPPED"});
  endtask

  // --------------------------------------------------------------------------
  // One phase
  // --------------------------------------------------------------------------
  // Event flags and name of each phase
  function string phase_label(int unsigned index);
    case (index)
      0: return "unflagged events";
      1: return "post-grant events";
      default: return "post-grant EMPTY events";
    endcase
  endfunction

  function logic [EVT_FLAGS_W-1:0] phase_flags(int unsigned index);
    case (index)
      0: return 2'b00;
      1: return 2'b01;
      default: return 2'b11;
    endcase
  endfunction

  // Fresh tenant and flows, backlog, an aimed NOP that calibrates the aim
  // with an unflagged event for the unpaced flow (coalesced), then the
  // command with the probes. Returns whether every probe fell in the window.
  task automatic phase(int unsigned index, output bit reached);
    logic [EVT_FLAGS_W-1:0] flags;
    int unsigned tenant;
    int unsigned unpaced;
    int unsigned paced;
    int unsigned second;
    int unsigned probes[$];
    longint ready[$];
    longint ready_one;
    longint offsets[$];
    cmd_words_t args;
    cmd_op_e opcode;
    string what;

    reached = 1'b0;
    tenant  = next_tenant++;
    unpaced = next_flow;
    paced   = next_flow + 1;
    second  = next_flow + 2;
    next_flow += 4;
    flags = phase_flags(index);
    what = $sformatf("%s, %s, tenant %0d", kind.name(), phase_label(index), tenant);
    env.watchdog.expect_progress(what, 20_000);

    configure(tenant, 0, INV_WEIGHT_ONE, scenario_sigma(3 * scenario_weight(INV_WEIGHT_ONE)),
              CMD_OK, {what, ": tenant"});
    add(unpaced, tenant, INV_WEIGHT_ONE, CMD_OK, {what, ": unpaced flow"});
    add(paced, tenant, INV_WEIGHT_ONE, CMD_OK, {what, ": paced flow"}, PACE_40);
    if (kind == FREED_FLUSH)
      add(second, tenant, INV_WEIGHT_ONE, CMD_OK, {what, ": second paced flow"}, PACE_40);
    collect();

    // Listed paced flow behind an unpaced head, or a paced head
    case (kind)
      FREED_LISTED: begin
        backlog_ready(unpaced, 1'b0, {what, ": unpaced head"}, ready_one);
        backlog_ready(paced, 1'b1, {what, ": paced flow listed"}, ready_one);
        ready.push_back(ready_one);
        probes  = '{paced};
        opcode  = CMD_REMOVE_FLOW;
        args    = words(paced);
      end
      FREED_HEAD: begin
        backlog_ready(paced, 1'b1, {what, ": paced head"}, ready_one);
        ready.push_back(ready_one);
        backlog_ready(unpaced, 1'b0, {what, ": unpaced flow listed"}, ready_one);
        probes  = '{paced};
        opcode  = CMD_REMOVE_FLOW;
        args    = words(paced);
      end
      default: begin
        backlog_ready(paced, 1'b1, {what, ": paced head"}, ready_one);
        ready.push_back(ready_one);
        backlog_ready(second, 1'b1, {what, ": paced flow listed"}, ready_one);
        ready.push_back(ready_one);
        backlog_ready(unpaced, 1'b0, {what, ": unpaced flow listed"}, ready_one);
        probes  = '{paced, second};
        opcode  = CMD_FLUSH_TENANT;
        args    = words(0, tenant);
      end
    endcase
    env.cycles(64);

    aimed(CMD_NOP, args, '{unpaced}, 2'b00, OFFSET_AIM, {what, ": aim"}, offsets);
    check_events(offsets, 2'b00, 1'b0, {what, ": aim"});
    aimed(opcode, args, probes, flags, OFFSET_AIM, what, offsets);
    foreach (probes[i]) qm_forget(probes[i]);
    if (kind == FREED_FLUSH) qm_forget(unpaced);
    check_events(offsets, flags, 1'b1, what);
    later_events(probes, flags, {what, ": later events"});

    // Case reached: every paced flow out of the release list before E and
    // every probe visible in the window after E
    reached = offsets.size() == probes.size();
    foreach (ready[i]) if (ready[i] >= last_effect) reached = 1'b0;
    foreach (offsets[i])
      if (offsets[i] < OFFSET_FIRST || offsets[i] > OFFSET_LAST + longint'(i)) reached = 1'b0;
    foreach (ready[i])
      nmt_tb_log::info($sformatf("%s: paced flow %0d listed or head from cycle %0d", what,
                                 probes[i], ready[i]));
    if (reached) nmt_tb_log::info($sformatf("%s: effect cycle %0d, case reached", what, last_effect));
    else nmt_tb_log::info($sformatf("%s: effect cycle %0d, case not reached", what, last_effect));
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  virtual task body();
    bit reached;
    int unsigned tries;
    reg_data_t value;

    error_limit_from_plusargs();
    bring_up();
    next_tenant    = env.rng.below(TENANTS - PHASES * TRIES - 1);
    next_flow      = env.rng.below((FLOWS - 4 * PHASES * TRIES - 4) / 4) * 4;
    closing_tenant = next_tenant + PHASES * TRIES;
    closing_flow   = next_flow + 4 * PHASES * TRIES;
    set_class_sigma(0, scenario_sigma(longint'(PHASES * TRIES) * scenario_weight(INV_WEIGHT_ONE)));
    set_class_sigma(1, scenario_sigma(scenario_weight(INV_WEIGHT_ONE)));
    setup_tenant(closing_tenant, 1, INV_WEIGHT_ONE, '{closing_flow}, '{INV_WEIGHT_ONE});
    collect();
    set_pause(0, 1'b1);
    enable(1'b1);

    for (int unsigned p = 0; p < PHASES; p++) begin
      tries = 0;
      do begin
        phase(p, reached);
        tries++;
      end while (!reached && tries < TRIES);
      nmt_tb_log::check(reached, $sformatf(
                        "%s, %s: case not reached in %0d tries (event %0d to %0d cycles after E)",
                        kind.name(), phase_label(p), tries, OFFSET_FIRST, OFFSET_LAST));
    end

    // Every frame left is granted as the model gives, and a last grant
    // after the probes brings the model's drop count and error bits up to
    // date
    set_pause(0, 1'b0);
    env.qm.add_frame(closing_flow, LEN_MIN);
    drain(20_000, "frames left and the closing grant");
    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value), 64'(env.scoreboard.model_error_bits()),
                         "ERR_STATUS against the model");
    foreach (env.monitor.grants[i])
      nmt_tb_log::check(!(env.monitor.grants[i].len == PROBE_LEN), $sformatf(
                        "grant of a probe frame, flow %0d", env.monitor.grants[i].flow));
    close_checks(1'b1);
  endtask

endclass
