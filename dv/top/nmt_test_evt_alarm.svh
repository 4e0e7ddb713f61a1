// ============================================================================
// nmt_test_evt_alarm.svh : cycle of the starvation alarm
// ============================================================================

// ----------------------------------------------------------------------------
// Expected alarm cycle
// ----------------------------------------------------------------------------
// The age counter of a class counts the cycles in which the class may take
// part and no decision of the class is issued, and returns to zero otherwise
// (Normanton-TM Block Specification, section 9.2). In these tests the class
// is enabled, unpaused, unshaped and far below its in-flight limit, so it
// may take part exactly while one of its tenants is listed and the block
// enable is seen. Each tenant is listed from the visibility cycle of the
// input that lists it to its decision cycle, taken from gnt_time, and
// while its pause is not seen. ALARM and ERR_STARVATION are set in the
// cycle after the count reaches the limit, and irq follows one cycle later
// (sections 4.4, 4.6 and 9.4). Both registers are polled in turn, and every
// value read is checked against the cycle it belongs to.
class nmt_alarm_base extends nmt_cmd_test_base;

  typedef struct {
    longint from;
    longint ended;
    string  what;
  } listing_t;

  typedef struct {
    longint    cycle;
    bit        class_status;
    reg_data_t value;
  } alarm_read_t;

  listing_t           listings[$];
  longint             enable_seen = -1;
  alarm_read_t        alarm_reads[$];
  longint             xoff_cycle[$];
  logic [CLASSES-1:0] xoff_value[$];

  // Idle flows that get their first frame all at once, so that the block
  // has a burst of new backlogs to apply around a listing of the class
  localparam int unsigned LOAD_TENANTS = 2;
  localparam int unsigned LOAD_FLOWS_EACH = 16;
  localparam int unsigned LOAD_FLOWS = LOAD_TENANTS * LOAD_FLOWS_EACH;
  localparam int unsigned LOAD_CLASS = 3;

  int unsigned load_flows[$];

  function new(nmt_tb_env env, string name);
    super.new(env, name);
  endfunction

  task automatic setup_load(int unsigned first_tenant, int unsigned first_flow);
    int unsigned flows[$];
    int unsigned inv[$];
    set_class_sigma(LOAD_CLASS, scenario_sigma(LOAD_TENANTS * scenario_weight(INV_WEIGHT_ONE)));
    load_flows.delete();
    for (int unsigned t = 0; t < LOAD_TENANTS; t++) begin
      flows.delete();
      inv.delete();
      for (int unsigned k = 0; k < LOAD_FLOWS_EACH; k++) begin
        flows.push_back(first_flow + t * LOAD_FLOWS_EACH + k);
        inv.push_back(INV_WEIGHT_ONE);
        load_flows.push_back(first_flow + t * LOAD_FLOWS_EACH + k);
      end
      setup_tenant(first_tenant + t, LOAD_CLASS, INV_WEIGHT_ONE, flows, inv);
    end
  endtask

  function void load_burst();
    foreach (load_flows[i]) env.qm.add_frame(load_flows[i], env.rng.range(LEN_MIN, LEN_MAX));
  endfunction

  // A tenant listed from cycle from up to its decision in cycle ended, or
  // without end for ended below zero
  function void listed(longint from, longint ended, string what);
    listings.push_back('{from: from, ended: ended, what: what});
  endfunction

  // Pause inputs as driven, each with the cycle whose ending edge samples
  // it. A class's pause is seen N_XOFF cycles later.
  task automatic start_pause_log();
    xoff_cycle.delete();
    xoff_value.delete();
    fork
      forever begin
        @(env.sys.cb);
        if (xoff_value.size() == 0 || env.sys.xoff != xoff_value[$]) begin
          xoff_cycle.push_back(env.cycle_now());
          xoff_value.push_back(env.sys.xoff);
        end
      end
    join_none
  endtask

  function bit pause_seen(int unsigned cls, longint cycle);
    bit seen = 1'b0;
    foreach (xoff_cycle[i]) if (xoff_cycle[i] + longint'(N_XOFF) <= cycle) seen = xoff_value[i][cls];
    return seen;
  endfunction

  function bit decided_in(int unsigned cls, longint cycle);
    foreach (env.monitor.grants[i])
      if (env.monitor.grants[i].cls == cls && decision_of(env.monitor.grants[i]) == cycle)
        return 1'b1;
    return 1'b0;
  endfunction

  // First cycle in which the alarm must read set, and the first cycle of the
  // span that the counter counted to reach the limit. -1 when the count
  // never reaches the limit up to the last cycle.
  function void alarm_due(int unsigned cls, longint first, longint last, int unsigned limit,
                          output longint due, output longint span_start, output string span_what);
    int unsigned count = 0;
    bit may;
    due        = -1;
    span_start = -1;
    span_what  = "";
    for (longint n = first; n <= last; n++) begin
      may = enable_seen >= 0 && n >= enable_seen && !pause_seen(cls, n);
      if (may) begin
        may = 1'b0;
        foreach (listings[i])
          if (n >= listings[i].from && (listings[i].ended < 0 || n < listings[i].ended)) may = 1'b1;
      end
      if (!may || decided_in(cls, n)) begin
        count = 0;
        continue;
      end
      count++;
      if (count == 1) begin
        span_start = n;
        span_what  = "a listing from before";
        foreach (listings[i]) if (listings[i].from == n) span_what = listings[i].what;
      end
      if (count == limit) begin
        due = n + 1;
        return;
      end
    end
  endfunction

  // Reads CLASS_STATUS and ERR_STATUS in turn, back to back, and keeps every
  // value with the cycle it belongs to, until both show the alarm or the
  // last cycle has passed. ALARM rose in a cycle r with clear_seen < r <=
  // set_seen.
  task automatic poll_alarm(int unsigned cls, longint last_cycle, output longint clear_seen,
                            output longint set_seen);
    axil_result_t result;
    longint cycle;
    bit class_turn;
    bit error_set;
    clear_seen = -1;
    set_seen   = -1;
    class_turn = 1'b1;
    error_set  = 1'b0;
    alarm_reads.delete();
    env.watchdog.expect_progress("alarm watch", int'(last_cycle - env.cycle_now()) + 2000);
    while (env.cycle_now() < last_cycle && !(set_seen >= 0 && error_set)) begin
      raw_read(class_turn ? class_reg(cls, CLASS_STATUS) : REG_ERR_STATUS, 0, 0, result);
      if (!result.done) return;
      cycle = env.cycle_of(result.addr_edge) + 1;
      alarm_reads.push_back('{cycle: cycle, class_status: class_turn, value: result.data});
      if (class_turn && result.data[1] && set_seen < 0) set_seen = cycle;
      if (class_turn && !result.data[1] && set_seen < 0) clear_seen = cycle;
      if (!class_turn && result.data[ERR_STARVATION]) error_set = 1'b1;
      class_turn = !class_turn;
    end
  endtask

  // Every polled value of ALARM and ERR_STARVATION must read zero before the
  // due cycle and one from it on, and each register must have been read on
  // both sides of it
  function void check_alarm_reads(int unsigned cls, longint due);
    string names[2] = '{"CLASS_STATUS.ALARM", "ERR_STATUS.ERR_STARVATION"};
    int unsigned reads[2];
    int unsigned wrong[2];
    bit read_before[2];
    bit read_after[2];
    longint first_cycle[2];
    bit first_value[2];
    int k;
    bit observed;
    for (int r = 0; r < 2; r++) begin
      reads[r]  = 0;
      wrong[r]  = 0;
      read_before[r] = 1'b0;
      read_after[r]  = 1'b0;
      first_cycle[r] = -1;
      first_value[r] = 1'b0;
    end
    foreach (alarm_reads[i]) begin
      k = alarm_reads[i].class_status ? 0 : 1;
      observed = alarm_reads[i].class_status ? alarm_reads[i].value[1] :
          alarm_reads[i].value[ERR_STARVATION];
      reads[k]++;
      if (alarm_reads[i].cycle < due) read_before[k] = 1'b1;
      else read_after[k] = 1'b1;
      if (observed != (alarm_reads[i].cycle >= due)) begin
        if (wrong[k] == 0) begin
          first_cycle[k] = alarm_reads[i].cycle;
          first_value[k] = observed;
        end
        wrong[k]++;
      end
    end
    for (int r = 0; r < 2; r++) begin
      nmt_tb_log::check(wrong[r] == 0, $sformatf(
                        "class %0d: %s wrong in %0d of %0d reads, the first in cycle %0d reading %0d, alarm due in cycle %0d",
                        cls, names[r], wrong[r], reads[r], first_cycle[r], first_value[r], due));
      nmt_tb_log::check(read_before[r] && read_after[r], $sformatf(
                        "class %0d: %s not read on both sides of the due cycle %0d", cls,
                        names[r], due));
    end
  endfunction

  // Reads CLASS_STATUS back to back over the window, then checks the alarm
  // against the cycle derived from the listings and the grants, counted from
  // a cycle in which the count is known to be zero. The reads bracket the
  // rise between the last one that read clear and the first one that read
  // set. irq gives the cycle of ERR_STARVATION exactly.
  task automatic watch_and_check(int unsigned cls, longint count_from, longint watch_from,
                                 longint watch_to, int unsigned limit, string expected_start,
                                 output longint due);
    longint clear_seen;
    longint set_seen;
    longint span_start;
    string span_what;
    reg_data_t value;
    longint effect;

    env.until_cycle(watch_from);
    poll_alarm(cls, watch_to, clear_seen, set_seen);
    nmt_tb_log::check(set_seen >= 0, $sformatf("class %0d: alarm not set by cycle %0d", cls,
                                               watch_to));

    // Every decision of the window has left the grant FIFO
    env.dma.pattern = READY_ALWAYS;
    env.cycles(200);
    alarm_due(cls, count_from, watch_to + 200, limit, due, span_start, span_what);
    nmt_tb_log::info($sformatf(
                     "class %0d: count from cycle %0d (%s), alarm due in %0d, read clear in %0d and set in %0d, %0d cycles between the two reads",
                     cls, span_start, span_what, due, clear_seen, set_seen, set_seen - clear_seen));
    if (due < 0) begin
      nmt_tb_log::error($sformatf("class %0d: the count never reaches %0d, case not reached", cls,
                                  limit));
      return;
    end
    nmt_tb_log::check(span_what == expected_start, $sformatf(
                      "class %0d: count starts at '%s', case needs '%s'", cls, span_what,
                      expected_start));
    nmt_tb_log::check(clear_seen >= 0 && clear_seen < due && due <= set_seen, $sformatf(
                      "class %0d: alarm due in cycle %0d, read clear in %0d and set in %0d", cls,
                      due, clear_seen, set_seen));
    check_alarm_reads(cls, due);
    check_irq_edge(due + 1, 1'b1, $sformatf("class %0d: irq from ERR_STARVATION", cls));
    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value), 64'(1 << ERR_STARVATION), "ERR_STATUS after the alarm");
    env.master.read_ok(class_reg(cls, CLASS_STATUS), value);
    nmt_tb_log::check_eq(64'(value[1]), 64'(1), "CLASS_STATUS.ALARM after the alarm");
    write_at(class_reg(cls, CLASS_STATUS), 32'h2, '1, effect, "alarm clear");
    write_at(REG_ERR_STATUS, 1 << ERR_STARVATION, '1, effect, "starvation clear");
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-alarm-passed-over
// ----------------------------------------------------------------------------
// Class 1 holds one tenant of two flows. Its first grant is taken while class
// 0 is paused, and its refill outcome lists it again N_REF cycles later,
// when class 0 floods and class 2 is backlogged below it. A burst of new
// backlogs in class 3 becomes visible around the outcome. The count of class
// 1 runs from the outcome, and at CLASS_AGE = 50 the alarm must rise exactly
// 50 cycles after it. The limit is written only once the first grant is
// seen, because the block may hold its first decision after the enable for
// longer than the limit.
class nmt_test_alarm_passed_over extends nmt_alarm_base;

  localparam int unsigned LIMIT = 50;
  localparam int unsigned LOW_TENANTS = 2;

  function new(nmt_tb_env env);
    super.new(env, "alarm_passed_over");
  endfunction

  virtual task body();
    int unsigned first_tenant;
    int unsigned first_flow;
    int unsigned victim;
    int unsigned head;
    int unsigned listed_flow;
    int unsigned low_flows[$];
    int unsigned low_tenant;
    grant_rec_t grant;
    longint accepted;
    longint effect;
    longint decision;
    longint due;
    longint resumed;
    int unsigned passed;

    error_limit_from_plusargs();
    bring_up();
    start_pause_log();
    first_tenant = env.rng.below(TENANTS - FLOOD_TENANTS - 1 - LOW_TENANTS - LOAD_TENANTS);
    first_flow   = env.rng.below((FLOWS - FLOOD_FLOWS - 64) / 16) * 16;
    victim       = first_tenant + FLOOD_TENANTS;
    head         = first_flow + FLOOD_FLOWS;
    listed_flow  = head + 1;
    setup_flood(first_tenant, first_flow);
    setup_tenant(victim, 1, INV_WEIGHT_ONE, '{head, listed_flow}, '{INV_WEIGHT_ONE,
                                                                  INV_WEIGHT_ONE});
    set_class_sigma(2, scenario_sigma(LOW_TENANTS * scenario_weight(INV_WEIGHT_ONE)));
    for (int unsigned t = 0; t < LOW_TENANTS; t++) begin
      low_tenant = victim + 1 + t;
      low_flows  = '{head + 2 + 2 * t, head + 3 + 2 * t};
      setup_tenant(low_tenant, 2, INV_WEIGHT_ONE, low_flows, '{INV_WEIGHT_ONE, INV_WEIGHT_ONE});
    end
    setup_load(victim + 1 + LOW_TENANTS, head + 2 + 2 * LOW_TENANTS);
    collect();
    write_at(REG_IRQ_ENABLE, 1 << ERR_STARVATION, '1, effect, "starvation enable");

    // The long head keeps the short listed frame ahead of any next frame of
    // the head, so the victim refills at its grant instead of deferring
    set_pause(0, 1'b1);
    backlog_one(head, accepted, "victim head", LEN_MAX);
    env.until_cycle(accepted + longint'(N_VIS) + 1);
    listed(accepted + longint'(N_VIS), -1, "victim listed by its first backlog");
    backlog_one(listed_flow, accepted, "victim listed flow", LEN_MIN);
    env.until_cycle(accepted + longint'(N_VIS) + 1);
    for (int unsigned k = 0; k < 2 * LOW_TENANTS; k++) frames(head + 2 + k, 40, LEN_MIN, LEN_MAX);
    start_flood();
    write_at(REG_CTRL, 32'h1, '1, effect, "enable");
    enable_seen = effect + longint'(N_VIS);

    // First decision: class 0 paused, so class 1
    await_grant(grant, "first grant of the victim");
    nmt_tb_log::check(grant.flow == head && grant.cls == 1, $sformatf(
                      "first grant: flow %0d class %0d, expected flow %0d class 1", grant.flow,
                      grant.cls, head));
    decision = decision_of(grant);
    listings[0].ended = decision;
    listed(decision + longint'(N_REFILL), -1, "refill outcome");
    load_burst();
    set_pause(0, 1'b0);
    resumed = env.cycle_now() + 1 + longint'(N_XOFF);
    write_at(class_reg(1, CLASS_AGE), LIMIT, '1, effect, "age limit");
    nmt_tb_log::check(resumed + 8 < decision + longint'(N_REFILL) &&
                      effect + longint'(N_VIS) < decision + longint'(N_REFILL), $sformatf(
                      "class 0 resumed in cycle %0d and limit seen in %0d, not before the refill outcome in %0d",
                      resumed, effect + longint'(N_VIS), decision + longint'(N_REFILL)));

    watch_and_check(1, decision, decision + longint'(N_REFILL) - 20,
                    decision + longint'(N_REFILL) + longint'(LIMIT) + 200, LIMIT,
                    "refill outcome", due);

    // Class 1 was passed over by class 0 with class 2 backlogged
    passed = 0;
    foreach (env.monitor.grants[i])
      if (env.monitor.grants[i].cls == 0 &&
          decision_of(env.monitor.grants[i]) >= decision + longint'(N_REFILL) &&
          decision_of(env.monitor.grants[i]) < due)
        passed++;
    nmt_tb_log::info($sformatf("%0d class-0 decisions while class 1 waited", passed));
    nmt_tb_log::check(class_grants(1) == 1, "victim granted once before its alarm");
    for (int unsigned k = 0; k < 2 * LOW_TENANTS; k++)
      nmt_tb_log::check(env.qm.frames[head + 2 + k].size() != 0, $sformatf(
                        "class 2 flow %0d still backlogged after the alarm", head + 2 + k));

    stop_flood();
    drain(80_000, "flood, victim and class 2");
    write_at(REG_IRQ_ENABLE, 32'h0, '1, effect, "interrupts off");
    close_checks(1'b1);
  endtask

endclass

// ----------------------------------------------------------------------------
// test-top-alarm-alone
// ----------------------------------------------------------------------------
// Class 1 is the only class with tenants and the grant channel is held, so
// decisions stop once the grant FIFO is full. The number of decisions that
// fill it is measured first with the alarm off, from the decision cycles of
// the grants held, and CNT_GRANTS must have counted them while they were
// held (Normanton-TM Block Specification, section 4.7). Then fillers, one-flow tenants with short
// frames, and the victim, a tenant whose long head ranks it last, take
// exactly that many decisions, so the victim's decision fills the FIFO. Its
// refill outcome lists it N_REF cycles later with no decision possible, and
// at CLASS_AGE = 30 the alarm must rise exactly 30 cycles after the outcome.
// The limit is written once CNT_GRANTS shows the victim's decision, because
// the block may hold decisions longer than the limit while it takes the
// fillers' backlog. A burst of new backlogs in class 3, paused, follows at
// once, so that they become visible around the outcome.
class nmt_test_alarm_alone extends nmt_alarm_base;

  localparam int unsigned LIMIT = 30;
  localparam int unsigned PROBE_TENANTS = 28;

  function new(nmt_tb_env env);
    super.new(env, "alarm_alone");
  endfunction

  // CNT_GRANTS once it has not moved for the given number of cycles
  task automatic settled_grants(int unsigned quiet, int unsigned limit, output int unsigned count);
    reg_data_t value;
    longint changed;
    longint deadline;
    env.master.read_ok(REG_CNT_GRANTS, value);
    count    = 32'(value);
    changed  = env.cycle_now();
    deadline = env.cycle_now() + longint'(limit);
    env.watchdog.expect_progress("CNT_GRANTS settling", limit + 200);
    while (env.cycle_now() < changed + longint'(quiet) && env.cycle_now() < deadline) begin
      env.cycles(16);
      env.master.read_ok(REG_CNT_GRANTS, value);
      if (32'(value) != count) begin
        count   = 32'(value);
        changed = env.cycle_now();
      end
    end
  endtask

  virtual task body();
    int unsigned first_tenant;
    int unsigned first_flow;
    int unsigned filler_tenant;
    int unsigned filler_first;
    int unsigned victim;
    int unsigned head;
    int unsigned listed_flow;
    int unsigned base_count;
    int unsigned held_count;
    int unsigned counted;
    int unsigned capacity;
    longint ready_cycle;
    int unsigned fillers;
    int unsigned filler_flow[$];
    longint filler_seen[$];
    longint victim_seen;
    longint accepted;
    longint effect;
    longint due;
    reg_data_t value;

    error_limit_from_plusargs();
    bring_up();
    start_pause_log();
    first_tenant  = env.rng.below(TENANTS - 2 * PROBE_TENANTS - 1 - LOAD_TENANTS);
    filler_tenant = first_tenant + PROBE_TENANTS;
    victim        = first_tenant + 2 * PROBE_TENANTS;
    first_flow    = env.rng.below((FLOWS - 2 * PROBE_TENANTS - 64) / 16) * 16;
    filler_first  = first_flow + PROBE_TENANTS;
    head          = first_flow + 2 * PROBE_TENANTS;
    listed_flow   = head + 1;
    set_class_sigma(1, scenario_sigma((2 * PROBE_TENANTS + 1) * scenario_weight(INV_WEIGHT_ONE)));
    for (int unsigned t = 0; t < 2 * PROBE_TENANTS; t++)
      setup_tenant(first_tenant + t, 1, INV_WEIGHT_ONE, '{first_flow + t}, '{INV_WEIGHT_ONE});
    setup_tenant(victim, 1, INV_WEIGHT_ONE, '{head, listed_flow}, '{INV_WEIGHT_ONE,
                                                                  INV_WEIGHT_ONE});
    setup_load(victim + 1, head + 2);
    collect();
    set_pause(LOAD_CLASS, 1'b1);

    // Decisions that fill the grant FIFO, with the alarm off
    env.dma.pattern = READY_NEVER;
    for (int unsigned t = 0; t < PROBE_TENANTS; t++) frames(first_flow + t, 1, LEN_MIN, LEN_MIN);
    enable(1'b1);
    wait_grant_valid("first decision with the grant channel held", 20_000);
    settled_grants(600, 20_000, counted);
    ready_cycle     = env.cycle_now() + 1;
    env.dma.pattern = READY_ALWAYS;
    drain(40_000, "FIFO fill traffic");
    capacity = 0;
    foreach (env.monitor.grants[i]) if (decision_of(env.monitor.grants[i]) < ready_cycle) capacity++;
    nmt_tb_log::info($sformatf("%0d decisions fill the grant FIFO, CNT_GRANTS read %0d", capacity,
                               counted));
    nmt_tb_log::check_eq(64'(counted), 64'(capacity), "CNT_GRANTS with the grants held");
    nmt_tb_log::check(capacity >= 2 && capacity < PROBE_TENANTS, $sformatf(
                      "%0d decisions with the grant channel held, %0d tenants backlogged",
                      capacity, PROBE_TENANTS));
    enable(1'b0);
    env.cycles(N_VIS + N_REFILL + 64);
    if (capacity < 2 || capacity >= PROBE_TENANTS) begin
      close_checks(1'b1);
      return;
    end

    // Fresh fillers start at the class key like the victim, and their short
    // frames rank them before its long head
    write_at(REG_IRQ_ENABLE, 1 << ERR_STARVATION, '1, effect, "starvation enable");
    env.dma.pattern = READY_NEVER;
    fillers = capacity - 1;
    for (int unsigned t = 0; t < fillers; t++) begin
      filler_flow.push_back(filler_first + t);
      backlog_one(filler_first + t, accepted, "filler", LEN_MIN);
      filler_seen.push_back(accepted + longint'(N_VIS));
    end
    backlog_one(head, accepted, "victim head", LEN_MAX);
    victim_seen = accepted + longint'(N_VIS);
    backlog_one(listed_flow, accepted, "victim listed flow", LEN_MIN);
    env.until_cycle(accepted + longint'(N_VIS) + 1);
    env.master.read_ok(REG_CNT_GRANTS, value);
    base_count = 32'(value);
    write_at(REG_CTRL, 32'h1, '1, effect, "enable");
    enable_seen = effect + longint'(N_VIS);

    // The limit goes in as soon as the last decision shows
    env.watchdog.expect_progress("decisions that fill the FIFO", 20_000);
    do begin
      env.master.read_ok(REG_CNT_GRANTS, value);
      held_count = 32'(value) - base_count;
    end while (held_count < capacity && env.cycle_now() < enable_seen + 20_000);
    write_at(class_reg(1, CLASS_AGE), LIMIT, '1, effect, "age limit");
    load_burst();
    nmt_tb_log::info($sformatf("decision %0d of %0d seen by cycle %0d, limit seen from %0d",
                               held_count, capacity, env.cycle_now(), effect + longint'(N_VIS)));

    watch_and_check_alone(effect + longint'(N_VIS), fillers, filler_flow, filler_seen,
                          victim_seen, head, listed_flow, due);

    set_pause(LOAD_CLASS, 1'b0);
    drain(40_000, "victim, fillers and the class 3 burst");
    write_at(REG_IRQ_ENABLE, 32'h0, '1, effect, "interrupts off");
    close_checks(1'b1);
  endtask

  // The window runs from the cycle in which the limit is seen. No grant
  // leaves until it is over, so the listings are filled in from the grants
  // after.
  task automatic watch_and_check_alone(longint from, int unsigned fillers,
                                       int unsigned filler_flow[$], longint filler_seen[$],
                                       longint victim_seen, int unsigned head,
                                       int unsigned listed_flow, output longint due);
    longint clear_seen;
    longint set_seen;
    longint watch_to;
    longint span_start;
    longint victim_decision[$];
    string span_what;
    reg_data_t value;
    longint effect;
    longint filler_decision;
    int unsigned during;

    due = -1;
    watch_to = from + longint'(N_REFILL) + longint'(LIMIT) + 300;
    poll_alarm(1, watch_to, clear_seen, set_seen);
    nmt_tb_log::check(set_seen >= 0, "class 1: alarm not set");
    env.dma.pattern = READY_ALWAYS;
    env.watchdog.expect_progress("grants after the window", 4000);
    while (class_grants(1) < PROBE_TENANTS + fillers + 2) @(env.sys.cb);

    // Listings of the victim and the fillers, from the grants
    foreach (env.monitor.grants[i])
      if (decision_of(env.monitor.grants[i]) >= enable_seen &&
          (env.monitor.grants[i].flow == head || env.monitor.grants[i].flow == listed_flow))
        victim_decision.push_back(decision_of(env.monitor.grants[i]));
    if (victim_decision.size() < 1) begin
      nmt_tb_log::error("victim not granted");
      return;
    end
    listed(victim_seen, victim_decision[0], "victim listed by its first backlog");
    listed(victim_decision[0] + longint'(N_REFILL),
           (victim_decision.size() > 1) ? victim_decision[1] : -1, "refill outcome");
    foreach (filler_flow[k]) begin
      filler_decision = -1;
      foreach (env.monitor.grants[i])
        if (env.monitor.grants[i].flow == filler_flow[k] &&
            decision_of(env.monitor.grants[i]) >= enable_seen)
          filler_decision = decision_of(env.monitor.grants[i]);
      listed(filler_seen[k], filler_decision, "filler listed by its backlog");
    end
    nmt_tb_log::check(victim_decision[0] + longint'(N_REFILL) > from, $sformatf(
                      "victim decided in cycle %0d, its refill outcome not after the limit is seen in %0d",
                      victim_decision[0], from));

    alarm_due(1, from, watch_to + 200, LIMIT, due, span_start, span_what);
    nmt_tb_log::info($sformatf(
                     "class 1: victim decided in %0d, count from cycle %0d (%s), alarm due in %0d, read clear in %0d and set in %0d, %0d cycles between the two reads",
                     victim_decision[0], span_start, span_what, due, clear_seen, set_seen,
                     set_seen - clear_seen));
    if (due < 0) begin
      nmt_tb_log::error($sformatf("class 1: the count never reaches %0d, case not reached",
                                  LIMIT));
      return;
    end
    nmt_tb_log::check(span_what == "refill outcome", $sformatf(
                      "class 1: count starts at '%s', case needs the refill outcome", span_what));
    during = 0;
    foreach (env.monitor.grants[i])
      if (decision_of(env.monitor.grants[i]) >= span_start &&
          decision_of(env.monitor.grants[i]) < due)
        during++;
    nmt_tb_log::check(during == 0, $sformatf("%0d decisions while the grant FIFO was full",
                                             during));
    nmt_tb_log::check(clear_seen >= 0 && clear_seen < due && due <= set_seen, $sformatf(
                      "class 1: alarm due in cycle %0d, read clear in %0d and set in %0d", due,
                      clear_seen, set_seen));
    check_alarm_reads(1, due);
    check_irq_edge(due + 1, 1'b1, "class 1: irq from ERR_STARVATION");
    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::check_eq(64'(value), 64'(1 << ERR_STARVATION), "ERR_STATUS after the alarm");
    write_at(class_reg(1, CLASS_STATUS), 32'h2, '1, effect, "alarm clear");
    write_at(REG_ERR_STATUS, 1 << ERR_STARVATION, '1, effect, "starvation clear");
  endtask

endclass
