// ============================================================================
// nmt_tb_watchdog.svh : cycle watchdog on expected progress
// ============================================================================
class nmt_tb_watchdog;

  virtual nmt_tb_sys_if sys;

  string                phase;
  int unsigned          limit;
  longint unsigned      last_progress;
  longint unsigned      max_cycles;

  function new(virtual nmt_tb_sys_if sys, longint unsigned max_cycles);
    this.sys        = sys;
    this.max_cycles = max_cycles;
    this.phase      = "start";
    this.limit      = 10000;
  endfunction

  // A phase names what the test waits for, and limit is the number of cycles
  // it may pass without a call to progress().
  function void expect_progress(string phase, int unsigned limit);
    this.phase    = phase;
    this.limit    = limit;
    last_progress = tb_cycle();
  endfunction

  function void progress();
    last_progress = tb_cycle();
  endfunction

  task run();
    forever begin
      @(sys.cb);
      if (tb_cycle() - last_progress > longint'(limit))
        nmt_tb_log::abort($sformatf("watchdog: no progress for %0d cycles in phase '%s'", limit,
                                    phase));
      if (tb_cycle() > max_cycles)
        nmt_tb_log::abort($sformatf("watchdog: test ran past %0d cycles", max_cycles));
    end
  endtask

endclass
