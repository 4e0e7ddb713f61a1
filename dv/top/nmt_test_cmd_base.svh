// ============================================================================
// nmt_test_cmd_base.svh : command words, error probes and interrupt checks
// ============================================================================
typedef reg_data_t cmd_words_t[CMD_ARG_WORDS];

// ----------------------------------------------------------------------------
// Fixed-point limits of the command checks
// ----------------------------------------------------------------------------
localparam int unsigned CMD_INV_WEIGHT_MAX = 32'd29_826_161;
localparam int unsigned CMD_RATE_MIN = 32'd83_886;
localparam int unsigned CMD_RATE_MAX = 32'd3_355_443_200;
localparam int unsigned SIGMA_ONE = 32'h0100_0000;
localparam int unsigned SIGMA_SMALL = 32'h0000_0100;

// ----------------------------------------------------------------------------
// Base of the command, register and error tests
// ----------------------------------------------------------------------------
class nmt_cmd_test_base extends nmt_scenario_base;

  int unsigned commands_refused = 0;
  int unsigned commands_issued = 0;

  function new(nmt_tb_env env, string name);
    super.new(env, name);
  endfunction

  // --------------------------------------------------------------------------
  // Argument words
  // --------------------------------------------------------------------------
  function cmd_words_t words(int unsigned flow = 0, int unsigned tenant = 0, int unsigned cls = 0,
                             int unsigned inv_weight = 0, int unsigned sigma = 0,
                             int unsigned rate = 0, int unsigned inv_rate = 0,
                             int unsigned burst = 0);
    cmd_words_t result;
    result[0] = (reg_data_t'(cls & 32'hF) << 28) | (reg_data_t'(tenant & 32'h3FF) << 16) |
                reg_data_t'(flow & 32'hFFFF);
    result[1] = inv_weight;
    result[2] = sigma;
    result[3] = rate;
    result[4] = inv_rate;
    result[5] = burst & 32'h00FF_FFFF;
    return result;
  endfunction

  // Queues one command whose status the specification fixes. The result is
  // compared with it at collection, and with the model by the scoreboard.
  task automatic command(cmd_op_e opcode, cmd_words_t args, cmd_status_e status, string what);
    if ($test$plusargs("trace_commands"))
      nmt_tb_log::info($sformatf("command %0d: %s (%s), expecting %s", commands_issued, what,
                                 opcode.name(), status.name()));
    commands_issued++;
    issue(opcode, args, status, $sformatf("%s (%s)", what, opcode.name()));
    if (status != CMD_OK) commands_refused++;
    if (status != CMD_OK) return;
    case (opcode)
      CMD_CFG_TENANT: tenant_class[32'(args[0][25:16])] = 32'(args[0][31:28]);
      CMD_ADD_FLOW: begin
        flow_tenant[32'(args[0][15:0])]     = 32'(args[0][25:16]);
        flow_inv_weight[32'(args[0][15:0])] = args[1];
      end
      default: ;
    endcase
  endtask

  task automatic configure(int unsigned tenant, int unsigned cls, int unsigned inv_weight,
                           int unsigned sigma, cmd_status_e status, string what,
                           int unsigned rate = 0, int unsigned inv_rate = 0,
                           int unsigned burst = 0);
    command(CMD_CFG_TENANT, words(0, tenant, cls, inv_weight, sigma, rate, inv_rate, burst),
            status, what);
  endtask

  task automatic add(int unsigned flow, int unsigned tenant, int unsigned inv_weight,
                     cmd_status_e status, string what, int unsigned inv_rate = 0);
    command(CMD_ADD_FLOW, words(flow, tenant, 0, inv_weight, 0, 0, inv_rate), status, what);
  endtask

  task automatic remove(int unsigned flow, cmd_status_e status, string what);
    command(CMD_REMOVE_FLOW, words(flow), status, what);
  endtask

  task automatic move(int unsigned flow, int unsigned tenant, cmd_status_e status, string what);
    command(CMD_MOVE_FLOW, words(flow, tenant), status, what);
    if (status == CMD_OK) flow_tenant[flow] = tenant;
  endtask

  task automatic set_flow_weight(int unsigned flow, int unsigned inv_weight, cmd_status_e status,
                                 string what);
    command(CMD_SET_FLOW_WEIGHT, words(flow, 0, 0, inv_weight), status, what);
    if (status == CMD_OK) flow_inv_weight[flow] = inv_weight;
  endtask

  task automatic set_flow_rate(int unsigned flow, int unsigned inv_rate, cmd_status_e status,
                               string what);
    command(CMD_SET_FLOW_RATE, words(flow, 0, 0, 0, 0, 0, inv_rate), status, what);
  endtask

  task automatic set_tenant_weight(int unsigned tenant, int unsigned inv_weight,
                                   cmd_status_e status, string what);
    command(CMD_SET_TENANT_WEIGHT, words(0, tenant, 0, inv_weight), status, what);
  endtask

  task automatic set_tenant_rate(int unsigned tenant, int unsigned rate, int unsigned inv_rate,
                                 int unsigned burst, cmd_status_e status, string what);
    command(CMD_SET_TENANT_RATE, words(0, tenant, 0, 0, 0, rate, inv_rate, burst), status, what);
  endtask

  task automatic flush(int unsigned tenant, cmd_status_e status, string what);
    command(CMD_FLUSH_TENANT, words(0, tenant), status, what);
  endtask

  // The first command of a test that the design does not build yet. Its
  // result is read at once, so that a refusal shows up at this command.
  task automatic first_unbuilt(cmd_op_e opcode, cmd_words_t args, string what);
    nmt_tb_log::info($sformatf("first command not yet built: %s (%s)", what, opcode.name()));
    command(opcode, args, CMD_OK, what);
    collect();
  endtask

  // The queue manager model drops what it holds for a flow that a command
  // made free, since the block no longer schedules it
  function void qm_forget(int unsigned flow);
    int unsigned none[$];
    if (env.qm.frames.exists(flow)) env.qm.frames[flow] = none;
    env.qm.announced[flow] = 1'b0;
  endfunction

  // Frames still queued for a flow are dropped, so that its post-grant
  // event reports the queue empty
  function void qm_empty(int unsigned flow);
    int unsigned none[$];
    if (env.qm.frames.exists(flow)) env.qm.frames[flow] = none;
  endfunction

  // Argument words written ahead, so that a later command needs only its
  // doorbell
  task automatic preload(cmd_words_t args);
    issue(CMD_NOP, args, CMD_OK, "argument preload");
  endtask

  // Waits for the next grant and returns its decision cycle
  task automatic await_grant(output grant_rec_t grant, input string what,
                             input int unsigned limit = 20_000);
    bit ok;
    env.watchdog.expect_progress(what, limit + 100);
    next_grant(grant, limit, what, ok);
  endtask

  // Debug runs can raise the error limit to see every failure
  function void error_limit_from_plusargs();
    int unsigned limit;
    if ($value$plusargs("error_limit=%d", limit)) nmt_tb_log::error_limit = limit;
  endfunction

  // --------------------------------------------------------------------------
  // Event probes
  // --------------------------------------------------------------------------
  // Offers one raw event and checks, after its visibility cycle, that it set
  // exactly the given event error bit (or none). The bit is cleared again.
  task automatic probe_event(int unsigned flow, int unsigned len, logic [EVT_FLAGS_W-1:0] flags,
                             int error_bit, string what);
    reg_data_t value;
    reg_data_t event_bits;
    int unsigned prior;
    prior = env.qm.accepted;
    env.watchdog.expect_progress(what, 2000);
    env.qm.inject(flow, len, flags);
    wait_accepted(prior + 1, what);
    env.cycles(N_VIS + 4);
    env.master.read_ok(REG_ERR_STATUS, value);
    event_bits = value & 32'h7;
    if (error_bit >= 0) begin
      expected_dropped++;
      nmt_tb_log::check_eq(64'(event_bits), 64'(reg_data_t'(1) << error_bit), {
                           what, ": event error bits"});
      env.master.write_ok(REG_ERR_STATUS, event_bits);
    end else begin
      nmt_tb_log::check_eq(64'(event_bits), 64'(0), {what, ": event error bits"});
    end
    env.master.read_ok(REG_CNT_DROPPED, value);
    nmt_tb_log::check_eq(64'(value), 64'(expected_dropped), {what, ": CNT_DROPPED"});
  endtask

  // --------------------------------------------------------------------------
  // Interrupt
  // --------------------------------------------------------------------------
  // Level of irq in a cycle counted from cycle 0
  function bit irq_in(longint cycle);
    return env.irq_at(longint'(env.cycle0_edge) + cycle);
  endfunction

  // irq low in the cycle before and high from the given cycle, and the same
  // for a fall
  function void check_irq_edge(longint cycle, bit level, string what);
    longint seen = -1;
    for (longint c = cycle - 16; c < cycle + 256 && seen < 0; c++)
      if (irq_in(c) == level && irq_in(c - 1) == !level) seen = c;
    nmt_tb_log::check(irq_in(cycle - 1) == !level && irq_in(cycle) == level, $sformatf(
                      "%s: irq %0d in cycle %0d and %0d in cycle %0d, expected %0d then %0d (changed in cycle %0d)",
                      what, irq_in(cycle - 1), cycle - 1, irq_in(cycle), cycle, !level, level, seen));
  endfunction

  // Write whose effect cycle is returned (the cycle in which BVALID rose)
  task automatic write_at(reg_addr_t addr, reg_data_t data, logic [3:0] strb, output longint effect,
                          input string what);
    axil_result_t result;
    env.master.write(addr, data, strb, result);
    nmt_tb_log::check(result.done && result.resp == AXI_RESP_OKAY, {what, ": write response"});
    effect = env.cycle_of(result.rise_edge);
  endtask

  // --------------------------------------------------------------------------
  // Raw AXI4-Lite accesses
  // --------------------------------------------------------------------------
  // AW is offered from step aw_at and W from step w_at, counted in cycles
  // from the call, and BREADY rises b_hold cycles after BVALID is first seen.
  // A negative step leaves out a half that was transferred earlier.
  // An OKAY write goes to the scoreboard unless report is clear, which is
  // for a doorbell that the block must drop.
  task automatic raw_write(reg_addr_t addr, reg_data_t data, logic [3:0] strb, int aw_at, int w_at,
                           int unsigned b_hold, output axil_result_t result,
                           input bit report = 1'b1);
    bit aw_pending;
    bit w_pending;
    bit aw_on;
    bit w_on;
    bit b_on;
    longint b_seen;
    int unsigned step;

    result     = '{default: '0};
    aw_pending = aw_at >= 0;
    w_pending  = w_at >= 0;
    b_seen     = -1;
    step       = 0;
    forever begin
      aw_on = aw_pending && int'(step) >= aw_at;
      w_on  = w_pending && int'(step) >= w_at;
      b_on  = b_seen >= 0 && longint'(step) >= b_seen + longint'(b_hold);
      env.axil.awvalid <= aw_on;
      env.axil.awaddr  <= addr;
      env.axil.wvalid  <= w_on;
      env.axil.wdata   <= data;
      env.axil.wstrb   <= strb;
      env.axil.bready  <= b_on;
      @(env.axil.cb);
      step++;
      if (aw_on && env.axil.cb.awready) begin
        aw_pending       = 1'b0;
        result.addr_edge = tb_cycle();
      end
      if (w_on && env.axil.cb.wready) begin
        w_pending        = 1'b0;
        result.data_edge = tb_cycle();
      end
      if (env.axil.cb.bvalid && b_seen < 0) begin
        b_seen           = longint'(step);
        result.rise_edge = tb_cycle();
        nmt_tb_log::check(!aw_pending && !w_pending, $sformatf(
                          "write 0x%03h: BVALID before AW and W were both taken", addr));
      end
      if (b_on && env.axil.cb.bvalid) begin
        result.done      = 1'b1;
        result.resp      = env.axil.cb.bresp;
        result.resp_edge = tb_cycle();
        if (result.resp == AXI_RESP_OKAY && report)
          env.scoreboard.on_reg_write(result.rise_edge, 32'(addr), data, strb);
        env.watchdog.progress();
        break;
      end
      if (step > 4000) begin
        nmt_tb_log::error($sformatf("write 0x%03h: no response in 4,000 cycles", addr));
        break;
      end
    end
    env.axil.awvalid <= 1'b0;
    env.axil.wvalid  <= 1'b0;
    env.axil.bready  <= 1'b0;
  endtask

  // AR is offered from step ar_at, and RREADY rises r_hold cycles after
  // RVALID is first seen. RDATA and RRESP must hold while RREADY is low.
  task automatic raw_read(reg_addr_t addr, int unsigned ar_at, int unsigned r_hold,
                          output axil_result_t result);
    bit ar_pending;
    bit ar_on;
    bit r_on;
    longint r_seen;
    int unsigned step;
    logic [AXI_DATA_W+1:0] held;

    result     = '{default: '0};
    ar_pending = 1'b1;
    r_seen     = -1;
    step       = 0;
    forever begin
      ar_on = ar_pending && step >= ar_at;
      r_on  = r_seen >= 0 && longint'(step) >= r_seen + longint'(r_hold);
      env.axil.arvalid <= ar_on;
      env.axil.araddr  <= addr;
      env.axil.rready  <= r_on;
      @(env.axil.cb);
      step++;
      if (ar_on && env.axil.cb.arready) begin
        ar_pending       = 1'b0;
        result.addr_edge = tb_cycle();
      end
      if (env.axil.cb.rvalid && r_seen < 0) begin
        r_seen           = longint'(step);
        result.rise_edge = tb_cycle();
        held             = {env.axil.cb.rresp, env.axil.cb.rdata};
        nmt_tb_log::check(!ar_pending, $sformatf("read 0x%03h: RVALID before AR was taken", addr));
      end
      if (r_seen >= 0)
        nmt_tb_log::check(env.axil.cb.rvalid && {env.axil.cb.rresp, env.axil.cb.rdata} == held,
                          $sformatf("read 0x%03h: R changed before RREADY", addr));
      if (r_on && env.axil.cb.rvalid) begin
        result.done      = 1'b1;
        result.resp      = env.axil.cb.rresp;
        result.data      = env.axil.cb.rdata;
        result.resp_edge = tb_cycle();
        env.watchdog.progress();
        break;
      end
      if (step > 4000) begin
        nmt_tb_log::error($sformatf("read 0x%03h: no response in 4,000 cycles", addr));
        break;
      end
    end
    env.axil.arvalid <= 1'b0;
    env.axil.rready  <= 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Class 0 flood
  // --------------------------------------------------------------------------
  // A decision slot of class 0 needs a listed class-0 tenant while the
  // tenants decided in the last N_REF cycles refill, so the flood has more
  // than N_REF / 2 tenants. Two flows each leave a tenant another head when
  // its granted flow is in service. Every flood flow is topped up to
  // FLOOD_DEPTH frames while the flood runs, so that no flow goes idle
  // however fast class 0 is served, and little is left to drain after it.
  localparam int unsigned FLOOD_TENANTS = N_REFILL / 2 + 16;
  localparam int unsigned FLOOD_FLOWS = 2 * FLOOD_TENANTS;
  localparam int unsigned FLOOD_DEPTH = 2;

  int unsigned flood_flows[$];
  bit          flood_on = 1'b0;

  task automatic setup_flood(int unsigned first_tenant, int unsigned first_flow);
    int unsigned flows[$];
    set_class_sigma(0, scenario_sigma(FLOOD_TENANTS * scenario_weight(INV_WEIGHT_ONE)));
    flood_flows.delete();
    for (int t = 0; t < FLOOD_TENANTS; t++) begin
      flows = '{first_flow + 2 * t, first_flow + 2 * t + 1};
      setup_tenant(first_tenant + t, 0, INV_WEIGHT_ONE, flows, '{INV_WEIGHT_ONE, INV_WEIGHT_ONE});
      foreach (flows[i]) flood_flows.push_back(flows[i]);
    end
  endtask

  function void top_up_flood();
    foreach (flood_flows[i]) begin
      int unsigned flow = flood_flows[i];
      while (!env.qm.frames.exists(flow) || env.qm.frames[flow].size() < FLOOD_DEPTH)
        env.qm.add_frame(flow, env.rng.range(LEN_MIN, LEN_MAX));
    end
  endfunction

  // The grant channel stays ready, so that only class priority holds the
  // victims back
  task automatic start_flood();
    env.dma.pattern = READY_ALWAYS;
    flood_on        = 1'b1;
    top_up_flood();
    fork
      while (flood_on) begin
        @(env.sys.cb);
        if (flood_on) top_up_flood();
      end
    join_none
  endtask

  function void stop_flood();
    flood_on = 1'b0;
  endfunction

  // Grants of one class seen so far
  function int unsigned class_grants(int unsigned cls);
    int unsigned count = 0;
    foreach (env.monitor.grants[i]) if (env.monitor.grants[i].cls == cls) count++;
    return count;
  endfunction

  // Adds one frame to the flow and returns the acceptance cycle of its event
  task automatic backlog_one(int unsigned flow, output longint accepted, input string what,
                             input int unsigned len = 0);
    int unsigned prior;
    prior = env.qm.log.size();
    env.qm.add_frame(flow, (len != 0) ? len : env.rng.range(LEN_MIN, LEN_MAX));
    wait_flow_event(flow, prior, what, accepted);
  endtask

  // Reads CLASS_STATUS back to back until ALARM reads one or the cycle limit
  // passes. The alarm rose in a cycle r with clear_seen < r <= set_seen.
  task automatic watch_alarm(int unsigned cls, longint last_cycle, output longint clear_seen,
                             output longint set_seen);
    axil_result_t result;
    clear_seen = -1;
    set_seen   = -1;
    env.watchdog.expect_progress("alarm watch", int'(last_cycle - env.cycle_now()) + 2000);
    while (env.cycle_now() < last_cycle) begin
      raw_read(class_reg(cls, CLASS_STATUS), 0, 0, result);
      if (!result.done) return;
      if (result.data[1]) begin
        set_seen = env.cycle_of(result.addr_edge) + 1;
        return;
      end
      clear_seen = env.cycle_of(result.addr_edge) + 1;
    end
  endtask

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  task automatic read_counter(reg_addr_t addr, int unsigned expected, string what);
    reg_data_t value;
    env.master.read_ok(addr, value);
    nmt_tb_log::check_eq(64'(value), 64'(expected), what);
  endtask

endclass
