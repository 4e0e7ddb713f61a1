// ============================================================================
// nmt_tb_grant_monitor.svh : grant channel monitor and fan-out
// ============================================================================
class nmt_tb_grant_monitor;

  virtual nmt_tb_gnt_if gnt;
  virtual nmt_tb_sys_if sys;
  nmt_tb_dma_model      dma;
  nmt_tb_scoreboard     scoreboard;
  nmt_tb_watchdog       watchdog;

  grant_rec_t           grants[$];
  int unsigned          valid_in_reset = 0;
  longint unsigned      last_time_ns = 0;
  bit                   have_time = 1'b0;

  function new(virtual nmt_tb_gnt_if gnt, virtual nmt_tb_sys_if sys, nmt_tb_dma_model dma,
               nmt_tb_scoreboard scoreboard, nmt_tb_watchdog watchdog);
    this.gnt        = gnt;
    this.sys        = sys;
    this.dma        = dma;
    this.scoreboard = scoreboard;
    this.watchdog   = watchdog;
  endfunction

  task run();
    grant_rec_t grant;
    forever begin
      @(gnt.cb);
      if (!gnt.cb.rst_n) begin
        if (gnt.cb.valid) begin
          valid_in_reset++;
          nmt_tb_log::error($sformatf("gnt_valid asserted in reset at cycle %0d", tb_cycle()));
        end
        have_time = 1'b0;
        continue;
      end
      if (gnt.cb.valid && !gnt.cb.ready) scoreboard.on_hold(tb_cycle());
      if (!(gnt.cb.valid && gnt.cb.ready)) continue;

      grant.cycle   = tb_cycle();
      grant.flow    = 32'(gnt.cb.flow);
      grant.cls     = 32'(gnt.cb.cls);
      grant.len     = 32'(gnt.cb.len);
      grant.time_ns = gnt.cb.time_ns;
      grants.push_back(grant);
      watchdog.progress();

      // Payload range and grant time order
      nmt_tb_log::check(grant.flow < FLOWS, $sformatf("grant flow %0d outside the build",
                                                      grant.flow));
      nmt_tb_log::check(grant.len >= LEN_MIN && grant.len <= LEN_MAX, $sformatf(
                        "grant length %0d outside %0d to %0d", grant.len, LEN_MIN, LEN_MAX));
      if (have_time)
        nmt_tb_log::check(grant.time_ns > last_time_ns, $sformatf(
                          "grant time %0d not after the previous grant's %0d", grant.time_ns,
                          last_time_ns));
      last_time_ns = grant.time_ns;
      have_time    = 1'b1;

      dma.on_grant(grant);
      scoreboard.on_grant(grant);
    end
  endtask

endclass
