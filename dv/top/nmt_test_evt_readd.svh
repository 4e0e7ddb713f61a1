// ============================================================================
// nmt_test_evt_readd.svh : flows freed while backlogged, then added again
// ============================================================================

// ----------------------------------------------------------------------------
// Shared steps
// ----------------------------------------------------------------------------
class nmt_readd_base extends nmt_cmd_test_base;

  localparam int unsigned SIGMA_ROOMY = 32'h0010_0000;

  function new(nmt_tb_env env, string name);
    super.new(env, name);
  endfunction

  // One frame of the given length, visible before the call returns
  task automatic backlog_visible(int unsigned flow, int unsigned len, string what);
    longint accepted;
    backlog_one(flow, accepted, what, len);
    env.until_cycle(accepted + longint'(N_VIS) + 1);
  endtask

  // Free, added, free, added: the flow is idle after the last add. The
  // commands are spaced, so that a command refused while the block still
  // applies the one before it does not hide the event that follows.
  localparam int unsigned COMMAND_SPACING = 300;

  task automatic add_twice(int unsigned flow, int unsigned tenant, string what);
    env.cycles(COMMAND_SPACING);
    add(flow, tenant, INV_WEIGHT_ONE, CMD_OK, {what, ": first add"});
    collect();
    env.cycles(COMMAND_SPACING);
    remove(flow, CMD_OK, {what, ": remove of the idle flow"});
    collect();
    env.cycles(COMMAND_SPACING);
    add(flow, tenant, INV_WEIGHT_ONE, CMD_OK, {what, ": second add"});
    collect();
  endtask

  // Grants of one flow so far
  function int unsigned flow_grant_count(int unsigned flow);
    int unsigned count = 0;
    foreach (env.monitor.grants[i]) if (env.monitor.grants[i].flow == flow) count++;
    return count;
  endfunction

endclass

// ----------------------------------------------------------------------------
// test-top-readd-listed, test-top-readd-head, test-top-readd-pending
// ----------------------------------------------------------------------------
// A backlogged flow is made free in one of three ways: removed while listed,
// removed while the committed head, or freed by the post-grant event with a
// length of a flow whose removal is pending. It is then added, removed while
// idle and added again, and its next unflagged event must start a new
// backlog (Normanton-TM Block Specification, sections 3.2, 5.4 and 5.5).
// Each way runs on its own, so that a flow left stranded by one does not
// disturb the next.
class nmt_test_readd_backlog extends nmt_readd_base;

  typedef enum int {
    FREED_LISTED,
    FREED_HEAD,
    FREED_PENDING
  } freed_e;

  freed_e kind;

  function new(nmt_tb_env env, string name, freed_e kind);
    super.new(env, name);
    this.kind = kind;
  endfunction

  virtual task body();
    int unsigned tenant;
    int unsigned flow;
    int unsigned other;
    string what;
    grant_rec_t grant;
    longint reply;
    int unsigned log_from;

    error_limit_from_plusargs();
    bring_up();
    tenant = env.rng.below(TENANTS);
    flow   = env.rng.below(FLOWS / 2) * 2;
    other  = flow + 1;
    what   = $sformatf("%s, flow %0d", kind.name(), flow);
    env.watchdog.expect_progress(what, 40_000);
    configure(tenant, 0, INV_WEIGHT_ONE, SIGMA_ROOMY, CMD_OK, {what, ": tenant"});
    add(flow, tenant, INV_WEIGHT_ONE, CMD_OK, {what, ": flow"});
    add(other, tenant, INV_WEIGHT_ONE, CMD_OK, {what, ": other flow"});
    collect();

    // Backlog while disabled, then free the flow
    case (kind)
      FREED_LISTED: begin
        backlog_visible(other, 100, {what, ": head"});
        backlog_visible(flow, 200, {what, ": listed flow"});
        remove(flow, CMD_OK, {what, ": remove of the listed flow"});
        collect();
        qm_forget(flow);
      end
      FREED_HEAD: begin
        backlog_visible(flow, 200, {what, ": head"});
        backlog_visible(other, 100, {what, ": listed flow"});
        remove(flow, CMD_OK, {what, ": remove of the committed head"});
        collect();
        qm_forget(flow);
      end
      default: begin
        // The second frame makes the post-grant event carry a length
        env.qm.reply_delay_min = 200;
        env.qm.reply_delay_max = 200;
        env.qm.add_frame(flow, 200);
        env.qm.add_frame(flow, 250);
        enable(1'b1);
        await_grant(grant, {what, ": grant of the flow"});
        log_from = env.qm.log.size();
        nmt_tb_log::check_eq(64'(grant.flow), 64'(flow), {what, ": granted flow"});
        enable(1'b0);
        remove(flow, CMD_OK, {what, ": remove of the flow in service"});
        collect();
        env.qm.reply_delay_min = 1;
        env.qm.reply_delay_max = 8;
        wait_flow_event(flow, log_from, {what, ": post-grant event"}, reply, 2000);
        nmt_tb_log::check(reply >= 0 && last_effect < reply + longint'(N_VIS), $sformatf(
                          "%s: remove in cycle %0d, post-grant event visible in %0d", what,
                          last_effect, reply + longint'(N_VIS)));
        qm_forget(flow);
        env.until_cycle(reply + longint'(N_VIS) + 1);
        backlog_visible(other, 100, {what, ": head"});
      end
    endcase

    // Two adds after the flow was freed, then its new backlog
    add_twice(flow, tenant, what);
    backlog_visible(flow, 300, {what, ": new backlog after the second add"});

    // Every frame of the tenant goes out as the model gives
    enable(1'b1);
    drain(20_000, what);
    nmt_tb_log::check(flow_grant_count(flow) >= 1, {what, ": no grant of the re-added flow"});
    close_checks(1'b1);
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-flush-readd
// ----------------------------------------------------------------------------
// 24 flows of tenant A, some of them listed and one the committed head, are
// flushed, added to tenant B, flushed again without traffic and added back
// to A. Every flow then gets one frame, and every frame must be granted as
// the model gives.
class nmt_test_flush_readd extends nmt_readd_base;

  localparam int unsigned FLOWS_MOVED = 24;
  localparam int unsigned BACKLOGGED = 8;

  function new(nmt_tb_env env);
    super.new(env, "flush_readd");
  endfunction

  virtual task body();
    int unsigned home;
    int unsigned away;
    int unsigned block;
    int unsigned sigma;
    int unsigned order[$];
    string what;

    error_limit_from_plusargs();
    bring_up();
    home  = env.rng.below(TENANTS / 2) * 2;
    away  = home + 1;
    block = env.rng.below(FLOWS / 32) * 32;
    sigma = scenario_sigma(FLOWS_MOVED * scenario_weight(INV_WEIGHT_ONE));
    configure(home, 0, INV_WEIGHT_ONE, sigma, CMD_OK, "tenant A");
    configure(away, 1, INV_WEIGHT_ONE, sigma, CMD_OK, "tenant B");
    for (int unsigned k = 0; k < FLOWS_MOVED; k++)
      add(block + k, home, INV_WEIGHT_ONE, CMD_OK, "flow of tenant A");
    collect();

    // A head and listed flows, every other flow idle
    for (int unsigned k = 0; k < BACKLOGGED; k++)
      backlog_visible(block + 3 * k, LEN_MIN + 40 * k, "backlog before the flush");
    flush(home, CMD_OK, "flush of tenant A with backlog");
    collect();
    for (int unsigned k = 0; k < BACKLOGGED; k++) qm_forget(block + 3 * k);

    // Into B and out again without traffic, then back into A
    for (int unsigned k = 0; k < FLOWS_MOVED; k++)
      add(block + k, away, INV_WEIGHT_ONE, CMD_OK, "flow added to tenant B");
    flush(away, CMD_OK, "flush of tenant B without traffic");
    for (int unsigned k = 0; k < FLOWS_MOVED; k++)
      add(block + k, home, INV_WEIGHT_ONE, CMD_OK, "flow added back to tenant A");
    collect();

    // One frame for every flow, those backlogged before the flush first
    for (int unsigned k = 0; k < BACKLOGGED; k++) order.push_back(block + 3 * k);
    for (int unsigned k = 0; k < FLOWS_MOVED; k++)
      if (!((block + k) inside {order})) order.push_back(block + k);
    foreach (order[i]) begin
      what = $sformatf("new backlog of flow %0d after the second add", order[i]);
      backlog_visible(order[i], 1000 + 8 * i, what);
    end

    enable(1'b1);
    drain(40_000, "frames of the flows added back");
    foreach (order[i])
      nmt_tb_log::check_eq(64'(flow_grant_count(order[i])), 64'(1), $sformatf(
                           "grants of flow %0d added back", order[i]));
    close_checks(1'b1);
  endtask

endclass
