// ============================================================================
// nmt_vtime.sv : WF2Q+ tags and per-parent virtual time
// ============================================================================
module nmt_vtime
  import nmt_pkg::*;
  import nmt_vtime_pkg::*;
#(
    parameter int unsigned NUM_TENANTS = nmt_pkg::TENANTS,
    parameter int unsigned CTX_W       = 8,
    parameter int unsigned PORTS       = VT_PORTS
) (
    nmt_vtime_if.unit vt[PORTS]
);

  // --------------------------------------------------------------------------
  // Widths and stages
  // --------------------------------------------------------------------------
  localparam int unsigned ADDR_W = $clog2(NUM_TENANTS);
  localparam int unsigned COPIES = 2 * PORTS;
  localparam int unsigned LOW_W = 40;
  localparam int unsigned HIGH_W = TAG_W - LOW_W;
  localparam int unsigned KEY_LSB = TAG_FRAC_W;
  localparam int unsigned PRODUCT_W = LEN_W + 32;
  localparam int unsigned SIGMA_PRODUCT_W = LEN_W + READY_SIGMA_W;
  localparam int unsigned SIGMA_DROP_W = SIGMA_FRAC_W - TAG_FRAC_W;
  localparam int unsigned INC_W = VT_PRODUCT_W;
  localparam int unsigned HISTORY = D_V + 1;
  localparam int unsigned CLASS_W = CLASS_ID_W;
  localparam int unsigned COUNT_W = $clog2(2 * PORTS + 1);
  localparam int unsigned PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1;

  // Tags later than V by 1 to 2^38 + 2^16 - 1 raw units count as later
  localparam tag_t LEAD_LIMIT = (64'd1 << 38) + (64'd1 << 16);

  localparam int unsigned ST_READ = 5;
  localparam int unsigned ST_PRE = 6;
  localparam int unsigned ST_LOOP = 7;
  localparam int unsigned ST_ADD1 = 8;
  localparam int unsigned ST_ADD2 = 10;
  localparam int unsigned ST_LAST = VT_LATENCY;
  localparam int unsigned ST_FORWARD = ST_ADD1 + 1;

  if (2 * PORTS > HISTORY) begin : g_ports_check
    $error("nmt_vtime: PORTS too large for the class history");
  end

  if (INC_W != SIGMA_PRODUCT_W - SIGMA_DROP_W) begin : g_product_check
    $error("nmt_vtime: product width differs from the multiplier");
  end

  if (VT_PORT_EVENT >= VT_PORT_REFILL || VT_PORT_REFILL >= VT_PORT_DECISION ||
      VT_PORT_DECISION != VT_PORTS - 1) begin : g_port_order_check
    $error("nmt_vtime: the decision port must be the last port");
  end

  if (ST_LOOP + 1 != VT_CLASS_LANDING) begin : g_landing_check
    $error("nmt_vtime: class landing differs from the update stage");
  end

  typedef logic [LOW_W-1:0] low_t;
  typedef logic [HIGH_W-1:0] high_t;
  typedef logic [PORT_W-1:0] port_t;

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

  // Loop outcome of one operation
  typedef struct packed {
    tag_t old_value;
    tag_t new_value;
    tag_t rebase_value;
    low_t lead;
    logic later;
  } loop_t;

  // --------------------------------------------------------------------------
  // Request and control pipeline, one per port
  // --------------------------------------------------------------------------
  stage_t                     request        [  PORTS];
  stage_t                     stage_q        [  PORTS] [1:ST_LAST];
  logic           [CTX_W-1:0] ctx_q          [  PORTS] [1:ST_LAST];
  logic           [CTX_W-1:0] request_ctx    [  PORTS];
  len_t                       request_len    [  PORTS];
  inv_weight_t                request_weight [  PORTS];
  ready_sigma_t               request_sigma  [  PORTS];
  vtime_product_t             request_product[  PORTS];
  vtime_product_t             product_q      [  PORTS] [ 1:ST_PRE];
  logic                       ready;
  logic                       init_done_q;
  tag_t                       history_q      [CLASSES] [  HISTORY];

  // Ready and response valid are gated by reset, because the flops behind
  // them clear only at the first reset edge.
  assign ready = init_done_q && vt[0].rst_n;

  for (genvar p = 0; p < PORTS; p++) begin : g_port_io
    assign vt[p].req_ready = ready;
    assign vt[p].init_done = init_done_q;

    always_comb begin
      request[p].valid       = vt[p].req_valid && ready;
      request[p].op          = vt[p].req_op;
      request[p].level       = vt[p].req_level;
      request[p].parent      = vt[p].req_parent;
      request[p].parent_new  = vt[p].req_parent_new;
      request[p].tag         = vt[p].req_tag;
      request[p].key         = vt[p].req_key;
      request[p].new_backlog = vt[p].req_new_backlog;
      request[p].clamp       = vt[p].req_clamp;
    end

    assign request_ctx[p] = vt[p].req_ctx;
    assign request_len[p] = vt[p].req_len;
    assign request_weight[p] = vt[p].req_inv_weight;
    // A tenant charge takes the sigma_t in force for its tenant, and a class
    // charge its programmed class sigma.
    assign request_sigma[p] = (vt[p].req_level == VT_TENANT) ? vt[p].req_tenant_sigma :
        READY_SIGMA_W'(vt[p].req_sigma);
    assign request_product[p] = vt[p].req_product;

    for (genvar c = 0; c < CLASSES; c++) begin : g_class_out
      assign vt[p].class_vtime[c] = history_q[c][D_V];
      for (genvar w = 0; w < VT_WINDOW; w++) begin : g_window
        assign vt[p].class_window[c][w] = history_q[c][D_V-w];
      end
    end
  end

  always_ff @(posedge vt[0].clk) begin
    for (int p = 0; p < PORTS; p++) begin
      stage_q[p][1]   <= request[p];
      ctx_q[p][1]     <= request_ctx[p];
      product_q[p][1] <= request_product[p];
      for (int s = 2; s <= ST_LAST; s++) begin
        stage_q[p][s] <= stage_q[p][s-1];
        ctx_q[p][s]   <= ctx_q[p][s-1];
      end
      for (int s = 2; s <= ST_PRE; s++) begin
        product_q[p][s] <= product_q[p][s-1];
      end
    end
    if (!vt[0].rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        for (int s = 1; s <= ST_LAST; s++) begin
          stage_q[p][s].valid <= 1'b0;
        end
      end
    end
  end

  function automatic logic is_tenant(input port_t port, input int unsigned stage);
    return stage_q[port][stage].valid && (stage_q[port][stage].level == VT_TENANT);
  endfunction

  function automatic logic is_charge(input vtime_op_e op);
    return (op == VT_CHARGE) || (op == VT_CHARGE_PRODUCT);
  endfunction

  function automatic logic is_class_charge(input port_t port, input int unsigned stage,
                                           input class_id_t class_id);
    return stage_q[port][stage].valid && (stage_q[port][stage].level == VT_CLASS) &&
        is_charge(stage_q[port][stage].op) && (CLASS_W'(stage_q[port][stage].parent) == class_id);
  endfunction

  function automatic logic writes_tenant(input port_t port);
    return is_tenant(port, ST_ADD1) &&
        ((stage_q[port][ST_ADD1].op == VT_CHARGE) || (stage_q[port][ST_ADD1].op == VT_CLAMP) ||
         ((stage_q[port][ST_ADD1].op == VT_TAG) && stage_q[port][ST_ADD1].clamp));
  endfunction

  // Later of V and a key, as a full tag with a zero fraction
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
  // Products
  // --------------------------------------------------------------------------
  logic [    INC_W-1:0] sigma_product [PORTS];
  logic [PRODUCT_W-1:0] weight_product[PORTS];

  for (genvar p = 0; p < PORTS; p++) begin : g_mul
    nmt_vtime_mul #(
        .A_W   (LEN_W),
        .B_W   (READY_SIGMA_W),
        .DROP_W(SIGMA_DROP_W)
    ) u_sigma_mul (
        .clk    (vt[0].clk),
        .a      (request_len[p]),
        .b      (request_sigma[p]),
        .product(sigma_product[p])
    );

    nmt_vtime_mul #(
        .A_W   (LEN_W),
        .B_W   (INV_WEIGHT_W),
        .DROP_W(0)
    ) u_weight_mul (
        .clk    (vt[0].clk),
        .a      (request_len[p]),
        .b      (request_weight[p]),
        .product(weight_product[p])
    );
  end

  // --------------------------------------------------------------------------
  // Initialization walk
  // --------------------------------------------------------------------------
  logic              walk_active_q;
  logic [ADDR_W-1:0] walk_addr_q;

  always_ff @(posedge vt[0].clk) begin
    if (!vt[0].rst_n) begin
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
  // Tenant virtual time RAM
  // --------------------------------------------------------------------------
  // Port p writes through write port p and reads its parent and new parent
  // through read ports 2p and 2p + 1. The walk clears through write port 0.
  loop_t              loop_q    [ PORTS] [ST_ADD1:ST_FORWARD];
  logic               write_en  [ PORTS];
  logic  [ADDR_W-1:0] write_addr[ PORTS];
  tag_t               write_data[ PORTS];
  logic               read_en   [COPIES];
  logic  [ADDR_W-1:0] read_addr [COPIES];
  tag_t               ram_q     [COPIES];

  for (genvar p = 0; p < PORTS; p++) begin : g_ram_port
    assign read_en[2*p] = is_tenant(port_t'(p), ST_READ);
    assign read_en[2*p+1] = is_tenant(port_t'(p), ST_READ) && (stage_q[p][ST_READ].op == VT_REBASE);
    assign read_addr[2*p] = ADDR_W'(stage_q[p][ST_READ].parent);
    assign read_addr[2*p+1] = ADDR_W'(stage_q[p][ST_READ].parent_new);

    if (p == 0) begin : g_walk
      assign write_en[p]   = walk_active_q || writes_tenant(port_t'(p));
      assign write_addr[p] = walk_active_q ? walk_addr_q : ADDR_W'(stage_q[p][ST_ADD1].parent);
      assign write_data[p] = walk_active_q ? '0 : loop_q[p][ST_ADD1].new_value;
    end else begin : g_port
      assign write_en[p]   = writes_tenant(port_t'(p));
      assign write_addr[p] = ADDR_W'(stage_q[p][ST_ADD1].parent);
      assign write_data[p] = loop_q[p][ST_ADD1].new_value;
    end
  end

  nmt_ram_lvt #(
      .WIDTH (TAG_W),
      .DEPTH (NUM_TENANTS),
      .WRITES(PORTS),
      .READS (COPIES)
  ) u_ram (
      .clk    (vt[0].clk),
      .rst_n  (vt[0].rst_n),
      .rd_en  (read_en),
      .rd_addr(read_addr),
      .rd_data(ram_q),
      .wr_en  (write_en),
      .wr_addr(write_addr),
      .wr_data(write_data)
  );

  // --------------------------------------------------------------------------
  // Stage PRE: increments, class clamp values, RAM data
  // --------------------------------------------------------------------------
  // A class charge clamps to the class value its decisions see, which moves
  // with every charge ahead of it: those in the loop stage and those of lower
  // ports in this stage.
  logic [    INC_W-1:0] increment_q   [PORTS];
  logic [PRODUCT_W-1:0] length_tag_q  [PORTS] [ST_LOOP:ST_ADD2];
  tag_t                 class_clamp_q [PORTS];
  tag_t                 older_parent_q[PORTS];
  tag_t                 older_new_q   [PORTS];

  // Results two and three cycles old are merged with the RAM data here, so
  // the update stage chooses only between this value, the results of the
  // cycle before and those of lower ports.
  tag_t                 older_parent  [PORTS];
  tag_t                 older_new     [PORTS];

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      older_parent[p] = ram_q[2*p];
      older_new[p]    = ram_q[2*p+1];
      for (int s = ST_FORWARD; s >= ST_ADD1; s--) begin
        for (int q = 0; q < PORTS; q++) begin
          if (is_tenant(port_t'(q), s) && (stage_q[q][s].parent == stage_q[p][ST_PRE].parent)) begin
            older_parent[p] = loop_q[q][s].new_value;
          end
          if (is_tenant(
                  port_t'(q), s
              ) && (stage_q[q][s].parent == stage_q[p][ST_PRE].parent_new)) begin
            older_new[p] = loop_q[q][s].new_value;
          end
        end
      end
    end
  end

  always_ff @(posedge vt[0].clk) begin
    for (int p = 0; p < PORTS; p++) begin
      logic      [COUNT_W-1:0] pending;
      class_id_t               class_id;
      class_id = CLASS_W'(stage_q[p][ST_PRE].parent);
      pending  = '0;
      for (int q = 0; q < PORTS; q++) begin
        pending = pending + COUNT_W'(is_class_charge(port_t'(q), ST_LOOP, class_id));
      end
      for (int q = 0; q < p; q++) begin
        pending = pending + COUNT_W'(is_class_charge(port_t'(q), ST_PRE, class_id));
      end
      class_clamp_q[p] <= clamp_tag(history_q[class_id][D_V-int'(pending)], stage_q[p][ST_PRE].key);
      increment_q[p] <= (stage_q[p][ST_PRE].op == VT_CHARGE_PRODUCT) ?
          product_q[p][ST_PRE] : sigma_product[p];
      length_tag_q[p][ST_LOOP] <= weight_product[p];
      for (int s = ST_LOOP + 1; s <= ST_ADD2; s++) begin
        length_tag_q[p][s] <= length_tag_q[p][s-1];
      end
      older_parent_q[p] <= older_parent[p];
      older_new_q[p]    <= older_new[p];
    end
  end

  // --------------------------------------------------------------------------
  // Stage LOOP: forwarding and the update, in port order
  // --------------------------------------------------------------------------
  // Each port sees every operation of an earlier cycle and those of lower
  // ports in its own cycle. Every tenant operation carries the value after
  // it, written or not, so the newest operation on a tenant is its source.
  loop_t loop_d   [  PORTS];
  tag_t  history_d[CLASSES] [HISTORY];

  // Each port reads only the results of lower ports, which the loop has
  // already assigned, so the order warning is a false one here.
  /* verilator lint_off ALWCOMBORDER */
  always_comb begin
    tag_t  history[CLASSES] [HISTORY];
    loop_t result [  PORTS];
    history = history_q;
    for (int p = 0; p < PORTS; p++) begin
      stage_t    cur;
      tag_t      value;
      tag_t      value_new;
      tag_t      lead;
      tag_t      clamp_lead;
      logic      later;
      class_id_t class_id;
      class_id_t class_new;

      cur       = stage_q[p][ST_LOOP];
      class_id  = CLASS_W'(cur.parent);
      class_new = CLASS_W'(cur.parent_new);

      // Tenant values: older results, the cycle before, then lower ports
      value     = older_parent_q[p];
      value_new = older_new_q[p];
      for (int q = 0; q < PORTS; q++) begin
        if (is_tenant(port_t'(q), ST_ADD1) && (stage_q[q][ST_ADD1].parent == cur.parent)) begin
          value = loop_q[q][ST_ADD1].new_value;
        end
        if (is_tenant(port_t'(q), ST_ADD1) && (stage_q[q][ST_ADD1].parent == cur.parent_new)) begin
          value_new = loop_q[q][ST_ADD1].new_value;
        end
      end
      for (int q = 0; q < p; q++) begin
        if (is_tenant(port_t'(q), ST_LOOP) && (stage_q[q][ST_LOOP].parent == cur.parent)) begin
          value = result[q].new_value;
        end
        if (is_tenant(port_t'(q), ST_LOOP) && (stage_q[q][ST_LOOP].parent == cur.parent_new)) begin
          value_new = result[q].new_value;
        end
      end

      // Class values, with the charges of lower ports already shifted in
      if (cur.level == VT_CLASS) begin
        value     = is_charge(cur.op) ? history[class_id][0] : history[class_id][D_V];
        value_new = history[class_new][D_V];
      end

      lead                   = cur.tag - value;
      clamp_lead             = class_clamp_q[p] - value;
      later                  = (lead != '0) && (lead < LEAD_LIMIT);

      result[p].old_value    = value;
      result[p].new_value    = value;
      result[p].rebase_value = value_new;
      result[p].lead         = lead[LOW_W-1:0];
      result[p].later        = later;

      unique case (cur.valid ? cur.op : VT_READ)
        VT_TAG: begin
          if (cur.clamp && (cur.level == VT_TENANT) && (!cur.new_backlog || later)) begin
            result[p].new_value = clamp_tag(value, cur.tag[KEY_LSB+:KEY_W]);
          end
        end
        VT_CLAMP: result[p].new_value = clamp_tag(value, cur.key);
        // Both sums are formed beside the compare, so the charge costs one
        // add in this stage.
        VT_CHARGE, VT_CHARGE_PRODUCT: begin
          result[p].new_value = value + TAG_W'(increment_q[p]);
          if ((cur.level == VT_CLASS) && (clamp_lead != '0) && !clamp_lead[TAG_W-1]) begin
            result[p].new_value = class_clamp_q[p] + TAG_W'(increment_q[p]);
          end
        end
        default:  ;
      endcase

      if (is_class_charge(port_t'(p), ST_LOOP, class_id)) begin
        for (int h = HISTORY - 1; h > 0; h--) begin
          history[class_id][h] = history[class_id][h-1];
        end
        history[class_id][0] = result[p].new_value;
      end
    end
    loop_d    = result;
    history_d = history;
  end
  /* verilator lint_on ALWCOMBORDER */

  always_ff @(posedge vt[0].clk) begin
    if (!vt[0].rst_n) begin
      for (int c = 0; c < CLASSES; c++) begin
        for (int h = 0; h < HISTORY; h++) begin
          history_q[c][h] <= '0;
        end
      end
    end else begin
      history_q <= history_d;
    end
  end

  always_ff @(posedge vt[0].clk) begin
    for (int p = 0; p < PORTS; p++) begin
      loop_q[p][ST_ADD1] <= loop_d[p];
      for (int s = ST_ADD1 + 1; s <= ST_FORWARD; s++) begin
        loop_q[p][s] <= loop_q[p][s-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Result adders: start over two stages, then finish over two
  // --------------------------------------------------------------------------
  low_t  add1_low_q   [PORTS];
  logic  add1_carry_q [PORTS];
  high_t add1_high_q  [PORTS];
  tag_t  first_q      [PORTS] [ST_ADD2:ST_LAST];
  low_t  add2_low_q   [PORTS];
  logic  add2_carry_q [PORTS];
  high_t add2_high_q  [PORTS];
  tag_t  second_q     [PORTS];
  logic  add_length_q [PORTS];
  logic  add_length_2q[PORTS];

  always_ff @(posedge vt[0].clk) begin
    for (int p = 0; p < PORTS; p++) begin
      vtime_op_e op;
      loop_t     loop;
      tag_t      add_a;
      low_t      add_b;
      op    = stage_q[p][ST_ADD1].op;
      loop  = loop_q[p][ST_ADD1];
      add_a = loop.new_value;
      add_b = '0;
      unique case (op)
        VT_TAG:
        add_a = (stage_q[p][ST_ADD1].new_backlog && !loop.later) ? loop.old_value :
            stage_q[p][ST_ADD1].tag;
        VT_REBASE: begin
          add_a = loop.rebase_value;
          add_b = loop.later ? loop.lead : '0;
        end
        default: ;
      endcase
      {add1_carry_q[p], add1_low_q[p]} <= {1'b0, add_a[LOW_W-1:0]} + {1'b0, add_b};
      add1_high_q[p]                   <= add_a[TAG_W-1:LOW_W];
      add_length_q[p]                  <= (op == VT_TAG) || (op == VT_REBASE);
    end
  end

  always_ff @(posedge vt[0].clk) begin
    for (int p = 0; p < PORTS; p++) begin
      first_q[p][ST_ADD2] <= {add1_high_q[p] + HIGH_W'(add1_carry_q[p]), add1_low_q[p]};
      add_length_2q[p]    <= add_length_q[p];
      for (int s = ST_ADD2 + 1; s <= ST_LAST; s++) begin
        first_q[p][s] <= first_q[p][s-1];
      end
    end
  end

  always_ff @(posedge vt[0].clk) begin
    for (int p = 0; p < PORTS; p++) begin
      logic [PRODUCT_W-1:0] length_add;
      length_add = add_length_2q[p] ? length_tag_q[p][ST_ADD2] : '0;
      {add2_carry_q[p], add2_low_q[p]} <= {1'b0, first_q[p][ST_ADD2][LOW_W-1:0]} +
          {1'b0, length_add[LOW_W-1:0]};
      add2_high_q[p] <= first_q[p][ST_ADD2][TAG_W-1:LOW_W] + HIGH_W'(length_add[PRODUCT_W-1:LOW_W]);
    end
  end

  always_ff @(posedge vt[0].clk) begin
    for (int p = 0; p < PORTS; p++) begin
      second_q[p] <= {add2_high_q[p] + HIGH_W'(add2_carry_q[p]), add2_low_q[p]};
    end
  end

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------
  for (genvar p = 0; p < PORTS; p++) begin : g_response
    assign vt[p].rsp_valid      = stage_q[p][ST_LAST].valid && vt[0].rst_n;
    assign vt[p].rsp_op         = stage_q[p][ST_LAST].op;
    assign vt[p].rsp_ctx        = ctx_q[p][ST_LAST];
    assign vt[p].rsp_start      = first_q[p][ST_LAST];
    assign vt[p].rsp_finish     = second_q[p];
    assign vt[p].rsp_start_key  = first_q[p][ST_LAST][KEY_LSB+:KEY_W];
    assign vt[p].rsp_finish_key = second_q[p][KEY_LSB+:KEY_W];
  end

endmodule
