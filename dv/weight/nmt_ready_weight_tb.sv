// ============================================================================
// nmt_ready_weight_tb.sv : ready weight and sigma unit test
// ============================================================================

module nmt_ready_weight_tb;
  import nmt_pkg::*;

  // Build size, set by the test build
  parameter int unsigned NUM_TENANTS = 64;
  parameter int unsigned NUM_FLOWS = 4096;

  localparam int unsigned CHANGE_PORTS = 4;
  localparam int unsigned WEIGHT_READS = 2;
  localparam int unsigned LATENCY = READY_WEIGHT_LATENCY;
  localparam int unsigned ANSWER = READY_SIGMA_LATENCY;
  localparam int unsigned FLOW_LIMIT = 1024;
  localparam longint unsigned WEIGHT_MIN = 145;
  localparam longint unsigned WEIGHT_MAX = 64'd1 << 32;
  localparam longint unsigned INV_WEIGHT_MAX = 29_826_161;
  localparam longint unsigned SIGMA_MAX = (64'd1 << READY_SIGMA_W) - 1;
  localparam longint unsigned DIVIDEND = 64'd1 << READY_SIGMA_K;

  // --------------------------------------------------------------------------
  // Harness
  // --------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  nmt_ready_weight_if #(
      .CHANGE_PORTS(CHANGE_PORTS),
      .WEIGHT_READS(WEIGHT_READS),
      .CHARGE_PORTS(1)
  ) rw (
      .clk  (clk),
      .rst_n(rst_n)
  );

  nmt_ready_weight #(
      .NUM_FLOWS   (NUM_FLOWS),
      .NUM_TENANTS (NUM_TENANTS),
      .CHANGE_PORTS(CHANGE_PORTS),
      .WEIGHT_READS(WEIGHT_READS),
      .CHARGE_PORTS(1)
  ) dut (
      .rw(rw)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------
  // Each tenant's ready flows are kept as a list of weights. A change is seen
  // by charges issued LATENCY cycles after the cycle it is presented in, and
  // each charge is answered ANSWER cycles after its own cycle.
  typedef struct {
    longint unsigned cycle;
    int              tenant;
    longint unsigned weight;
  } landing_t;

  longint unsigned cycle;
  longint unsigned ready_sum [NUM_TENANTS];
  longint unsigned flows     [NUM_TENANTS] [$];
  longint unsigned seen_sum  [NUM_TENANTS];
  landing_t        landings  [$];
  landing_t        answers   [$];
  longint unsigned last_change[NUM_TENANTS];
  int              errors;
  int              checks;
  int              boundary_checks;

  function automatic longint unsigned expected_sigma(input longint unsigned weight);
    longint unsigned quotient;
    if (weight == 0) return 0;
    quotient = DIVIDEND / weight;
    return (quotient > SIGMA_MAX) ? SIGMA_MAX : quotient;
  endfunction

  function automatic void fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic void clear_reference();
    for (int t = 0; t < NUM_TENANTS; t++) begin
      ready_sum[t] = 0;
      flows[t].delete();
      seen_sum[t]    = 0;
      last_change[t] = '1;
    end
    landings.delete();
    answers.delete();
  endfunction

  // --------------------------------------------------------------------------
  // Drive and check, one call per cycle
  // --------------------------------------------------------------------------
  longint signed pending_delta[CHANGE_PORTS];
  int            pending_tenant[CHANGE_PORTS];
  bit            pending_valid[CHANGE_PORTS];

  function automatic void stage_change(input int port, input int tenant,
                                       input longint signed delta);
    pending_valid[port]  = 1'b1;
    pending_tenant[port] = tenant;
    pending_delta[port]  = delta;
  endfunction

  // Presents the staged changes, charges one tenant and checks the answer
  // that falls due in this cycle. A negative tenant issues no charge.
  task automatic step(input int charge_tenant);
    bit touched[int];
    @(negedge clk);
    for (int p = 0; p < CHANGE_PORTS; p++) begin
      rw.change_valid[p]  = pending_valid[p];
      rw.change_tenant[p] = tenant_id_t'(pending_tenant[p]);
      rw.change_delta[p]  = weight_delta_t'(pending_delta[p]);
      if (pending_valid[p]) begin
        ready_sum[pending_tenant[p]] = ready_sum[pending_tenant[p]] + pending_delta[p];
        touched[pending_tenant[p]] = 1'b1;
      end
      pending_valid[p] = 1'b0;
    end
    foreach (touched[t]) begin
      landings.push_back('{cycle + LATENCY, t, ready_sum[t]});
      last_change[t] = cycle;
    end

    // Changes presented LATENCY cycles ago are seen from this cycle on.
    while (landings.size() > 0 && landings[0].cycle <= cycle) begin
      seen_sum[landings[0].tenant] = landings[0].weight;
      void'(landings.pop_front());
    end

    rw.charge_valid[0]  = (charge_tenant >= 0);
    rw.charge_tenant[0] = tenant_id_t'((charge_tenant >= 0) ? charge_tenant : 0);
    if (charge_tenant >= 0) begin
      answers.push_back('{cycle + ANSWER, charge_tenant, seen_sum[charge_tenant]});
      if (last_change[charge_tenant] != '1 &&
          (cycle - last_change[charge_tenant] == LATENCY ||
           cycle - last_change[charge_tenant] == LATENCY - 1)) begin
        boundary_checks++;
      end
    end

    #0.5;
    if (answers.size() > 0 && answers[0].cycle == cycle) begin
      checks++;
      if (!rw.sigma_valid[0] || longint'(rw.sigma_value[0]) != expected_sigma(answers[0].weight) ||
          longint'(rw.sigma_weight[0]) != answers[0].weight) begin
        fail($sformatf("tenant %0d answer %0b sigma %0d W %0d, expected sigma %0d W %0d",
                       answers[0].tenant, rw.sigma_valid[0], rw.sigma_value[0],
                       rw.sigma_weight[0], expected_sigma(answers[0].weight),
                       answers[0].weight));
      end
      void'(answers.pop_front());
    end else if (rw.sigma_valid[0]) begin
      fail("answer without a charge");
    end
    cycle++;
  endtask

  task automatic idle(input int cycles);
    for (int i = 0; i < cycles; i++) step($urandom_range(NUM_TENANTS - 1));
  endtask

  // Charges each tenant once after every change is seen, and takes every
  // answer
  task automatic sweep();
    idle(LATENCY + 2);
    for (int t = 0; t < NUM_TENANTS; t++) step(t);
    for (int i = 0; i < ANSWER + 1; i++) step(-1);
  endtask

  // --------------------------------------------------------------------------
  // Flow choices
  // --------------------------------------------------------------------------
  function automatic longint unsigned weight_of(input longint unsigned inv_weight);
    return (WEIGHT_MAX + inv_weight - 1) / inv_weight;
  endfunction

  function automatic longint unsigned random_weight();
    unique case ($urandom_range(5))
      0: return WEIGHT_MIN;
      1: return WEIGHT_MAX;
      2: return weight_of($urandom_range(INV_WEIGHT_MAX, 1));
      3: return weight_of(64'd65536 + $urandom_range(1024));
      default: return weight_of($urandom_range(1 << 20, 1 << 12));
    endcase
  endfunction

  // A random join, leave or reweight on one tenant, as a signed change
  function automatic longint signed random_change(input int tenant);
    int              count;
    int              index;
    longint unsigned old_weight;
    longint unsigned new_weight;
    count = flows[tenant].size();
    if (count == 0 || (count < FLOW_LIMIT && $urandom_range(2) == 0)) begin
      new_weight = random_weight();
      flows[tenant].push_back(new_weight);
      return longint'(new_weight);
    end
    index      = $urandom_range(count - 1);
    old_weight = flows[tenant][index];
    if ($urandom_range(3) == 0) begin
      new_weight = random_weight();
      flows[tenant][index] = new_weight;
      return longint'(new_weight) - longint'(old_weight);
    end
    flows[tenant].delete(index);
    return -longint'(old_weight);
  endfunction

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------
  // Random changes on every port, often several on one tenant in a cycle
  task automatic run_random(input int cycles, input int hot_tenants);
    for (int i = 0; i < cycles; i++) begin
      int read_tenant;
      for (int p = 0; p < CHANGE_PORTS; p++) begin
        if ($urandom_range(3) != 0) begin
          int tenant;
          tenant = $urandom_range(hot_tenants - 1);
          stage_change(p, tenant, random_change(tenant));
        end
      end
      // Read a tenant at the edge of its latency window half of the time
      read_tenant = $urandom_range(hot_tenants - 1);
      if ($urandom_range(1) == 0 && landings.size() > 0) begin
        int pick;
        pick        = $urandom_range(landings.size() - 1);
        read_tenant = landings[pick].tenant;
      end
      step(read_tenant);
    end
    sweep();
  endtask

  // Sets a tenant's ready weight through one change
  task automatic set_weight(input int port, input int tenant, input longint unsigned weight);
    stage_change(port, tenant, longint'(weight) - longint'(ready_sum[tenant]));
    flows[tenant].delete();
    if (weight != 0) flows[tenant].push_back(weight);
  endtask

  // Smallest and largest weights and sums, and the saturation edge
  task automatic run_extremes();
    longint unsigned sums[$];
    sums = '{0, 1, 64, 65, 127, 128, 129, 144, WEIGHT_MIN, 2 * WEIGHT_MIN, 255, 256, 257,
             WEIGHT_MAX - 1, WEIGHT_MAX, WEIGHT_MAX + 1, DIVIDEND - 1, DIVIDEND, DIVIDEND + 1,
             FLOW_LIMIT * WEIGHT_MAX / 2, FLOW_LIMIT * WEIGHT_MAX - 1, FLOW_LIMIT * WEIGHT_MAX,
             (64'd1 << READY_WEIGHT_W) - 1};

    // Weight rounding at both ends of w^-1
    if (weight_of(1) != WEIGHT_MAX || weight_of(INV_WEIGHT_MAX) != WEIGHT_MIN) begin
      fail("reference weight rounding");
    end

    foreach (sums[i]) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        set_weight(t % CHANGE_PORTS, t, sums[(i + t) % sums.size()]);
        if (t % CHANGE_PORTS == CHANGE_PORTS - 1) step(t);
      end
      idle(1);
      sweep();
    end

    // Up to the full sum by single flows of the largest weight, then back
    clear_weights();
    for (int f = 0; f < FLOW_LIMIT; f++) begin
      stage_change(f % CHANGE_PORTS, 0, longint'(WEIGHT_MAX));
      flows[0].push_back(WEIGHT_MAX);
      if (f % CHANGE_PORTS == CHANGE_PORTS - 1) step(0);
    end
    sweep();
    for (int f = 0; f < FLOW_LIMIT; f++) begin
      stage_change(f % CHANGE_PORTS, 0, -longint'(WEIGHT_MAX));
      void'(flows[0].pop_back());
      if (f % CHANGE_PORTS == CHANGE_PORTS - 1) step(0);
    end
    sweep();
  endtask

  task automatic clear_weights();
    for (int t = 0; t < NUM_TENANTS; t++) begin
      set_weight(t % CHANGE_PORTS, t, 0);
      if (t % CHANGE_PORTS == CHANGE_PORTS - 1) step(t);
    end
    idle(1);
    sweep();
  endtask

  // Several ports on one tenant in one cycle, including changes that cancel
  task automatic run_ports(input int cycles);
    for (int i = 0; i < cycles; i++) begin
      int tenant_a;
      int tenant_b;
      tenant_a = $urandom_range(NUM_TENANTS - 1);
      tenant_b = $urandom_range(NUM_TENANTS - 1);
      unique case ($urandom_range(3))
        0: for (int p = 0; p < CHANGE_PORTS; p++) stage_change(p, tenant_a, random_change(tenant_a));
        1: begin
          stage_change(0, tenant_a, random_change(tenant_a));
          stage_change(1, tenant_b, random_change(tenant_b));
          stage_change(2, tenant_a, random_change(tenant_a));
          stage_change(3, tenant_b, random_change(tenant_b));
        end
        2: begin
          longint unsigned weight;
          weight = random_weight();
          stage_change(3, tenant_a, longint'(weight));
          stage_change(1, tenant_a, -longint'(weight));
        end
        default: stage_change($urandom_range(CHANGE_PORTS - 1), tenant_a, random_change(tenant_a));
      endcase
      step($urandom_range(1) ? tenant_a : tenant_b);
      // The same tenant again in the next cycles, within the latency window
      if ($urandom_range(1) == 0) begin
        stage_change($urandom_range(CHANGE_PORTS - 1), tenant_a, random_change(tenant_a));
        step(tenant_a);
      end
    end
    sweep();
  endtask

  typedef struct {
    longint unsigned length;
    longint unsigned start;
    longint unsigned finish;
  } frame_t;

  // One flow at the largest w^-1 that empties and refills, charged frame by
  // frame with the sigma of each charge: the tenant's virtual time must never
  // pass the flow's finish tag.
  task automatic run_long(input int frames);
    frame_t          in_flight[$];
    longint unsigned vtime;
    longint unsigned finish;
    longint unsigned weight;
    int              charged;
    vtime   = 0;
    finish  = 0;
    charged = 0;
    weight  = weight_of(INV_WEIGHT_MAX);
    while (charged < frames || in_flight.size() > 0) begin
      // Join, then charge one frame a cycle until the queue empties
      if (charged < frames && (flows[1].size() == 0)) begin
        stage_change($urandom_range(CHANGE_PORTS - 1), 1, longint'(weight));
        flows[1].push_back(weight);
        step(-1);
        idle_quiet(LATENCY);
        finish = (finish > vtime) ? finish : vtime;
      end
      if (charged < frames && flows[1].size() != 0) begin
        frame_t frame;
        frame.length = $urandom_range(LEN_MAX, LEN_MIN);
        frame.start  = finish;
        frame.finish = frame.start + frame.length * INV_WEIGHT_MAX;
        finish       = frame.finish;
        in_flight.push_back(frame);
        charged++;
        step(1);
      end else begin
        step(-1);
      end

      // Charge with the answer that fell due in this cycle
      if (rw.sigma_valid[0]) begin
        frame_t frame;
        frame = in_flight.pop_front();
        if (vtime < frame.start) vtime = frame.start;
        vtime = vtime + ((frame.length * longint'(rw.sigma_value[0])) >>
                         (READY_SIGMA_FRAC_W - TAG_FRAC_W));
        if (vtime > frame.finish) begin
          fail($sformatf("tenant time %0d passed finish %0d", vtime, frame.finish));
        end
      end

      // Empty the queue now and then, once every charge is answered
      if (flows[1].size() != 0 && $urandom_range(63) == 0) begin
        while (in_flight.size() > 0) begin
          step(-1);
          if (rw.sigma_valid[0]) begin
            frame_t frame;
            frame = in_flight.pop_front();
            if (vtime < frame.start) vtime = frame.start;
            vtime = vtime + ((frame.length * longint'(rw.sigma_value[0])) >>
                             (READY_SIGMA_FRAC_W - TAG_FRAC_W));
            if (vtime > frame.finish) begin
              fail($sformatf("tenant time %0d passed finish %0d", vtime, frame.finish));
            end
          end
        end
        stage_change($urandom_range(CHANGE_PORTS - 1), 1, -longint'(weight));
        void'(flows[1].pop_back());
        step(-1);
      end
    end
    $display("  long run: %0d frames, tenant time %0d, last finish %0d", frames, vtime, finish);
  endtask

  task automatic idle_quiet(input int cycles);
    for (int i = 0; i < cycles; i++) step(-1);
  endtask

  // Flow weight table: a read in the cycle of a write returns the old value.
  task automatic run_weights(input int cycles);
    longint unsigned table_ref[int];
    for (int i = 0; i < cycles; i++) begin
      int              flow;
      int              read_flow [WEIGHT_READS];
      longint unsigned expect_old[WEIGHT_READS];
      bit              known     [WEIGHT_READS];
      longint unsigned weight;
      @(negedge clk);
      flow   = $urandom_range(255);
      weight = random_weight();
      rw.weight_write_valid = $urandom_range(1);
      rw.weight_write_flow  = flow_id_t'(flow);
      rw.weight_write_value = flow_weight_t'(weight);
      for (int r = 0; r < WEIGHT_READS; r++) begin
        read_flow[r] = $urandom_range(1) ? flow : $urandom_range(255);
        known[r] = table_ref.exists(read_flow[r]);
        if (known[r]) expect_old[r] = table_ref[read_flow[r]];
        rw.weight_read_valid[r] = 1'b1;
        rw.weight_read_flow[r]  = flow_id_t'(read_flow[r]);
      end
      if (rw.weight_write_valid) table_ref[flow] = weight;
      @(negedge clk);
      rw.weight_write_valid = 1'b0;
      for (int r = 0; r < WEIGHT_READS; r++) begin
        rw.weight_read_valid[r] = 1'b0;
        if (known[r]) checks++;
        if (known[r] && longint'(rw.weight_read_value[r]) != expect_old[r]) begin
          fail($sformatf("flow %0d weight %0d, expected %0d", read_flow[r],
                         rw.weight_read_value[r], expect_old[r]));
        end
      end
    end
  endtask

  // Reset with changes in every stage: nothing in flight lands afterwards.
  task automatic run_reset(input int rounds);
    for (int round = 0; round < rounds; round++) begin
      for (int i = 0; i < LATENCY + $urandom_range(8); i++) begin
        for (int p = 0; p < CHANGE_PORTS; p++) begin
          int tenant;
          tenant = $urandom_range(NUM_TENANTS - 1);
          stage_change(p, tenant, random_change(tenant));
        end
        step($urandom_range(NUM_TENANTS - 1));
      end
      @(negedge clk);
      rw.change_valid = '0;
      rw.charge_valid = '0;
      rst_n = 1'b0;
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      clear_reference();
      cycle = cycle + 3;
      for (int t = 0; t < NUM_TENANTS; t++) step(t);
      idle(LATENCY + 2);
      run_random(200, NUM_TENANTS);
    end
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    string scenario;
    int    seed;
    int    cycles;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    $display("seed %0d scenario %s tenants %0d", seed, scenario, NUM_TENANTS);

    errors = 0;
    checks = 0;
    boundary_checks = 0;
    cycle = 0;
    rst_n = 1'b0;
    rw.change_valid = '0;
    rw.weight_write_valid = 1'b0;
    rw.weight_read_valid = '0;
    for (int p = 0; p < CHANGE_PORTS; p++) begin
      rw.change_tenant[p] = '0;
      rw.change_delta[p]  = '0;
      pending_valid[p]    = 1'b0;
    end
    rw.charge_valid = '0;
    rw.charge_tenant[0] = '0;
    clear_reference();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    unique case (scenario)
      "random": begin
        run_random(cycles / 2, 4);
        run_random(cycles / 2, NUM_TENANTS);
      end
      "extremes": run_extremes();
      "ports": run_ports(cycles);
      "long": run_long(cycles);
      "weights": run_weights(cycles);
      "reset": run_reset(cycles / 1000);
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase

    $display("  %0d reads checked, %0d at the edge of the latency window", checks,
             boundary_checks);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
