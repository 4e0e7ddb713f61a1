// ============================================================================
// nmt_tb_env.svh : top-level testbench environment
// ============================================================================
class nmt_tb_env;

  virtual nmt_tb_sys_if  sys;
  virtual nmt_tb_axil_if axil;
  virtual nmt_tb_evt_if  evt;
  virtual nmt_tb_gnt_if  gnt;
  virtual nmt_tb_cpl_if  cpl;

  string                 seed_name;
  nmt_tb_rng             rng;
  nmt_tb_watchdog        watchdog;
  nmt_tb_scoreboard      scoreboard;
  nmt_tb_axil_master     master;
  nmt_tb_qm_model        qm;
  nmt_tb_dma_model       dma;
  nmt_tb_grant_monitor   monitor;
  nmt_tb_pause_driver    pause;

  // Cycle 0 is the cycle that ends at the first edge with rst_n sampled
  // high. Its tb_cycle() value converts every edge to a cycle number.
  longint unsigned       cycle0_edge = 0;
  int unsigned           resets = 0;

  // First cycle after the last reset in which each port could take a transfer
  longint unsigned       first_evt_ready;
  longint unsigned       first_cpl_ready;
  longint unsigned       first_gnt_valid;

  // Edges at which the sampled irq differs from the edge before
  longint unsigned       irq_edges[$];
  bit                    irq_values[$];

  function new(virtual nmt_tb_sys_if sys, virtual nmt_tb_axil_if axil,
               virtual nmt_tb_evt_if evt, virtual nmt_tb_gnt_if gnt,
               virtual nmt_tb_cpl_if cpl, string seed_name, longint unsigned max_cycles);
    nmt_tb_rng axil_rng;
    nmt_tb_rng qm_rng;
    nmt_tb_rng dma_rng;
    nmt_tb_rng pause_rng;

    this.sys       = sys;
    this.axil      = axil;
    this.evt       = evt;
    this.gnt       = gnt;
    this.cpl       = cpl;
    this.seed_name = seed_name;

    rng            = new(seed_name, "test");
    axil_rng       = new(seed_name, "axil");
    qm_rng         = new(seed_name, "qm");
    dma_rng        = new(seed_name, "dma");
    pause_rng      = new(seed_name, "pause");
    watchdog       = new(sys, max_cycles);
    scoreboard     = new(seed_name);
    master         = new(axil, sys, axil_rng, watchdog, scoreboard);
    qm             = new(evt, gnt, sys, qm_rng, scoreboard, watchdog);
    dma            = new(gnt, cpl, sys, dma_rng, scoreboard, watchdog);
    monitor        = new(gnt, sys, dma, scoreboard, watchdog);
    pause          = new(sys, pause_rng, scoreboard);
    clear_activity();
  endfunction

  // --------------------------------------------------------------------------
  // Start-up
  // --------------------------------------------------------------------------
  // Reset is held from time zero, before the first clock edge.
  function void idle();
    sys.rst_n = 1'b0;
    master.idle();
    qm.idle();
    dma.idle();
    pause.idle();
  endfunction

  task start();
    fork
      watchdog.run();
      qm.run();
      dma.run_ready();
      dma.run_completions();
      monitor.run();
      pause.run();
      watch_ports();
    join_none
    if ($test$plusargs("trace_axil")) begin
      fork
        trace_axil();
      join_none
    end
  endtask

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  // Writes the argument words that the opcode reads, rings the doorbell and
  // polls CMD_RESULT until the result is posted. The result and its time go
  // to the scoreboard, which recovers the effect cycle from the time.
  task automatic command(cmd_op_e opcode, reg_data_t words[CMD_ARG_WORDS],
                         output cmd_status_e status, input int unsigned poll_limit = 200_000);
    bit [CMD_ARG_WORDS-1:0] read_words;
    reg_data_t result;
    reg_data_t result_time;
    longint unsigned result_edge;
    axil_result_t access;
    int unsigned waited;

    case (opcode)
      CMD_NOP:        read_words = 6'b00_0000;
      CMD_ADD_FLOW:   read_words = 6'b01_0011;
      CMD_CFG_TENANT: read_words = 6'b11_1111;
      default:        read_words = 6'b11_1111;
    endcase
    for (int unsigned i = 0; i < CMD_ARG_WORDS; i++)
      if (read_words[i]) master.write_ok(cmd_arg(i), words[i]);
    master.write_ok(REG_CMD_DOORBELL, 32'(opcode));

    status = CMD_OK;
    waited = 0;
    forever begin
      master.read(REG_CMD_RESULT, access);
      result      = access.data;
      result_edge = access.addr_edge;
      if (access.done && access.resp == AXI_RESP_OKAY && result[RESULT_VALID]) break;
      waited += 16;
      if (waited > poll_limit) begin
        nmt_tb_log::error($sformatf("command %s: no result in %0d cycles", opcode.name(),
                                    poll_limit));
        return;
      end
      cycles(16);
    end
    master.read_ok(REG_CMD_RESULT_TIME, result_time);
    nmt_tb_log::check_eq(64'(result[3:0]), 64'(opcode), $sformatf("command %s: result opcode",
                                                                  opcode.name()));
    status = cmd_status_e'(result[RESULT_STATUS_SHIFT+:4]);
    scoreboard.on_cmd_result(result_edge, result, result_time);
    watchdog.progress();
  endtask

  task automatic command_ok(cmd_op_e opcode, reg_data_t words[CMD_ARG_WORDS]);
    cmd_status_e status;
    command(opcode, words, status);
    nmt_tb_log::check(status == CMD_OK, $sformatf("command %s: status %s", opcode.name(),
                                                  status.name()));
  endtask

  // Pacing and shaping off: rate, inverse rate and burst zero
  task automatic configure_tenant(int unsigned tenant, int unsigned cls,
                                  int unsigned inv_weight, int unsigned sigma);
    reg_data_t words[CMD_ARG_WORDS];
    words    = '{default: '0};
    words[0] = (reg_data_t'(tenant) << 16) | (reg_data_t'(cls) << 28);
    words[1] = inv_weight;
    words[2] = sigma;
    command_ok(CMD_CFG_TENANT, words);
  endtask

  task automatic add_flow(int unsigned flow, int unsigned tenant, int unsigned inv_weight);
    reg_data_t words[CMD_ARG_WORDS];
    words    = '{default: '0};
    words[0] = reg_data_t'(flow) | (reg_data_t'(tenant) << 16);
    words[1] = inv_weight;
    command_ok(CMD_ADD_FLOW, words);
  endtask

  task automatic nop();
    reg_data_t words[CMD_ARG_WORDS];
    words = '{default: '0};
    command_ok(CMD_NOP, words);
  endtask

  task automatic enable(bit on = 1'b1);
    master.write_ok(REG_CTRL, 32'(on));
  endtask

  // Polls STATUS until the initialization walk has ended
  task automatic wait_walk(int unsigned limit = FLOWS + 8192);
    reg_data_t value;
    int unsigned waited = 0;
    forever begin
      master.read_ok(REG_STATUS, value);
      if (value[0]) break;
      waited += 64;
      if (waited > limit) begin
        nmt_tb_log::error($sformatf("walk not done after %0d cycles", limit));
        break;
      end
      cycles(64);
      watchdog.progress();
    end
  endtask

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // Returns in the step that raises rst_n, so a caller can start a transfer
  // that meets the first clock edge with reset released.
  task reset(int unsigned cycles);
    sys.rst_n <= 1'b0;
    repeat (cycles) @(sys.cb);
    sys.rst_n <= 1'b1;
    cycle0_edge = tb_cycle() + 1;
    scoreboard.on_reset(cycle0_edge);
  endtask

  task cycles(int unsigned count);
    repeat (count) @(sys.cb);
  endtask

  // Returns after the edge that ends cycle n - 1, so that what the caller
  // drives next is seen in cycle n
  task until_cycle(longint n);
    while (cycle_now() < n - 1) @(sys.cb);
  endtask

  // Cycle number, counted from cycle 0 after the last reset, of the cycle
  // that ends at the given edge
  function longint cycle_of(longint unsigned edge_count);
    return longint'(edge_count) - longint'(cycle0_edge);
  endfunction

  function longint cycle_now();
    return cycle_of(tb_cycle());
  endfunction

  function void clear_activity();
    first_evt_ready = '1;
    first_cpl_ready = '1;
    first_gnt_valid = '1;
  endfunction

  // One line per cycle with any AXI4-Lite valid high, for debugging
  task trace_axil();
    bit every_cycle = $test$plusargs("trace_axil_all");
    forever begin
      @(axil.cb);
      if (every_cycle || axil.awvalid || axil.wvalid || axil.cb.bvalid || axil.arvalid ||
          axil.cb.rvalid)
        $display("axil cycle %0d: aw %b%b %03h w %b%b %08h/%04b b %b%b %0d ar %b%b %03h r %b%b %08h %0d irq %b",
                 cycle_now(), axil.awvalid, axil.cb.awready, axil.awaddr, axil.wvalid,
                 axil.cb.wready, axil.wdata, axil.wstrb, axil.cb.bvalid, axil.bready,
                 axil.cb.bresp, axil.arvalid, axil.cb.arready, axil.araddr, axil.cb.rvalid,
                 axil.rready, axil.cb.rdata, axil.cb.rresp, sys.cb.irq);
    end
  endtask

  // Level of irq in the cycle that ends at the given edge
  function bit irq_at(longint unsigned edge_count);
    for (int i = irq_edges.size() - 1; i >= 0; i--)
      if (irq_edges[i] <= edge_count) return irq_values[i];
    return 1'b0;
  endfunction

  // Records the first cycle after each reset in which a port could take a
  // transfer, flags any such cycle while rst_n is low, and keeps the irq
  // history.
  task watch_ports();
    bit in_reset = 1'b0;
    bit irq_last = 1'b0;
    forever begin
      @(sys.cb);
      if (sys.cb.irq !== irq_last) begin
        irq_last = sys.cb.irq;
        irq_edges.push_back(tb_cycle());
        irq_values.push_back(irq_last);
      end
      if (!evt.cb.rst_n) begin
        if (!in_reset) resets++;
        in_reset = 1'b1;
        clear_activity();
        nmt_tb_log::check(!evt.cb.ready, $sformatf("evt_ready high in reset, cycle %0d",
                                                   tb_cycle()));
        nmt_tb_log::check(!cpl.cb.ready, $sformatf("cpl_ready high in reset, cycle %0d",
                                                   tb_cycle()));
        continue;
      end
      in_reset = 1'b0;
      if (evt.cb.ready && first_evt_ready == '1) first_evt_ready = tb_cycle();
      if (cpl.cb.ready && first_cpl_ready == '1) first_cpl_ready = tb_cycle();
      if (gnt.cb.valid && first_gnt_valid == '1) first_gnt_valid = tb_cycle();
    end
  endtask

endclass
