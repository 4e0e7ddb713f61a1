// ============================================================================
// nmt_tb_qm_model.svh : queue manager model and event source
// ============================================================================
class nmt_tb_qm_model;

  typedef struct {
    int unsigned     flow;
    longint unsigned due;
  } post_grant_t;

  virtual nmt_tb_evt_if evt;
  virtual nmt_tb_gnt_if gnt;
  virtual nmt_tb_sys_if sys;
  nmt_tb_rng            rng;
  nmt_tb_scoreboard     scoreboard;
  nmt_tb_watchdog       watchdog;

  // Event timing knobs
  int unsigned          event_percent = 100;
  int unsigned          unflagged_percent = 0;
  int unsigned          reply_delay_min = 1;
  int unsigned          reply_delay_max = 8;
  bit                   enabled = 1'b1;

  // Frame queues and what the scheduler has been told
  int unsigned          frames[int unsigned][$];
  int unsigned          withdrawn[int unsigned][$];
  bit                   reply_held[int unsigned];
  bit                   announced[int unsigned];
  bit                   in_service[int unsigned];
  bit                   backlog_queued[int unsigned];
  int unsigned          announced_ids[$];
  int unsigned          backlog_fifo[$];
  post_grant_t          replies[$];
  event_rec_t           injected[$];

  // Event on the port
  bit                   showing;
  event_rec_t           shown;
  bit                   shown_post_grant;
  bit                   shown_injected;

  // Counts
  int unsigned          accepted = 0;
  int unsigned          injected_accepted = 0;
  int unsigned          accepted_in_reset = 0;
  int unsigned          grants_seen = 0;
  event_rec_t           log[$];

  function new(virtual nmt_tb_evt_if evt, virtual nmt_tb_gnt_if gnt, virtual nmt_tb_sys_if sys,
               nmt_tb_rng rng, nmt_tb_scoreboard scoreboard, nmt_tb_watchdog watchdog);
    this.evt        = evt;
    this.gnt        = gnt;
    this.sys        = sys;
    this.rng        = rng;
    this.scoreboard = scoreboard;
    this.watchdog   = watchdog;
  endfunction

  function void idle();
    evt.valid = 1'b0;
    evt.flow  = '0;
    evt.len   = '0;
    evt.flags = '0;
  endfunction

  // --------------------------------------------------------------------------
  // Test controls
  // --------------------------------------------------------------------------
  function void add_frame(int unsigned flow, int unsigned len);
    bit was_empty;
    was_empty = !frames.exists(flow) || frames[flow].size() == 0;
    frames[flow].push_back(len);
    if (was_empty) queue_backlog(flow);
  endfunction

  // After a reset the scheduler knows no flow, so every backlogged flow is
  // announced again once the test lets events run.
  function void announce_all();
    foreach (frames[flow]) if (frames[flow].size() != 0) queue_backlog(flow);
  endfunction

  // An event offered as given, ahead of every other one and outside the
  // queue bookkeeping, to probe the block's checks
  function void inject(int unsigned flow, int unsigned len, logic [EVT_FLAGS_W-1:0] flags);
    event_rec_t rec;
    rec.cycle = 0;
    rec.flow  = flow;
    rec.len   = len;
    rec.flags = flags;
    injected.push_back(rec);
  endfunction

  // A flow that a command made free keeps no backlog here. Its frames are
  // set aside, because a grant decided before the command's effect cycle can
  // still arrive for the head frame.
  function void withdraw(int unsigned flow);
    int unsigned none[$];
    if (frames.exists(flow)) begin
      foreach (frames[flow][k]) withdrawn[flow].push_back(frames[flow][k]);
      frames[flow] = none;
    end
    announced[flow] = 1'b0;
  endfunction

  // No frame, no event owed and not in service: the block holds it idle
  function bit is_idle(int unsigned flow);
    if (frames.exists(flow) && frames[flow].size() != 0) return 1'b0;
    if (announced.exists(flow) && announced[flow]) return 1'b0;
    if (in_service.exists(flow) && in_service[flow]) return 1'b0;
    return 1'b1;
  endfunction

  // Every frame granted and every post-grant event sent
  function bit drained();
    if (showing || replies.size() != 0 || backlog_fifo.size() != 0 || injected.size() != 0)
      return 1'b0;
    foreach (in_service[flow]) if (in_service[flow]) return 1'b0;
    return backlogged_flows() == 0;
  endfunction

  function int unsigned backlogged_flows();
    int unsigned count = 0;
    foreach (frames[flow]) if (frames[flow].size() != 0) count++;
    return count;
  endfunction

  local function void queue_backlog(int unsigned flow);
    if (announced.exists(flow) && announced[flow]) return;
    if (in_service.exists(flow) && in_service[flow]) return;
    if (backlog_queued.exists(flow) && backlog_queued[flow]) return;
    backlog_queued[flow] = 1'b1;
    backlog_fifo.push_back(flow);
  endfunction

  local function int unsigned head_len(int unsigned flow);
    if (!frames.exists(flow) || frames[flow].size() == 0) return 0;
    return frames[flow][0];
  endfunction

  // --------------------------------------------------------------------------
  // Grants
  // --------------------------------------------------------------------------
  // The model watches the grant channel in its own loop, ahead of choosing
  // the next event, so that a post-grant event can be offered in the cycle
  // right after the grant transfer. A reply due at edge e is offered from
  // cycle e + 1.
  function void on_grant(grant_rec_t grant);
    string tag;
    tag = $sformatf("grant of flow %0d at cycle %0d", grant.flow, grant.cycle);
    grants_seen++;
    if (in_service.exists(grant.flow) && in_service[grant.flow]) begin
      nmt_tb_log::error({tag, ": flow granted again before its post-grant event"});
      return;
    end
    if ((!frames.exists(grant.flow) || frames[grant.flow].size() == 0) &&
        withdrawn.exists(grant.flow) && withdrawn[grant.flow].size() != 0) begin
      nmt_tb_log::check_eq(64'(grant.len), 64'(withdrawn[grant.flow][0]), {
                           tag, ": length of a withdrawn frame"});
      withdrawn[grant.flow].delete();
      in_service[grant.flow] = 1'b1;
      owe_reply(grant);
      return;
    end
    if (!frames.exists(grant.flow) || frames[grant.flow].size() == 0) begin
      nmt_tb_log::error({tag, ": flow has no frame queued"});
      return;
    end
    nmt_tb_log::check(announced.exists(grant.flow) && announced[grant.flow],
                      {tag, ": no backlog event for the flow was accepted"});
    nmt_tb_log::check_eq(64'(grant.len), 64'(frames[grant.flow][0]), {tag, ": length"});

    void'(frames[grant.flow].pop_front());
    in_service[grant.flow] = 1'b1;
    owe_reply(grant);
  endfunction

  // A held reply waits until the test sets its due edge
  local function void owe_reply(grant_rec_t grant);
    longint unsigned due;
    due = grant.cycle + longint'(rng.range(reply_delay_min, reply_delay_max)) - 1;
    if (reply_held.exists(grant.flow) && reply_held[grant.flow]) due = '1;
    replies.push_back('{flow: grant.flow, due: due});
  endfunction

  // --------------------------------------------------------------------------
  // Event port
  // --------------------------------------------------------------------------
  local function bit pick_reply(output event_rec_t rec);
    int index = -1;
    foreach (replies[i])
      if (replies[i].due <= tb_cycle() && (index < 0 || replies[i].due < replies[index].due))
        index = i;
    if (index < 0) return 0;
    rec.flow  = replies[index].flow;
    rec.len   = head_len(rec.flow);
    rec.flags = '0;
    rec.flags[EVT_FLAG_POST_GRANT] = 1'b1;
    rec.flags[EVT_FLAG_EMPTY] = rec.len == 0;
    replies.delete(index);
    return 1;
  endfunction

  local function bit pick_backlog(output event_rec_t rec);
    while (backlog_fifo.size() != 0) begin
      rec.flow = backlog_fifo.pop_front();
      backlog_queued[rec.flow] = 1'b0;
      rec.len = head_len(rec.flow);
      rec.flags = '0;
      if (rec.len != 0) return 1;
    end
    return 0;
  endfunction

  // A repeated, unflagged event for a flow the scheduler already holds. A
  // flow in service is a legal choice, so that the event can cross a grant.
  // The block does not use the length of a coalesced event, so any legal
  // length is sent.
  // Flows leave announced_ids lazily, when a pick finds them no longer
  // announced, so one pick costs a few draws.
  local function bit pick_unflagged(output event_rec_t rec);
    int unsigned index;
    int unsigned flow;
    forever begin
      if (announced_ids.size() == 0) return 0;
      index = rng.below(announced_ids.size());
      flow  = announced_ids[index];
      if (announced.exists(flow) && announced[flow]) break;
      announced_ids[index] = announced_ids[$];
      void'(announced_ids.pop_back());
    end
    if (head_len(flow) == 0) return 0;
    rec.flow  = flow;
    rec.len   = rng.range(LEN_MIN, LEN_MAX);
    rec.flags = '0;
    return 1;
  endfunction

  local function void accept(event_rec_t rec, bit post_grant, bit probe);
    rec.cycle = tb_cycle();
    accepted++;
    log.push_back(rec);
    scoreboard.on_event(rec);
    watchdog.progress();
    if (probe) begin
      injected_accepted++;
    end else if (post_grant) begin
      in_service[rec.flow] = 1'b0;
      if (rec.flags[EVT_FLAG_EMPTY]) begin
        announced[rec.flow] = 1'b0;
        if (head_len(rec.flow) != 0) queue_backlog(rec.flow);
      end
    end else if (rec.len != 0) begin
      if (!(announced.exists(rec.flow) && announced[rec.flow])) announced_ids.push_back(rec.flow);
      announced[rec.flow] = 1'b1;
    end
  endfunction

  // A reset loses every grant, so the model forgets them and announces its
  // backlogged flows again. Events go on being offered during reset, where
  // the block must not take them.
  function void on_reset();
    showing = 1'b0;
    replies.delete();
    injected.delete();
    backlog_fifo.delete();
    announced.delete();
    announced_ids.delete();
    in_service.delete();
    backlog_queued.delete();
    withdrawn.delete();
    announce_all();
  endfunction

  task run();
    event_rec_t rec;
    grant_rec_t grant;
    bit post_grant;
    bit in_reset = 1'b0;
    forever begin
      @(evt.cb);
      if (!evt.cb.rst_n) begin
        if (showing && evt.cb.ready) accepted_in_reset++;
        if (!in_reset) on_reset();
        in_reset = 1'b1;
      end else begin
        in_reset = 1'b0;
        if (showing && evt.cb.ready) begin
          accept(shown, shown_post_grant, shown_injected);
          showing = 1'b0;
        end
        if (gnt.cb.valid && gnt.cb.ready) begin
          grant.cycle   = tb_cycle();
          grant.flow    = 32'(gnt.cb.flow);
          grant.cls     = 32'(gnt.cb.cls);
          grant.len     = 32'(gnt.cb.len);
          grant.time_ns = gnt.cb.time_ns;
          on_grant(grant);
        end
      end

      if (!showing && enabled && rng.chance(event_percent)) begin
        shown_injected = 1'b0;
        post_grant = 1'b0;
        if (injected.size() != 0) begin
          rec = injected.pop_front();
          showing = 1'b1;
          shown_injected = 1'b1;
        end
        if (!showing) begin
          post_grant = 1'b1;
          showing = pick_reply(rec);
        end
        if (!showing) begin
          post_grant = 1'b0;
          showing = pick_backlog(rec);
        end
        if (!showing && rng.chance(unflagged_percent)) showing = pick_unflagged(rec);
        if (showing) begin
          shown = rec;
          shown_post_grant = post_grant;
        end
      end

      evt.valid <= showing;
      evt.flow  <= FLOW_ID_W'(shown.flow);
      evt.len   <= LEN_W'(shown.len);
      evt.flags <= shown.flags;
    end
  endtask

endclass
