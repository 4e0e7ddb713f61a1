// ============================================================================
// nmt_shaper.sv : tenant token buckets and flow pacing times
// ============================================================================
module nmt_shaper
  import nmt_pkg::*;
  import nmt_shaper_pkg::*;
#(
    parameter int unsigned NUM_TENANTS = nmt_pkg::TENANTS,
    parameter int unsigned CTX_W       = 8,
    parameter int unsigned PORTS       = SH_PORTS
) (
    nmt_shaper_if.unit sh[PORTS]
);

  // --------------------------------------------------------------------------
  // Widths and stages
  // --------------------------------------------------------------------------
  localparam int unsigned ADDR_W = $clog2(NUM_TENANTS);
  localparam int unsigned ELAPSED_SAT_NS_W = 34;
  localparam int unsigned ELAPSED_W = ELAPSED_SAT_NS_W + TIME_FRAC_W + 1;
  localparam int unsigned ELAPSED_HIGH_W = TIME_W - ELAPSED_W;
  localparam int unsigned FILL_W = RATE_W + ELAPSED_W - TIME_FRAC_W;
  localparam int unsigned CALC_W = TOKENS_W + 4;
  localparam int unsigned FILL_SAT_W = TOKENS_W + 1;
  localparam int unsigned DEBT_W = TOKENS_W;
  localparam int unsigned PRODUCT_W = DEBT_W + INV_RATE_W;
  localparam int unsigned SHIFT_W = TOKENS_FRAC_W + INV_RATE_FRAC_W - RELEASE_FRAC_W;
  localparam int unsigned QUOTIENT_W = PRODUCT_W - SHIFT_W;
  localparam int unsigned NOW_SHIFT_W = RELEASE_FRAC_W - TIME_FRAC_W;
  localparam int unsigned ADD_LOW_W = RELEASE_W / 2;
  localparam int unsigned ADD_HIGH_W = RELEASE_W - ADD_LOW_W;
  localparam int unsigned WHOLE_W = TIME_NS_W;
  localparam int unsigned HALF_NS_W = WHOLE_W / 2;
  localparam int unsigned PARAM_W = RATE_W + INV_RATE_W + BURST_W + TIME_W;

  localparam int unsigned ST_PARAM = 1;
  localparam int unsigned ST_ELAPSED = 2;
  localparam int unsigned ST_FILL_MUL = 4;
  localparam int unsigned ST_FILL = 10;
  localparam int unsigned ST_TOKENS = 11;
  localparam int unsigned ST_DEBT_MUL = 12;
  localparam int unsigned ST_OPERANDS = 18;
  localparam int unsigned ST_ADD_LOW = 19;
  localparam int unsigned ST_SELECT = 21;
  localparam int unsigned ST_CEIL = 22;
  localparam int unsigned ST_COMPARE = 23;
  localparam int unsigned ST_DUE = 24;
  localparam int unsigned ST_LAST = SH_LATENCY;
  localparam int unsigned ST_PARAM_FWD = ST_PARAM + 1;
  localparam int unsigned PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int unsigned ST_TOKENS_FWD = ST_TOKENS + 1;

  if (SH_PORT_EVENT >= SH_PORT_DECISION || SH_PORT_DECISION != SH_PORTS - 1) begin : g_port_order_check
    $error("nmt_shaper: the decision port must be the last port");
  end

  typedef logic signed [CALC_W-1:0] calc_t;
  typedef logic [PORT_W-1:0] port_t;

  typedef struct packed {
    logic       valid;
    shaper_op_e op;
    tenant_id_t tenant;
    time_t      now;
    len_t       len;
    logic       init;
    logic       new_backlog;
  } stage_t;

  // Stored per tenant, beside the tokens
  typedef struct packed {
    rate_t              rate;
    inv_rate_t          inv_rate;
    logic [BURST_W-1:0] burst;
    time_t              filled;
  } param_t;

  // Bucket values carried from the parameter stage on
  typedef struct packed {
    rate_t              rate_old;
    logic [BURST_W-1:0] cap;
    logic [BURST_W-1:0] burst_new;
    inv_rate_t          inv_rate;
    logic               shaped;
  } bucket_t;

  // --------------------------------------------------------------------------
  // Request and control pipeline, one per port
  // --------------------------------------------------------------------------
  stage_t                  request         [PORTS];
  stage_t                  stage_q         [PORTS] [    1:ST_LAST];
  logic      [  CTX_W-1:0] ctx_q           [PORTS] [    1:ST_LAST];
  release_t                release_q       [PORTS] [1:ST_OPERANDS];
  inv_rate_t               inv_rate_req_q  [PORTS] [     1:ST_DUE];
  logic      [  CTX_W-1:0] request_ctx     [PORTS];
  release_t                request_release [PORTS];
  inv_rate_t               request_inv_rate[PORTS];
  rate_t                   request_rate    [PORTS];
  logic      [BURST_W-1:0] request_burst   [PORTS];
  logic                    ready;
  logic                    init_done_q;
  logic                    clk;
  logic                    rst_n;

  assign clk   = sh[0].clk;
  assign rst_n = sh[0].rst_n;

  // Ready and response valid are gated by reset, because the flops behind
  // them clear only at the first reset edge.
  assign ready = init_done_q && rst_n;

  for (genvar p = 0; p < PORTS; p++) begin : g_port_io
    assign sh[p].req_ready = ready;
    assign sh[p].init_done = init_done_q;

    always_comb begin
      request[p].valid       = sh[p].req_valid && ready;
      request[p].op          = sh[p].req_op;
      request[p].tenant      = sh[p].req_tenant;
      request[p].now         = sh[p].req_now;
      request[p].len         = sh[p].req_len;
      request[p].init        = sh[p].req_init;
      request[p].new_backlog = sh[p].req_new_backlog;
    end

    assign request_ctx[p]      = sh[p].req_ctx;
    assign request_release[p]  = sh[p].req_release;
    assign request_inv_rate[p] = sh[p].req_inv_rate;
    assign request_rate[p]     = sh[p].req_rate;
    assign request_burst[p]    = sh[p].req_burst;
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      stage_q[p][1]        <= request[p];
      ctx_q[p][1]          <= request_ctx[p];
      release_q[p][1]      <= request_release[p];
      inv_rate_req_q[p][1] <= request_inv_rate[p];
      for (int s = 2; s <= ST_DUE; s++) begin
        inv_rate_req_q[p][s] <= inv_rate_req_q[p][s-1];
      end
      for (int s = 2; s <= ST_LAST; s++) begin
        stage_q[p][s] <= stage_q[p][s-1];
        ctx_q[p][s]   <= ctx_q[p][s-1];
      end
      for (int s = 2; s <= ST_OPERANDS; s++) begin
        release_q[p][s] <= release_q[p][s-1];
      end
    end
    if (!rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        for (int s = 1; s <= ST_LAST; s++) begin
          stage_q[p][s].valid <= 1'b0;
        end
      end
    end
  end

  function automatic logic bucket_op(input port_t port, input int unsigned stage);
    return stage_q[port][stage].valid && (stage_q[port][stage].op != SH_PACE);
  endfunction

  function automatic logic same_bucket(input port_t port, input int unsigned stage,
                                       input tenant_id_t tenant);
    return bucket_op(port, stage) && (stage_q[port][stage].tenant == tenant);
  endfunction

  // --------------------------------------------------------------------------
  // Initialization walk
  // --------------------------------------------------------------------------
  logic              walk_active_q;
  logic [ADDR_W-1:0] walk_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_active_q <= 1'b1;
      walk_addr_q   <= '0;
      init_done_q   <= 1'b0;
    end else if (walk_active_q) begin
      walk_addr_q <= walk_addr_q + 1'b1;
      if (walk_addr_q == ADDR_W'(NUM_TENANTS - 1)) begin
        walk_active_q <= 1'b0;
        init_done_q   <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Parameter RAM: rates, burst and last fill time
  // --------------------------------------------------------------------------
  // Written one stage after the read, so only the operations one stage ahead
  // and those of lower ports in the same stage need forwarding.
  param_t               param_read   [PORTS];
  param_t               param_new    [PORTS];
  param_t               param_new_q  [PORTS];
  param_t               param_old    [PORTS];
  time_t                filled_old_q [PORTS];
  logic   [BURST_W-1:0] burst_new_q  [PORTS];
  rate_t                rate_new_q   [PORTS];
  logic                 param_rd_en  [PORTS];
  logic   [ ADDR_W-1:0] param_rd_addr[PORTS];
  logic                 param_wr_en  [PORTS];
  logic   [ ADDR_W-1:0] param_wr_addr[PORTS];
  param_t               param_wr_data[PORTS];

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      rate_new_q[p]  <= request_rate[p];
      burst_new_q[p] <= request_burst[p];
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_param_port
    assign param_rd_en[p]   = request[p].valid && (request[p].op != SH_PACE);
    assign param_rd_addr[p] = ADDR_W'(request[p].tenant);

    if (p == 0) begin : g_walk
      assign param_wr_en[p]   = walk_active_q || bucket_op(port_t'(p), ST_PARAM);
      assign param_wr_addr[p] = walk_active_q ? walk_addr_q : ADDR_W'(stage_q[p][ST_PARAM].tenant);
      assign param_wr_data[p] = walk_active_q ? '0 : param_new[p];
    end else begin : g_port
      assign param_wr_en[p]   = bucket_op(port_t'(p), ST_PARAM);
      assign param_wr_addr[p] = ADDR_W'(stage_q[p][ST_PARAM].tenant);
      assign param_wr_data[p] = param_new[p];
    end
  end

  nmt_ram_lvt #(
      .WIDTH (PARAM_W),
      .DEPTH (NUM_TENANTS),
      .WRITES(PORTS),
      .READS (PORTS)
  ) u_param_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (param_rd_en),
      .rd_addr(param_rd_addr),
      .rd_data(param_read),
      .wr_en  (param_wr_en),
      .wr_addr(param_wr_addr),
      .wr_data(param_wr_data)
  );

  // Each port reads only the results of lower ports, which the loop has
  // already assigned, so the order warning is a false one here.
  /* verilator lint_off ALWCOMBORDER */
  always_comb begin
    param_t old_value[PORTS];
    param_t new_value[PORTS];
    for (int p = 0; p < PORTS; p++) begin
      old_value[p] = param_read[p];
      for (int q = 0; q < PORTS; q++) begin
        if (same_bucket(port_t'(q), ST_PARAM_FWD, stage_q[p][ST_PARAM].tenant)) begin
          old_value[p] = param_new_q[q];
        end
      end
      for (int q = 0; q < p; q++) begin
        if (same_bucket(port_t'(q), ST_PARAM, stage_q[p][ST_PARAM].tenant)) begin
          old_value[p] = new_value[q];
        end
      end
      new_value[p]        = old_value[p];
      new_value[p].filled = stage_q[p][ST_PARAM].now;
      if (stage_q[p][ST_PARAM].op == SH_CONFIG) begin
        new_value[p].rate     = rate_new_q[p];
        new_value[p].inv_rate = inv_rate_req_q[p][ST_PARAM];
        new_value[p].burst    = burst_new_q[p];
      end
    end
    param_old = old_value;
    param_new = new_value;
  end
  /* verilator lint_on ALWCOMBORDER */

  // --------------------------------------------------------------------------
  // Elapsed time, saturated at 2^34 ns
  // --------------------------------------------------------------------------
  bucket_t                      bucket_q        [PORTS] [ST_ELAPSED:ST_LAST];
  logic    [     ELAPSED_W-1:0] elapsed_low_q   [PORTS];
  logic                         elapsed_borrow_q[PORTS];
  logic    [ELAPSED_HIGH_W-1:0] elapsed_high_q  [PORTS];
  logic    [     ELAPSED_W-1:0] elapsed_q       [PORTS];

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      logic [BURST_W-1:0] cap;
      cap = param_old[p].burst;
      if ((stage_q[p][ST_PARAM].op == SH_CONFIG) && (burst_new_q[p] < cap)) begin
        cap = burst_new_q[p];
      end
      param_new_q[p]                    <= param_new[p];
      filled_old_q[p]                   <= param_old[p].filled;
      bucket_q[p][ST_ELAPSED].rate_old  <= param_old[p].rate;
      bucket_q[p][ST_ELAPSED].cap       <= cap;
      bucket_q[p][ST_ELAPSED].burst_new <= burst_new_q[p];
      bucket_q[p][ST_ELAPSED].inv_rate  <= param_new[p].inv_rate;
      bucket_q[p][ST_ELAPSED].shaped    <= param_new[p].rate != '0;
      for (int s = ST_ELAPSED + 1; s <= ST_LAST; s++) begin
        bucket_q[p][s] <= bucket_q[p][s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      {elapsed_borrow_q[p], elapsed_low_q[p]} <=
          {1'b0, stage_q[p][ST_ELAPSED].now[ELAPSED_W-1:0]} -
          {1'b0, filled_old_q[p][ELAPSED_W-1:0]};
      elapsed_high_q[p] <= stage_q[p][ST_ELAPSED].now[TIME_W-1:ELAPSED_W] -
          filled_old_q[p][TIME_W-1:ELAPSED_W];
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if ((elapsed_high_q[p] != ELAPSED_HIGH_W'(elapsed_borrow_q[p])) ||
          (elapsed_low_q[p] > ELAPSED_W'(64'd1 << (ELAPSED_W - 1)))) begin
        elapsed_q[p] <= ELAPSED_W'(64'd1 << (ELAPSED_W - 1));
      end else begin
        elapsed_q[p] <= elapsed_low_q[p];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Fill: rate x elapsed, truncated to the token fraction
  // --------------------------------------------------------------------------
  logic [FILL_W-1:0] fill[PORTS];

  for (genvar p = 0; p < PORTS; p++) begin : g_fill_mul
    nmt_vtime_mul #(
        .A_W   (RATE_W),
        .B_W   (ELAPSED_W),
        .DROP_W(TIME_FRAC_W)
    ) u_fill_mul (
        .clk    (clk),
        .a      (bucket_q[p][ST_FILL_MUL].rate_old),
        .b      (elapsed_q[p]),
        .product(fill[p])
    );
  end

  // --------------------------------------------------------------------------
  // Stage FILL: loop operands
  // --------------------------------------------------------------------------
  // tokens = min(tokens + fill, cap) - len is computed as a single add beside a
  // single compare: tokens + (fill - len), unless tokens > cap - fill, which
  // gives cap - len. A fill of 2^52 or more always reaches the cap, so it is
  // clipped to keep the operands narrow.
  tokens_t add_q   [PORTS];
  calc_t   limit_q [PORTS];
  tokens_t capped_q[PORTS];

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      logic  [FILL_SAT_W-1:0] fill_sat;
      calc_t                  cap_tokens;
      calc_t                  charge;
      fill_sat = (fill[p] >= FILL_W'(64'd1 << TOKENS_W)) ? FILL_SAT_W'(64'd1 << TOKENS_W) :
          FILL_SAT_W'(fill[p]);
      cap_tokens = calc_t'({bucket_q[p][ST_FILL].cap, TOKENS_FRAC_W'(0)});
      charge = calc_t'({stage_q[p][ST_FILL].len, TOKENS_FRAC_W'(0)});
      if (stage_q[p][ST_FILL].op == SH_CONFIG) begin
        charge = '0;
      end
      add_q[p]    <= TOKENS_W'(calc_t'(fill_sat) - charge);
      limit_q[p]  <= cap_tokens - calc_t'(fill_sat);
      capped_q[p] <= TOKENS_W'(cap_tokens - charge);

      // A first configuration sets the bucket full whatever it held.
      if ((stage_q[p][ST_FILL].op == SH_CONFIG) && stage_q[p][ST_FILL].init) begin
        limit_q[p]  <= {1'b1, (CALC_W - 1)'(0)};
        capped_q[p] <= TOKENS_W'({bucket_q[p][ST_FILL].burst_new, TOKENS_FRAC_W'(0)});
      end
    end
  end

  // --------------------------------------------------------------------------
  // Token RAM and the update loop, in port order
  // --------------------------------------------------------------------------
  tokens_t                tokens_q     [PORTS];
  tokens_t                tokens_new   [PORTS];
  logic    [TOKENS_W-1:0] token_read   [PORTS];
  logic                   token_rd_en  [PORTS];
  logic    [  ADDR_W-1:0] token_rd_addr[PORTS];
  logic                   token_write  [PORTS];
  logic    [  ADDR_W-1:0] token_wr_addr[PORTS];
  logic    [TOKENS_W-1:0] token_wr_data[PORTS];

  for (genvar p = 0; p < PORTS; p++) begin : g_token_port
    assign token_rd_en[p]   = bucket_op(port_t'(p), ST_FILL);
    assign token_rd_addr[p] = ADDR_W'(stage_q[p][ST_FILL].tenant);
    assign token_write[p]   = bucket_op(port_t'(p), ST_TOKENS);

    if (p == 0) begin : g_walk
      assign token_wr_addr[p] = walk_active_q ? walk_addr_q : ADDR_W'(stage_q[p][ST_TOKENS].tenant);
      assign token_wr_data[p] = walk_active_q ? '0 : TOKENS_W'(tokens_new[p]);
    end else begin : g_port
      assign token_wr_addr[p] = ADDR_W'(stage_q[p][ST_TOKENS].tenant);
      assign token_wr_data[p] = TOKENS_W'(tokens_new[p]);
    end
  end

  logic token_wr_en[PORTS];

  always_comb begin
    token_wr_en    = token_write;
    token_wr_en[0] = walk_active_q || token_write[0];
  end

  nmt_ram_lvt #(
      .WIDTH (TOKENS_W),
      .DEPTH (NUM_TENANTS),
      .WRITES(PORTS),
      .READS (PORTS)
  ) u_token_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (token_rd_en),
      .rd_addr(token_rd_addr),
      .rd_data(token_read),
      .wr_en  (token_wr_en),
      .wr_addr(token_wr_addr),
      .wr_data(token_wr_data)
  );

  /* verilator lint_off ALWCOMBORDER */
  always_comb begin
    tokens_t result[PORTS];
    for (int p = 0; p < PORTS; p++) begin
      tokens_t old_tokens;
      tokens_t sum;
      old_tokens = tokens_t'(token_read[p]);
      for (int q = 0; q < PORTS; q++) begin
        if (same_bucket(port_t'(q), ST_TOKENS_FWD, stage_q[p][ST_TOKENS].tenant)) begin
          old_tokens = tokens_q[q];
        end
      end
      for (int q = 0; q < p; q++) begin
        if (same_bucket(port_t'(q), ST_TOKENS, stage_q[p][ST_TOKENS].tenant)) begin
          old_tokens = result[q];
        end
      end
      sum       = old_tokens + add_q[p];
      result[p] = (calc_t'(old_tokens) > limit_q[p]) ? capped_q[p] : sum;
    end
    tokens_new = result;
  end
  /* verilator lint_on ALWCOMBORDER */

  always_ff @(posedge clk) begin
    tokens_q <= tokens_new;
  end

  // Bucket limits of each write, for the bound checker
  logic [BURST_W-1:0] token_cap      [PORTS];
  logic [BURST_W-1:0] token_burst_new[PORTS];
  logic               token_init     [PORTS];

  for (genvar p = 0; p < PORTS; p++) begin : g_token_limits
    assign token_cap[p] = bucket_q[p][ST_TOKENS].cap;
    assign token_burst_new[p] = bucket_q[p][ST_TOKENS].burst_new;
    assign token_init[p] = stage_q[p][ST_TOKENS].init && (stage_q[p][ST_TOKENS].op == SH_CONFIG);
  end

  // --------------------------------------------------------------------------
  // Debt x inverse rate, or length x inverse pacing rate
  // --------------------------------------------------------------------------
  tokens_t                   tokens_out_q[PORTS] [ST_DEBT_MUL+1:ST_LAST];
  logic      [   DEBT_W-1:0] debt        [PORTS];
  inv_rate_t                 mul_rate    [PORTS];
  logic      [PRODUCT_W-1:0] product     [PORTS];

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      debt[p]     = tokens_q[p][TOKENS_W-1] ? DEBT_W'(-tokens_q[p]) : '0;
      mul_rate[p] = bucket_q[p][ST_DEBT_MUL].inv_rate;
      if (stage_q[p][ST_DEBT_MUL].op == SH_PACE) begin
        debt[p]     = DEBT_W'(stage_q[p][ST_DEBT_MUL].len);
        mul_rate[p] = inv_rate_req_q[p][ST_DEBT_MUL];
      end
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_debt_mul
    nmt_vtime_mul #(
        .A_W   (DEBT_W),
        .B_W   (INV_RATE_W),
        .DROP_W(0)
    ) u_debt_mul (
        .clk    (clk),
        .a      (debt[p]),
        .b      (mul_rate[p]),
        .product(product[p])
    );
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      tokens_out_q[p][ST_DEBT_MUL+1] <= tokens_q[p];
      for (int s = ST_DEBT_MUL + 2; s <= ST_LAST; s++) begin
        tokens_out_q[p][s] <= tokens_out_q[p][s-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Release time: one add over two stages
  // --------------------------------------------------------------------------
  // Buckets add the debt time, rounded up, to now. Pacing adds L x rho^-1 to
  // the stored release time, or on a new backlog subtracts it from now to
  // find the later of the two.
  release_t                  add_a_q      [PORTS];
  release_t                  add_b_q      [PORTS];
  logic                      add_cin_q    [PORTS];
  logic     [ ADD_LOW_W-1:0] sum_low_q    [PORTS];
  logic                      sum_carry_q  [PORTS];
  logic     [ADD_HIGH_W-1:0] a_high_q     [PORTS];
  logic     [ADD_HIGH_W-1:0] b_high_q     [PORTS];
  release_t                  sum_q        [PORTS];
  logic                      sum_cout_q   [PORTS];
  release_t                  now_release_q[PORTS] [ST_ADD_LOW:ST_SELECT];
  release_t                  stored_q     [PORTS] [ST_ADD_LOW:ST_SELECT];
  release_t                  release_out_q[PORTS] [     ST_CEIL:ST_LAST];
  logic     [   WHOLE_W-1:0] whole_q      [PORTS];

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      release_t                  now_release;
      logic     [QUOTIENT_W-1:0] quotient;
      now_release = {stage_q[p][ST_OPERANDS].now, NOW_SHIFT_W'(0)};
      quotient    = product[p][PRODUCT_W-1:SHIFT_W] + QUOTIENT_W'(product[p][SHIFT_W-1:0] != '0);
      add_a_q[p]   <= now_release;
      add_b_q[p]   <= RELEASE_W'(quotient);
      add_cin_q[p] <= 1'b0;
      if (stage_q[p][ST_OPERANDS].op == SH_PACE) begin
        if (stage_q[p][ST_OPERANDS].new_backlog) begin
          add_b_q[p]   <= ~release_q[p][ST_OPERANDS];
          add_cin_q[p] <= 1'b1;
        end else begin
          add_a_q[p] <= release_q[p][ST_OPERANDS];
          add_b_q[p] <= RELEASE_W'(product[p]);
        end
      end
      now_release_q[p][ST_ADD_LOW] <= now_release;
      stored_q[p][ST_ADD_LOW]      <= release_q[p][ST_OPERANDS];
      for (int s = ST_ADD_LOW + 1; s <= ST_SELECT; s++) begin
        now_release_q[p][s] <= now_release_q[p][s-1];
        stored_q[p][s]      <= stored_q[p][s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      {sum_carry_q[p], sum_low_q[p]} <= {1'b0, add_a_q[p][ADD_LOW_W-1:0]} +
          {1'b0, add_b_q[p][ADD_LOW_W-1:0]} + (ADD_LOW_W + 1)'(add_cin_q[p]);
      a_high_q[p] <= add_a_q[p][RELEASE_W-1:ADD_LOW_W];
      b_high_q[p] <= add_b_q[p][RELEASE_W-1:ADD_LOW_W];
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      logic [ADD_HIGH_W:0] high;
      high = {1'b0, a_high_q[p]} + {1'b0, b_high_q[p]} + (ADD_HIGH_W + 1)'(sum_carry_q[p]);
      sum_cout_q[p] <= high[ADD_HIGH_W];
      sum_q[p]      <= {high[ADD_HIGH_W-1:0], sum_low_q[p]};
    end
  end

  // A new backlog takes the stored time when now is below it (no carry out).
  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      release_out_q[p][ST_CEIL] <= sum_q[p];
      if ((stage_q[p][ST_SELECT].op == SH_PACE) && stage_q[p][ST_SELECT].new_backlog) begin
        release_out_q[p][ST_CEIL] <= sum_cout_q[p] ? now_release_q[p][ST_SELECT] :
            stored_q[p][ST_SELECT];
      end
      for (int s = ST_CEIL + 1; s <= ST_LAST; s++) begin
        release_out_q[p][s] <= release_out_q[p][s-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Whole ns rounded up, key and due
  // --------------------------------------------------------------------------
  logic [WHOLE_W-1:0] whole_out_q[PORTS] [ST_COMPARE+1:ST_LAST];
  logic               low_le_q   [PORTS];
  logic               high_lt_q  [PORTS];
  logic               high_eq_q  [PORTS];
  logic               due_q      [PORTS];

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      whole_q[p] <= release_out_q[p][ST_CEIL][RELEASE_W-1:RELEASE_FRAC_W] +
          WHOLE_W'(release_out_q[p][ST_CEIL][RELEASE_FRAC_W-1:0] != '0);
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      logic [WHOLE_W-1:0] now_ns;
      now_ns = stage_q[p][ST_COMPARE].now[TIME_W-1:TIME_FRAC_W];
      low_le_q[p] <= whole_q[p][HALF_NS_W-1:0] <= now_ns[HALF_NS_W-1:0];
      high_lt_q[p] <= whole_q[p][WHOLE_W-1:HALF_NS_W] < now_ns[WHOLE_W-1:HALF_NS_W];
      high_eq_q[p] <= whole_q[p][WHOLE_W-1:HALF_NS_W] == now_ns[WHOLE_W-1:HALF_NS_W];
      whole_out_q[p][ST_COMPARE+1] <= whole_q[p];
      for (int s = ST_COMPARE + 2; s <= ST_LAST; s++) begin
        whole_out_q[p][s] <= whole_out_q[p][s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      due_q[p] <= high_lt_q[p] || (high_eq_q[p] && low_le_q[p]) ||
          ((stage_q[p][ST_DUE].op == SH_PACE) && (inv_rate_req_q[p][ST_DUE] == '0));
    end
  end

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------
  for (genvar p = 0; p < PORTS; p++) begin : g_response
    assign sh[p].rsp_valid = stage_q[p][ST_LAST].valid && rst_n;
    assign sh[p].rsp_op = stage_q[p][ST_LAST].op;
    assign sh[p].rsp_ctx = ctx_q[p][ST_LAST];
    assign sh[p].rsp_tokens = (stage_q[p][ST_LAST].op == SH_PACE) ? '0 : tokens_out_q[p][ST_LAST];
    assign sh[p].rsp_wait = bucket_q[p][ST_LAST].shaped && tokens_out_q[p][ST_LAST][TOKENS_W-1] &&
        (stage_q[p][ST_LAST].op != SH_PACE);
    assign sh[p].rsp_release = release_out_q[p][ST_LAST];
    assign sh[p].rsp_release_key = whole_out_q[p][ST_LAST][KEY_W-1:0];
    assign sh[p].rsp_due = due_q[p];
  end

endmodule
