// ============================================================================
// nmt_test_walk_end.svh : event and completion taken in the walk-end cycle
// ============================================================================
class nmt_test_walk_end extends nmt_test_base;

  function new(nmt_tb_env env);
    super.new(env, "walk_end");
  endfunction

  // First cycle in which a port took a transfer must be W. A walk over by
  // the first cycle a read can see is known only as W <= FIRST_READ_CYCLE.
  function void check_first(longint unsigned first_edge, longint walk_end, string what);
    if (first_edge == '1) begin
      nmt_tb_log::error($sformatf("%s: never high after the walk", what));
    end else if (walk_end <= FIRST_READ_CYCLE) begin
      nmt_tb_log::check(env.cycle_of(first_edge) <= walk_end, $sformatf(
                        "%s: first high in cycle %0d, walk over by cycle %0d", what,
                        env.cycle_of(first_edge), walk_end));
    end else begin
      nmt_tb_log::check_cycle(env.cycle_of(first_edge), walk_end, {what, " after the walk"});
    end
  endfunction

  virtual task body();
    longint walk_end;
    int unsigned reset_cycles;
    logic [AXI_DATA_W-1:0] errors;

    reset_cycles = env.rng.range(3, 8);
    find_walk_end(reset_cycles, walk_end);

    // An event for a free flow and a completion with nothing in flight, both
    // offered from inside the reset and held until taken
    env.qm.add_frame(env.rng.below(FLOWS), env.rng.range(LEN_MIN, LEN_MAX));
    fork
      env.reset(reset_cycles);
      // The transmit-path model drops its pending completions at the first
      // reset edge, so the probe is injected one edge later, still in reset.
      begin
        env.cycles(2);
        env.dma.inject(env.rng.below(CLASSES), env.rng.range(LEN_MIN, LEN_MAX));
      end
    join
    env.watchdog.expect_progress("event and completion at the walk end", WALK_LIMIT + 1000);
    env.until_cycle(walk_end + longint'(N_VIS) + 64);

    check_first(env.first_evt_ready, walk_end, "evt_ready");
    check_first(env.first_cpl_ready, walk_end, "cpl_ready");
    nmt_tb_log::check_eq(64'(env.qm.accepted), 1, "events taken");
    if (env.qm.log.size() != 0) check_first(env.qm.log[0].cycle, walk_end, "event taken");
    nmt_tb_log::check_eq(64'(env.dma.completions_sent), 1, "completions taken");
    nmt_tb_log::check(env.first_gnt_valid == '1, "grant with no flow added");

    // The event names a free flow and the completion finds no bytes in flight
    env.master.read_ok(REG_ERR_STATUS, errors);
    nmt_tb_log::check_eq(64'(errors), 64'((1 << ERR_EVT_FLOW) | (1 << ERR_CPL_UNDERFLOW)),
                         "error status after the event and the completion");
  endtask

endclass
