// ============================================================================
// nmt_shaper_tb.sv : shaper unit test against the C reference
// ============================================================================
module nmt_shaper_tb;
  import nmt_pkg::*;
  import nmt_shaper_pkg::*;

  // Build size, set by the test build
  parameter int unsigned NUM_TENANTS = 64;
  parameter int unsigned PORTS = SH_PORTS;

  localparam int unsigned CTX_W = 16;
  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned RATE_MIN = 83_886;
  localparam int unsigned RATE_MAX = 3_355_443_200;

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------
  import "DPI-C" function void sh_ref_reset(input int tenants);
  import "DPI-C" function void sh_ref_op(
    input int              op,
    input int              tenant,
    input longint unsigned now_high,
    input longint unsigned now_low,
    input int              len,
    input int unsigned     rate,
    input int unsigned     inv_rate,
    input int unsigned     burst,
    input int              init,
    input longint unsigned release_high,
    input longint unsigned release_low,
    input int              new_backlog
  );
  import "DPI-C" function longint sh_ref_tokens();
  import "DPI-C" function int sh_ref_wait();
  import "DPI-C" function longint unsigned sh_ref_release_high();
  import "DPI-C" function longint unsigned sh_ref_release_low();
  import "DPI-C" function int unsigned sh_ref_key();
  import "DPI-C" function int sh_ref_due();
  import "DPI-C" function longint unsigned sh_ref_hits(input int path);

  // --------------------------------------------------------------------------
  // Harness
  // --------------------------------------------------------------------------
  logic                     clk;
  logic                     rst_n;
  logic                     req_valid      [PORTS];
  logic                     req_ready      [PORTS];
  shaper_op_e               req_op         [PORTS];
  tenant_id_t               req_tenant     [PORTS];
  time_t                    req_now        [PORTS];
  len_t                     req_len        [PORTS];
  rate_t                    req_rate       [PORTS];
  inv_rate_t                req_inv_rate   [PORTS];
  logic       [BURST_W-1:0] req_burst      [PORTS];
  logic                     req_init       [PORTS];
  release_t                 req_release    [PORTS];
  logic                     req_new_backlog[PORTS];
  logic       [  CTX_W-1:0] req_ctx        [PORTS];
  logic                     rsp_valid      [PORTS];
  shaper_op_e               rsp_op         [PORTS];
  logic       [  CTX_W-1:0] rsp_ctx        [PORTS];
  tokens_t                  rsp_tokens     [PORTS];
  logic                     rsp_wait       [PORTS];
  release_t                 rsp_release    [PORTS];
  key_t                     rsp_release_key[PORTS];
  logic                     rsp_due        [PORTS];
  logic                     init_done;

  nmt_shaper_harness #(
      .NUM_TENANTS(NUM_TENANTS),
      .CTX_W      (CTX_W),
      .PORTS      (PORTS)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid      (req_valid),
      .req_ready      (req_ready),
      .req_op         (req_op),
      .req_tenant     (req_tenant),
      .req_now        (req_now),
      .req_len        (req_len),
      .req_rate       (req_rate),
      .req_inv_rate   (req_inv_rate),
      .req_burst      (req_burst),
      .req_init       (req_init),
      .req_release    (req_release),
      .req_new_backlog(req_new_backlog),
      .req_ctx        (req_ctx),
      .rsp_valid      (rsp_valid),
      .rsp_op         (rsp_op),
      .rsp_ctx        (rsp_ctx),
      .rsp_tokens     (rsp_tokens),
      .rsp_wait       (rsp_wait),
      .rsp_release    (rsp_release),
      .rsp_release_key(rsp_release_key),
      .rsp_due        (rsp_due),
      .init_done      (init_done)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  typedef struct {
    shaper_op_e       op;
    logic [CTX_W-1:0] ctx;
    tokens_t          tokens;
    logic             wait_tokens;
    release_t         release_time;
    key_t             key;
    logic             due;
  } expect_t;

  expect_t     expected_q  [PORTS] [$];
  int unsigned checked;
  int unsigned errors;
  int unsigned waits;
  int unsigned dues;
  int unsigned cycle;
  int unsigned seed;
  string       scenario;
  int unsigned ops;
  int unsigned hot_tenants [    3];
  time_t       now;
  int unsigned same_cycle;
  int unsigned after_lower;

  // Scheduler paths: the event port in every cycle and the decision port in
  // phase 0, decision last on a shared tenant
  logic        paths;
  int unsigned phase;
  int unsigned decision_after_fill;

  // Outputs are sampled on the falling edge, clear of the flops' update.
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("shaper seed %0d: FAIL, watchdog at cycle %0d", seed, cycle);
      $fatal(1, "watchdog");
    end
    for (int p = 0; p < PORTS; p++) begin
      if (rst_n && rsp_valid[p]) begin
        expect_t exp;
        if (expected_q[p].size() == 0) begin
          $display("ERROR: port %0d response with nothing expected", p);
          errors++;
        end else begin
          exp = expected_q[p].pop_front();
          if (rsp_op[p] != exp.op || rsp_ctx[p] != exp.ctx || rsp_tokens[p] != exp.tokens ||
              rsp_wait[p] != exp.wait_tokens || rsp_release[p] != exp.release_time ||
              rsp_release_key[p] != exp.key || rsp_due[p] != exp.due) begin
            errors++;
            if (errors < 20) begin
              $display("ERROR: port %0d op %0d ctx %0d tokens %h wait %b release %h key %h due %b",
                       p, rsp_op[p], rsp_ctx[p], rsp_tokens[p], rsp_wait[p], rsp_release[p],
                       rsp_release_key[p], rsp_due[p]);
              $display("     expected op %0d ctx %0d tokens %h wait %b release %h key %h due %b",
                       exp.op, exp.ctx, exp.tokens, exp.wait_tokens, exp.release_time, exp.key,
                       exp.due);
            end
          end
          waits += 32'(rsp_wait[p]);
          dues += 32'(rsp_due[p]);
          checked++;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Operand choice
  // --------------------------------------------------------------------------
  function automatic int unsigned pick(int unsigned range);
    return $urandom_range(range - 1, 0);
  endfunction

  function automatic rate_t pick_rate();
    case (pick(
        5
    ))
      0:       return RATE_MIN;
      1:       return RATE_MAX;
      2:       return 0;
      default: return RATE_MIN + pick(RATE_MAX - RATE_MIN + 1);
    endcase
  endfunction

  // Inverse rate at or just above the reciprocal of the rate
  function automatic inv_rate_t inverse_of(rate_t rate);
    longint unsigned inverse;
    if (rate == 0) return 0;
    inverse = ((64'd1 << 48) + 64'(rate) - 1) / 64'(rate);
    return inv_rate_t'(inverse + 64'(pick(2) * pick(4096)));
  endfunction

  function automatic inv_rate_t pick_pacing();
    case (pick(
        5
    ))
      0:       return 0;
      1:       return RATE_MIN;
      2:       return RATE_MAX;
      default: return RATE_MIN + pick(RATE_MAX - RATE_MIN + 1);
    endcase
  endfunction

  function automatic logic [BURST_W-1:0] pick_burst();
    case (pick(
        6
    ))
      0:       return 0;
      1:       return BURST_W'(LEN_MAX);
      2:       return '1;
      3:       return BURST_W'($urandom);
      default: return BURST_W'(pick(65536));
    endcase
  endfunction

  function automatic len_t pick_len();
    case (pick(
        6
    ))
      0:       return 0;
      1:       return len_t'(LEN_MIN);
      2:       return len_t'(LEN_MAX);
      3:       return len_t'($urandom);
      default: return len_t'(LEN_MIN + pick(LEN_MAX - LEN_MIN + 1));
    endcase
  endfunction

  // Time steps from none to past the 2^34 ns saturation
  function automatic time_t time_step();
    case (pick(
        200
    ))
      0: return time_t'({$urandom, $urandom}) << pick(8);
      1, 2: return time_t'(64'd1 << (34 + TIME_FRAC_W)) + time_t'(pick(3)) - 1;
      3, 4, 5, 6: return time_t'(pick(1 << 30)) << pick(20);
      7, 8, 9, 10, 11, 12, 13, 14, 15, 16: return time_t'(pick(1 << 16)) << TIME_FRAC_W;
      default: return (pick(3) == 0) ? '0 : time_t'(pick(4 << TIME_FRAC_W));
    endcase
  endfunction

  function automatic release_t release_near(time_t base);
    release_t centre;
    centre = {base, 6'd0};
    case (pick(
        9
    ))
      0:       return centre;
      1:       return centre + 1;
      2:       return centre - 1;
      3:       return centre + release_t'(64'd1 << 22);
      4:       return centre - release_t'(64'd1 << 22) + release_t'(pick(2));
      5:       return centre + release_t'({$urandom, $urandom} >> pick(30));
      6:       return centre - release_t'({$urandom, $urandom} >> pick(30));
      7:       return {$urandom, $urandom, $urandom};
      default: return centre + release_t'(pick(1 << 22));
    endcase
  endfunction

  function automatic int unsigned pick_tenant(int unsigned hot_share);
    if (pick(100) < hot_share) return hot_tenants[pick(3)];
    return pick(NUM_TENANTS);
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  task automatic idle_port(int p);
    req_valid[p]       <= 1'b0;
    req_op[p]          <= SH_FILL;
    req_tenant[p]      <= '0;
    req_now[p]         <= '0;
    req_len[p]         <= '0;
    req_rate[p]        <= '0;
    req_inv_rate[p]    <= '0;
    req_burst[p]       <= '0;
    req_init[p]        <= 1'b0;
    req_release[p]     <= '0;
    req_new_backlog[p] <= 1'b0;
    req_ctx[p]         <= '0;
  endtask

  task automatic idle_request();
    for (int p = 0; p < PORTS; p++) idle_port(p);
  endtask

  task automatic reset_dut(int unsigned cycles);
    rst_n <= 1'b0;
    idle_request();
    repeat (cycles) @(posedge clk);
    for (int p = 0; p < PORTS; p++) expected_q[p].delete();
    sh_ref_reset(NUM_TENANTS);
    rst_n <= 1'b1;
    @(posedge clk);
    while (!init_done) @(posedge clk);
  endtask

  // One cycle of requests at one time base value. A port may take the tenant
  // of a lower port, or of the port below it in the cycle before, so that
  // bucket operations on one tenant meet in one cycle and back to back.
  int unsigned last_tenant[PORTS];
  logic        last_bucket[PORTS];

  task automatic issue(int unsigned hot_share, int unsigned config_share, int unsigned pace_share,
                       int unsigned port_share = 70, int unsigned same_share = 20);
    logic                    issued[PORTS];
    int unsigned             tenant[PORTS];
    logic                    bucket[PORTS];
    logic        [CTX_W-1:0] ctx   [PORTS];

    now = now + time_step();
    for (int p = 0; p < PORTS; p++) begin
      shaper_op_e op;
      rate_t      rate;

      issued[p] = (PORTS == 1) || (pick(100) < port_share);
      bucket[p] = 1'b0;
      if (!issued[p]) begin
        idle_port(p);
        continue;
      end
      if (pick(100) < pace_share) op = SH_PACE;
      else if (pick(100) < config_share) op = SH_CONFIG;
      else op = SH_FILL;
      rate      = pick_rate();
      ctx[p]    = CTX_W'($urandom);
      tenant[p] = pick_tenant(hot_share);
      if (pick(100) < same_share) begin
        int unsigned source;
        source = pick(PORTS);
        if (source < p && issued[source]) tenant[p] = tenant[source];
        else if (source > 0 && last_bucket[source-1]) tenant[p] = last_tenant[source-1];
      end

      // Decision port: a fill with the granted length in phase 0 only, on the
      // tenant of the event port in the same cycle where it has one
      if (paths && p == SH_PORT_DECISION) begin
        if (phase != 0) begin
          issued[p] = 1'b0;
          idle_port(p);
          continue;
        end
        op = SH_FILL;
        if (issued[SH_PORT_EVENT] && pick(100) < same_share) tenant[p] = tenant[SH_PORT_EVENT];
      end
      bucket[p] = op != SH_PACE;

      req_valid[p]       <= 1'b1;
      req_op[p]          <= op;
      req_tenant[p]      <= tenant_id_t'(tenant[p]);
      req_now[p]         <= now;
      req_len[p]         <= (paths && p == SH_PORT_DECISION) ?
          len_t'(LEN_MIN + pick(LEN_MAX - LEN_MIN + 1)) : pick_len();
      req_rate[p]        <= rate;
      req_inv_rate[p]    <= (op == SH_PACE) ? pick_pacing() : inverse_of(rate);
      req_burst[p]       <= pick_burst();
      req_init[p]        <= pick(4) == 0;
      req_release[p]     <= release_near(now - time_t'(pick(2) * pick(1 << 20)));
      req_new_backlog[p] <= pick(2) == 0;
      req_ctx[p]         <= ctx[p];
    end
    @(posedge clk);
    while (!req_ready[0]) @(posedge clk);
    phase = 1 - phase;

    // Coincidences of bucket operations on one tenant
    for (int p = 1; p < PORTS; p++) begin
      for (int q = 0; q < p; q++) begin
        if (bucket[p] && bucket[q] && tenant[p] == tenant[q]) begin
          same_cycle++;
          if (paths && p == SH_PORT_DECISION && req_op[q] == SH_FILL && req_len[q] == 0) begin
            decision_after_fill++;
          end
        end
      end
      if (bucket[p] && last_bucket[p-1] && tenant[p] == last_tenant[p-1]) after_lower++;
    end

    // The reference applies the cycle in port order
    for (int p = 0; p < PORTS; p++) begin
      expect_t  exp;
      release_t stored;
      last_bucket[p] = bucket[p];
      last_tenant[p] = tenant[p];
      if (!issued[p]) continue;
      stored = req_release[p];
      sh_ref_op(int'(req_op[p]), int'(req_tenant[p]), 64'(req_now[p] >> 64), req_now[p][63:0],
                int'(req_len[p]), req_rate[p], req_inv_rate[p], 32'(req_burst[p]),
                int'(req_init[p]), 64'(stored >> 64), stored[63:0], int'(req_new_backlog[p]));
      exp.op           = req_op[p];
      exp.ctx          = ctx[p];
      exp.tokens       = tokens_t'(sh_ref_tokens());
      exp.wait_tokens  = sh_ref_wait() != 0;
      exp.release_time = release_t'({sh_ref_release_high(), sh_ref_release_low()});
      exp.key          = key_t'(sh_ref_key());
      exp.due          = sh_ref_due() != 0;
      expected_q[p].push_back(exp);
    end
  endtask

  task automatic drain();
    idle_request();
    for (int p = 0; p < PORTS; p++) last_bucket[p] = 1'b0;
    repeat (SH_LATENCY + 2) @(posedge clk);
    for (int p = 0; p < PORTS; p++) begin
      if (expected_q[p].size() != 0) begin
        $display("ERROR: port %0d, %0d responses missing", p, expected_q[p].size());
        errors++;
        expected_q[p].delete();
      end
    end
  endtask

  task automatic run_ops(int unsigned count, int unsigned hot_share, int unsigned config_share,
                         int unsigned pace_share, int unsigned gap_share,
                         int unsigned port_share = 70, int unsigned same_share = 20);
    for (int unsigned n = 0; n < count; n++) begin
      issue(hot_share, config_share, pace_share, port_share, same_share);
      if (pick(100) < gap_share) begin
        idle_request();
        for (int p = 0; p < PORTS; p++) last_bucket[p] = 1'b0;
        repeat (1 + pick(3)) @(posedge clk);
      end
    end
    drain();
  endtask

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("ops=%d", ops)) ops = 20000;
    void'($urandom(seed));
    cycle       = 0;
    checked     = 0;
    errors      = 0;
    waits       = 0;
    dues        = 0;
    now         = '0;
    same_cycle  = 0;
    after_lower = 0;
    paths       = 1'b0;
    phase       = 0;
    decision_after_fill = 0;
    for (int p = 0; p < PORTS; p++) last_bucket[p] = 1'b0;
    rst_n = 1'b0;
    for (int h = 0; h < 3; h++) hot_tenants[h] = pick(NUM_TENANTS);
    idle_request();
    reset_dut(4);

    case (scenario)
      "random": run_ops(ops, 40, 20, 30, 30);
      // Bucket operations on three tenants back to back
      "hazard": run_ops(ops, 95, 10, 5, 3);
      // Reset in mid-traffic, then a request in the first ready cycle
      "reset": begin
        run_ops(ops / 4, 60, 20, 20, 10);
        for (int r = 0; r < 3; r++) begin
          for (int n = 0; n < 40; n++) issue(60, 20, 20);
          idle_request();
          reset_dut(1 + pick(5));
          run_ops(ops / 4, 60, 20, 20, 0);
        end
      end
      // Every port on every cycle, mostly on one tenant
      "ports":  run_ops(ops, 90, 10, 10, 0, 100, 60);
      // Event fills, pacing and commands beside decision charges every slot
      "paths": begin
        if (PORTS != SH_PORTS) begin
          $display("shaper seed %0d: FAIL, the paths scenario needs %0d ports", seed, SH_PORTS);
          $fatal(1, "ports");
        end
        paths = 1'b1;
        run_ops(ops, 90, 5, 30, 0, 100, 70);
        if (decision_after_fill == 0) begin
          $display("ERROR: no decision charge followed an event fill in its own cycle");
          errors++;
        end
      end
      default: begin
        $display("shaper seed %0d: FAIL, unknown scenario %s", seed, scenario);
        $fatal(1, "scenario");
      end
    endcase

    // Saturation, cap, negative, zero, rounding, stored and now release
    for (int path = 0; path < 7; path++) begin
      if (sh_ref_hits(path) == 0) begin
        $display("ERROR: operands never reached reference path %0d", path);
        errors++;
      end
    end
    if (PORTS > 1 && (same_cycle == 0 || after_lower == 0)) begin
      $display("ERROR: ports never met on one bucket (%0d in one cycle, %0d back to back)",
               same_cycle, after_lower);
      errors++;
    end
    if (errors != 0 || checked == 0 || waits == 0 || dues == 0) begin
      $display("shaper seed %0d: FAIL, %0d errors in %0d responses (%0d waits, %0d due)", seed,
               errors, checked, waits, dues);
      $fatal(1, "mismatch");
    end
    $display(
        "shaper %s seed %0d: PASS, %0d ports, %0d responses checked, %0d waits, %0d due, %0d saturated, %0d capped, %0d zero, %0d same-cycle and %0d back-to-back meetings, %0d decision charges after an event fill",
        scenario, seed, PORTS, checked, waits, dues, sh_ref_hits(0), sh_ref_hits(1), sh_ref_hits(3
        ), same_cycle, after_lower, decision_after_fill);
    $display("1 tests passed");
    $finish;
  end

endmodule
