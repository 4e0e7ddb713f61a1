// ============================================================================
// nmt_test_base.svh : common base of the top-level tests
// ============================================================================
class nmt_test_base;

  nmt_tb_env env;
  string     name;

  // Walk limit of the specification, plus the cycles a status poll may lag
  localparam int unsigned WALK_LIMIT = FLOWS + 4096;

  // A read offered in cycle 0 is taken in cycle 1 and returns cycle 2
  localparam longint FIRST_READ_CYCLE = 2;

  function new(nmt_tb_env env, string name);
    this.env  = env;
    this.name = name;
  endfunction

  virtual task body();
    nmt_tb_log::abort($sformatf("test %s has no body", name));
  endtask

  // --------------------------------------------------------------------------
  // Register reset values
  // --------------------------------------------------------------------------
  // Bits that change on their own are left out, and so is one register the
  // caller has written since the reset.
  // A completion accepted after the reset finds no bytes in flight, so its
  // underflow error may already be set when ERR_STATUS is read.
  task automatic check_reset_values(string when, reg_addr_t written = REG_ID);
    reg_desc_t regs[$];
    reg_data_t ignore;
    reg_map(regs);
    foreach (regs[i])
      if (regs[i].addr != written || written == REG_ID) begin
        ignore = regs[i].live;
        if (regs[i].addr == REG_ERR_STATUS && env.dma.completions_sent != 0)
          ignore |= reg_data_t'(1) << 3;
        // Events held across the reset name flows that are free again, so
        // they are taken at the walk end and dropped with ERR_EVT_FLOW
        if (regs[i].addr == REG_ERR_STATUS && env.qm.accepted != 0)
          ignore |= reg_data_t'(1) << ERR_EVT_FLOW;
        if (regs[i].addr == REG_CNT_DROPPED && env.qm.accepted != 0) ignore = '1;
        env.master.read_check(regs[i].addr, regs[i].reset, ~ignore, $sformatf(
                              "%s: reset value of %s", when, regs[i].name));
      end
  endtask

  // --------------------------------------------------------------------------
  // Time base
  // --------------------------------------------------------------------------
  // TIME_LO returns the low word of the cycle after its address transfer and
  // latches the rest of the same value for TIME_MID and TIME_HI.
  task automatic read_time(output logic [TIME_W-1:0] value, output longint value_cycle);
    axil_result_t result;
    value       = '0;
    value_cycle = -1;
    env.master.read(REG_TIME_LO, result);
    if (!result.done || result.resp != AXI_RESP_OKAY) begin
      nmt_tb_log::error("TIME_LO read failed");
      return;
    end
    value[31:0] = result.data;
    value_cycle = env.cycle_of(result.addr_edge) + 1;
    env.master.read(REG_TIME_MID, result);
    value[63:32] = result.data;
    env.master.read(REG_TIME_HI, result);
    value[79:64] = result.data[15:0];
    nmt_tb_log::check_eq(64'(result.data[31:16]), 0, "TIME_HI reserved bits");
  endtask

  // Cycle whose time base, at the reset increment throughout, has the given
  // whole ns. Returns -1 when no cycle has it, as ns values are skipped.
  function longint cycle_of_time(longint unsigned whole_ns);
    longint unsigned scaled;
    longint n;
    scaled = whole_ns << TIME_FRAC_W;
    n = longint'((scaled + 64'(TIME_INC_RESET) - 1) / 64'(TIME_INC_RESET)) + 1;
    if (((longint'(n - 1) * longint'(TIME_INC_RESET)) >> TIME_FRAC_W) == longint'(whole_ns))
      return n;
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // Status and the initialization walk
  // --------------------------------------------------------------------------
  // A read returns the register of the cycle after its address transfer, so
  // the value belongs to that cycle.
  task automatic read_status(output logic [AXI_DATA_W-1:0] value, output longint value_cycle);
    axil_result_t result;
    env.master.read(REG_STATUS, result);
    nmt_tb_log::check(result.done && result.resp == AXI_RESP_OKAY, $sformatf(
                      "status read: done %0d, response %0d", result.done, result.resp));
    value       = result.data;
    value_cycle = env.cycle_of(result.addr_edge) + 1;
  endtask

  // Reads the status back to back until the walk-done bit is set. The walk
  // ended in a cycle W with low < W <= high.
  task automatic poll_walk(output longint low, output longint high);
    logic [AXI_DATA_W-1:0] value;
    longint at;
    int unsigned saved_percent;

    saved_percent = env.master.rready_percent;
    env.master.rready_percent = 100;
    env.watchdog.expect_progress("status poll during the walk", 1000);
    low  = 0;
    high = -1;
    forever begin
      read_status(value, at);
      if (value[STATUS_WALK_DONE]) begin
        high = at;
        break;
      end
      low = at;
      if (at > longint'(WALK_LIMIT) + 64) begin
        nmt_tb_log::error($sformatf("walk not done in cycle %0d, limit %0d", at, WALK_LIMIT));
        break;
      end
    end
    env.master.rready_percent = saved_percent;
    if (high >= 0)
      nmt_tb_log::check(low < longint'(WALK_LIMIT), $sformatf(
                        "walk still running in cycle %0d, limit %0d", low, WALK_LIMIT));
  endtask

  // Finds the exact walk end W by repeating the reset and probing one status
  // read per run, placed by bisection inside the bracket of poll_walk. This
  // relies on the walk length being the same after every reset without
  // traffic, which holds for any design whose control state is all reset.
  task automatic find_walk_end(int unsigned reset_cycles, output longint walk_end);
    longint low;
    longint high;
    longint probe;
    longint at;
    logic [AXI_DATA_W-1:0] value;

    env.reset(reset_cycles);
    poll_walk(low, high);
    walk_end = high;
    if (high < 0) return;

    // No read can see cycle 1 or earlier, so a walk that is over by cycle 2
    // is known only as W <= 2.
    if (high <= FIRST_READ_CYCLE) begin
      nmt_tb_log::info($sformatf("NOTE: walk over by cycle %0d, the first cycle a read can see",
                                 high));
      return;
    end

    for (int round = 0; round < 8 && high - low > 1; round++) begin
      probe = (low + high) / 2;
      env.reset(reset_cycles);
      env.watchdog.expect_progress("walk end probe", WALK_LIMIT + 1000);
      env.until_cycle(probe - 1);
      read_status(value, at);
      if (at <= low || at >= high) begin
        nmt_tb_log::error($sformatf("status probe for cycle %0d landed in cycle %0d", probe, at));
        break;
      end
      if (value[STATUS_WALK_DONE]) high = at;
      else low = at;
    end
    nmt_tb_log::check(high - low == 1, $sformatf("walk end not isolated: %0d < W <= %0d", low,
                                                 high));
    walk_end = high;
    nmt_tb_log::info($sformatf("initialization walk ends in cycle %0d", walk_end));
  endtask

endclass
