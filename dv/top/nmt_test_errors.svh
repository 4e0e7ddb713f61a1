// ============================================================================
// nmt_test_errors.svh : error bits, write-one-to-clear and the interrupt
// ============================================================================
class nmt_test_errors extends nmt_cmd_test_base;

  int unsigned tenant;
  int unsigned flow_idle;
  int unsigned flow_free;

  // Cycles from the call of raw_write to the rise of BVALID on an idle port
  longint write_latency = -1;

  function new(nmt_tb_env env);
    super.new(env, "errors");
  endfunction

  // --------------------------------------------------------------------------
  // Causes
  // --------------------------------------------------------------------------
  // Each returns the cycle in which its error occurs: the visibility cycle
  // of an event or completion, the effect cycle of a command or of a
  // doorbell write.
  task automatic bad_event(int unsigned flow, int unsigned len, logic [EVT_FLAGS_W-1:0] flags,
                           output longint occurs, input string what);
    int unsigned prior;
    prior = env.qm.accepted;
    env.qm.inject(flow, len, flags);
    wait_accepted(prior + 1, what);
    occurs = env.cycle_of(env.qm.log[$].cycle) + longint'(N_VIS);
    expected_dropped++;
  endtask

  task automatic cause(int bit_index, output longint occurs);
    int unsigned prior;
    axil_result_t result;
    case (bit_index)
      ERR_EVT_FLOW: bad_event(flow_free, 1000, 2'b00, occurs, "event of a free flow");
      ERR_EVT_LEN: bad_event(flow_idle, LEN_MIN - 1, 2'b00, occurs, "event of length 63");
      ERR_EVT_UNEXPECTED: bad_event(flow_idle, 1000, 2'b10, occurs, "EMPTY without POST_GRANT");
      ERR_CPL_UNDERFLOW: begin
        prior = env.dma.log.size();
        env.dma.inject(env.rng.below(CLASSES), env.rng.range(1, 9216));
        while (env.dma.log.size() == prior) @(env.sys.cb);
        occurs = env.cycle_of(env.dma.log[$].due) + longint'(N_VIS);
      end
      ERR_CMD_REFUSED: begin
        command(cmd_op_e'(10 + env.rng.below(6)), words(), CMD_ERR_OPCODE, "undefined opcode");
        collect();
        occurs = last_effect;
      end
      ERR_CMD_OVERFLOW: begin
        fill_command_queue();
        raw_write(REG_CMD_DOORBELL, 32'(CMD_NOP), '1, 0, 0, 0, result, 1'b0);
        nmt_tb_log::check(result.done && result.resp == AXI_RESP_OKAY,
                          "doorbell with the queue full: OKAY");
        occurs = env.cycle_of(result.rise_edge);
        collect();
      end
      default: nmt_tb_log::error($sformatf("no cause for error bit %0d", bit_index));
    endcase
  endtask

  // Eight commands post their results and eight more wait behind them, so
  // that the command queue is full
  task automatic fill_command_queue();
    reg_data_t status;
    longint deadline;
    for (int k = 0; k < RESULT_QUEUE_DEPTH; k++)
      issue(CMD_NOP, words(), CMD_OK, "result queue fill");
    deadline = env.cycle_now() + 4000;
    do begin
      env.master.read_ok(REG_STATUS, status);
    end while (32'(status[STATUS_RESULT_LEVEL_SHIFT+:4]) != RESULT_QUEUE_DEPTH &&
               env.cycle_now() < deadline);
    for (int k = 0; k < CMD_QUEUE_DEPTH; k++) begin
      env.master.write_ok(REG_CMD_DOORBELL, 32'(CMD_NOP));
      owed.push_back('{opcode: CMD_NOP, status: CMD_OK, what: "command queue fill"});
    end
    env.master.read_ok(REG_STATUS, status);
    nmt_tb_log::check_eq(64'(status[STATUS_CMD_LEVEL_SHIFT+:4]), 64'(CMD_QUEUE_DEPTH),
                         "CMD_LEVEL with both queues full");
  endtask

  // --------------------------------------------------------------------------
  // One error bit
  // --------------------------------------------------------------------------
  // Enabled alone: irq rises two cycles after the error. Clears without
  // byte 0 or with zero leave the bit. Masking and unmasking move irq one
  // cycle after the write, and the clear lowers it one cycle after.
  task automatic one_bit(int bit_index);
    string what;
    reg_data_t mask;
    reg_data_t value;
    longint occurs;
    longint effect;
    what = $sformatf("error bit %0d", bit_index);
    mask = reg_data_t'(1) << bit_index;

    write_at(REG_IRQ_ENABLE, mask, '1, effect, what);
    env.cycles(4);
    nmt_tb_log::check(!irq_in(effect + 1), {what, ": irq low with no error"});

    cause(bit_index, occurs);
    env.until_cycle(occurs + 64);
    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value), 64'(mask), {what, ": ERR_STATUS"});
    check_irq_edge(occurs + 2, 1'b1, {what, ": irq rise"});

    // Writes that must not clear
    write_at(REG_ERR_STATUS, 32'h0, '1, effect, what);
    write_at(REG_ERR_STATUS, mask, 4'b1110, effect, what);
    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value), 64'(mask), {what, ": ERR_STATUS after writes of zero"});
    nmt_tb_log::check(irq_in(env.cycle_now()), {what, ": irq still high"});

    // Mask and unmask
    write_at(REG_IRQ_ENABLE, 32'h0, '1, effect, what);
    env.cycles(3);
    check_irq_edge(effect + 1, 1'b0, {what, ": irq fall on masking"});
    write_at(REG_IRQ_ENABLE, mask, '1, effect, what);
    env.cycles(3);
    check_irq_edge(effect + 1, 1'b1, {what, ": irq rise on unmasking"});

    // Clear
    write_at(REG_ERR_STATUS, mask, 4'b0001, effect, what);
    env.cycles(3);
    check_irq_edge(effect + 1, 1'b0, {what, ": irq fall on the clear"});
    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value), 64'(0), {what, ": ERR_STATUS after the clear"});

    // Masked error: the bit sets, irq stays low
    write_at(REG_IRQ_ENABLE, ERR_ALL & ~mask, '1, effect, what);
    cause(bit_index, occurs);
    env.until_cycle(occurs + 8);
    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value), 64'(mask), {what, ": ERR_STATUS while masked"});
    for (longint c = occurs - 2; c <= env.cycle_now(); c++)
      nmt_tb_log::check(!irq_in(c), $sformatf("%s: irq high in cycle %0d while masked", what, c));
    write_at(REG_ERR_STATUS, ERR_ALL, '1, effect, what);
  endtask

  // --------------------------------------------------------------------------
  // Clear in the cycle of an error
  // --------------------------------------------------------------------------
  // A second completion underflow meets the clear of the first one's bit.
  // The write is started so that BVALID rises in the error's cycle, from the
  // latency of the write before it.
  task automatic clear_meets_error();
    axil_result_t result;
    longint occurs;
    longint start;
    longint effect;
    reg_data_t value;
    reg_data_t mask;
    bit met = 1'b0;
    mask = reg_data_t'(1) << ERR_CPL_UNDERFLOW;
    for (int attempt = 0; attempt < 6 && !met; attempt++) begin
      cause(ERR_CPL_UNDERFLOW, occurs);
      env.until_cycle(occurs + 8);

      // Measure the latency, then aim the clear at the next error
      start = env.cycle_now() + 1;
      raw_write(REG_ERR_STATUS, 32'h0, '1, 0, 0, 0, result);
      write_latency = env.cycle_of(result.rise_edge) - start;
      cause(ERR_CPL_UNDERFLOW, occurs);
      if (occurs - write_latency - 1 <= env.cycle_now()) continue;
      env.until_cycle(occurs - write_latency);
      raw_write(REG_ERR_STATUS, mask, 4'b0001, 0, 0, 0, result);
      effect = env.cycle_of(result.rise_edge);
      if (effect != occurs) begin
        nmt_tb_log::info($sformatf("clear took effect in cycle %0d, error in %0d, retrying",
                                   effect, occurs));
        env.until_cycle(occurs + 8);
        write_at(REG_ERR_STATUS, ERR_ALL, '1, effect, "clear before a retry");
        continue;
      end
      met = 1'b1;
      env.cycles(4);
      env.master.read_ok(REG_ERR_STATUS, value);
      nmt_tb_log::check_eq(64'(value), 64'(mask), "bit set by an error in the cycle of its clear");
      nmt_tb_log::info($sformatf("clear and error both in cycle %0d", occurs));
    end
    nmt_tb_log::check(met, "no clear could be placed in the cycle of an error");
    write_at(REG_ERR_STATUS, ERR_ALL, '1, effect, "clear after the same-cycle case");
  endtask

  // --------------------------------------------------------------------------
  // Several bits
  // --------------------------------------------------------------------------
  task automatic two_bits();
    longint first;
    longint second;
    longint effect;
    reg_data_t value;
    write_at(REG_IRQ_ENABLE, 32'hFF, '1, effect, "all enables");
    env.master.read_ok(REG_IRQ_ENABLE, value);
    nmt_tb_log::check_eq(64'(value), 64'(ERR_ALL), "IRQ_ENABLE bit 7 reserved");
    cause(ERR_EVT_FLOW, first);
    cause(ERR_CPL_UNDERFLOW, second);
    env.until_cycle(((first > second) ? first : second) + 64);
    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value), 64'((1 << ERR_EVT_FLOW) | (1 << ERR_CPL_UNDERFLOW)),
                         "two error bits");
    check_irq_edge(((first < second) ? first : second) + 2, 1'b1, "irq rise on the first error");
    write_at(REG_ERR_STATUS, 1 << ERR_EVT_FLOW, '1, effect, "clear of one bit");
    env.cycles(4);
    nmt_tb_log::check(irq_in(effect + 1) && irq_in(effect + 2), "irq held by the other bit");
    write_at(REG_ERR_STATUS, 32'hFF, '1, effect, "clear of every bit");
    env.cycles(3);
    check_irq_edge(effect + 1, 1'b0, "irq fall on the last clear");
    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value), 64'(0), "ERR_STATUS after clearing every bit");
  endtask

  // --------------------------------------------------------------------------
  // Starvation bit
  // --------------------------------------------------------------------------
  // Class 1 waits behind a class 0 flood past a short age limit. The bit
  // and irq follow the class alarm.
  task automatic starvation_bit(int unsigned first_tenant, int unsigned first_flow);
    int unsigned victim;
    longint accepted;
    longint due;
    longint clear_seen;
    longint set_seen;
    longint effect;
    reg_data_t value;
    localparam int unsigned LIMIT = 700;

    victim = first_flow + FLOOD_FLOWS;
    setup_flood(first_tenant, first_flow);
    setup_tenant(first_tenant + FLOOD_TENANTS, 1, INV_WEIGHT_ONE, '{victim}, '{INV_WEIGHT_ONE});
    collect();
    env.master.write_ok(class_reg(1, CLASS_AGE), LIMIT);
    write_at(REG_IRQ_ENABLE, 1 << ERR_STARVATION, '1, effect, "starvation enable");
    start_flood();
    enable(1'b1);
    while (grants_seen() == 0) @(env.sys.cb);
    backlog_one(victim, accepted, "victim of the flood");
    due = accepted + longint'(N_VIS) + longint'(LIMIT);
    env.until_cycle(due - 40);
    watch_alarm(1, due + 200, clear_seen, set_seen);
    nmt_tb_log::check(class_grants(1) == 0, "class 1 not served before its alarm");
    nmt_tb_log::check(set_seen >= 0, "class 1 alarm rose");
    nmt_tb_log::check(clear_seen < due && due <= set_seen, $sformatf(
                      "alarm due in cycle %0d, read clear in %0d and set in %0d", due, clear_seen,
                      set_seen));
    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value), 64'(1 << ERR_STARVATION), "ERR_STATUS after the alarm");
    nmt_tb_log::check(irq_in(env.cycle_now()), "irq high after the alarm");
    for (longint c = clear_seen - 8; c <= clear_seen; c++)
      nmt_tb_log::check(!irq_in(c), $sformatf("irq high in cycle %0d before the alarm", c));

    stop_flood();
    drain(40_000, "flood and victim");
    write_at(class_reg(1, CLASS_STATUS), 32'h2, '1, effect, "alarm clear");
    write_at(REG_ERR_STATUS, 1 << ERR_STARVATION, '1, effect, "starvation clear");
    env.cycles(3);
    check_irq_edge(effect + 1, 1'b0, "irq fall on the starvation clear");
    env.master.write_ok(class_reg(1, CLASS_AGE), 32'h0);
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  virtual task body();
    int unsigned bits[$];
    reg_data_t value;
    longint effect;

    bring_up();
    tenant    = env.rng.below(TENANTS - FLOOD_TENANTS - 2);
    flow_idle = env.rng.below((FLOWS - FLOOD_FLOWS - 16) / 16) * 16;
    flow_free = flow_idle + 1;
    setup_tenant(tenant, 3, INV_WEIGHT_ONE, '{flow_idle}, '{INV_WEIGHT_ONE});
    collect();

    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value), 64'(0), "ERR_STATUS after the walk");
    nmt_tb_log::check(!irq_in(env.cycle_now()), "irq low after the walk");
    write_at(REG_ERR_STATUS, 32'hFF, '1, effect, "clear of nothing");
    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value), 64'(0), "ERR_STATUS bit 7 reserved");

    bits = '{ERR_EVT_FLOW, ERR_EVT_LEN, ERR_EVT_UNEXPECTED, ERR_CPL_UNDERFLOW, ERR_CMD_REFUSED,
             ERR_CMD_OVERFLOW};
    bits.shuffle();
    foreach (bits[i]) one_bit(bits[i]);
    two_bits();
    clear_meets_error();
    starvation_bit(tenant + 1, flow_idle + 2);

    read_counter(REG_CNT_REFUSED, commands_refused, "CNT_REFUSED");
    write_at(REG_IRQ_ENABLE, 32'h0, '1, effect, "interrupts off");

    // The refused-command bit was cleared above, so the closing checks
    // expect no error bit
    refused_commands = 0;
    close_checks(1'b1);
  endtask

endclass
