// ============================================================================
// nmt_release_tb.sv : release list unit testbench against the C reference
// ============================================================================
module nmt_release_tb;
  import nmt_pkg::*;
  import nmt_release_pkg::*;

  parameter int unsigned NUM_FLOWS = 4096;
  parameter int unsigned NUM_TENANTS = 64;

  localparam int unsigned FLOW_GROUPS = NUM_FLOWS / CHILDREN_PER_GROUP;
  localparam longint unsigned KEY_RANGE = 64'd1 << KEY_W;
  localparam int unsigned RELEASE_LEAD = 4;

  import "DPI-C" function void rel_ref_reset(
    input int release_lead,
    input int release_latency
  );
  import "DPI-C" function void rel_ref_push(
    input int              kind,
    input int              id,
    input longint unsigned whole_ns,
    input int unsigned     fraction
  );
  import "DPI-C" function void rel_ref_cycle(
    input longint          cycle,
    input longint unsigned time_ns
  );
  import "DPI-C" function int rel_ref_expect(
    input  longint cycle,
    output int     kind,
    output int     id,
    output int     missed
  );
  import "DPI-C" function int rel_ref_pending();

  // --------------------------------------------------------------------------
  // Clock, reset and unit
  // --------------------------------------------------------------------------
  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  logic          push_valid = 1'b0;
  logic          push_ready;
  release_kind_e push_kind = REL_FLOW;
  entry_id_t     push_id = '0;
  release_time_t push_time = '0;
  logic          rel_valid;
  release_kind_e rel_kind;
  entry_id_t     rel_id;
  time_ns_t      time_ns = '0;
  logic          init_done;
  logic          perf_push;
  logic          perf_release;
  logic          perf_late;
  logic          perf_blocked;
  logic          perf_engine_stall;

  always #1 clk = ~clk;

  nmt_release_harness #(
      .NUM_FLOWS  (NUM_FLOWS),
      .NUM_TENANTS(NUM_TENANTS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .push_valid       (push_valid),
      .push_ready       (push_ready),
      .push_kind        (push_kind),
      .push_id          (push_id),
      .push_time        (push_time),
      .rel_valid        (rel_valid),
      .rel_kind         (rel_kind),
      .rel_id           (rel_id),
      .time_ns          (time_ns),
      .init_done        (init_done),
      .perf_push        (perf_push),
      .perf_release     (perf_release),
      .perf_late        (perf_late),
      .perf_blocked     (perf_blocked),
      .perf_engine_stall(perf_engine_stall)
  );

  // --------------------------------------------------------------------------
  // Run settings
  // --------------------------------------------------------------------------
  string       scenario;
  string       seed_name;
  int unsigned ops;
  int unsigned seed;
  int unsigned load;
  int unsigned horizon;

  function automatic int unsigned hash_name(input string name);
    int unsigned value;
    value = 32'h811c9dc5;
    for (int i = 0; i < name.len(); i++) begin
      value = (value ^ int'(name[i])) * 32'h01000193;
    end
    return value;
  endfunction

  // --------------------------------------------------------------------------
  // Client state
  // --------------------------------------------------------------------------
  bit              flow_listed    [  NUM_FLOWS];
  bit              tenant_listed  [NUM_TENANTS];
  longint          cycle;
  int unsigned     pushed;
  int unsigned     released;
  logic            perf_release_q;
  int unsigned     errors;
  int unsigned     late_count;
  int unsigned     blocked_cycles;
  int unsigned     stall_cycles;
  longint unsigned recent_due     [          8];
  int unsigned     recent_next;
  bit              offer;
  bit              push_burst;
  bit              stop_offers;
  longint          reset_at       [          2];
  int unsigned     reset_hold;

  // Burst plan: ids pushed in order, all due in one ns
  int              burst_ids      [          $];
  release_kind_e   burst_kind;
  longint unsigned burst_due;
  bit              burst_mix;
  bit              offer_burst;
  bit              in_burst     [NUM_FLOWS];

  function automatic void fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic bit listed(input release_kind_e kind, input int id);
    return (kind == REL_TENANT) ? tenant_listed[id] : flow_listed[id];
  endfunction

  function automatic void set_listed(input release_kind_e kind, input int id, input bit value);
    if (kind == REL_TENANT) tenant_listed[id] = value;
    else flow_listed[id] = value;
  endfunction

  // Release time for an offer made for the next cycle, whose time is known
  function automatic release_time_t random_time(input longint unsigned next_ns);
    longint unsigned whole;
    int unsigned     pick;
    int unsigned     fraction;
    pick = $urandom_range(99);
    if (pick < 20) whole = next_ns + longint'($urandom_range(8));
    else if (pick < 70) whole = next_ns + longint'($urandom_range(400, 8));
    else if (pick < 90) whole = next_ns + longint'($urandom_range(horizon, 400));
    else begin
      whole = recent_due[$urandom_range(7)];
      if (whole <= next_ns + 1) whole = next_ns + longint'($urandom_range(20, 2));
      whole = whole - 1;
    end
    fraction = ($urandom_range(1) == 0) ? 0 : $urandom_range((1 << RELEASE_FRAC_W) - 1, 1);
    if (fraction == 0) whole = whole + 1;
    recent_due[recent_next] = whole + ((fraction != 0) ? 1 : 0);
    recent_next             = (recent_next + 1) % 8;
    return {whole, RELEASE_FRAC_W'(fraction)};
  endfunction

  // One offer for the next cycle, or none
  function automatic bit make_offer(input longint unsigned next_ns, output release_kind_e kind,
                                    output int id, output release_time_t release_time);
    int tries;
    offer_burst = 1'b0;
    if (burst_ids.size() != 0 && (!burst_mix || $urandom_range(1) == 0)) begin
      kind         = burst_kind;
      id           = burst_ids[0];
      release_time = {burst_due - 1, RELEASE_FRAC_W'(1)};
      offer_burst = !listed(kind, id) && burst_due > next_ns;
      if (offer_burst) return 1'b1;
    end
    if (burst_ids.size() != 0 && !burst_mix) return 1'b0;
    if ($urandom_range(99) >= load) return 1'b0;
    for (tries = 0; tries < 8; tries++) begin
      if ($urandom_range(99) < 15) begin
        kind = REL_TENANT;
        id   = $urandom_range(NUM_TENANTS - 1);
      end else begin
        kind = REL_FLOW;
        id   = $urandom_range(NUM_FLOWS - 1);
      end
      if (!listed(kind, id) && !(kind == REL_FLOW && in_burst[id])) begin
        release_time = random_time(next_ns);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Offers become valid only when the unit is ready for them, so that each
  // release time is still ahead of the time base when it is accepted.
  // --------------------------------------------------------------------------
  always @(negedge clk) begin
    push_valid <= offer && rst_n && push_ready;
  end

  // --------------------------------------------------------------------------
  // Cycle: check, then drive the next cycle
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    int              exp_kind;
    int              exp_id;
    int              missed;
    int              expected;
    release_kind_e   kind;
    int              id;
    release_time_t   release_time;
    longint unsigned next_ns;

    if (!rst_n) begin
      rel_ref_reset(RELEASE_LEAD, N_REL);
      foreach (flow_listed[i]) flow_listed[i] = 1'b0;
      foreach (tenant_listed[i]) tenant_listed[i] = 1'b0;
      if (rel_valid) fail("release during reset");
    end else begin
      // Pushes of this cycle, then the due entries, then the release
      if (push_valid && push_ready) begin
        rel_ref_push(int'(push_kind), int'(push_id), push_time[RELEASE_TIME_W-1:RELEASE_FRAC_W],
                     int'(push_time[RELEASE_FRAC_W-1:0]));
        set_listed(push_kind, int'(push_id), 1'b1);
        pushed++;
        if (push_burst) begin
          if (burst_kind == REL_FLOW) in_burst[burst_ids[0]] = 1'b0;
          void'(burst_ids.pop_front());
        end
      end
      rel_ref_cycle(cycle, time_ns);
      expected = rel_ref_expect(cycle, exp_kind, exp_id, missed);
      if (missed != 0) fail($sformatf("release of %0d:%0d was not seen", exp_kind, exp_id));
      if (expected != 0 || missed != 0) set_listed(release_kind_e'(exp_kind), exp_id, 1'b0);
      if (expected != 0 && !rel_valid) begin
        fail($sformatf("expected release of %0d:%0d, none seen", exp_kind, exp_id));
      end else if (expected == 0 && rel_valid) begin
        fail($sformatf("unexpected release of %0d:%0d", int'(rel_kind), int'(rel_id)));
      end else if (expected != 0 && (exp_kind != int'(rel_kind) || exp_id != int'(rel_id))) begin
        fail($sformatf(
             "release of %0d:%0d, expected %0d:%0d", int'(rel_kind), int'(rel_id), exp_kind, exp_id
             ));
      end
      if (rel_valid) released++;
      if (rel_valid != perf_release_q) fail("release counter pulse does not match the release taken");
      if (perf_late) late_count++;
      if (perf_blocked) blocked_cycles++;
      if (perf_engine_stall) stall_cycles++;
    end

    // Next cycle
    cycle <= cycle + 1;
    perf_release_q <= perf_release && rst_n;
    next_ns = time_ns + longint'($urandom_range(3, 1));
    if (scenario == "random" && $urandom_range(999) == 0) next_ns = next_ns + 40;
    time_ns <= next_ns;
    offer = 1'b0;
    if (rst_n && init_done && !stop_offers && pushed < ops) begin
      offer = make_offer(next_ns, kind, id, release_time);
      push_burst <= offer && offer_burst;
      if (offer) begin
        push_kind <= kind;
        push_id   <= entry_id_t'(id);
        push_time <= release_time;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic start_reset(input int hold);
    rst_n <= 1'b0;
    wait_cycles(hold);
    rst_n <= 1'b1;
    @(posedge clk);
    while (!init_done) @(posedge clk);
  endtask

  task automatic drain();
    int unsigned budget;
    stop_offers = 1'b1;
    budget      = 0;
    while (rel_ref_pending() != 0 && budget < 400000) begin
      @(posedge clk);
      budget++;
    end
    wait_cycles(64);
    if (rel_ref_pending() != 0) fail($sformatf("%0d entries never released", rel_ref_pending()));
  endtask

  // A burst entry is offered only while its due time is ahead, so a burst
  // that the unit cannot take in time ends the wait with a failure.
  task automatic wait_burst();
    while (burst_ids.size() != 0 && time_ns < burst_due) @(posedge clk);
    if (burst_ids.size() != 0) begin
      fail($sformatf("%0d burst entries not accepted before their due time", burst_ids.size()));
      burst_ids.delete();
    end
  endtask

  task automatic plan_burst(input release_kind_e kind, input int count, input int stride,
                            input int first, input longint unsigned ahead);
    burst_ids.delete();
    burst_kind = kind;
    for (int i = 0; i < count; i++) burst_ids.push_back(first + i * stride);
    burst_due = time_ns + ahead;
    if (kind == REL_FLOW) foreach (burst_ids[i]) in_burst[burst_ids[i]] = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "default";
    if (!$value$plusargs("ops=%d", ops)) ops = 20000;
    if (!$value$plusargs("load=%d", load)) load = 40;
    if (!$value$plusargs("horizon=%d", horizon)) horizon = 5000;
    seed = hash_name(seed_name);
    void'($urandom(seed));
    foreach (recent_due[i]) recent_due[i] = 0;
    cycle       = 0;
    stop_offers = 1'b0;
    burst_mix   = 1'b0;
    $display("scenario %s, seed %s, %0d pushes, %0d flows, %0d tenants", scenario, seed_name, ops,
             NUM_FLOWS, NUM_TENANTS);

    if (scenario == "wrap") time_ns = KEY_RANGE - 64'd3000;
    start_reset(4);

    case (scenario)
      "random": begin
        while (pushed < ops) @(posedge clk);
        drain();
      end
      "wrap": begin
        // Keys on both sides of 2^24 while the time base crosses it
        while (pushed < ops || time_ns < KEY_RANGE + 64'd8000) @(posedge clk);
        drain();
        if (time_ns < KEY_RANGE) fail("time base did not cross 2^24");
      end
      "group": begin
        // Every flow of group 0 due in one ns, with other traffic mixed in
        // With mix, random pushes of every group go on around the burst.
        burst_mix = $test$plusargs("mix");
        plan_burst(REL_FLOW, CHILDREN_PER_GROUP, FLOW_GROUPS, 0, burst_mix ? 64'd9000 : 64'd4000);
        ops = 1_000_000;
        wait_burst();
        ops = burst_mix ? pushed + 3000 : pushed;
        while (pushed < ops) @(posedge clk);
        drain();
      end
      "tenant": begin
        // Every tenant due in one ns
        plan_burst(REL_TENANT, NUM_TENANTS, 1, 0, 64'd400 + 64'(3 * NUM_TENANTS));
        ops = 1_000_000;
        wait_burst();
        ops = pushed;
        drain();
      end
      "reset": begin
        // Reset in mid-traffic, twice, with entries of every kind listed
        while (pushed < ops / 3) @(posedge clk);
        start_reset(5);
        while (pushed < 2 * ops / 3) @(posedge clk);
        wait_cycles(7);
        start_reset(3);
        while (pushed < ops) @(posedge clk);
        drain();
      end
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase

    if (late_count != 0) fail($sformatf("%0d releases presented late", late_count));
    $display("%0d pushes, %0d releases, %0d cycles, %0d blocked, %0d engine stall cycles", pushed,
             released, cycle, blocked_cycles, stall_cycles);
    $display("%0d drops, %0d outside pushes, %0d cycles with the floor in use, %0d merges,",
             drops, outside_pushes, floor_cycles, merges);
    $display("%0d releases of a push from the cycle before", late_takes);
    if (errors == 0) $display("seed %s: PASS", seed_name);
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Counts of the internal cases the run went through
  localparam int unsigned GROUPS = FLOW_GROUPS + 1;
  localparam int unsigned BLOCKS = (GROUPS + SELECT_BLOCK - 1) / SELECT_BLOCK;

  int unsigned drops;
  int unsigned outside_pushes;
  int unsigned floor_cycles;
  int unsigned late_takes;
  int unsigned merges;

  always @(posedge clk) begin
    bit floor_seen;
    if (rst_n) begin
      if (dut.u_release.u_core.insert_en && dut.u_release.u_core.u_buffer.push_drop) drops++;
      if (dut.u_release.u_core.insert_en && dut.u_release.u_core.u_buffer.push_outside) outside_pushes++;
      if (dut.u_release.u_core.merge_en && dut.u_release.u_core.merge_count != 0) merges++;
      if (dut.u_release.u_core.pop_en && dut.u_release.u_core.u_select.final_index == BLOCKS) late_takes++;
      floor_seen = 1'b0;
      for (int g = 0; g < int'(GROUPS); g++) begin
        if (dut.u_release.u_core.u_buffer.floor_valid_q[g]) floor_seen = 1'b1;
      end
      if (floor_seen) floor_cycles++;
    end
  end

  // Trace of the unit's internal steps, for debugging only
  bit trace;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (dut.u_release.u_core.push_fire)
        $display(
            "%0d push g%0d id %0d key %0d stamp %0d len %0d cnt %0d insert %0d drop %0d ahead %b",
            cycle,
            dut.u_release.u_core.push_group,
            dut.u_release.u_core.push_entry.id,
            dut.u_release.u_core.push_entry.rank,
            dut.u_release.u_core.push_entry.key,
            dut.u_release.u_core.u_buffer.push_length,
            dut.u_release.u_core.u_buffer.push_count,
            dut.u_release.u_core.u_buffer.push_insert,
            dut.u_release.u_core.u_buffer.push_drop,
            dut.u_release.u_core.u_buffer.push_ahead
        );
      $display("%0d front list %0d key %0d time %0d best %0d due %0d hold %0d", cycle,
               dut.u_release.u_core.list_cycle, dut.u_release.u_core.time_key, time_ns,
               dut.u_release.u_core.best_entry.rank, dut.u_release.u_core.best_due,
               dut.u_release.u_core.front_hold);
      if (dut.u_release.u_core.pop_en)
        $display(
            "%0d pop g%0d id %0d key %0d",
            cycle,
            dut.u_release.u_core.pop_group,
            dut.u_release.u_core.best_entry.id,
            dut.u_release.u_core.best_entry.rank
        );
      if (dut.u_release.u_core.list_bus.dec_valid && dut.u_release.u_core.list_bus.dec_ready)
        $display(
            "%0d req %s g%0d",
            cycle,
            dut.u_release.u_core.list_bus.dec_op.name(),
            dut.u_release.u_core.list_bus.dec_parent
        );
      if (dut.u_release.u_core.list_bus.rsp_valid)
        $display(
            "%0d rsp %s g%0d id %0d head %0d count %0d",
            cycle,
            dut.u_release.u_core.list_bus.rsp_op.name(),
            dut.u_release.u_core.list_bus.rsp_parent,
            dut.u_release.u_core.list_bus.rsp_entry.id,
            dut.u_release.u_core.list_bus.head_valid,
            dut.u_release.u_core.list_bus.head_count
        );
      if (dut.u_release.u_core.merge_en)
        $display(
            "%0d merge g%0d start %b total %0d len %0d cnt %0d",
            cycle,
            dut.u_release.u_core.resp_group_q,
            dut.u_release.u_core.merge_start,
            dut.u_release.u_core.merge_total,
            dut.u_release.u_core.group_length[dut.u_release.u_core.resp_group_q],
            dut.u_release.u_core.group_count[dut.u_release.u_core.resp_group_q]
        );
    end
  end

  // Watchdog
  initial begin
    #(64'd20_000_000);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
