// ============================================================================
// nmt_shaper.sv : tenant token buckets and flow pacing times
// ============================================================================
module nmt_shaper
  import nmt_pkg::*;
  import nmt_shaper_pkg::*;
#(
    parameter int unsigned NUM_TENANTS = nmt_pkg::TENANTS,
    parameter int unsigned CTX_W       = 8
) (
    nmt_shaper_if.unit sh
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

  typedef logic signed [CALC_W-1:0] calc_t;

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
  // Request and control pipeline
  // --------------------------------------------------------------------------
  stage_t                stage_q       [    1:ST_LAST];
  stage_t                request;
  logic      [CTX_W-1:0] ctx_q         [    1:ST_LAST];
  release_t              release_q     [1:ST_OPERANDS];
  inv_rate_t             inv_rate_req_q[     1:ST_DUE];
  logic                  init_done_q;

  // Ready and response valid are gated by reset, because the flops behind
  // them clear only at the first reset edge.
  assign sh.req_ready = init_done_q && sh.rst_n;
  assign sh.init_done = init_done_q;

  always_comb begin
    request.valid       = sh.req_valid && sh.req_ready;
    request.op          = sh.req_op;
    request.tenant      = sh.req_tenant;
    request.now         = sh.req_now;
    request.len         = sh.req_len;
    request.init        = sh.req_init;
    request.new_backlog = sh.req_new_backlog;
  end

  always_ff @(posedge sh.clk) begin
    stage_q[1]        <= request;
    ctx_q[1]          <= sh.req_ctx;
    release_q[1]      <= sh.req_release;
    inv_rate_req_q[1] <= sh.req_inv_rate;
    for (int s = 2; s <= ST_DUE; s++) begin
      inv_rate_req_q[s] <= inv_rate_req_q[s-1];
    end
    for (int s = 2; s <= ST_LAST; s++) begin
      stage_q[s] <= stage_q[s-1];
      ctx_q[s]   <= ctx_q[s-1];
    end
    for (int s = 2; s <= ST_OPERANDS; s++) begin
      release_q[s] <= release_q[s-1];
    end
    if (!sh.rst_n) begin
      for (int s = 1; s <= ST_LAST; s++) begin
        stage_q[s].valid <= 1'b0;
      end
    end
  end

  function automatic logic bucket_op(input int unsigned stage);
    return stage_q[stage].valid && (stage_q[stage].op != SH_PACE);
  endfunction

  // --------------------------------------------------------------------------
  // Initialization walk
  // --------------------------------------------------------------------------
  logic              walk_active_q;
  logic [ADDR_W-1:0] walk_addr_q;

  always_ff @(posedge sh.clk) begin
    if (!sh.rst_n) begin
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
  // Written one stage after the read, so only the operation one stage ahead
  // needs forwarding.
  param_t               param_read;
  param_t               param_old;
  param_t               param_new;
  param_t               param_new_q;
  time_t                filled_old_q;
  logic   [BURST_W-1:0] burst_new_q;
  rate_t                rate_new_q;

  always_ff @(posedge sh.clk) begin
    rate_new_q  <= sh.req_rate;
    burst_new_q <= sh.req_burst;
  end

  nmt_ram_1r1w #(
      .WIDTH(PARAM_W),
      .DEPTH(NUM_TENANTS)
  ) u_param_ram (
      .clk    (sh.clk),
      .rd_en  (request.valid && (request.op != SH_PACE)),
      .rd_addr(ADDR_W'(sh.req_tenant)),
      .rd_data(param_read),
      .wr_en  (walk_active_q || bucket_op(ST_PARAM)),
      .wr_addr(walk_active_q ? walk_addr_q : ADDR_W'(stage_q[ST_PARAM].tenant)),
      .wr_data(walk_active_q ? '0 : param_new)
  );

  always_comb begin
    param_old = param_read;
    if (bucket_op(ST_ELAPSED) && (stage_q[ST_ELAPSED].tenant == stage_q[ST_PARAM].tenant)) begin
      param_old = param_new_q;
    end
    param_new        = param_old;
    param_new.filled = stage_q[ST_PARAM].now;
    if (stage_q[ST_PARAM].op == SH_CONFIG) begin
      param_new.rate     = rate_new_q;
      param_new.inv_rate = inv_rate_req_q[ST_PARAM];
      param_new.burst    = burst_new_q;
    end
  end

  // --------------------------------------------------------------------------
  // Elapsed time, saturated at 2^34 ns
  // --------------------------------------------------------------------------
  bucket_t                      bucket_q         [ST_ELAPSED:ST_LAST];
  bucket_t                      bucket_d;
  logic    [     ELAPSED_W-1:0] elapsed_low_q;
  logic                         elapsed_borrow_q;
  logic    [ELAPSED_HIGH_W-1:0] elapsed_high_q;
  logic    [     ELAPSED_W-1:0] elapsed_q;

  always_comb begin
    logic [BURST_W-1:0] cap;
    cap = param_old.burst;
    if ((stage_q[ST_PARAM].op == SH_CONFIG) && (burst_new_q < cap)) begin
      cap = burst_new_q;
    end
    bucket_d.rate_old  = param_old.rate;
    bucket_d.cap       = cap;
    bucket_d.burst_new = burst_new_q;
    bucket_d.inv_rate  = param_new.inv_rate;
    bucket_d.shaped    = param_new.rate != '0;
  end

  always_ff @(posedge sh.clk) begin
    param_new_q          <= param_new;
    filled_old_q         <= param_old.filled;
    bucket_q[ST_ELAPSED] <= bucket_d;
    for (int s = ST_ELAPSED + 1; s <= ST_LAST; s++) begin
      bucket_q[s] <= bucket_q[s-1];
    end
  end

  always_ff @(posedge sh.clk) begin
    {elapsed_borrow_q, elapsed_low_q} <= {1'b0, stage_q[ST_ELAPSED].now[ELAPSED_W-1:0]} -
        {1'b0, filled_old_q[ELAPSED_W-1:0]};
    elapsed_high_q <= stage_q[ST_ELAPSED].now[TIME_W-1:ELAPSED_W] -
        filled_old_q[TIME_W-1:ELAPSED_W];
  end

  always_ff @(posedge sh.clk) begin
    if ((elapsed_high_q != ELAPSED_HIGH_W'(elapsed_borrow_q)) ||
        (elapsed_low_q > ELAPSED_W'(64'd1 << (ELAPSED_W - 1)))) begin
      elapsed_q <= ELAPSED_W'(64'd1 << (ELAPSED_W - 1));
    end else begin
      elapsed_q <= elapsed_low_q;
    end
  end

  // --------------------------------------------------------------------------
  // Fill: rate x elapsed, truncated to the token fraction
  // --------------------------------------------------------------------------
  logic [FILL_W-1:0] fill;

  nmt_vtime_mul #(
      .A_W   (RATE_W),
      .B_W   (ELAPSED_W),
      .DROP_W(TIME_FRAC_W)
  ) u_fill_mul (
      .clk    (sh.clk),
      .a      (bucket_q[ST_FILL_MUL].rate_old),
      .b      (elapsed_q),
      .product(fill)
  );

  // --------------------------------------------------------------------------
  // Stage FILL: loop operands
  // --------------------------------------------------------------------------
  // tokens = min(tokens + fill, cap) - len is computed as a single add beside a
  // single compare: tokens + (fill - len), unless tokens > cap - fill, which
  // gives cap - len. A fill of 2^52 or more always reaches the cap, so it is
  // clipped to keep the operands narrow.
  tokens_t add_q;
  calc_t   limit_q;
  tokens_t capped_q;
  tokens_t token_read;

  always_ff @(posedge sh.clk) begin
    logic  [FILL_SAT_W-1:0] fill_sat;
    calc_t                  cap_tokens;
    calc_t                  charge;
    fill_sat = (fill >= FILL_W'(64'd1 << TOKENS_W)) ? FILL_SAT_W'(64'd1 << TOKENS_W) :
        FILL_SAT_W'(fill);
    cap_tokens = calc_t'({bucket_q[ST_FILL].cap, TOKENS_FRAC_W'(0)});
    charge = calc_t'({stage_q[ST_FILL].len, TOKENS_FRAC_W'(0)});
    if (stage_q[ST_FILL].op == SH_CONFIG) begin
      charge = '0;
    end
    add_q    <= TOKENS_W'(calc_t'(fill_sat) - charge);
    limit_q  <= cap_tokens - calc_t'(fill_sat);
    capped_q <= TOKENS_W'(cap_tokens - charge);

    // A first configuration sets the bucket full whatever it held.
    if ((stage_q[ST_FILL].op == SH_CONFIG) && stage_q[ST_FILL].init) begin
      limit_q  <= {1'b1, (CALC_W - 1)'(0)};
      capped_q <= TOKENS_W'({bucket_q[ST_FILL].burst_new, TOKENS_FRAC_W'(0)});
    end
  end

  // --------------------------------------------------------------------------
  // Token RAM and the update loop
  // --------------------------------------------------------------------------
  tokens_t tokens_q;
  tokens_t tokens_old;
  tokens_t tokens_new;

  nmt_ram_1r1w #(
      .WIDTH(TOKENS_W),
      .DEPTH(NUM_TENANTS)
  ) u_token_ram (
      .clk    (sh.clk),
      .rd_en  (bucket_op(ST_FILL)),
      .rd_addr(ADDR_W'(stage_q[ST_FILL].tenant)),
      .rd_data(token_read),
      .wr_en  (walk_active_q || bucket_op(ST_TOKENS)),
      .wr_addr(walk_active_q ? walk_addr_q : ADDR_W'(stage_q[ST_TOKENS].tenant)),
      .wr_data(walk_active_q ? '0 : tokens_new)
  );

  always_comb begin
    tokens_t sum;
    tokens_old = token_read;
    if (bucket_op(
            ST_TOKENS + 1
        ) && (stage_q[ST_TOKENS+1].tenant == stage_q[ST_TOKENS].tenant)) begin
      tokens_old = tokens_q;
    end
    sum        = tokens_old + add_q;
    tokens_new = (calc_t'(tokens_old) > limit_q) ? capped_q : sum;
  end

  always_ff @(posedge sh.clk) begin
    tokens_q <= tokens_new;
  end

  // --------------------------------------------------------------------------
  // Debt x inverse rate, or length x inverse pacing rate
  // --------------------------------------------------------------------------
  tokens_t                   tokens_out_q[ST_DEBT_MUL+1:ST_LAST];
  logic      [   DEBT_W-1:0] debt;
  inv_rate_t                 mul_rate;
  logic      [PRODUCT_W-1:0] product;

  always_comb begin
    debt     = tokens_q[TOKENS_W-1] ? DEBT_W'(-tokens_q) : '0;
    mul_rate = bucket_q[ST_DEBT_MUL].inv_rate;
    if (stage_q[ST_DEBT_MUL].op == SH_PACE) begin
      debt     = DEBT_W'(stage_q[ST_DEBT_MUL].len);
      mul_rate = inv_rate_req_q[ST_DEBT_MUL];
    end
  end

  nmt_vtime_mul #(
      .A_W   (DEBT_W),
      .B_W   (INV_RATE_W),
      .DROP_W(0)
  ) u_debt_mul (
      .clk    (sh.clk),
      .a      (debt),
      .b      (mul_rate),
      .product(product)
  );

  always_ff @(posedge sh.clk) begin
    tokens_out_q[ST_DEBT_MUL+1] <= tokens_q;
    for (int s = ST_DEBT_MUL + 2; s <= ST_LAST; s++) begin
      tokens_out_q[s] <= tokens_out_q[s-1];
    end
  end

  // --------------------------------------------------------------------------
  // Release time: one add over two stages
  // --------------------------------------------------------------------------
  // Buckets add the debt time, rounded up, to now. Pacing adds L x rho^-1 to
  // the stored release time, or on a new backlog subtracts it from now to
  // find the later of the two.
  release_t                  add_a_q;
  release_t                  add_b_q;
  logic                      add_cin_q;
  logic     [ ADD_LOW_W-1:0] sum_low_q;
  logic                      sum_carry_q;
  logic     [ADD_HIGH_W-1:0] a_high_q;
  logic     [ADD_HIGH_W-1:0] b_high_q;
  release_t                  sum_q;
  logic                      sum_cout_q;
  release_t                  now_release_q[ST_ADD_LOW:ST_SELECT];
  release_t                  stored_q     [ST_ADD_LOW:ST_SELECT];
  release_t                  release_out_q[     ST_CEIL:ST_LAST];
  logic     [   WHOLE_W-1:0] whole_q;

  always_ff @(posedge sh.clk) begin
    release_t                  now_release;
    logic     [QUOTIENT_W-1:0] quotient;
    now_release = {stage_q[ST_OPERANDS].now, NOW_SHIFT_W'(0)};
    quotient    = product[PRODUCT_W-1:SHIFT_W] + QUOTIENT_W'(product[SHIFT_W-1:0] != '0);
    add_a_q   <= now_release;
    add_b_q   <= RELEASE_W'(quotient);
    add_cin_q <= 1'b0;
    if (stage_q[ST_OPERANDS].op == SH_PACE) begin
      if (stage_q[ST_OPERANDS].new_backlog) begin
        add_b_q   <= ~release_q[ST_OPERANDS];
        add_cin_q <= 1'b1;
      end else begin
        add_a_q <= release_q[ST_OPERANDS];
        add_b_q <= RELEASE_W'(product);
      end
    end
    now_release_q[ST_ADD_LOW] <= now_release;
    stored_q[ST_ADD_LOW]      <= release_q[ST_OPERANDS];
    for (int s = ST_ADD_LOW + 1; s <= ST_SELECT; s++) begin
      now_release_q[s] <= now_release_q[s-1];
      stored_q[s]      <= stored_q[s-1];
    end
  end

  always_ff @(posedge sh.clk) begin
    {sum_carry_q, sum_low_q} <= {1'b0, add_a_q[ADD_LOW_W-1:0]} +
        {1'b0, add_b_q[ADD_LOW_W-1:0]} + (ADD_LOW_W + 1)'(add_cin_q);
    a_high_q <= add_a_q[RELEASE_W-1:ADD_LOW_W];
    b_high_q <= add_b_q[RELEASE_W-1:ADD_LOW_W];
  end

  always_ff @(posedge sh.clk) begin
    logic [ADD_HIGH_W:0] high;
    high = {1'b0, a_high_q} + {1'b0, b_high_q} + (ADD_HIGH_W + 1)'(sum_carry_q);
    sum_cout_q <= high[ADD_HIGH_W];
    sum_q      <= {high[ADD_HIGH_W-1:0], sum_low_q};
  end

  // A new backlog takes the stored time when now is below it (no carry out).
  always_ff @(posedge sh.clk) begin
    release_out_q[ST_CEIL] <= sum_q;
    if ((stage_q[ST_SELECT].op == SH_PACE) && stage_q[ST_SELECT].new_backlog) begin
      release_out_q[ST_CEIL] <= sum_cout_q ? now_release_q[ST_SELECT] : stored_q[ST_SELECT];
    end
    for (int s = ST_CEIL + 1; s <= ST_LAST; s++) begin
      release_out_q[s] <= release_out_q[s-1];
    end
  end

  // --------------------------------------------------------------------------
  // Whole ns rounded up, key and due
  // --------------------------------------------------------------------------
  logic [WHOLE_W-1:0] whole_out_q[ST_COMPARE+1:ST_LAST];
  logic               low_le_q;
  logic               high_lt_q;
  logic               high_eq_q;
  logic               due_q;

  always_ff @(posedge sh.clk) begin
    whole_q <= release_out_q[ST_CEIL][RELEASE_W-1:RELEASE_FRAC_W] +
        WHOLE_W'(release_out_q[ST_CEIL][RELEASE_FRAC_W-1:0] != '0);
  end

  always_ff @(posedge sh.clk) begin
    logic [WHOLE_W-1:0] now_ns;
    now_ns = stage_q[ST_COMPARE].now[TIME_W-1:TIME_FRAC_W];
    low_le_q                  <= whole_q[HALF_NS_W-1:0] <= now_ns[HALF_NS_W-1:0];
    high_lt_q                 <= whole_q[WHOLE_W-1:HALF_NS_W] < now_ns[WHOLE_W-1:HALF_NS_W];
    high_eq_q                 <= whole_q[WHOLE_W-1:HALF_NS_W] == now_ns[WHOLE_W-1:HALF_NS_W];
    whole_out_q[ST_COMPARE+1] <= whole_q;
    for (int s = ST_COMPARE + 2; s <= ST_LAST; s++) begin
      whole_out_q[s] <= whole_out_q[s-1];
    end
  end

  always_ff @(posedge sh.clk) begin
    due_q <= high_lt_q || (high_eq_q && low_le_q) ||
        ((stage_q[ST_DUE].op == SH_PACE) && (inv_rate_req_q[ST_DUE] == '0));
  end

  // --------------------------------------------------------------------------
  // Response
  // --------------------------------------------------------------------------
  assign sh.rsp_valid = stage_q[ST_LAST].valid && sh.rst_n;
  assign sh.rsp_op = stage_q[ST_LAST].op;
  assign sh.rsp_ctx = ctx_q[ST_LAST];
  assign sh.rsp_tokens = (stage_q[ST_LAST].op == SH_PACE) ? '0 : tokens_out_q[ST_LAST];
  assign sh.rsp_wait        = bucket_q[ST_LAST].shaped && tokens_out_q[ST_LAST][TOKENS_W-1] &&
      (stage_q[ST_LAST].op != SH_PACE);
  assign sh.rsp_release = release_out_q[ST_LAST];
  assign sh.rsp_release_key = whole_out_q[ST_LAST][KEY_W-1:0];
  assign sh.rsp_due = due_q;

endmodule
