// ============================================================================
// nmt_test_sc_rate.svh : grant rate with every flow backlogged
// ============================================================================
// Every flow of the build is backlogged over every tenant, the queue manager
// offers an event in every cycle, one command is queued every 1,000 cycles and
// the grant channel is always ready. The window opens once every flow's first
// event is visible, so that the model holds every flow backlogged, and grants
// are counted by decision cycle within it. The figures are printed on RATE
// lines with the list-engine and decision counters, and only a failure of
// the run itself fails the test.
`include "nmt_tb_rt_counters.svh"

typedef enum int {
  RATE_UNIFORM,
  RATE_ONE_TENANT,
  RATE_DOMINANT,
  RATE_ONE_SLOT_CLASS,
  RATE_ONE_SLOT_SPREAD
} rate_variant_e;

// Command of the stream: a NOP, or a tenant weight set to its own value,
// which re-keys a tenant of class 0 through its class list
typedef enum int {
  RATE_COMMAND_NOP,
  RATE_COMMAND_REKEY
} rate_command_e;

class nmt_test_sc_rate extends nmt_scenario_base;

  localparam int unsigned COMMAND_INTERVAL = 1000;
  localparam int unsigned FRAMES_PER_FLOW = 16;
  localparam int unsigned BACKLOG_POLL = 64;

  // Cycles per flow allowed for the first events to be taken
  localparam int unsigned BACKLOG_CYCLES_PER_FLOW = 64;

  rate_variant_e variant;
  string         label;
  int unsigned   window;
  int unsigned   flows_in_use;
  int unsigned   unflagged;
  bit            commands_running;
  bit            command_busy;
  int unsigned   commands_sent;
  int unsigned   window_commands;
  int unsigned   late_commands;
  longint        window_start;
  longint        window_end;
  int unsigned   ready_low;
  rate_command_e command_kind;
  int unsigned   rekey_tenants[$];
  int unsigned   tenant_inverse[int unsigned];
  int unsigned   rekey_next;

  // Counters around the window, and the decision cycles of its grants
  nmt_tb_perf_window counters;
  int unsigned       window_grants;

  function new(nmt_tb_env env, string name, rate_variant_e variant, string label);
    super.new(env, name);
    this.variant = variant;
    this.label   = label;
    if (!$value$plusargs("rate_window=%d", window)) window = 20000;
    if (!$value$plusargs("rate_flows=%d", flows_in_use)) flows_in_use = FLOWS;
    if (!$value$plusargs("rate_unflagged=%d", unflagged)) unflagged = 100;
    command_kind = $test$plusargs("rate_rekey") ? RATE_COMMAND_REKEY : RATE_COMMAND_NOP;
    counters = new();
  endfunction

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------
  // Tenants of each class with their inverse weights, and flows per tenant
  virtual task automatic configure();
    int unsigned tenant_flows[TENANTS];
    int unsigned tenant_cls[TENANTS];
    int unsigned tenant_inv[TENANTS];
    int unsigned flow_inv[$];
    int unsigned flows[$];
    longint unsigned sum[CLASSES];
    int unsigned next_flow;
    int unsigned rest;

    foreach (tenant_flows[t]) begin
      tenant_flows[t] = flows_in_use / TENANTS;
      tenant_cls[t]   = t % CLASSES;
      tenant_inv[t]   = INV_WEIGHT_ONE;
    end
    case (variant)
      // Class 0 holds one tenant with 1,024 flows, every other flow is spread
      // over the lower classes
      RATE_ONE_TENANT: begin
        tenant_flows[0] = 1024;
        tenant_cls[0]   = 0;
        rest            = (flows_in_use > 1024 + TENANTS) ? flows_in_use - 1024 : TENANTS - 1;
        for (int t = 1; t < TENANTS; t++) begin
          tenant_cls[t]   = 1 + (t - 1) % (CLASSES - 1);
          tenant_flows[t] = rest / (TENANTS - 1) + ((t - 1 < rest % (TENANTS - 1)) ? 1 : 0);
        end
      end
      // Tenant 0 holds 63 of the 70 weight units of class 0, 90%
      RATE_DOMINANT: tenant_inv[0] = INV_WEIGHT_ONE / 63;
      // Every tenant in class 0, or spread over classes 0 to 3
      RATE_ONE_SLOT_CLASS: foreach (tenant_cls[t]) tenant_cls[t] = 0;
      RATE_ONE_SLOT_SPREAD: foreach (tenant_cls[t]) tenant_cls[t] = t % 4;
      default: ;
    endcase

    foreach (sum[c]) sum[c] = 0;
    foreach (tenant_flows[t]) sum[tenant_cls[t]] += scenario_weight(tenant_inv[t]);
    for (int c = 0; c < CLASSES; c++) if (sum[c] != 0) set_class_sigma(c, scenario_sigma(sum[c]));

    start_collector();
    next_flow = 0;
    foreach (tenant_flows[t]) begin
      flows.delete();
      flow_inv.delete();
      for (int f = 0; f < tenant_flows[t]; f++) begin
        flows.push_back(next_flow);
        flow_inv.push_back(INV_WEIGHT_ONE);
        next_flow++;
      end
      setup_tenant(t, tenant_cls[t], tenant_inv[t], flows, flow_inv);
    end
    stop_collector();
    rekey_tenants.delete();
    foreach (tenant_flows[t])
      if (tenant_cls[t] == 0 && tenant_flows[t] != 0) rekey_tenants.push_back(t);
    foreach (tenant_inv[t]) tenant_inverse[t] = tenant_inv[t];
  endtask

  // --------------------------------------------------------------------------
  // Background
  // --------------------------------------------------------------------------
  // The commands are not needed by the model, being NOPs, but they take
  // their place in the command path as in the rate scenario
  // Doorbells follow a fixed grid of COMMAND_INTERVAL cycles, so that the
  // time a result takes does not stretch the interval. A command whose
  // result comes after its grid point has passed leaves the grid late, and
  // such late doorbells are counted.
  task automatic command_stream();
    longint next_at;
    next_at = env.cycle_now() + longint'(COMMAND_INTERVAL);
    while (commands_running) begin
      env.until_cycle(next_at);
      if (!commands_running) break;
      if (env.cycle_now() > next_at) late_commands++;
      command_busy = 1'b1;
      if (command_kind == RATE_COMMAND_REKEY && rekey_tenants.size() != 0) rekey();
      else nop();
      collect(0);
      command_busy = 1'b0;
      commands_sent++;
      if (last_effect >= window_start && last_effect < window_end) window_commands++;
      next_at += longint'(COMMAND_INTERVAL);
    end
  endtask

  // Tenant weight set to its own value. A listed tenant is taken out of its
  // class list and listed again, and the weight sums do not change.
  task automatic rekey();
    reg_data_t args[CMD_ARG_WORDS];
    int unsigned tenant;
    tenant     = rekey_tenants[rekey_next % rekey_tenants.size()];
    rekey_next++;
    args       = arg_shadow;
    for (int i = 0; i < CMD_ARG_WORDS; i++) if (!arg_known[i]) args[i] = '0;
    args[0] = reg_data_t'(tenant) << 16;
    args[1] = tenant_inverse[tenant];
    issue(CMD_SET_TENANT_WEIGHT, args, CMD_OK, $sformatf("re-key of tenant %0d", tenant));
  endtask

  task automatic watch_ready();
    forever begin
      @(env.evt.cb);
      if (env.cycle_now() >= window_start && env.cycle_now() < window_end && !env.evt.cb.ready)
        ready_low++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------
  // Checks of the window beyond the figures, for the variants that have them
  virtual task judge();
  endtask

  virtual task body();
    longint decision;
    longint unsigned bytes;
    int unsigned grants;
    int unsigned class_grants[CLASSES];
    real per_slot;
    real ns;
    string classes;
    string command_name;

    bring_up();
    configure();

    // Frames around 236 bytes on average, one event per cycle once the
    // backlog is announced
    foreach (flow_tenant[flow]) frames(flow, FRAMES_PER_FLOW, LEN_MIN, 408);
    env.qm.unflagged_percent = unflagged;
    env.qm.reply_delay_min   = 1;
    env.qm.reply_delay_max   = 8;
    env.dma.pattern          = READY_ALWAYS;
    enable(1'b1);

    window_start = '1;
    window_end   = '1;
    ready_low    = 0;
    commands_running = 1'b1;
    command_busy     = 1'b0;
    commands_sent    = 0;
    window_commands  = 0;
    late_commands    = 0;
    fork
      command_stream();
      watch_ready();
    join_none

    // Warm-up: every flow's first event taken, then visible
    env.watchdog.expect_progress("warm-up", 4000);
    wait_backlog();
    window_start = env.cycle_now() + longint'(N_VIS);
    window_end   = window_start + longint'(window);
    env.until_cycle(window_start - 40);
    counters.start.read(env);
    report_warm_up();
    env.watchdog.expect_progress("measured window", 4000);
    env.until_cycle(window_end + 40);
    counters.stop.read(env);
    commands_running = 1'b0;
    while (command_busy) @(env.sys.cb);
    enable(1'b0);
    env.cycles(N_VIS + 200);
    consume_grants();

    grants = 0;
    bytes  = 0;
    foreach (class_grants[c]) class_grants[c] = 0;
    foreach (env.monitor.grants[i]) begin
      decision = decision_of(env.monitor.grants[i]);
      if (decision < window_start || decision >= window_end) continue;
      grants++;
      bytes += longint'(env.monitor.grants[i].len);
      class_grants[env.monitor.grants[i].cls]++;
    end
    per_slot = real'(grants) * real'(SLOT_CYCLES) / real'(window);
    ns       = real'(window) * real'(CLK_PERIOD_PS) / 1000.0;
    classes  = "";
    foreach (class_grants[c]) begin
      if (c != 0) classes = {classes, "/"};
      classes = {classes, $sformatf("%0d", class_grants[c])};
    end
    $display("RATE %s: build %s, %0d flows, window %0d cycles, %0d grants, %.4f grants per slot, %.1f M grants/s, mean frame %.1f bytes, %.1f Gb/s",
             label, (FLOWS == 4096) ? "reduced" : "full", flows_in_use, window, grants, per_slot,
             real'(grants) * 1000.0 / ns, (grants == 0) ? 0.0 : real'(bytes) / real'(grants),
             real'(bytes) * 8.0 / ns);
    window_grants = grants;
    command_name  = (command_kind == RATE_COMMAND_REKEY) ? "re-key" : "NOP";
    $display("RATE %s: grants per class %s, evt_ready low %0d cycles, %0d %s commands", label,
             classes, ready_low, commands_sent, command_name);
    $display("RATE %s: %0d commands with their effect in the window (one per %0d cycles gives %0d), %0d doorbells late on the grid",
             label, window_commands, COMMAND_INTERVAL, window / COMMAND_INTERVAL, late_commands);
    $display("RATE %s: counters from cycle %0d to %0d: %s", label, counters.start.first_cycle(),
             counters.stop.first_cycle(), counters.all_text());
    judge();
    close_checks();
  endtask

  // Waits until the queue manager has had a first event of every flow taken
  task automatic wait_backlog();
    longint deadline;
    int unsigned missing;
    deadline = env.cycle_now() + longint'(flows_in_use) * longint'(BACKLOG_CYCLES_PER_FLOW);
    forever begin
      missing = 0;
      foreach (flow_tenant[flow])
        if (!(env.qm.announced.exists(flow) && env.qm.announced[flow]) &&
            !(env.qm.in_service.exists(flow) && env.qm.in_service[flow]))
          missing++;
      if (missing == 0) return;
      if (env.cycle_now() > deadline) begin
        nmt_tb_log::error($sformatf("%0d flows still without a first event after %0d cycles",
                                    missing, flows_in_use * BACKLOG_CYCLES_PER_FLOW));
        return;
      end
      env.cycles(BACKLOG_POLL);
    end
  endtask

  // Grants before the window and the flows they reached
  function void report_warm_up();
    bit granted[int unsigned];
    foreach (env.monitor.grants[i]) granted[env.monitor.grants[i].flow] = 1'b1;
    $display("RATE %s: window opens in cycle %0d, %0d grants before it, %0d of %0d flows granted",
             label, window_start, env.monitor.grants.size(), granted.size(), flows_in_use);
  endfunction

endclass
