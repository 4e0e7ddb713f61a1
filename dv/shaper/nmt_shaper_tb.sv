// ============================================================================
// nmt_shaper_tb.sv : shaper unit test against the C reference
// ============================================================================
module nmt_shaper_tb;
  import nmt_pkg::*;
  import nmt_shaper_pkg::*;

  // Build size, set by the test build
  parameter int unsigned NUM_TENANTS = 64;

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
  logic                     req_valid;
  logic                     req_ready;
  shaper_op_e               req_op;
  tenant_id_t               req_tenant;
  time_t                    req_now;
  len_t                     req_len;
  rate_t                    req_rate;
  inv_rate_t                req_inv_rate;
  logic       [BURST_W-1:0] req_burst;
  logic                     req_init;
  release_t                 req_release;
  logic                     req_new_backlog;
  logic       [  CTX_W-1:0] req_ctx;
  logic                     rsp_valid;
  shaper_op_e               rsp_op;
  logic       [  CTX_W-1:0] rsp_ctx;
  tokens_t                  rsp_tokens;
  logic                     rsp_wait;
  release_t                 rsp_release;
  key_t                     rsp_release_key;
  logic                     rsp_due;
  logic                     init_done;

  nmt_shaper_harness #(
      .NUM_TENANTS(NUM_TENANTS),
      .CTX_W      (CTX_W)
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

  expect_t     expected_q [$];
  int unsigned checked;
  int unsigned errors;
  int unsigned waits;
  int unsigned dues;
  int unsigned cycle;
  int unsigned seed;
  string       scenario;
  int unsigned ops;
  int unsigned hot_tenants[3];
  time_t       now;

  // Outputs are sampled on the falling edge, clear of the flops' update.
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("shaper seed %0d: FAIL, watchdog at cycle %0d", seed, cycle);
      $fatal(1, "watchdog");
    end
    if (rst_n && rsp_valid) begin
      expect_t exp;
      if (expected_q.size() == 0) begin
        $display("ERROR: response with nothing expected");
        errors++;
      end else begin
        exp = expected_q.pop_front();
        if (rsp_op != exp.op || rsp_ctx != exp.ctx || rsp_tokens != exp.tokens ||
            rsp_wait != exp.wait_tokens || rsp_release != exp.release_time ||
            rsp_release_key != exp.key || rsp_due != exp.due) begin
          errors++;
          if (errors < 20) begin
            $display("ERROR: op %0d ctx %0d tokens %h wait %b release %h key %h due %b", rsp_op,
                     rsp_ctx, rsp_tokens, rsp_wait, rsp_release, rsp_release_key, rsp_due);
            $display("     expected op %0d ctx %0d tokens %h wait %b release %h key %h due %b",
                     exp.op, exp.ctx, exp.tokens, exp.wait_tokens, exp.release_time, exp.key,
                     exp.due);
          end
        end
        waits += 32'(rsp_wait);
        dues += 32'(rsp_due);
        checked++;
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
  task automatic idle_request();
    req_valid       <= 1'b0;
    req_op          <= SH_FILL;
    req_tenant      <= '0;
    req_now         <= '0;
    req_len         <= '0;
    req_rate        <= '0;
    req_inv_rate    <= '0;
    req_burst       <= '0;
    req_init        <= 1'b0;
    req_release     <= '0;
    req_new_backlog <= 1'b0;
    req_ctx         <= '0;
  endtask

  task automatic reset_dut(int unsigned cycles);
    rst_n <= 1'b0;
    idle_request();
    repeat (cycles) @(posedge clk);
    expected_q.delete();
    sh_ref_reset(NUM_TENANTS);
    rst_n <= 1'b1;
    @(posedge clk);
    while (!init_done) @(posedge clk);
  endtask

  task automatic issue(int unsigned hot_share, int unsigned config_share, int unsigned pace_share);
    shaper_op_e             op;
    rate_t                  rate;
    expect_t                exp;
    logic       [CTX_W-1:0] ctx;
    release_t               stored;

    if (pick(100) < pace_share) op = SH_PACE;
    else if (pick(100) < config_share) op = SH_CONFIG;
    else op = SH_FILL;
    now  = now + time_step();
    rate = pick_rate();
    ctx  = CTX_W'($urandom);

    req_valid       <= 1'b1;
    req_op          <= op;
    req_tenant      <= tenant_id_t'(pick_tenant(hot_share));
    req_now         <= now;
    req_len         <= pick_len();
    req_rate        <= rate;
    req_inv_rate    <= (op == SH_PACE) ? pick_pacing() : inverse_of(rate);
    req_burst       <= pick_burst();
    req_init        <= pick(4) == 0;
    req_release     <= release_near(now - time_t'(pick(2) * pick(1 << 20)));
    req_new_backlog <= pick(2) == 0;
    req_ctx         <= ctx;
    @(posedge clk);
    while (!req_ready) @(posedge clk);

    stored = req_release;
    sh_ref_op(int'(req_op), int'(req_tenant), 64'(req_now >> 64), req_now[63:0], int'(req_len),
              req_rate, req_inv_rate, 32'(req_burst), int'(req_init), 64'(stored >> 64),
              stored[63:0], int'(req_new_backlog));
    exp.op           = req_op;
    exp.ctx          = ctx;
    exp.tokens       = tokens_t'(sh_ref_tokens());
    exp.wait_tokens  = sh_ref_wait() != 0;
    exp.release_time = release_t'({sh_ref_release_high(), sh_ref_release_low()});
    exp.key          = key_t'(sh_ref_key());
    exp.due          = sh_ref_due() != 0;
    expected_q.push_back(exp);
  endtask

  task automatic drain();
    idle_request();
    repeat (SH_LATENCY + 2) @(posedge clk);
    if (expected_q.size() != 0) begin
      $display("ERROR: %0d responses missing", expected_q.size());
      errors++;
      expected_q.delete();
    end
  endtask

  task automatic run_ops(int unsigned count, int unsigned hot_share, int unsigned config_share,
                         int unsigned pace_share, int unsigned gap_share);
    for (int unsigned n = 0; n < count; n++) begin
      issue(hot_share, config_share, pace_share);
      if (pick(100) < gap_share) begin
        idle_request();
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
    cycle   = 0;
    checked = 0;
    errors  = 0;
    waits   = 0;
    dues    = 0;
    now     = '0;
    rst_n   = 1'b0;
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
    if (errors != 0 || checked == 0 || waits == 0 || dues == 0) begin
      $display("shaper seed %0d: FAIL, %0d errors in %0d responses (%0d waits, %0d due)", seed,
               errors, checked, waits, dues);
      $fatal(1, "mismatch");
    end
    $display(
        "shaper %s seed %0d: PASS, %0d responses checked, %0d waits, %0d due, %0d saturated, %0d capped, %0d zero",
        scenario, seed, checked, waits, dues, sh_ref_hits(0), sh_ref_hits(1), sh_ref_hits(3));
    $display("1 tests passed");
    $finish;
  end

endmodule
