// ============================================================================
// nmt_test_rt_slots.svh : one decision per slot with enough tenants
// ============================================================================
// The rate scenario with 64 backlogged tenants in class 0, or spread over
// classes 0 to 3, and a tenant re-keyed by a command every 1,000 cycles.
// Every slot of the counter window must hold a decision, except the slots
// that CNT_DECISION_WAITS, CNT_PENDING_FULL and CNT_COMMAND_SLOTS account for.
// With a late engine, CNT_HAZARD_STALLS also accounts for slots, and the late
// answers must show in the wait counters.
class nmt_test_rt_one_slot extends nmt_test_sc_rate;

  bit late_engine;

  function new(nmt_tb_env env, string name, rate_variant_e variant, string label,
               bit late_engine = 1'b0);
    super.new(env, name, variant, label);
    command_kind     = RATE_COMMAND_REKEY;
    this.late_engine = late_engine;
  endfunction

  virtual task judge();
    int unsigned by_cycle[longint];
    longint from;
    longint upto;
    longint slots;
    longint decisions;
    longint empty;
    longint doubled;
    longint missing;
    longint unsigned explained;
    longint unsigned waits;
    int unsigned pairs;

    // Window of the counter readings, in whole slots
    from  = counters.start.first_cycle();
    upto  = counters.stop.first_cycle();
    slots = (upto - from) / longint'(SLOT_CYCLES);
    upto  = from + slots * longint'(SLOT_CYCLES);
    rt_decision_cycles(env, by_cycle);

    decisions = 0;
    empty     = 0;
    doubled   = 0;
    for (longint slot = 0; slot < slots; slot++) begin
      int unsigned held = 0;
      for (int unsigned k = 0; k < SLOT_CYCLES; k++)
        if (by_cycle.exists(from + slot * SLOT_CYCLES + k))
          held += by_cycle[from+slot*SLOT_CYCLES+k];
      decisions += held;
      if (held == 0) empty++;
      if (held > 1) doubled++;
    end
    missing   = (decisions < slots) ? slots - decisions : 0;
    explained = counters.explained();
    if (late_engine) explained += counters.delta(PERF_HAZARD_STALLS);

    $display("RATE %s: %0d slots from cycle %0d, %0d decisions, %.4f decisions per slot, %0d slots without a decision, %0d with two, %0d slots short",
             label, slots, from, decisions, real'(decisions) / real'(slots), empty, doubled,
             missing);
    $display("RATE %s: explained %0d (CNT_DECISION_WAITS %0d, CNT_PENDING_FULL %0d, CNT_COMMAND_SLOTS %0d), CNT_HAZARD_STALLS %0d",
             label, explained, counters.delta(PERF_DECISION_WAITS),
             counters.delta(PERF_PENDING_FULL), counters.delta(PERF_COMMAND_SLOTS),
             counters.delta(PERF_HAZARD_STALLS));
    for (int unsigned i = 0; i < PERF_COUNTERS; i++)
      if (!counters.present(i)) $display("RATE %s: %s", label, counters.text(i));

    nmt_tb_log::check(decisions != 0, $sformatf("%s: no decision in the window", label));
    waits = counters.delta(PERF_DECISION_WAITS) + counters.delta(PERF_HAZARD_STALLS);
    if (late_engine)
      nmt_tb_log::check(waits != 0, $sformatf("%s: late engine answers not counted as waits",
                                              label));
    nmt_tb_log::check(missing <= longint'(explained), $sformatf(
                      "%s: %0d of %0d slots without a decision, %0d explained by the counters",
                      label, missing, slots, explained));
    pairs = rt_tenant_spacing(env, flow_tenant, label);
  endtask

endclass
