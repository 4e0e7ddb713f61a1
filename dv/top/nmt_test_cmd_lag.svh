// ============================================================================
// nmt_test_cmd_lag.svh : command timing behind a burst of paced backlogs
// ============================================================================

// ----------------------------------------------------------------------------
// Base: timed doorbells and results
// ----------------------------------------------------------------------------
// Every doorbell keeps its acceptance cycle. A command rung with no result
// owed finds the command queue empty, the result queue with room and the
// result of the command before it posted and read, so its effect cycle must
// be its acceptance cycle plus N_VIS exactly (specification section 5.1).
// CMD_RESULT is polled back to back, and an empty poll later than the bound
// after the effect cycle fails the result's timing.
class nmt_cmd_lag_base extends nmt_cmd_test_base;

  typedef struct {
    longint      accepted;
    bit          exact;
    longint      free_from;
    cmd_status_e status_before;
  } ring_t;

  typedef struct {
    string       what;
    longint      accepted;
    longint      effect;
    bit          exact;
  } done_t;

  localparam int unsigned RESULT_BOUND = 256;
  localparam int unsigned FLUSH_RESULT_BOUND = 8192;

  // Paced tenant of the burst and the tenant of the commands
  localparam int unsigned PACED_CLASS = 2;
  localparam int unsigned PACED_TENANT = 9;
  localparam int unsigned PACED_FIRST = 1000;
  localparam int unsigned COMMAND_CLASS = 1;
  localparam int unsigned COMMAND_TENANT = 10;
  localparam int unsigned IDLE_FIRST = 500;
  localparam int unsigned IDLE_FLOWS = 16;
  localparam int unsigned ADDED_MAX = 32;

  // 40 bytes per ns, 0.025 ns a byte in raw UQ10.22
  localparam int unsigned INV_RATE_40 = 32'd104_858;

  ring_t       rung[$];
  done_t       done[$];
  int unsigned paced_flows;
  longint      burst_first = -1;
  longint      burst_last = -1;
  int unsigned burst_log_from;

  function new(nmt_tb_env env, string name);
    super.new(env, name);
  endfunction

  // --------------------------------------------------------------------------
  // Doorbells
  // --------------------------------------------------------------------------
  // A command whose status depends on whether its effect cycle falls before
  // a cycle free_from gives status_before there and status from it on.
  task automatic ring(cmd_op_e opcode, cmd_words_t args, cmd_status_e status, string what,
                      output longint accepted, input longint free_from = -1,
                      input cmd_status_e status_before = CMD_OK);
    axil_result_t result;
    bit exact;
    if (owed.size() >= CMD_QUEUE_DEPTH) collect_timed(CMD_QUEUE_DEPTH - 1);
    exact = owed.size() == 0;
    for (int i = 0; i < CMD_ARG_WORDS; i++)
      if (!arg_known[i] || arg_shadow[i] != args[i]) begin
        env.master.write_ok(cmd_arg(i), args[i]);
        arg_shadow[i] = args[i];
        arg_known[i]  = 1'b1;
      end
    env.master.write(REG_CMD_DOORBELL, 32'(opcode), '1, result, AXIL_ORDER_TOGETHER);
    nmt_tb_log::check(result.done && result.resp == AXI_RESP_OKAY, {what, ": doorbell"});
    accepted = env.cycle_of(result.rise_edge);
    owed.push_back('{opcode: opcode, status: status, what: what});
    rung.push_back('{accepted: accepted, exact: exact, free_from: free_from,
                     status_before: status_before});
    commands_issued++;
    if (opcode == CMD_ADD_FLOW && status == CMD_OK) begin
      flow_tenant[32'(args[0][15:0])]     = 32'(args[0][25:16]);
      flow_inv_weight[32'(args[0][15:0])] = args[1];
    end
  endtask

  // Reads results until no more than keep are owed
  task automatic collect_timed(int unsigned keep = 0);
    axil_result_t access;
    reg_data_t result;
    reg_data_t result_time;
    owed_command_t expected;
    ring_t timing;
    cmd_status_e status;
    longint effect;
    longint empty_seen;
    int unsigned bound;
    int unsigned polls;
    env.watchdog.expect_progress("timed command results", 20_000);
    polls      = 0;
    empty_seen = -1;
    while (owed.size() > keep) begin
      env.master.read(REG_CMD_RESULT, access);
      result = access.data;
      if (!access.done || access.resp != AXI_RESP_OKAY || !result[RESULT_VALID]) begin
        empty_seen = env.cycle_of(access.addr_edge) + 1;
        polls++;
        if (polls > 6000) begin
          nmt_tb_log::error($sformatf("%s: no command result", owed[0].what));
          owed.delete();
          rung.delete();
          return;
        end
        continue;
      end
      polls    = 0;
      expected = owed.pop_front();
      timing   = rung.pop_front();
      env.master.read_ok(REG_CMD_RESULT_TIME, result_time);
      env.scoreboard.on_cmd_result(access.addr_edge, result, result_time);
      env.watchdog.progress();
      effect = cycle_of_time(longint'(result_time));
      status = (timing.free_from >= 0 && effect < timing.free_from) ? timing.status_before :
          expected.status;
      nmt_tb_log::check_eq(64'(result[3:0]), 64'(expected.opcode), {expected.what, ": opcode"});
      nmt_tb_log::check_eq(64'(result[RESULT_STATUS_SHIFT+:4]), 64'(status), {
                           expected.what, ": status"});
      nmt_tb_log::check(effect > last_effect, $sformatf(
                        "%s: effect cycle %0d not after %0d", expected.what, effect, last_effect));
      nmt_tb_log::check(effect >= timing.accepted + longint'(N_VIS), $sformatf(
                        "%s: accepted in cycle %0d, effect cycle %0d before %0d", expected.what,
                        timing.accepted, effect, timing.accepted + longint'(N_VIS)));
      if (timing.exact)
        nmt_tb_log::check(effect == timing.accepted + longint'(N_VIS), $sformatf(
                          "%s: accepted in cycle %0d with the command queue empty and every earlier result read, effect cycle %0d, expected %0d",
                          expected.what, timing.accepted, effect,
                          timing.accepted + longint'(N_VIS)));
      bound = (expected.opcode == CMD_FLUSH_TENANT) ? FLUSH_RESULT_BOUND : RESULT_BOUND;
      nmt_tb_log::check(empty_seen <= effect + longint'(bound), $sformatf(
                        "%s: no result yet in cycle %0d, %0d cycles after its effect cycle %0d",
                        expected.what, empty_seen, empty_seen - effect, effect));
      if (result[RESULT_STATUS_SHIFT+:4] != CMD_OK) refused_commands++;
      last_effect = effect;
      done.push_back('{what: expected.what, accepted: timing.accepted, effect: effect,
                       exact: timing.exact});
      empty_seen = -1;
    end
  endtask

  // --------------------------------------------------------------------------
  // Set-up
  // --------------------------------------------------------------------------
  // The paced tenant's class is paused, so that its flows stay listed. The
  // command tenant holds idle flows only.
  task automatic setup_tenants(int unsigned flows);
    paced_flows = flows;
    start_collector();
    configure(PACED_TENANT, PACED_CLASS, INV_WEIGHT_ONE,
              scenario_sigma(longint'(flows) * scenario_weight(INV_WEIGHT_ONE)), CMD_OK,
              "paced tenant");
    for (int unsigned k = 0; k < flows; k++)
      add(PACED_FIRST + k, PACED_TENANT, INV_WEIGHT_ONE, CMD_OK, "paced flow", INV_RATE_40);
    configure(COMMAND_TENANT, COMMAND_CLASS, INV_WEIGHT_ONE,
              scenario_sigma((IDLE_FLOWS + ADDED_MAX) * scenario_weight(INV_WEIGHT_ONE)), CMD_OK,
              "command tenant");
    for (int unsigned k = 0; k < IDLE_FLOWS; k++)
      add(IDLE_FIRST + k, COMMAND_TENANT, INV_WEIGHT_ONE, CMD_OK, "idle flow");
    stop_collector();
    env.dma.pattern = READY_ALWAYS;
    enable(1'b1);
    set_pause(PACED_CLASS, 1'b1);
    env.cycles(N_VIS);
  endtask

  // One frame for every paced flow, offered as fast as evt_ready takes them
  task automatic start_burst();
    burst_log_from = env.qm.log.size();
    for (int unsigned k = 0; k < paced_flows; k++)
      env.qm.add_frame(PACED_FIRST + k, env.rng.range(LEN_MIN, 1500));
    wait_flow_event(PACED_FIRST, burst_log_from, "first event of the burst", burst_first);
  endtask

  // Acceptance cycle of the burst's last event, once every one is in
  task automatic finish_burst();
    longint accepted;
    wait_flow_event(PACED_FIRST + paced_flows - 1, burst_log_from, "last event of the burst",
                    accepted, 20_000);
    burst_last = accepted;
  endtask

  // Burst events visible by the given cycle
  function int unsigned burst_visible_by(longint cycle);
    int unsigned count = 0;
    for (int unsigned i = burst_log_from; i < env.qm.log.size(); i++)
      if (env.qm.log[i].flow >= PACED_FIRST && env.qm.log[i].flow < PACED_FIRST + paced_flows &&
          env.cycle_of(env.qm.log[i].cycle) + longint'(N_VIS) <= cycle)
        count++;
    return count;
  endfunction

  // The paused class is resumed and every paced frame granted
  task automatic resume_and_drain();
    set_pause(PACED_CLASS, 1'b0);
    drain(64 * paced_flows * 2 + 20_000, "paced frames after the resume");
  endtask

  // Error bits against the model and the refusals against CNT_REFUSED, once
  // every result has been read
  task automatic model_checks();
    reg_data_t value;
    consume_grants();
    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value), 64'(env.scoreboard.model_error_bits()),
                         "ERR_STATUS against the model");
    env.master.read_ok(REG_CNT_REFUSED, value);
    nmt_tb_log::check_eq(64'(value), 64'(refused_commands), "CNT_REFUSED against the results");
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-lag-remove
// ----------------------------------------------------------------------------
// 400 paced flows of a paused class get their first frames at once. 255
// cycles after the first of those events is accepted, an idle flow of
// another tenant is removed with the command queue empty, and 15 more idle
// flows are removed behind it, each rung as soon as the result of the one
// before has been read. Every remove must post its result within 256 cycles
// of its effect cycle and take effect N_VIS cycles after its doorbell.
class nmt_test_lag_remove extends nmt_cmd_lag_base;

  localparam int unsigned FLOWS_IN_BURST = 400;
  localparam longint REMOVE_AFTER = 255;
  localparam int unsigned VISIBLE_LEAST = 200;

  function new(nmt_tb_env env);
    super.new(env, "lag_remove");
  endfunction

  virtual task body();
    longint accepted;
    longint first_effect;
    int unsigned visible;

    error_limit_from_plusargs();
    bring_up();
    setup_tenants(FLOWS_IN_BURST);
    ring(CMD_NOP, words(IDLE_FIRST), CMD_OK, "argument preload", accepted);
    collect_timed(0);
    done.delete();
    start_burst();

    // Removes of the idle flows, each with the queue empty and the result
    // before it read
    env.until_cycle(burst_first + REMOVE_AFTER - 2);
    for (int unsigned k = 0; k < IDLE_FLOWS; k++) begin
      ring(CMD_REMOVE_FLOW, words(IDLE_FIRST + k), CMD_OK, $sformatf(
           "remove of idle flow %0d", IDLE_FIRST + k), accepted);
      collect_timed(0);
    end
    finish_burst();

    // Reach: the first remove took effect with the burst being applied
    first_effect = (done.size() != 0) ? done[0].effect : -1;
    visible = burst_visible_by(first_effect);
    nmt_tb_log::info($sformatf(
                     "burst accepted from cycle %0d to %0d, first remove accepted in %0d with effect %0d, %0d paced backlogs visible by then",
                     burst_first, burst_last, (done.size() != 0) ? done[0].accepted : -1,
                     first_effect, visible));
    nmt_tb_log::check(done.size() == IDLE_FLOWS && done[0].exact && visible >= VISIBLE_LEAST,
                      $sformatf(
                      "not reached: first remove with the queue empty and %0d paced backlogs visible by its effect cycle, needed %0d",
                      visible, VISIBLE_LEAST));

    resume_and_drain();
    model_checks();
    close_checks(1'b1);
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-lag-effect
// ----------------------------------------------------------------------------
// 160 paced flows of a paused class get their first frames at once, while
// commands on an idle tenant run one at a time, each rung after the result
// of the one before has been read: flow weights, adds and tenant weights.
// Each must take effect N_VIS cycles after its doorbell.
class nmt_test_lag_effect extends nmt_cmd_lag_base;

  localparam longint COMMANDS_BEFORE = 200;
  localparam int unsigned IN_WINDOW_LEAST = 20;

  // Plusargs lag_burst and lag_after change them for probing
  int unsigned flows_in_burst = 160;
  longint      commands_after = 2000;

  function new(nmt_tb_env env);
    super.new(env, "lag_effect");
  endfunction

  task automatic one_command(int unsigned index, inout int unsigned added);
    longint accepted;
    int unsigned flow;
    int unsigned inv;
    inv = ((index / 3) % 2 == 0) ? INV_WEIGHT_ONE * 2 : INV_WEIGHT_ONE;
    case (index % 3)
      0: begin
        flow = IDLE_FIRST + (index / 3) % IDLE_FLOWS;
        ring(CMD_SET_FLOW_WEIGHT, words(flow, 0, 0, inv), CMD_OK, $sformatf(
             "weight of idle flow %0d", flow), accepted);
      end
      1: begin
        if (added < ADDED_MAX) begin
          flow = IDLE_FIRST + IDLE_FLOWS + added;
          ring(CMD_ADD_FLOW, words(flow, COMMAND_TENANT, 0, INV_WEIGHT_ONE), CMD_OK, $sformatf(
               "add of flow %0d", flow), accepted);
          added++;
        end else begin
          ring(CMD_NOP, words(), CMD_OK, "nop", accepted);
        end
      end
      default:
        ring(CMD_SET_TENANT_WEIGHT, words(0, COMMAND_TENANT, 0, inv), CMD_OK,
             "weight of the command tenant", accepted);
    endcase
    collect_timed(0);
  endtask

  virtual task body();
    int unsigned index;
    int unsigned added;
    int unsigned in_window;
    longint window_from;
    longint window_to;
    longint expected;

    error_limit_from_plusargs();
    void'($value$plusargs("lag_burst=%d", flows_in_burst));
    void'($value$plusargs("lag_after=%d", commands_after));
    bring_up();
    setup_tenants(flows_in_burst);

    index = 0;
    added = 0;
    for (longint stop = env.cycle_now() + COMMANDS_BEFORE; env.cycle_now() < stop; index++)
      one_command(index, added);
    start_burst();
    fork
      finish_burst();
    join_none
    while (burst_last < 0 || env.cycle_now() < burst_last + commands_after) begin
      one_command(index, added);
      index++;
    end

    // Reach: commands under the exact rule while the burst was applied
    window_from = burst_first + longint'(N_VIS);
    window_to   = burst_last + longint'(N_VIS) + commands_after;
    in_window   = 0;
    foreach (done[i]) begin
      expected = done[i].accepted + longint'(N_VIS);
      if (done[i].exact && expected >= window_from && expected <= window_to) in_window++;
    end
    nmt_tb_log::info($sformatf(
                     "burst accepted from cycle %0d to %0d, %0d commands, %0d of them under the exact rule with the effect due from cycle %0d to %0d",
                     burst_first, burst_last, done.size(), in_window, window_from, window_to));
    nmt_tb_log::check(in_window >= IN_WINDOW_LEAST, $sformatf(
                      "not reached: %0d commands under the exact rule while the burst was applied, needed %0d",
                      in_window, IN_WINDOW_LEAST));

    resume_and_drain();
    model_checks();
    close_checks(1'b1);
  endtask

endclass
