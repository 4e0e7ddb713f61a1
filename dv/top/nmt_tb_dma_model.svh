// ============================================================================
// nmt_tb_dma_model.svh : DMA and MAC model, grant sink and completions
// ============================================================================
typedef enum int {
  READY_ALWAYS,
  READY_RANDOM,
  READY_BURSTS,
  READY_NEVER
} ready_pattern_e;

class nmt_tb_dma_model;

  virtual nmt_tb_gnt_if gnt;
  virtual nmt_tb_cpl_if cpl;
  virtual nmt_tb_sys_if sys;
  nmt_tb_rng            rng;
  nmt_tb_scoreboard     scoreboard;
  nmt_tb_watchdog       watchdog;

  // Backpressure and completion knobs
  ready_pattern_e       pattern = READY_ALWAYS;
  int unsigned          ready_percent = 50;
  int unsigned          burst_on_max = 16;
  int unsigned          burst_off_max = 16;
  int unsigned          cpl_delay_min = 4;
  int unsigned          cpl_delay_max = 64;
  int unsigned          split_percent = 0;

  completion_rec_t      pending[$];
  // Accepted completions, with the acceptance edge in due
  completion_rec_t      log[$];
  int unsigned          completions_sent = 0;
  int unsigned          cpl_accepted_in_reset = 0;
  longint unsigned      bytes_in_flight[CLASSES];

  local int unsigned    burst_left;
  local bit             burst_on;

  function new(virtual nmt_tb_gnt_if gnt, virtual nmt_tb_cpl_if cpl,
               virtual nmt_tb_sys_if sys, nmt_tb_rng rng, nmt_tb_scoreboard scoreboard,
               nmt_tb_watchdog watchdog);
    this.gnt        = gnt;
    this.cpl        = cpl;
    this.sys        = sys;
    this.rng        = rng;
    this.scoreboard = scoreboard;
    this.watchdog   = watchdog;
    foreach (bytes_in_flight[c]) bytes_in_flight[c] = 0;
  endfunction

  function void idle();
    gnt.ready = 1'b0;
    cpl.valid = 1'b0;
    cpl.cls   = '0;
    cpl.bytes = '0;
  endfunction

  // Completions leave in grant order, each no earlier than its own delay. A
  // split frame is returned in two pieces.
  function void on_grant(grant_rec_t grant);
    longint unsigned due;
    int unsigned first;
    due = grant.cycle + longint'(rng.range(cpl_delay_min, cpl_delay_max));
    if (pending.size() != 0 && pending[$].due > due) due = pending[$].due;
    if (rng.chance(split_percent)) begin
      first = rng.range(1, grant.len - 1);
      pending.push_back('{due: due, cls: grant.cls, bytes: first});
      pending.push_back('{due: due + longint'(rng.below(8)), cls: grant.cls,
                          bytes: grant.len - first});
    end else begin
      pending.push_back('{due: due, cls: grant.cls, bytes: grant.len});
    end
    bytes_in_flight[grant.cls] += longint'(grant.len);
  endfunction

  // A completion with no grant behind it, to probe cpl_ready
  function void inject(int unsigned cls, int unsigned bytes);
    pending.push_back('{due: tb_cycle(), cls: cls, bytes: bytes});
  endfunction

  function void on_reset();
    pending.delete();
    foreach (bytes_in_flight[c]) bytes_in_flight[c] = 0;
  endfunction

  local function bit next_ready();
    case (pattern)
      READY_ALWAYS: return 1'b1;
      READY_NEVER:  return 1'b0;
      READY_RANDOM: return rng.chance(ready_percent);
      default: begin
        if (burst_left == 0) begin
          burst_on   = !burst_on;
          burst_left = rng.range(1, burst_on ? burst_on_max : burst_off_max);
        end
        burst_left--;
        return burst_on;
      end
    endcase
  endfunction

  task run_ready();
    forever begin
      gnt.ready <= next_ready();
      @(gnt.cb);
    end
  endtask

  // Pending completions are dropped on entry to reset. Those injected later
  // are offered during reset, where the block must not take them.
  task run_completions();
    bit showing = 1'b0;
    bit in_reset = 1'b0;
    completion_rec_t shown;
    forever begin
      @(cpl.cb);
      if (!cpl.cb.rst_n) begin
        if (showing && cpl.cb.ready) cpl_accepted_in_reset++;
        if (!in_reset) begin
          showing = 1'b0;
          on_reset();
        end
        in_reset = 1'b1;
      end else begin
        in_reset = 1'b0;
        if (showing && cpl.cb.ready) begin
          showing = 1'b0;
          completions_sent++;
          log.push_back('{due: tb_cycle(), cls: shown.cls, bytes: shown.bytes});
          bytes_in_flight[shown.cls] -= longint'(shown.bytes);
          scoreboard.on_completion(tb_cycle(), shown.cls, shown.bytes);
          watchdog.progress();
        end
      end

      if (!showing && pending.size() != 0 && pending[0].due <= tb_cycle()) begin
        shown   = pending.pop_front();
        showing = 1'b1;
      end

      cpl.valid <= showing;
      cpl.cls   <= CLASS_ID_W'(shown.cls);
      cpl.bytes <= CPL_BYTES_W'(shown.bytes);
    end
  endtask

endclass
