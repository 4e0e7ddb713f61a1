// ============================================================================
// nmt_vtime_tb.sv : virtual-time unit test against the C reference
// ============================================================================

module nmt_vtime_tb;
  import nmt_pkg::*;
  import nmt_vtime_pkg::*;

  // Build size, set by the test build
  parameter int unsigned NUM_TENANTS = 64;
  parameter int unsigned PORTS = VT_PORTS;

  localparam int unsigned CTX_W = 16;
  localparam int unsigned WATCHDOG = 2_000_000;
  localparam longint unsigned LEAD_LIMIT = (64'd1 << 38) + (64'd1 << 16);
  localparam int unsigned WEIGHT_LIMIT = 29_826_161;
  localparam int unsigned SIGMA_ONE = 1 << 24;

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------
  import "DPI-C" function void vt_ref_reset(input int tenants);
  import "DPI-C" function void vt_ref_poke(
    input int              tenant,
    input longint unsigned value
  );
  import "DPI-C" function longint unsigned vt_ref_peek(
    input int level,
    input int parent
  );
  import "DPI-C" function longint unsigned vt_ref_class_vtime(input int c);
  import "DPI-C" function longint unsigned vt_ref_class_window(
    input int c,
    input int w
  );
  import "DPI-C" function longint unsigned vt_ref_hits(input int path);
  import "DPI-C" function void vt_ref_op(
    input  int              op,
    input  int              level,
    input  int              parent,
    input  int              parent_new,
    input  longint unsigned tag,
    input  int              len,
    input  int unsigned     inv_weight,
    input  longint unsigned sigma,
    input  int unsigned     key,
    input  int              new_backlog,
    input  int              clamp_head,
    input  longint unsigned product,
    output longint unsigned start,
    output longint unsigned finish
  );

  // --------------------------------------------------------------------------
  // Harness
  // --------------------------------------------------------------------------
  logic                     clk;
  logic                     rst_n;
  logic                     req_valid      [  PORTS];
  logic                     req_ready      [  PORTS];
  vtime_op_e                req_op         [  PORTS];
  vtime_level_e             req_level      [  PORTS];
  tenant_id_t               req_parent     [  PORTS];
  tenant_id_t               req_parent_new [  PORTS];
  tag_t                     req_tag        [  PORTS];
  len_t                     req_len        [  PORTS];
  inv_weight_t              req_inv_weight [  PORTS];
  sigma_t                   req_sigma      [  PORTS];
  ready_sigma_t             req_tenant_sigma[ PORTS];
  key_t                     req_key        [  PORTS];
  logic                     req_new_backlog[  PORTS];
  logic                     req_clamp      [  PORTS];
  logic         [CTX_W-1:0] req_ctx        [  PORTS];
  vtime_product_t           req_product    [  PORTS];
  logic                     rsp_valid      [  PORTS];
  vtime_op_e                rsp_op         [  PORTS];
  logic         [CTX_W-1:0] rsp_ctx        [  PORTS];
  tag_t                     rsp_start      [  PORTS];
  tag_t                     rsp_finish     [  PORTS];
  key_t                     rsp_start_key  [  PORTS];
  key_t                     rsp_finish_key [  PORTS];
  tag_t                     class_vtime    [CLASSES];
  tag_t                     class_window   [CLASSES] [VT_WINDOW];
  logic                     init_done;

  nmt_vtime_harness #(
      .NUM_TENANTS(NUM_TENANTS),
      .CTX_W      (CTX_W),
      .PORTS      (PORTS)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid      (req_valid),
      .req_ready      (req_ready),
      .req_op         (req_op),
      .req_level      (req_level),
      .req_parent     (req_parent),
      .req_parent_new (req_parent_new),
      .req_tag        (req_tag),
      .req_len        (req_len),
      .req_inv_weight (req_inv_weight),
      .req_sigma      (req_sigma),
      .req_tenant_sigma(req_tenant_sigma),
      .req_key        (req_key),
      .req_new_backlog(req_new_backlog),
      .req_clamp      (req_clamp),
      .req_ctx        (req_ctx),
      .req_product    (req_product),
      .rsp_valid      (rsp_valid),
      .rsp_op         (rsp_op),
      .rsp_ctx        (rsp_ctx),
      .rsp_start      (rsp_start),
      .rsp_finish     (rsp_finish),
      .rsp_start_key  (rsp_start_key),
      .rsp_finish_key (rsp_finish_key),
      .class_vtime    (class_vtime),
      .class_window   (class_window),
      .init_done      (init_done)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  typedef struct {
    vtime_op_e        op;
    logic [CTX_W-1:0] ctx;
    tag_t             start;
    tag_t             finish;
  } expect_t;

  expect_t     expected_q  [PORTS] [$];
  int unsigned checked;
  int unsigned errors;
  int unsigned cycle;
  int unsigned seed;
  string       scenario;
  int unsigned ops;
  int unsigned hot_tenants [    3];
  int unsigned same_cycle;
  int unsigned after_lower;
  int unsigned all_ports;
  int unsigned landings;
  int unsigned window_checks;

  // Class windows expected from a cycle on, keyed by the cycle count that the
  // sampling process reads in that cycle
  typedef tag_t window_t[CLASSES][VT_WINDOW];
  window_t     window_due  [int unsigned];
  window_t     window_expected;

  // Outputs are sampled on the falling edge, clear of the flops' update.
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("vtime seed %0d: FAIL, watchdog at cycle %0d", seed, cycle);
      $fatal(1, "watchdog");
    end
    if (window_due.exists(cycle)) begin
      if (window_due[cycle] != window_expected) landings++;
      window_expected = window_due[cycle];
      window_due.delete(cycle);
    end
    if (rst_n && init_done) begin
      window_checks++;
      for (int c = 0; c < CLASSES; c++) begin
        for (int w = 0; w < VT_WINDOW; w++) begin
          if (class_window[c][w] != window_expected[c][w]) begin
            errors++;
            if (errors < 20) begin
              $display("ERROR: cycle %0d class %0d window %0d %h, expected %h", cycle, c, w,
                       class_window[c][w], window_expected[c][w]);
            end
          end
        end
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      if (rst_n && rsp_valid[p]) begin
        expect_t exp;
        if (expected_q[p].size() == 0) begin
          $display("ERROR: port %0d response with nothing expected", p);
          errors++;
        end else begin
          exp = expected_q[p].pop_front();
          if (rsp_op[p] != exp.op || rsp_ctx[p] != exp.ctx || rsp_start[p] != exp.start ||
              rsp_finish[p] != exp.finish || rsp_start_key[p] != exp.start[16+:KEY_W] ||
              rsp_finish_key[p] != exp.finish[16+:KEY_W]) begin
            errors++;
            if (errors < 20) begin
              $display(
                  "ERROR: port %0d op %0d ctx %0d start %h finish %h, expected op %0d ctx %0d %h %h",
                  p, rsp_op[p], rsp_ctx[p], rsp_start[p], rsp_finish[p], exp.op, exp.ctx,
                  exp.start, exp.finish);
            end
          end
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

  function automatic longint unsigned random64();
    return {$urandom, $urandom};
  endfunction

  // A tag placed around the parent's virtual time, across every edge of the
  // later rule
  function automatic tag_t tag_near(longint unsigned vtime);
    case (pick(
        12
    ))
      0:       return vtime;
      1:       return vtime + 1;
      2:       return vtime - 1;
      3:       return vtime + LEAD_LIMIT - 1;
      4:       return vtime + LEAD_LIMIT;
      5:       return vtime + LEAD_LIMIT + 1;
      6:       return vtime + (64'(pick(1 << 22)) << 16) + 64'(pick(1 << 16));
      7:       return vtime - (64'(pick(1 << 22)) << 16);
      8:       return vtime + (64'd1 << 63);
      9:       return vtime + 64'(pick(65536));
      10:      return 64'hffff_ffff_ffff_0000 + 64'(pick(1 << 17));
      default: return random64();
    endcase
  endfunction

  // A key placed around the parent's key, across the half-range edge
  function automatic key_t key_near(longint unsigned vtime);
    key_t base;
    base = vtime[16+:KEY_W];
    case (pick(
        9
    ))
      0:       return base;
      1:       return base + 1;
      2:       return base - 1;
      3:       return base + KEY_W'(KEY_HALF - 1);
      4:       return base + KEY_W'(KEY_HALF);
      5:       return base + KEY_W'(KEY_HALF + 1);
      6:       return base + KEY_W'(pick(1 << 22));
      7:       return KEY_W'(24'hffffff - pick(4));
      default: return KEY_W'($urandom);
    endcase
  endfunction

  function automatic len_t pick_len();
    case (pick(
        6
    ))
      0:       return len_t'(LEN_MIN);
      1:       return len_t'(LEN_MAX);
      2:       return len_t'($urandom);
      default: return len_t'(LEN_MIN + pick(LEN_MAX - LEN_MIN + 1));
    endcase
  endfunction

  function automatic inv_weight_t pick_inv_weight();
    case (pick(
        6
    ))
      0:       return 1;
      1:       return WEIGHT_LIMIT;
      2:       return 32'h0001_0000;
      3:       return $urandom;
      default: return 1 + pick(WEIGHT_LIMIT);
    endcase
  endfunction

  function automatic sigma_t pick_sigma();
    case (pick(
        6
    ))
      0:       return 0;
      1:       return SIGMA_ONE;
      2:       return 32'hffff_ffff;
      3:       return $urandom;
      default: return pick(SIGMA_ONE);
    endcase
  endfunction

  // A tenant sigma_t reaches 2^33 - 1 for one flow of the smallest weight.
  function automatic ready_sigma_t pick_tenant_sigma();
    case (pick(
        6
    ))
      0:       return 0;
      1:       return ready_sigma_t'(SIGMA_ONE);
      2:       return '1;
      3:       return ready_sigma_t'(64'd7_582_838_812);
      4:       return ready_sigma_t'({$urandom, $urandom});
      default: return ready_sigma_t'(pick(SIGMA_ONE));
    endcase
  endfunction

  function automatic vtime_product_t pick_product();
    case (pick(
        4
    ))
      0:       return '0;
      1:       return '1;
      2:       return vtime_product_t'(random64());
      default: return vtime_product_t'(pick(1 << 30));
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
    req_op[p]          <= VT_READ;
    req_level[p]       <= VT_TENANT;
    req_parent[p]      <= '0;
    req_parent_new[p]  <= '0;
    req_tag[p]         <= '0;
    req_len[p]         <= '0;
    req_inv_weight[p]  <= '0;
    req_sigma[p]       <= '0;
    req_tenant_sigma[p] <= '0;
    req_key[p]         <= '0;
    req_new_backlog[p] <= 1'b0;
    req_clamp[p]       <= 1'b0;
    req_ctx[p]         <= '0;
    req_product[p]     <= '0;
  endtask

  task automatic idle_request();
    for (int p = 0; p < PORTS; p++) idle_port(p);
  endtask

  task automatic reset_dut(int unsigned cycles);
    rst_n <= 1'b0;
    idle_request();
    repeat (cycles) @(posedge clk);
    for (int p = 0; p < PORTS; p++) expected_q[p].delete();
    window_due.delete();
    for (int c = 0; c < CLASSES; c++) begin
      for (int w = 0; w < VT_WINDOW; w++) window_expected[c][w] = '0;
    end
    vt_ref_reset(NUM_TENANTS);
    rst_n <= 1'b1;
    @(posedge clk);
    while (!init_done) @(posedge clk);
  endtask

  // Places virtual times next to the tag wrap in every bank and copy, so that
  // the full range is reached without billions of charges.
  tag_t preload_value [NUM_TENANTS];
  event preload_write;

  for (genvar b = 0; b < PORTS; b++) begin : g_preload_bank
    for (genvar r = 0; r < 2 * PORTS; r++) begin : g_preload_copy
      always @(preload_write) begin
        for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
          u_dut.u_vtime.u_ram.g_bank[b].g_copy[r].u_ram.g_flop.mem[t] = preload_value[t];
        end
      end
    end
  end

  task automatic preload();
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      longint unsigned value;
      case (pick(
          4
      ))
        0:       value = 64'hffff_ffff_ffff_ffff - (64'(pick(1 << 20)) << 16);
        1:       value = 64'(pick(1 << 24)) << 16;
        2:       value = random64();
        default: value = 64'h0000_ffff_ff00_0000 + random64() % (64'd1 << 34);
      endcase
      // The first hot tenant sits just below the tag wrap
      if (t == hot_tenants[0]) value = 64'hffff_ffff_ffff_ffff - (64'(pick(1 << 20)) << 16);
      preload_value[t] = value;
      vt_ref_poke(t, value);
    end
    ->preload_write;
    #0;
  endtask

  // One cycle of requests. A port may copy the parent of a lower port, or of
  // the port below it in the cycle before, so that requests on one tenant or
  // class meet in one cycle and back to back.
  int unsigned last_level      [PORTS];
  int unsigned last_parent     [PORTS];
  logic        last_issued     [PORTS];

  // The highest port carries only class charges with their product, as the
  // decision path does
  logic        decision_charges;

  task automatic issue(int unsigned hot_share, int unsigned class_share, int unsigned port_share,
                       int unsigned same_share);
    logic                    issued[PORTS];
    logic        [CTX_W-1:0] ctx   [PORTS];
    int                      level [PORTS];
    int unsigned             parent[PORTS];
    int                      any;
    int unsigned             accept_cycle;
    window_t                 window;

    any = 0;
    for (int p = 0; p < PORTS; p++) begin
      int              op;
      int unsigned     parent_new;
      longint unsigned vtime;

      issued[p] = (p == 0 && PORTS == 1) || (pick(100) < port_share);
      if (!issued[p]) begin
        idle_port(p);
        continue;
      end
      any++;
      level[p] = (pick(100) < class_share) ? VT_CLASS : VT_TENANT;
      op = pick(6);
      parent[p] = (level[p] == VT_CLASS) ? ((pick(4) != 0) ? pick(2) : pick(CLASSES)) :
          pick_tenant(hot_share);
      if (pick(100) < same_share) begin
        int unsigned source;
        source = pick(PORTS);
        if (source < p && issued[source]) begin
          level[p]  = level[source];
          parent[p] = parent[source];
        end else if (source > 0 && last_issued[source-1]) begin
          level[p]  = last_level[source-1];
          parent[p] = last_parent[source-1];
        end
      end
      if (decision_charges && p == PORTS - 1) begin
        level[p]  = VT_CLASS;
        parent[p] = pick(2);
        op        = VT_CHARGE_PRODUCT;
      end
      parent_new = (level[p] == VT_CLASS) ? pick(CLASSES) : pick_tenant(hot_share);
      if (level[p] == VT_CLASS && op == VT_CLAMP) op = VT_CHARGE;
      if (level[p] == VT_TENANT && op == VT_CHARGE_PRODUCT) op = VT_CHARGE;
      vtime  = vt_ref_peek(level[p], parent[p]);
      ctx[p] = CTX_W'($urandom);

      req_valid[p]       <= 1'b1;
      req_op[p]          <= vtime_op_e'(op);
      req_level[p]       <= vtime_level_e'(level[p]);
      req_parent[p]      <= tenant_id_t'(parent[p]);
      req_parent_new[p]  <= tenant_id_t'(parent_new);
      req_tag[p]         <= tag_near(vtime);
      req_len[p]         <= pick_len();
      req_inv_weight[p]  <= pick_inv_weight();
      req_sigma[p]       <= pick_sigma();
      req_tenant_sigma[p] <= pick_tenant_sigma();
      req_key[p]         <= key_near(vtime);
      req_new_backlog[p] <= pick(4) != 0;
      req_clamp[p]       <= pick(2) != 0;
      req_ctx[p]         <= ctx[p];
      req_product[p]     <= pick_product();
    end
    @(posedge clk);
    while (!req_ready[0]) @(posedge clk);
    accept_cycle = cycle;

    // Three ports on one tenant
    if (PORTS >= 3) begin
      int meet;
      meet = 1;
      for (int p = 0; p < PORTS; p++) begin
        if (!issued[p] || level[p] != VT_TENANT || parent[p] != parent[0]) meet = 0;
      end
      all_ports += meet;
    end

    // Coincidences on one parent
    for (int p = 1; p < PORTS; p++) begin
      for (int q = 0; q < p; q++) begin
        if (issued[p] && issued[q] && level[p] == level[q] && parent[p] == parent[q]) begin
          same_cycle++;
        end
      end
      if (issued[p] && last_issued[p-1] && level[p] == last_level[p-1] &&
          parent[p] == last_parent[p-1]) begin
        after_lower++;
      end
    end

    // The reference applies the cycle in port order
    for (int p = 0; p < PORTS; p++) begin
      longint unsigned start;
      longint unsigned finish;
      expect_t         exp;
      last_issued[p] = issued[p];
      if (!issued[p]) continue;
      last_level[p]  = level[p];
      last_parent[p] = parent[p];
      vt_ref_op(int'(req_op[p]), int'(req_level[p]), int'(req_parent[p]), int'(req_parent_new[p]),
                req_tag[p], int'(req_len[p]), req_inv_weight[p],
                (req_level[p] == VT_TENANT) ? 64'(req_tenant_sigma[p]) : 64'(req_sigma[p]),
                int'(req_key[p]),
                int'(req_new_backlog[p]), int'(req_clamp[p]), 64'(req_product[p]), start, finish);
      exp.op     = req_op[p];
      exp.ctx    = ctx[p];
      exp.start  = start;
      exp.finish = finish;
      expected_q[p].push_back(exp);
    end

    // Class history as the sampling process must see it after the landing
    for (int c = 0; c < CLASSES; c++) begin
      for (int w = 0; w < VT_WINDOW; w++) window[c][w] = vt_ref_class_window(c, w);
    end
    window_due[accept_cycle+VT_CLASS_LANDING-1] = window;
  endtask

  task automatic drain_and_compare();
    idle_request();
    for (int p = 0; p < PORTS; p++) last_issued[p] = 1'b0;
    repeat (VT_LATENCY + 2) @(posedge clk);
    for (int p = 0; p < PORTS; p++) begin
      if (expected_q[p].size() != 0) begin
        $display("ERROR: port %0d, %0d responses missing", p, expected_q[p].size());
        errors++;
        expected_q[p].delete();
      end
    end
    for (int c = 0; c < CLASSES; c++) begin
      if (class_vtime[c] != vt_ref_class_vtime(c)) begin
        $display("ERROR: class %0d vtime %h, expected %h", c, class_vtime[c], vt_ref_class_vtime(c
                 ));
        errors++;
      end
    end
  endtask

  task automatic run_ops(int unsigned count, int unsigned hot_share, int unsigned class_share,
                         int unsigned gap_share, int unsigned port_share = 70,
                         int unsigned same_share = 20);
    for (int unsigned n = 0; n < count; n++) begin
      issue(hot_share, class_share, port_share, same_share);
      if (pick(100) < gap_share) begin
        idle_request();
        for (int p = 0; p < PORTS; p++) last_issued[p] = 1'b0;
        repeat (1 + pick(3)) @(posedge clk);
      end
      if (n % 2000 == 1999) drain_and_compare();
    end
    drain_and_compare();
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
    same_cycle  = 0;
    after_lower = 0;
    all_ports   = 0;
    landings    = 0;
    window_checks = 0;
    decision_charges = 1'b0;
    for (int p = 0; p < PORTS; p++) last_issued[p] = 1'b0;
    rst_n = 1'b0;
    for (int h = 0; h < 3; h++) hot_tenants[h] = pick(NUM_TENANTS);
    idle_request();
    reset_dut(4);

    case (scenario)
      "random": begin
        run_ops(ops, 40, 25, 30);
        preload();
        run_ops(ops, 40, 25, 30);
      end
      // Operations on three tenants and two classes back to back
      "hazard": begin
        preload();
        run_ops(ops, 95, 30, 3);
      end
      // Reset in mid-traffic, then a request in the first ready cycle
      "reset": begin
        preload();
        run_ops(ops / 4, 60, 25, 10);
        for (int r = 0; r < 3; r++) begin
          for (int n = 0; n < 40; n++) issue(60, 25, 70, 20);
          idle_request();
          reset_dut(1 + pick(5));
          if (r == 2) preload();
          run_ops(ops / 4, 60, 25, 0);
        end
      end
      // Every port on every cycle, mostly on one tenant or class
      "ports": begin
        preload();
        run_ops(ops, 90, 30, 0, 100, 60);
        if (PORTS >= 3 && all_ports == 0) begin
          $display("ERROR: three ports never met on one tenant");
          errors++;
        end
      end
      // Class charges with their product on the highest port, beside class
      // and tenant requests on the others, with the landing checked
      "class": begin
        preload();
        decision_charges = 1'b1;
        run_ops(ops, 90, 60, 5, 100, 60);
      end
      default: begin
        $display("vtime seed %0d: FAIL, unknown scenario %s", seed, scenario);
        $fatal(1, "scenario");
      end
    endcase

    // Later, not later, head clamp, key wrap, class clamp, tag wrap
    for (int path = 0; path < 6; path++) begin
      if (vt_ref_hits(path) == 0) begin
        $display("ERROR: operands never reached reference path %0d", path);
        errors++;
      end
    end
    if (PORTS > 1 && (same_cycle == 0 || after_lower == 0)) begin
      $display("ERROR: ports never met on one parent (%0d in one cycle, %0d back to back)",
               same_cycle, after_lower);
      errors++;
    end
    if (landings == 0 || window_checks == 0) begin
      $display("ERROR: no class charge landed (%0d landings, %0d cycles checked)", landings,
               window_checks);
      errors++;
    end
    if (errors != 0 || checked == 0) begin
      $display("vtime seed %0d: FAIL, %0d errors in %0d responses", seed, errors, checked);
      $fatal(1, "mismatch");
    end
    $display(
        "vtime %s seed %0d: PASS, %0d ports, %0d responses checked (%0d later, %0d head clamps, %0d key wraps, %0d class clamps, %0d tag wraps, %0d same-cycle, %0d back-to-back and %0d all-port meetings, %0d class landings)",
        scenario, seed, PORTS, checked, vt_ref_hits(0), vt_ref_hits(2), vt_ref_hits(3),
        vt_ref_hits(4), vt_ref_hits(5), same_cycle, after_lower, all_ports, landings);
    $display("1 tests passed");
    $finish;
  end

endmodule
