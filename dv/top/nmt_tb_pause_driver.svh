// ============================================================================
// nmt_tb_pause_driver.svh : asynchronous per-class XOFF driver
// ============================================================================
class nmt_tb_pause_driver;

  virtual nmt_tb_sys_if sys;
  nmt_tb_rng            rng;
  nmt_tb_scoreboard     scoreboard;

  int unsigned          toggle_per_mille = 0;
  logic [CLASSES-1:0]   class_mask = '1;
  int unsigned          edges = 0;

  function new(virtual nmt_tb_sys_if sys, nmt_tb_rng rng, nmt_tb_scoreboard scoreboard);
    this.sys        = sys;
    this.rng        = rng;
    this.scoreboard = scoreboard;
  endfunction

  function void idle();
    sys.xoff = '0;
  endfunction

  // The edge lands at a random picosecond inside the coming clock period, so
  // that it can fall anywhere relative to the synchronizer's sampling edge.
  // The model is given the edge that ends the cycle of the change, the same
  // convention as for transfers.
  task automatic set(class_id_t cls, bit value);
    int unsigned offset = rng.range(1, CLK_PERIOD_PS - 1);
    // verilator lint_off ZERODLY
    #(offset);
    // verilator lint_on ZERODLY
    if (sys.xoff[cls] == value) return;
    sys.xoff[cls] = value;
    edges++;
    scoreboard.on_xoff(tb_cycle() + 1, sys.xoff);
  endtask

  task run();
    forever begin
      @(sys.cb);
      if (toggle_per_mille != 0 && rng.below(1000) < toggle_per_mille) begin
        class_id_t cls = class_id_t'(rng.below(CLASSES));
        if (class_mask[cls]) set(cls, !sys.xoff[cls]);
      end
    end
  endtask

endclass
