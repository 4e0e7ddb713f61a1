// ============================================================================
// nmt_vtime.sv : WF2Q+ tags and per-parent virtual time
// ============================================================================
module nmt_vtime
  import nmt_pkg::*;
  import nmt_vtime_pkg::*;
#(
    parameter int unsigned NUM_TENANTS = nmt_pkg::TENANTS,
    parameter int unsigned CTX_W       = 8
) (
    nmt_vtime_if.unit vt
);

  // --------------------------------------------------------------------------
  // Widths and stages
  // --------------------------------------------------------------------------
  localparam int unsigned ADDR_W = $clog2(NUM_TENANTS);
  localparam int unsigned LOW_W = 40;
  localparam int unsigned HIGH_W = TAG_W - LOW_W;
  localparam int unsigned KEY_LSB = TAG_FRAC_W;
  localparam int unsigned PRODUCT_W = LEN_W + 32;
  localparam int unsigned SIGMA_DROP_W = SIGMA_FRAC_W - TAG_FRAC_W;
  localparam int unsigned INC_W = PRODUCT_W - SIGMA_DROP_W;
  localparam int unsigned HISTORY = D_V + 1;
  localparam int unsigned CLASS_W = CLASS_ID_W;

  // Tags later than V by 1 to 2^38 + 2^16 - 1 raw units count as later
  localparam logic [LOW_W-1:0] LEAD_LIMIT = LOW_W'((64'd1 << 38) + (64'd1 << 16));

  localparam int unsigned ST_READ = 5;
  localparam int unsigned ST_PRE = 6;
  localparam int unsigned ST_LOW = 7;
  localparam int unsigned ST_HIGH = 8;
  localparam int unsigned ST_ADD1 = 9;
  localparam int unsigned ST_ADD2 = 10;
  localparam int unsigned ST_LAST = VT_LATENCY;

  typedef logic [LOW_W-1:0] low_t;
  typedef logic [HIGH_W-1:0] high_t;

  typedef struct packed {
    logic         valid;
    vtime_op_e    op;
    vtime_level_e level;
    tenant_id_t   parent;
    tenant_id_t   parent_new;
    tag_t         tag;
    key_t         key;
    logic         new_backlog;
    logic         clamp;
  } stage_t;

  // Loop state of one operation between the low and high stages
  typedef struct packed {
    low_t  new_low;
    logic  carry;
    logic  take_class;
    high_t class_high;
    logic  from_prev;
    high_t old_high;
    low_t  old_low;
    logic  later;
    low_t  lead;
    logic  b_from_prev;
    high_t b_high;
    low_t  b_low;
  } loop_t;

  // --------------------------------------------------------------------------
  // Request and control pipeline
  // --------------------------------------------------------------------------
  stage_t stage_q     [1:ST_LAST];
  stage_t request;
  logic   accept;
  logic   init_done_q;

  // Ready and response valid are gated by reset, because the flops behind
  // them clear only at the first reset edge.
  assign vt.req_ready = init_done_q && vt.rst_n;
  assign vt.init_done = init_done_q;
  assign accept       = vt.req_valid && vt.req_ready;

  always_comb begin
    request.valid       = accept;
    request.op          = vt.req_op;
    request.level       = vt.req_level;
    request.parent      = vt.req_parent;
    request.parent_new  = vt.req_parent_new;
    request.tag         = vt.req_tag;
    request.key         = vt.req_key;
    request.new_backlog = vt.req_new_backlog;
    request.clamp       = vt.req_clamp;
  end

  logic [CTX_W-1:0] ctx_q[1:ST_LAST];

  always_ff @(posedge vt.clk) begin
    stage_q[1] <= request;
    ctx_q[1]   <= vt.req_ctx;
    for (int s = 2; s <= ST_LAST; s++) begin
      stage_q[s] <= stage_q[s-1];
      ctx_q[s]   <= ctx_q[s-1];
    end
    if (!vt.rst_n) begin
      for (int s = 1; s <= ST_LAST; s++) begin
        stage_q[s].valid <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Products
  // --------------------------------------------------------------------------
  logic [    INC_W-1:0] sigma_product;
  logic [PRODUCT_W-1:0] weight_product;

  nmt_vtime_mul #(
      .A_W   (LEN_W),
      .B_W   (SIGMA_W),
      .DROP_W(SIGMA_DROP_W)
  ) u_sigma_mul (
      .clk    (vt.clk),
      .a      (vt.req_len),
      .b      (vt.req_sigma),
      .product(sigma_product)
  );

  nmt_vtime_mul #(
      .A_W   (LEN_W),
      .B_W   (INV_WEIGHT_W),
      .DROP_W(0)
  ) u_weight_mul (
      .clk    (vt.clk),
      .a      (vt.req_len),
      .b      (vt.req_inv_weight),
      .product(weight_product)
  );

  // --------------------------------------------------------------------------
  // Tenant virtual time RAMs
  // --------------------------------------------------------------------------
  // Two copies written alike give a second read port for the new parent of a
  // rebase.
  logic              walk_active_q;
  logic [ADDR_W-1:0] walk_addr_q;
  logic              commit_write;
  logic              ram_wr_en;
  logic [ADDR_W-1:0] ram_wr_addr;
  tag_t              ram_wr_data;
  logic              ram_rd_en;
  tag_t              ram_a_data;
  tag_t              ram_b_data;
  tag_t              commit_value;

  assign ram_rd_en   = stage_q[ST_READ].valid && (stage_q[ST_READ].level == VT_TENANT);
  assign ram_wr_en   = walk_active_q || commit_write;
  assign ram_wr_addr = walk_active_q ? walk_addr_q : ADDR_W'(stage_q[ST_HIGH].parent);
  assign ram_wr_data = walk_active_q ? '0 : commit_value;

  nmt_ram_1r1w #(
      .WIDTH(TAG_W),
      .DEPTH(NUM_TENANTS)
  ) u_ram_a (
      .clk    (vt.clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ADDR_W'(stage_q[ST_READ].parent)),
      .rd_data(ram_a_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  nmt_ram_1r1w #(
      .WIDTH(TAG_W),
      .DEPTH(NUM_TENANTS)
  ) u_ram_b (
      .clk    (vt.clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ADDR_W'(stage_q[ST_READ].parent_new)),
      .rd_data(ram_b_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  // --------------------------------------------------------------------------
  // Initialization walk
  // --------------------------------------------------------------------------
  always_ff @(posedge vt.clk) begin
    if (!vt.rst_n) begin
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
  // Class history
  // --------------------------------------------------------------------------
  // history_q[c][0] is the newest charged value and history_q[c][D_V] the one
  // that decisions see.
  tag_t history_q[CLASSES][HISTORY];

  for (genvar c = 0; c < CLASSES; c++) begin : g_class_out
    assign vt.class_vtime[c] = history_q[c][D_V];
  end

  // Class charges and tenant operations in flight, by stage
  logic               charge_at[ST_LOW:ST_ADD1+1];
  logic               tenant_at[ST_LOW:ST_ADD1+1];
  logic [CLASS_W-1:0] class_at [ST_LOW:ST_ADD1+1];

  for (genvar s = ST_LOW; s <= ST_ADD1 + 1; s++) begin : g_in_flight
    assign charge_at[s] = stage_q[s].valid && (stage_q[s].level == VT_CLASS) &&
        (stage_q[s].op == VT_CHARGE);
    assign tenant_at[s] = stage_q[s].valid && (stage_q[s].level == VT_TENANT);
    assign class_at[s] = CLASS_W'(stage_q[s].parent);
  end

  function automatic logic class_charge(input int unsigned stage, input logic [CLASS_W-1:0] id);
    return charge_at[stage] && (class_at[stage] == id);
  endfunction

  function automatic logic same_tenant(input int unsigned stage, input tenant_id_t parent);
    return tenant_at[stage] && (stage_q[stage].parent == parent);
  endfunction

  // Later of two keys as a full clamped tag, zero fraction
  function automatic tag_t clamp_tag(input tag_t value, input key_t key);
    key_t  value_key;
    high_t high;
    value_key = value[KEY_LSB+:KEY_W];
    high      = value[TAG_W-1:LOW_W];
    if (key_lt(value_key, key)) begin
      return {high + HIGH_W'(key < value_key), key, TAG_FRAC_W'(0)};
    end
    return value;
  endfunction

  // --------------------------------------------------------------------------
  // Stage PRE: increments, class clamp value, RAM data
  // --------------------------------------------------------------------------
  logic [    INC_W-1:0] increment_q;
  logic [PRODUCT_W-1:0] length_tag_q  [ST_LOW:ST_ADD2];
  tag_t                 class_clamp_q;
  tag_t                 ram_a_q;
  tag_t                 ram_b_q;
  tag_t                 class_base;

  always_comb begin
    logic [1:0] pending;
    pending = 2'(class_charge(ST_LOW, CLASS_W'(stage_q[ST_PRE].parent))) +
        2'(class_charge(ST_HIGH, CLASS_W'(stage_q[ST_PRE].parent)));
    class_base = history_q[CLASS_W'(stage_q[ST_PRE].parent)][D_V-int'(pending)];
  end

  always_ff @(posedge vt.clk) begin
    increment_q          <= sigma_product;
    length_tag_q[ST_LOW] <= weight_product;
    for (int s = ST_LOW + 1; s <= ST_ADD2; s++) begin
      length_tag_q[s] <= length_tag_q[s-1];
    end
    class_clamp_q <= clamp_tag(class_base, stage_q[ST_PRE].key);
    ram_a_q       <= ram_a_data;
    ram_b_q       <= ram_b_data;
  end

  // --------------------------------------------------------------------------
  // Stage LOW: forwarding and the low 40 bits of the update
  // --------------------------------------------------------------------------
  // An operation one stage ahead on the same parent has only its low half
  // final. Its high half is high_base + carry, formed in this same cycle, so
  // compares against it are made on the low half plus the high-half
  // difference, never on a full 64-bit value.
  stage_t cur;
  loop_t  loop_q;
  loop_t  loop_d;
  tag_t   new_q          [ST_ADD1:ST_ADD1+1];
  high_t  prev_high_base;
  high_t  prev_new_high;

  assign cur = stage_q[ST_LOW];

  always_comb begin
    logic            prev_hit;
    logic            b_prev_hit;
    low_t            old_low;
    high_t           high_x;
    logic            high_y;
    high_t           old_high_cap;
    low_t            b_low;
    high_t           b_high_cap;
    logic  [LOW_W:0] lead_low;
    high_t           high_diff;
    logic  [    1:0] high_borrow;
    logic            later;
    key_t            old_key;
    key_t            tag_key;
    logic            apply;
    logic  [LOW_W:0] sum_a;
    logic  [LOW_W:0] sum_c;
    logic  [LOW_W:0] diff_c;
    high_t           class_diff;
    logic  [    1:0] class_borrow;
    high_t           class_diff_high;
    logic            class_later;

    // Primary parent
    prev_hit     = 1'b0;
    old_low      = ram_a_q[LOW_W-1:0];
    old_high_cap = ram_a_q[TAG_W-1:LOW_W];
    if (cur.level == VT_TENANT) begin
      if (same_tenant(ST_HIGH, cur.parent)) begin
        prev_hit = 1'b1;
        old_low  = loop_q.new_low;
      end else if (same_tenant(ST_ADD1, cur.parent)) begin
        old_low      = new_q[ST_ADD1][LOW_W-1:0];
        old_high_cap = new_q[ST_ADD1][TAG_W-1:LOW_W];
      end else if (same_tenant(ST_ADD1 + 1, cur.parent)) begin
        old_low      = new_q[ST_ADD1+1][LOW_W-1:0];
        old_high_cap = new_q[ST_ADD1+1][TAG_W-1:LOW_W];
      end
    end else if (cur.op == VT_CHARGE) begin
      if (class_charge(ST_HIGH, CLASS_W'(cur.parent))) begin
        prev_hit = 1'b1;
        old_low  = loop_q.new_low;
      end else begin
        old_low      = history_q[CLASS_W'(cur.parent)][0][LOW_W-1:0];
        old_high_cap = history_q[CLASS_W'(cur.parent)][0][TAG_W-1:LOW_W];
      end
    end else begin
      if (class_charge(ST_HIGH, CLASS_W'(cur.parent))) begin
        {old_high_cap, old_low} = history_q[CLASS_W'(cur.parent)][D_V-1];
      end else begin
        {old_high_cap, old_low} = history_q[CLASS_W'(cur.parent)][D_V];
      end
    end
    high_x     = prev_hit ? prev_high_base : old_high_cap;
    high_y     = prev_hit && loop_q.carry;

    // New parent of a rebase
    b_prev_hit = 1'b0;
    b_low      = ram_b_q[LOW_W-1:0];
    b_high_cap = ram_b_q[TAG_W-1:LOW_W];
    if (cur.level == VT_TENANT) begin
      if (same_tenant(ST_HIGH, cur.parent_new)) begin
        b_prev_hit = 1'b1;
        b_low      = loop_q.new_low;
      end else if (same_tenant(ST_ADD1, cur.parent_new)) begin
        b_low      = new_q[ST_ADD1][LOW_W-1:0];
        b_high_cap = new_q[ST_ADD1][TAG_W-1:LOW_W];
      end else if (same_tenant(ST_ADD1 + 1, cur.parent_new)) begin
        b_low      = new_q[ST_ADD1+1][LOW_W-1:0];
        b_high_cap = new_q[ST_ADD1+1][TAG_W-1:LOW_W];
      end
    end else if (class_charge(ST_HIGH, CLASS_W'(cur.parent_new))) begin
      {b_high_cap, b_low} = history_q[CLASS_W'(cur.parent_new)][D_V-1];
    end else begin
      {b_high_cap, b_low} = history_q[CLASS_W'(cur.parent_new)][D_V];
    end

    // Tag against V: later when the lead is 1 to LEAD_LIMIT - 1
    lead_low = {1'b0, cur.tag[LOW_W-1:0]} - {1'b0, old_low};
    high_diff = cur.tag[TAG_W-1:LOW_W] - high_x;
    high_borrow = 2'(high_y) + 2'(lead_low[LOW_W]);
    later       = (high_diff == HIGH_W'(high_borrow)) && (lead_low[LOW_W-1:0] != '0) &&
        (lead_low[LOW_W-1:0] < LEAD_LIMIT);

    old_key = old_low[KEY_LSB+:KEY_W];
    tag_key = cur.tag[KEY_LSB+:KEY_W];

    // Class charge: later of W and the clamp value, then the increment
    sum_a = {1'b0, old_low} + LOW_W'(increment_q);
    sum_c = {1'b0, class_clamp_q[LOW_W-1:0]} + LOW_W'(increment_q);
    diff_c = {1'b0, class_clamp_q[LOW_W-1:0]} - {1'b0, old_low};
    class_diff = class_clamp_q[TAG_W-1:LOW_W] - high_x;
    class_borrow = 2'(high_y) + 2'(diff_c[LOW_W]);
    class_diff_high = class_diff - HIGH_W'(class_borrow);
    class_later     = !class_diff_high[HIGH_W-1] &&
        ((class_diff_high != '0) || (diff_c[LOW_W-1:0] != '0));

    loop_d = '0;
    loop_d.new_low = old_low;
    loop_d.from_prev = prev_hit;
    loop_d.old_high = old_high_cap;
    loop_d.old_low = old_low;
    loop_d.later = later;
    loop_d.lead = lead_low[LOW_W-1:0];
    loop_d.b_from_prev = b_prev_hit;
    loop_d.b_high = b_high_cap;
    loop_d.b_low = b_low;
    loop_d.class_high = class_clamp_q[TAG_W-1:LOW_W];

    unique case (cur.valid ? cur.op : VT_READ)
      VT_TAG: begin
        apply = cur.clamp && (cur.level == VT_TENANT) && (!cur.new_backlog || later) &&
            key_lt(old_key, tag_key);
        if (apply) begin
          loop_d.new_low = {tag_key, TAG_FRAC_W'(0)};
          loop_d.carry   = tag_key < old_key;
        end
      end
      VT_CLAMP: begin
        if (key_lt(old_key, cur.key)) begin
          loop_d.new_low = {cur.key, TAG_FRAC_W'(0)};
          loop_d.carry   = cur.key < old_key;
        end
      end
      VT_CHARGE: begin
        if ((cur.level == VT_CLASS) && class_later) begin
          loop_d.take_class              = 1'b1;
          {loop_d.carry, loop_d.new_low} = sum_c;
        end else begin
          {loop_d.carry, loop_d.new_low} = sum_a;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge vt.clk) begin
    loop_q <= loop_d;
  end

  // --------------------------------------------------------------------------
  // Stage HIGH: high 24 bits, commit
  // --------------------------------------------------------------------------
  high_t old_high;
  high_t b_high;
  tag_t  start_tag;
  tag_t  add_a;
  low_t  add_b;

  assign old_high = loop_q.from_prev ? new_q[ST_ADD1][TAG_W-1:LOW_W] : loop_q.old_high;
  assign b_high = loop_q.b_from_prev ? new_q[ST_ADD1][TAG_W-1:LOW_W] : loop_q.b_high;
  assign prev_high_base = loop_q.take_class ? loop_q.class_high : old_high;
  assign prev_new_high = prev_high_base + HIGH_W'(loop_q.carry);
  assign commit_value = {prev_new_high, loop_q.new_low};

  assign commit_write = tenant_at[ST_HIGH] &&
      ((stage_q[ST_HIGH].op == VT_CHARGE) || (stage_q[ST_HIGH].op == VT_CLAMP) ||
       ((stage_q[ST_HIGH].op == VT_TAG) && stage_q[ST_HIGH].clamp));

  always_ff @(posedge vt.clk) begin
    if (!vt.rst_n) begin
      for (int c = 0; c < CLASSES; c++) begin
        for (int h = 0; h < HISTORY; h++) begin
          history_q[c][h] <= '0;
        end
      end
    end else if (charge_at[ST_HIGH]) begin
      for (int h = HISTORY - 1; h > 0; h--) begin
        history_q[class_at[ST_HIGH]][h] <= history_q[class_at[ST_HIGH]][h-1];
      end
      history_q[class_at[ST_HIGH]][0] <= commit_value;
    end
  end

  // Adder operands
  always_comb begin
    start_tag = (!stage_q[ST_HIGH].new_backlog || loop_q.later) ? stage_q[ST_HIGH].tag :
        {old_high, loop_q.old_low};
    add_a = commit_value;
    add_b = '0;
    unique case (stage_q[ST_HIGH].op)
      VT_TAG:  add_a = start_tag;
      VT_REBASE: begin
        add_a = {b_high, loop_q.b_low};
        add_b = loop_q.later ? loop_q.lead : '0;
      end
      default: ;
    endcase
  end

  // --------------------------------------------------------------------------
  // Result adders, low 40 bits then high 24 bits
  // --------------------------------------------------------------------------
  low_t  add1_low_q;
  logic  add1_carry_q;
  high_t add1_high_q;
  tag_t  first_q       [ST_ADD2:ST_LAST];
  low_t  add2_low_q;
  logic  add2_carry_q;
  high_t add2_high_q;
  tag_t  second_q;
  logic  add_length_q;
  logic  add_length_2q;

  always_ff @(posedge vt.clk) begin
    new_q[ST_ADD1] <= commit_value;
    new_q[ST_ADD1+1] <= new_q[ST_ADD1];
    {add1_carry_q, add1_low_q} <= {1'b0, add_a[LOW_W-1:0]} + {1'b0, add_b};
    add1_high_q <= add_a[TAG_W-1:LOW_W];
    add_length_q <= (stage_q[ST_HIGH].op == VT_TAG) || (stage_q[ST_HIGH].op == VT_REBASE);
  end

  always_ff @(posedge vt.clk) begin
    first_q[ST_ADD2] <= {add1_high_q + HIGH_W'(add1_carry_q), add1_low_q};
    add_length_2q    <= add_length_q;
    for (int s = ST_ADD2 + 1; s <= ST_LAST; s++) begin
      first_q[s] <= first_q[s-1];
    end
  end

  logic [PRODUCT_W-1:0] length_add;

  assign length_add = add_length_2q ? length_tag_q[ST_ADD2] : '0;

  always_ff @(posedge vt.clk) begin
    {add2_carry_q, add2_low_q} <= {1'b0, first_q[ST_ADD2][LOW_W-1:0]} +
        {1'b0, length_add[LOW_W-1:0]};
    add2_high_q <= first_q[ST_ADD2][TAG_W-1:LOW_W] + HIGH_W'(length_add[PRODUCT_W-1:LOW_W]);
  end

  always_ff @(posedge vt.clk) begin
    second_q <= {add2_high_q + HIGH_W'(add2_carry_q), add2_low_q};
  end

  // --------------------------------------------------------------------------
  // Response
  // --------------------------------------------------------------------------
  assign vt.rsp_valid      = stage_q[ST_LAST].valid && vt.rst_n;
  assign vt.rsp_op         = stage_q[ST_LAST].op;
  assign vt.rsp_ctx        = ctx_q[ST_LAST];
  assign vt.rsp_start      = first_q[ST_LAST];
  assign vt.rsp_finish     = second_q;
  assign vt.rsp_start_key  = first_q[ST_LAST][KEY_LSB+:KEY_W];
  assign vt.rsp_finish_key = second_q[KEY_LSB+:KEY_W];

endmodule
