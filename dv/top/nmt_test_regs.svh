// ============================================================================
// nmt_test_regs.svh : register map, access types, responses and interrupt
// ============================================================================
class nmt_test_regs extends nmt_test_base;

  reg_desc_t regs[$];

  function new(nmt_tb_env env);
    super.new(env, "regs");
    reg_map(regs);
  endfunction

  function reg_data_t strobe_mask(logic [AXI_DATA_W/8-1:0] strb);
    reg_data_t mask;
    for (int b = 0; b < AXI_DATA_W / 8; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  task automatic write_expect(reg_addr_t addr, reg_data_t data, logic [AXI_DATA_W/8-1:0] strb,
                              logic [1:0] resp, string what, output axil_result_t result);
    env.master.write(addr, data, strb, result);
    nmt_tb_log::check(result.done, {what, ": write did not complete"});
    if (result.done)
      nmt_tb_log::check_eq(64'(result.resp), 64'(resp), {what, ": write response"});
  endtask

  task automatic read_expect(reg_addr_t addr, reg_data_t expected, reg_data_t mask,
                             logic [1:0] resp, string what);
    axil_result_t result;
    env.master.read(addr, result);
    nmt_tb_log::check(result.done, {what, ": read did not complete"});
    if (result.done) begin
      nmt_tb_log::check_eq(64'(result.resp), 64'(resp), {what, ": read response"});
      nmt_tb_log::check_eq(64'(result.data & mask), 64'(expected & mask), {what, ": read data"});
    end
  endtask

  // irq in every cycle of [first, last], given as cycle numbers
  function void check_irq(longint first, longint last, bit expected, string what);
    for (longint n = first; n <= last; n++)
      if (env.irq_at(longint'(env.cycle0_edge) + n) != expected) begin
        nmt_tb_log::error($sformatf("%s: irq %0d in cycle %0d, expected %0d", what,
                                    !expected, n, expected));
        return;
      end
    nmt_tb_log::check(1'b1, what);
  endfunction

  // --------------------------------------------------------------------------
  // Map, aliases and unmapped addresses
  // --------------------------------------------------------------------------
  task automatic check_aliases();
    axil_result_t result;
    reg_data_t value;
    for (int low = 1; low < 4; low++) begin
      read_expect(REG_ID | reg_addr_t'(low), ID_VALUE, '1, AXI_RESP_OKAY, $sformatf(
                  "ID at offset %0d", low));
      read_expect(REG_BUILD | reg_addr_t'(low), BUILD_VALUE, '1, AXI_RESP_OKAY, $sformatf(
                  "BUILD at offset %0d", low));
      value = env.rng.word();
      write_expect(cmd_arg(1) | reg_addr_t'(low), value, '1, AXI_RESP_OKAY, $sformatf(
                   "CMD_ARG1 at offset %0d", low), result);
      read_expect(cmd_arg(1), value, '1, AXI_RESP_OKAY, $sformatf(
                  "CMD_ARG1 written at offset %0d", low));
    end
    write_expect(cmd_arg(1), 32'h0, '1, AXI_RESP_OKAY, "CMD_ARG1 restored", result);
  endtask

  // Every word of the 4 KiB space that the map leaves out, with random low
  // address bits, data and strobes
  task automatic check_unmapped();
    axil_result_t write_result;
    axil_result_t read_result;
    reg_addr_t addr;
    int unsigned count = 0;
    env.watchdog.expect_progress("unmapped sweep", 5000);
    for (int word = 0; word < (1 << AXI_ADDR_W) / 4; word++) begin
      addr = reg_addr_t'(word * 4) | reg_addr_t'(env.rng.below(4));
      if (reg_mapped(addr, regs)) continue;
      count++;
      fork
        env.master.write(addr, env.rng.word(), 4'(env.rng.below(16)), write_result);
        env.master.read(addr, read_result);
      join
      nmt_tb_log::check(write_result.done && write_result.resp == AXI_RESP_SLVERR, $sformatf(
                        "write to unmapped 0x%03h: done %0d, response %0d", addr,
                        write_result.done, write_result.resp));
      nmt_tb_log::check(read_result.done && read_result.resp == AXI_RESP_SLVERR, $sformatf(
                        "read of unmapped 0x%03h: done %0d, response %0d", addr,
                        read_result.done, read_result.resp));
      nmt_tb_log::check(read_result.data == '0, $sformatf(
                        "read of unmapped 0x%03h: data 0x%08h, expected zero", addr,
                        read_result.data));
    end
    nmt_tb_log::info($sformatf("%0d unmapped words checked", count));
  endtask

  // --------------------------------------------------------------------------
  // Access types
  // --------------------------------------------------------------------------
  task automatic check_writes();
    axil_result_t result;
    reg_data_t current;
    reg_data_t data;
    reg_data_t merged;
    logic [AXI_DATA_W/8-1:0] strb;

    foreach (regs[i]) begin
      current = regs[i].reset;
      case (regs[i].access)
        ACCESS_RW: begin
          for (int k = 0; k < 6; k++) begin
            // The time increment must stay at 1 ns or more
            do begin
              data   = env.rng.word();
              strb   = (k == 0) ? 4'hF : 4'(env.rng.below(16));
              merged = (current & ~(strobe_mask(strb) & regs[i].writable)) |
                       (data & strobe_mask(strb) & regs[i].writable);
            end while (regs[i].addr == REG_TIME_INC && merged < 32'h0001_0000);
            write_expect(regs[i].addr, data, strb, AXI_RESP_OKAY, $sformatf(
                         "%s write 0x%08h strobes %04b", regs[i].name, data, strb), result);
            current = merged;
            read_expect(regs[i].addr, current, ~regs[i].live, AXI_RESP_OKAY, $sformatf(
                        "%s after write 0x%08h strobes %04b", regs[i].name, data, strb));
          end
        end
        ACCESS_RO, ACCESS_POP: begin
          data = env.rng.word();
          write_expect(regs[i].addr, data, '1, RESP_RO_WRITE, $sformatf(
                       "%s write 0x%08h", regs[i].name, data), result);
          read_expect(regs[i].addr, current, ~regs[i].live, AXI_RESP_OKAY, $sformatf(
                      "%s after a write", regs[i].name));
        end
        ACCESS_W1C: begin
          data = env.rng.word();
          write_expect(regs[i].addr, data, 4'(env.rng.below(16)), AXI_RESP_OKAY, $sformatf(
                       "%s write 0x%08h with nothing set", regs[i].name, data), result);
          read_expect(regs[i].addr, current, ~regs[i].live, AXI_RESP_OKAY, $sformatf(
                      "%s after a write", regs[i].name));
        end
        ACCESS_WO: begin
          read_expect(regs[i].addr, 32'h0, '1, AXI_RESP_OKAY, $sformatf(
                      "%s read", regs[i].name));
        end
        default: ;
      endcase
    end
  endtask

  // A read and a write of one register offered together. The read returns
  // the new value exactly when the cycle it returns, the one after its
  // address transfer, is the write's effect cycle or later.
  task automatic check_read_meets_write();
    axil_result_t write_result;
    axil_result_t read_result;
    reg_data_t old_value;
    reg_data_t new_value;
    longint read_cycle;
    longint effect_cycle;

    old_value = env.rng.word();
    env.master.write_ok(cmd_arg(2), old_value);
    for (int k = 0; k < 16; k++) begin
      new_value = env.rng.word();
      fork
        env.master.write(cmd_arg(2), new_value, '1, write_result, AXIL_ORDER_TOGETHER);
        begin
          env.cycles(env.rng.below(4));
          env.master.read(cmd_arg(2), read_result);
        end
      join
      if (write_result.done && read_result.done) begin
        read_cycle   = env.cycle_of(read_result.addr_edge) + 1;
        effect_cycle = env.cycle_of(write_result.rise_edge);
        nmt_tb_log::check_eq(64'(read_result.data),
                             64'((read_cycle >= effect_cycle) ? new_value : old_value),
                             $sformatf("read of cycle %0d around a write taking effect in %0d",
                                       read_cycle, effect_cycle));
      end
      old_value = new_value;
    end
  endtask

  // --------------------------------------------------------------------------
  // Pause as seen
  // --------------------------------------------------------------------------
  // CLASS_STATUS.XOFF shows the pause as the root sees it: a change during
  // cycle c is seen from cycle c + N_XOFF. The driver never changes xoff on a
  // clock edge, so the capture window does not arise.
  task automatic check_pause_seen();
    localparam longint N_XOFF = 3;
    axil_result_t result;
    class_id_t cls;
    bit value;
    longint change_cycle;
    longint read_cycle;
    int unsigned saved_percent;

    saved_percent = env.master.rready_percent;
    env.master.rready_percent = 100;
    for (int k = 0; k < 8; k++) begin
      cls   = class_id_t'(env.rng.below(CLASSES));
      value = !env.sys.xoff[cls];
      env.pause.set(cls, value);
      change_cycle = env.cycle_of(tb_cycle() + 1);
      for (int r = 0; r < 4; r++) begin
        env.master.read(class_reg(32'(cls), CLASS_STATUS), result);
        read_cycle = env.cycle_of(result.addr_edge) + 1;
        nmt_tb_log::check_eq(64'(result.data[0]),
                             64'((read_cycle >= change_cycle + N_XOFF) ? value : !value),
                             $sformatf("CLASS_STATUS[%0d].XOFF in cycle %0d, xoff set to %0d in %0d",
                                       cls, read_cycle, value, change_cycle));
      end
    end
    for (int c = 0; c < CLASSES; c++) if (env.sys.xoff[c]) env.pause.set(class_id_t'(c), 1'b0);
    env.cycles(8);
    env.master.rready_percent = saved_percent;
  endtask

  // --------------------------------------------------------------------------
  // Error status and interrupt
  // --------------------------------------------------------------------------
  // irq is registered from the error bits and enables of the cycle before,
  // and an error bit is set in the cycle after its error.
  //
  // With no result read, at most 8 commands can be owed results and 8 more
  // wait in the queue, so a doorbell among the first 17 must find the queue
  // full and raise ERR_CMD_OVERFLOW. From an empty queue the first 8 never
  // can.
  task automatic overflow(string what, int unsigned first_possible, output longint set_cycle);
    axil_result_t result;
    reg_data_t errors;
    set_cycle = -1;
    for (int k = 0; k <= CMD_QUEUE_DEPTH + RESULT_QUEUE_DEPTH; k++) begin
      env.master.write(REG_CMD_DOORBELL, 32'(CMD_NOP), '1, result);
      env.master.read_ok(REG_ERR_STATUS, errors);
      if (errors[ERR_CMD_OVERFLOW]) begin
        nmt_tb_log::check(k >= first_possible, $sformatf(
                          "%s: doorbell %0d overflowed a queue of %0d", what, k, CMD_QUEUE_DEPTH));
        nmt_tb_log::check(result.done && result.resp == RESP_DOORBELL_FULL, $sformatf(
                          "%s: overflowing doorbell done %0d, response %0d, expected %0d", what,
                          result.done, result.resp, RESP_DOORBELL_FULL));
        set_cycle = env.cycle_of(result.rise_edge);
        return;
      end
      nmt_tb_log::check(result.done && result.resp == AXI_RESP_OKAY, $sformatf(
                        "%s: doorbell %0d done %0d, response %0d", what, k, result.done,
                        result.resp));
    end
    nmt_tb_log::error($sformatf("%s: no overflow in %0d doorbells", what,
                                CMD_QUEUE_DEPTH + RESULT_QUEUE_DEPTH + 1));
  endtask

  task automatic check_error_and_irq();
    axil_result_t result;
    longint set_cycle;
    longint enable_cycle;
    longint clear_cycle;
    localparam reg_data_t OVERFLOW = 1 << ERR_CMD_OVERFLOW;

    env.reset(env.rng.range(1, 16));
    overflow("first overflow", CMD_QUEUE_DEPTH, set_cycle);
    if (set_cycle < 0) return;
    read_expect(REG_ERR_STATUS, OVERFLOW, '1, AXI_RESP_OKAY, "ERR_STATUS after the overflow");

    // Enables of the other bits keep irq low
    write_expect(REG_IRQ_ENABLE, ERR_ALL & ~OVERFLOW, '1, AXI_RESP_OKAY,
                 "IRQ_ENABLE without the overflow bit", result);
    env.cycles(4);
    check_irq(0, env.cycle_now(), 1'b0, "irq with the set bit not enabled");

    write_expect(REG_IRQ_ENABLE, OVERFLOW, '1, AXI_RESP_OKAY, "IRQ_ENABLE of the overflow bit",
                 result);
    enable_cycle = env.cycle_of(result.rise_edge);
    env.cycles(4);
    check_irq(set_cycle, enable_cycle, 1'b0, "irq up to the cycle its enable is written");
    check_irq(enable_cycle + 1, env.cycle_now(), 1'b1, "irq from the cycle after its enable");

    // Writes that must not clear the bit
    write_expect(REG_ERR_STATUS, '1, 4'b1110, AXI_RESP_OKAY, "ERR_STATUS ones, byte 0 off",
                 result);
    write_expect(REG_ERR_STATUS, 32'h0, '1, AXI_RESP_OKAY, "ERR_STATUS zeros", result);
    write_expect(REG_ERR_STATUS, ~OVERFLOW, '1, AXI_RESP_OKAY, "ERR_STATUS other ones", result);
    read_expect(REG_ERR_STATUS, OVERFLOW, '1, AXI_RESP_OKAY, "ERR_STATUS after non-clearing writes");
    check_irq(enable_cycle + 1, env.cycle_now(), 1'b1, "irq through non-clearing writes");

    // Clear with byte 0 alone
    write_expect(REG_ERR_STATUS, OVERFLOW, 4'b0001, AXI_RESP_OKAY, "ERR_STATUS clear", result);
    clear_cycle = env.cycle_of(result.rise_edge);
    env.cycles(4);
    check_irq(enable_cycle + 1, clear_cycle, 1'b1, "irq up to the clear");
    check_irq(clear_cycle + 1, env.cycle_now(), 1'b0, "irq after the clear");
    read_expect(REG_ERR_STATUS, 32'h0, '1, AXI_RESP_OKAY, "ERR_STATUS after the clear");

    // A second overflow sets the bit in the cycle after, and irq follows one
    // cycle later
    overflow("second overflow", 0, set_cycle);
    env.cycles(4);
    check_irq(clear_cycle + 1, set_cycle + 1, 1'b0, "irq until the second overflow is set");
    check_irq(set_cycle + 2, env.cycle_now(), 1'b1, "irq after a second overflow");
    read_expect(REG_ERR_STATUS, OVERFLOW, '1, AXI_RESP_OKAY, "ERR_STATUS after a second overflow");
    write_expect(REG_IRQ_ENABLE, 32'h0, '1, AXI_RESP_OKAY, "IRQ_ENABLE off", result);
    enable_cycle = env.cycle_of(result.rise_edge);
    env.cycles(4);
    check_irq(enable_cycle + 1, env.cycle_now(), 1'b0, "irq after its enable is cleared");
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  virtual task body();
    longint low;
    longint high;

    env.reset(env.rng.range(1, 16));
    check_reset_values("during the walk");
    poll_walk(low, high);
    check_reset_values("after the walk");
    check_aliases();
    check_unmapped();
    check_reset_values("after the unmapped sweep");
    check_writes();
    check_read_meets_write();
    check_pause_seen();
    check_error_and_irq();
  endtask

endclass
