// ============================================================================
// nmt_test_reset.svh : reset in mid-traffic and first accesses
// ============================================================================
class nmt_test_reset extends nmt_test_base;

  // Traffic writes the scratch register and the cycle-0 access this one, so
  // that a write cut by a reset shows as a scratch value that survived.
  localparam reg_addr_t REG_CYCLE0 = REG_CMD_ARG0 + 12'h010;

  bit stop_traffic;

  function new(nmt_tb_env env);
    super.new(env, "reset");
  endfunction

  // --------------------------------------------------------------------------
  // Traffic
  // --------------------------------------------------------------------------
  // Events and completions are offered from the first cycle out of reset and
  // held, so that any cycle in which the block could take one is seen.
  task automatic offer_port_traffic();
    env.cycles(1);
    for (int unsigned i = 0; i < 8; i++)
      env.qm.add_frame(env.rng.below(FLOWS), env.rng.range(LEN_MIN, LEN_MAX));
    env.dma.inject(env.rng.below(CLASSES), env.rng.range(LEN_MIN, LEN_MAX));
    env.dma.pattern = READY_RANDOM;
    env.pause.toggle_per_mille = 20;
  endtask

  // Writes of the scratch register and reads of ID, each back to back on
  // its own channel until stopped
  task automatic axil_traffic();
    axil_result_t write_result;
    axil_result_t read_result;
    fork
      while (!stop_traffic) env.master.write(REG_SCRATCH, env.rng.word(), '1, write_result);
      while (!stop_traffic) begin
        env.master.read(REG_ID, read_result);
        if (read_result.done)
          nmt_tb_log::check_eq(64'(read_result.data), 64'(ID_VALUE), "ID during traffic");
      end
    join
  endtask

  // Nothing may be taken on the event, completion or grant ports before
  // cycle low, the last cycle known to be inside the walk.
  function void check_quiet_walk(longint low, string when);
    if (env.first_evt_ready != '1)
      nmt_tb_log::check(env.cycle_of(env.first_evt_ready) > low, $sformatf(
                        "%s: evt_ready high in cycle %0d, walk still running in cycle %0d",
                        when, env.cycle_of(env.first_evt_ready), low));
    if (env.first_cpl_ready != '1)
      nmt_tb_log::check(env.cycle_of(env.first_cpl_ready) > low, $sformatf(
                        "%s: cpl_ready high in cycle %0d, walk still running in cycle %0d",
                        when, env.cycle_of(env.first_cpl_ready), low));
    if (env.first_gnt_valid != '1)
      nmt_tb_log::check(env.cycle_of(env.first_gnt_valid) > low, $sformatf(
                        "%s: gnt_valid high in cycle %0d, walk still running in cycle %0d",
                        when, env.cycle_of(env.first_gnt_valid), low));
    nmt_tb_log::check_eq(64'(env.qm.accepted_in_reset), 0, {when, ": events taken in reset"});
    nmt_tb_log::check_eq(64'(env.dma.cpl_accepted_in_reset), 0, {
                         when, ": completions taken in reset"});
  endfunction

  // --------------------------------------------------------------------------
  // Access in cycle 0
  // --------------------------------------------------------------------------
  // Called right after env.reset(), so that the write and the read are
  // offered in cycle 0. Both must be taken in cycle 1.
  task automatic access_in_cycle0(string when);
    axil_result_t write_result;
    axil_result_t read_result;
    logic [AXI_DATA_W-1:0] value;

    value = env.rng.word();
    fork
      env.master.write(REG_CYCLE0, value, '1, write_result, AXIL_ORDER_TOGETHER);
      env.master.read(REG_STATUS, read_result);
    join

    nmt_tb_log::check(write_result.done && write_result.resp == AXI_RESP_OKAY, $sformatf(
                      "%s: write offered in cycle 0, done %0d response %0d", when,
                      write_result.done, write_result.resp));
    if (write_result.done) begin
      nmt_tb_log::check_cycle(env.cycle_of(write_result.addr_edge), 1, {
                              when, ": AW offered in cycle 0"});
      nmt_tb_log::check_cycle(env.cycle_of(write_result.data_edge), 1, {
                              when, ": W offered in cycle 0"});
    end
    nmt_tb_log::check(read_result.done && read_result.resp == AXI_RESP_OKAY, $sformatf(
                      "%s: read offered in cycle 0, done %0d response %0d", when,
                      read_result.done, read_result.resp));
    if (read_result.done) begin
      nmt_tb_log::check_cycle(env.cycle_of(read_result.addr_edge), 1, {
                              when, ": AR offered in cycle 0"});
    end
    env.master.read_check(REG_CYCLE0, value, '1, {when, ": register written in cycle 0"});
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  virtual task body();
    longint low;
    longint high;
    longint walk_end;
    axil_result_t write_result;
    axil_result_t read_result;
    logic [AXI_DATA_W-1:0] value;
    int unsigned reset_cycles;

    // First reset from time zero, access in cycle 0, then the walk
    env.reset(env.rng.range(2, 16));
    fork
      access_in_cycle0("first reset");
      offer_port_traffic();
    join
    poll_walk(low, high);
    check_quiet_walk(low, "first reset");
    check_reset_values("first reset", REG_CYCLE0);

    // Reset in mid-traffic, with a write and a read in flight
    env.master.bready_percent = 20;
    env.master.rready_percent = 20;
    stop_traffic = 1'b0;
    fork
      axil_traffic();
    join_none
    env.watchdog.expect_progress("traffic before the reset", 5000);
    env.cycles(env.rng.range(20, 200));
    env.master.bready_percent = 0;
    env.master.rready_percent = 0;
    while (!(env.master.write_waiting && env.master.read_waiting)) env.cycles(1);
    env.cycles(env.rng.range(0, 4));
    stop_traffic = 1'b1;
    reset_cycles = env.rng.range(1, 16);
    nmt_tb_log::info($sformatf("reset for %0d cycles with a write and a read in flight",
                               reset_cycles));
    env.reset(reset_cycles);
    env.master.bready_percent = 70;
    env.master.rready_percent = 70;
    fork
      access_in_cycle0("reset in traffic");
      offer_port_traffic();
    join
    nmt_tb_log::check(env.master.aborted >= 2, $sformatf(
                      "transfers cut by the reset: %0d, expected the write and the read",
                      env.master.aborted));
    poll_walk(low, high);
    check_quiet_walk(low, "reset in traffic");
    check_reset_values("reset in traffic", REG_CYCLE0);

    // Reset again inside the walk, and a reset of one cycle
    env.watchdog.expect_progress("reset during the walk", FLOWS);
    env.reset(env.rng.range(1, 4));
    env.cycles(env.rng.range(10, FLOWS / 2));
    env.reset(1);
    fork
      access_in_cycle0("one-cycle reset during the walk");
      offer_port_traffic();
    join
    poll_walk(low, high);
    check_quiet_walk(low, "one-cycle reset during the walk");

    // Access in the first cycle after the walk
    reset_cycles = env.rng.range(1, 8);
    env.pause.toggle_per_mille = 0;
    find_walk_end(reset_cycles, walk_end);
    env.reset(reset_cycles);
    env.until_cycle(walk_end);
    value = env.rng.word();
    fork
      env.master.write(REG_SCRATCH, value, '1, write_result);
      env.master.read(REG_STATUS, read_result);
    join
    nmt_tb_log::check(write_result.done && write_result.resp == AXI_RESP_OKAY,
                      "write offered in the first cycle after the walk");
    nmt_tb_log::check(read_result.done && read_result.resp == AXI_RESP_OKAY,
                      "read offered in the first cycle after the walk");
    nmt_tb_log::check(read_result.data[STATUS_WALK_DONE], $sformatf(
                      "status read offered in cycle %0d (W) shows the walk running", walk_end));
    env.master.read_check(REG_SCRATCH, value, '1, "scratch written in the first cycle after the walk");
  endtask

endclass
