// ============================================================================
// nmt_test_cmdq.svh : command queue, sequence numbers and result queue
// ============================================================================
class nmt_test_cmdq extends nmt_test_base;

  typedef struct {
    cmd_op_e     opcode;
    cmd_status_e status;
    int unsigned seq;
    longint      accepted;
  } expected_result_t;

  expected_result_t owed[$];
  int unsigned      next_seq;
  int unsigned      refused;
  longint           last_effect;

  function new(nmt_tb_env env);
    super.new(env, "cmdq");
  endfunction

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function void restart();
    owed.delete();
    next_seq    = 0;
    refused     = 0;
    last_effect = -1;
  endfunction

  // NOP or an opcode above 9, which completes with CMD_ERR_OPCODE
  function cmd_op_e pick_opcode();
    if (env.rng.chance(50)) return CMD_NOP;
    return cmd_op_e'(env.rng.range(10, 15));
  endfunction

  task automatic doorbell(cmd_op_e opcode, output longint accepted);
    doorbell_strobed('1, opcode, accepted);
  endtask

  task automatic doorbell_strobed(logic [AXI_DATA_W/8-1:0] strb, cmd_op_e opcode,
                                  output longint accepted);
    axil_result_t result;
    env.master.write(REG_CMD_DOORBELL, 32'(opcode), strb, result);
    accepted = env.cycle_of(result.rise_edge);
    nmt_tb_log::check(result.done && result.resp == AXI_RESP_OKAY, $sformatf(
                      "doorbell %0d: done %0d, response %0d", next_seq, result.done,
                      result.resp));
    owed.push_back('{opcode: opcode,
                     status: (opcode > CMD_FLUSH_TENANT) ? CMD_ERR_OPCODE : CMD_OK,
                     seq: next_seq, accepted: accepted});
    if (opcode > CMD_FLUSH_TENANT) refused++;
    next_seq = (next_seq + 1) % 256;
  endtask

  task automatic doorbell_refused(logic [AXI_DATA_W/8-1:0] strb, logic [1:0] resp, string what);
    axil_result_t result;
    env.master.write(REG_CMD_DOORBELL, 32'(pick_opcode()), strb, result);
    nmt_tb_log::check(result.done && result.resp == resp, $sformatf(
                      "%s: done %0d, response %0d, expected %0d", what, result.done,
                      result.resp, resp));
  endtask

  task automatic check_status(int unsigned cmd_level, int unsigned result_level, bit busy,
                              string what);
    reg_data_t status;
    env.master.read_ok(REG_STATUS, status);
    nmt_tb_log::check_eq(64'(status[STATUS_CMD_LEVEL_SHIFT+:4]), 64'(cmd_level), {
                         what, ": CMD_LEVEL"});
    nmt_tb_log::check_eq(64'(status[STATUS_RESULT_LEVEL_SHIFT+:4]), 64'(result_level), {
                         what, ": RESULT_LEVEL"});
    nmt_tb_log::check_eq(64'(status[STATUS_NEXT_SEQ_SHIFT+:8]), 64'(next_seq), {
                         what, ": NEXT_SEQ"});
    nmt_tb_log::check_eq(64'((status & STATUS_CMD_BUSY_MASK) != 0), 64'(busy), {
                         what, ": CMD_BUSY"});
  endtask

  task automatic check_next_seq(string what);
    reg_data_t status;
    env.master.read_ok(REG_STATUS, status);
    nmt_tb_log::check_eq(64'(status[STATUS_NEXT_SEQ_SHIFT+:8]), 64'(next_seq), {
                         what, ": NEXT_SEQ"});
  endtask

  // Polls STATUS until RESULT_LEVEL reaches the level or the limit passes
  task automatic wait_results(int unsigned level, int unsigned limit, string what,
                              output bit ok);
    reg_data_t status;
    longint deadline;
    deadline = env.cycle_now() + longint'(limit);
    env.watchdog.expect_progress(what, limit + 1000);
    ok = 1'b0;
    forever begin
      env.master.read_ok(REG_STATUS, status);
      if (status[STATUS_RESULT_LEVEL_SHIFT+:4] >= 4'(level)) begin
        ok = 1'b1;
        return;
      end
      if (env.cycle_now() > deadline) begin
        nmt_tb_log::error($sformatf("%s: %0d results after %0d cycles, expected %0d", what,
                                    status[STATUS_RESULT_LEVEL_SHIFT+:4], limit, level));
        return;
      end
      env.cycles(8);
    end
  endtask

  // Reads one result and compares it with the oldest owed one. The effect
  // cycle comes from the result time, at the reset increment. A negative
  // level leaves the LEVEL field unchecked, for reads that race new results.
  task automatic pop_result(int level, longint earliest, string what,
                            output longint effect);
    reg_data_t result;
    reg_data_t result_time;
    reg_data_t want;
    expected_result_t expected;
    effect = -1;
    env.master.read_ok(REG_CMD_RESULT, result);
    if (owed.size() == 0) begin
      nmt_tb_log::check_eq(64'(result), 0, {what, ": CMD_RESULT with nothing owed"});
      return;
    end
    expected = owed[0];
    if (!result[RESULT_VALID]) begin
      nmt_tb_log::error($sformatf("%s: no result for command %0d", what, expected.seq));
      return;
    end
    void'(owed.pop_front());
    if (level < 0) result[RESULT_LEVEL_SHIFT+:4] = '0;
    want = '0;
    want[RESULT_VALID] = 1'b1;
    want[RESULT_LEVEL_SHIFT+:4] = 4'((level < 0) ? 0 : level);
    want[RESULT_SEQ_SHIFT+:8] = 8'(expected.seq);
    want[RESULT_STATUS_SHIFT+:4] = expected.status;
    want[3:0] = expected.opcode;
    nmt_tb_log::check_eq(64'(result), 64'(want), $sformatf(
                         "%s: CMD_RESULT of command %0d", what, expected.seq));
    env.master.read_ok(REG_CMD_RESULT_TIME, result_time);
    effect = cycle_of_time(longint'(result_time));
    nmt_tb_log::check(effect >= 0, $sformatf("%s: result time %0d ns is no cycle's time", what,
                                             result_time));
    if (effect < 0) return;
    nmt_tb_log::check(effect >= expected.accepted + longint'(N_VIS) && effect >= earliest,
                      $sformatf("%s: command %0d accepted in cycle %0d took effect in cycle %0d",
                                what, expected.seq, expected.accepted, effect));
    nmt_tb_log::check(effect > last_effect, $sformatf(
                      "%s: command %0d took effect in cycle %0d, not after %0d", what,
                      expected.seq, effect, last_effect));
    last_effect = effect;
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  // Queue fill during the walk, where no command starts, then the results.
  // A walk that is over before the queue is full leaves the first part
  // unexercised.
  task automatic queue_during_walk(output bit executed);
    reg_data_t value;
    longint low;
    longint high;
    longint accepted;
    longint effect;
    bit overflowed;

    env.reset(env.rng.range(1, 16));
    restart();
    check_status(0, 0, 1'b0, "after reset");
    env.master.read_check(REG_CMD_RESULT, 32'h0, '1, "CMD_RESULT with the queue empty");
    for (int i = 0; i < CMD_ARG_WORDS; i++) env.master.write_ok(cmd_arg(i), env.rng.word());
    for (int k = 0; k < CMD_QUEUE_DEPTH; k++) doorbell(pick_opcode(), accepted);
    env.master.read_ok(REG_STATUS, value);
    overflowed = 1'b0;
    if (value[STATUS_WALK_DONE]) begin
      nmt_tb_log::info("NOTE: walk over before the queue was full, queueing during the walk not exercised");
    end else begin
      check_status(CMD_QUEUE_DEPTH, 0, 1'b1, "queue full during the walk");
      doorbell_refused('1, RESP_DOORBELL_FULL, "doorbell with the queue full");
      overflowed = 1'b1;
      env.master.read_check(REG_ERR_STATUS, 1 << ERR_CMD_OVERFLOW, '1, "overflow error");
    end

    poll_walk(low, high);
    wait_results(CMD_QUEUE_DEPTH, N_VIS + CMD_QUEUE_DEPTH * 256, "results of the first commands",
                 executed);
    if (!executed) return;
    check_status(0, CMD_QUEUE_DEPTH, 1'b0, "all results posted");
    for (int k = 0; k < CMD_QUEUE_DEPTH; k++)
      pop_result(CMD_QUEUE_DEPTH - k, low + 1 + longint'(N_VIS), "first commands", effect);
    env.master.read_check(REG_CMD_RESULT, 32'h0, '1, "CMD_RESULT after the last result");
    check_status(0, 0, 1'b0, "results read");
    env.master.read_check(REG_ERR_STATUS, (reg_data_t'(overflowed) << ERR_CMD_OVERFLOW) |
                          (reg_data_t'(refused != 0) << ERR_CMD_REFUSED), '1,
                          "errors after the results");
    env.master.read_check(REG_CNT_REFUSED, refused, '1, "CNT_REFUSED");
  endtask

  // With the queue idle, a command takes effect exactly N_VIS cycles after
  // its doorbell
  task automatic idle_queue_timing();
    longint accepted;
    longint effect;
    bit ok;
    for (int k = 0; k < 4; k++) begin
      doorbell(pick_opcode(), accepted);
      wait_results(1, N_VIS + 256, "result of a single command", ok);
      if (!ok) return;
      pop_result(1, accepted + longint'(N_VIS), "single command", effect);
      nmt_tb_log::check_cycle(effect, accepted + longint'(N_VIS), $sformatf(
                              "effect of command %0d on an idle queue", next_seq - 1));
      env.cycles(env.rng.below(20));
    end
  endtask

  // A full result queue holds commands back
  task automatic full_result_queue();
    longint accepted;
    longint effect;
    int unsigned count;
    bit ok;
    for (int k = 0; k < RESULT_QUEUE_DEPTH; k++) doorbell(pick_opcode(), accepted);
    wait_results(RESULT_QUEUE_DEPTH, N_VIS + RESULT_QUEUE_DEPTH * 256, "result queue fill", ok);
    if (!ok) return;
    for (int k = 0; k < CMD_QUEUE_DEPTH; k++) doorbell(pick_opcode(), accepted);
    env.cycles(N_VIS + 300);
    check_status(CMD_QUEUE_DEPTH, RESULT_QUEUE_DEPTH, 1'b1, "both queues full");
    doorbell_refused('1, RESP_DOORBELL_FULL, "doorbell with both queues full");
    count = RESULT_QUEUE_DEPTH + CMD_QUEUE_DEPTH;
    for (int k = 0; k < count; k++) begin
      wait_results(1, N_VIS + 512, "results draining", ok);
      if (!ok) return;
      pop_result((k < CMD_QUEUE_DEPTH) ? -1 : int'(count - k), 0, "draining", effect);
    end
    check_status(0, 0, 1'b0, "drained");
  endtask

  // Reset empties both queues and restarts the numbers, and the doorbell
  // acts on the strobe of byte 0 alone
  task automatic reset_and_strobes();
    longint accepted;
    for (int k = 0; k < 3; k++) doorbell(pick_opcode(), accepted);
    env.reset(env.rng.range(1, 16));
    restart();
    check_status(0, 0, 1'b0, "after a reset with commands queued");
    env.master.read_check(REG_CMD_RESULT, 32'h0, '1, "CMD_RESULT after the reset");
    env.master.read_check(REG_ERR_STATUS, 32'h0, '1, "errors after the reset");
    doorbell_refused(4'b1110, AXI_RESP_OKAY, "doorbell without byte 0");
    check_next_seq("after a doorbell without byte 0");
    doorbell_strobed(4'b0001, pick_opcode(), accepted);
    check_next_seq("after a doorbell with byte 0 alone");
  endtask

  virtual task body();
    bit executed;
    queue_during_walk(executed);
    if (executed) begin
      idle_queue_timing();
      full_result_queue();
    end else begin
      nmt_tb_log::error("no command result posted, the timing and result-queue parts not run");
    end
    reset_and_strobes();
  endtask

endclass
