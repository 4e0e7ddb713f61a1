// ============================================================================
// nmt_test_idle_ports.svh : temporary, event and grant ports stay idle
// ============================================================================
class nmt_test_idle_ports extends nmt_test_base;

  function new(nmt_tb_env env);
    super.new(env, "idle_ports");
  endfunction

  virtual task body();
    int unsigned run_cycles;

    env.reset(env.rng.range(4, 20));
    env.dma.pattern = READY_RANDOM;
    for (int unsigned i = 0; i < 16; i++)
      env.qm.add_frame(env.rng.below(FLOWS), env.rng.range(LEN_MIN, LEN_MAX));

    run_cycles = 3 * FLOWS + 2000;
    env.watchdog.expect_progress("idle ports", run_cycles + 100);
    env.cycles(run_cycles);

    nmt_tb_log::check_eq(64'(env.qm.accepted), 0, "events accepted");
    nmt_tb_log::check_eq(64'(env.monitor.grants.size()), 0, "grants");
    nmt_tb_log::check(env.first_evt_ready == '1, $sformatf("evt_ready rose at cycle %0d",
                                                           env.first_evt_ready));
    nmt_tb_log::check(env.first_gnt_valid == '1, $sformatf("gnt_valid rose at cycle %0d",
                                                           env.first_gnt_valid));
  endtask

endclass
