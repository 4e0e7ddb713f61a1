// ============================================================================
// nmt_ctl.sv : command sequencer and starvation alarm
// ============================================================================
module nmt_ctl
  import nmt_pkg::*;
#(
    parameter int unsigned NUM_FLOWS    = nmt_pkg::FLOWS,
    parameter int unsigned NUM_TENANTS  = nmt_pkg::TENANTS,
    parameter int unsigned WEIGHT_SUM_W = 43,
    parameter int unsigned QUEUE_DEPTH  = 8
) (
    input logic clk,
    input logic rst_n,

    // Command queue and results, class sigma and age limits in, class weight
    // sums, alarms and the refused-command count out
    nmt_csr_if.ctl csr,

    // Command effects to the scheduler, and the scheduler's walk end
    nmt_ctl_if.ctl ctl,

    // Class offers and decisions, for the starvation alarm
    nmt_root_if.ctl root,

    // End of this unit's walk, one input of the top's walk end
    output logic init_done,

    // ERR_CMD_REFUSED pulse, to be ORed into the register file's error events
    output logic [ERR_W-1:0] error_event
);

  // --------------------------------------------------------------------------
  // Sizes and limits
  // --------------------------------------------------------------------------
  localparam int unsigned WEIGHT_W = INV_WEIGHT_W + 1;
  localparam int unsigned FLOW_ADDR_W = $clog2(NUM_FLOWS);
  localparam int unsigned TENANT_ADDR_W = $clog2(NUM_TENANTS);
  localparam int unsigned FLOW_LIMIT = MAX_CHILDREN;
  localparam int unsigned FLOW_COUNT_W = $clog2(FLOW_LIMIT + 1);
  localparam int unsigned PENDING_W = $clog2(QUEUE_DEPTH + 2);

  localparam inv_weight_t INV_WEIGHT_MAX = 32'd29_826_161;
  localparam logic [31:0] RATE_MIN = 32'd83_886;
  localparam logic [31:0] RATE_MAX = 32'd3_355_443_200;
  localparam logic [3:0] CLASS_MAX = 4'(CLASSES - 1);

  // Argument words
  localparam int unsigned ARG_IDS = 0;
  localparam int unsigned ARG_INV_WEIGHT = 1;
  localparam int unsigned ARG_SIGMA = 2;
  localparam int unsigned ARG_RATE = 3;
  localparam int unsigned ARG_INV_RATE = 4;
  localparam int unsigned ARG_BURST = 5;

  // Check schedule, in cycles after the command leaves the queue. A command
  // that reads the tables takes effect N_VIS cycles after that, so one taken
  // in its acceptance cycle takes effect exactly N_VIS later. A command whose
  // status follows from its opcode alone takes effect as soon as it is
  // N_VIS cycles past its acceptance and past the walk end.
  localparam int unsigned AGE_READ_FLOW = 1;
  localparam int unsigned AGE_READ_TENANT = 2;
  localparam int unsigned AGE_TENANT_DATA = 3;
  localparam int unsigned AGE_BASES = 4;
  localparam int unsigned AGE_STATUS = N_VIS - 1;
  localparam int unsigned AGE_EFFECT = N_VIS;
  localparam int unsigned AGE_HELD = N_VIS + 1;
  localparam int unsigned AGE_W = $clog2(AGE_HELD + 1);

  if (NUM_TENANTS > NUM_FLOWS || NUM_TENANTS < 2) begin : g_size_check
    $error("nmt_ctl: unsupported table sizes");
  end

  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic [WEIGHT_SUM_W-1:0] weight_sum_t;

  typedef struct packed {
    logic       added;
    logic       removal_pending;
    tenant_id_t tenant;
    weight_t    weight;
  } flow_shadow_t;

  typedef struct packed {
    logic                    configured;
    class_id_t               cls;
    weight_t                 weight;
    sigma_t                  sigma;
    logic [FLOW_COUNT_W-1:0] flow_count;
    weight_sum_t             flow_sum;
  } tenant_shadow_t;

  typedef struct packed {
    logic [3:0]     cls;
    logic [1:0]     reserved;
    tenant_id_t     tenant;
    flow_id_t flow;
  } arg_ids_t;

  // Arguments and checks of each opcode
  typedef struct packed {
    logic       defined;
    logic       built;
    logic flow;
    logic       tenant;
    logic       configured;
    logic       capacity;
    logic       class_arg;
    logic       weight;
    logic       tenant_rate;
    logic       pace_rate;
    logic       flow_free;
    logic       flow_added;
  } traits_t;

  function automatic traits_t traits_of(input cmd_op_e opcode);
    traits_t traits;
    traits         = '0;
    traits.defined = 1'b1;
    unique case (opcode)
      CMD_NOP: traits.built = 1'b1;
      CMD_CFG_TENANT: begin
        traits.built       = 1'b1;
        traits.tenant      = 1'b1;
        traits.class_arg   = 1'b1;
        traits.weight      = 1'b1;
        traits.tenant_rate = 1'b1;
      end
      CMD_ADD_FLOW: begin
        traits.built      = 1'b1;
        traits.flow       = 1'b1;
        traits.tenant     = 1'b1;
        traits.configured = 1'b1;
        traits.capacity   = 1'b1;
        traits.weight     = 1'b1;
        traits.pace_rate  = 1'b1;
        traits.flow_free  = 1'b1;
      end
      CMD_REMOVE_FLOW: begin
        traits.built      = 1'b1;
        traits.flow       = 1'b1;
        traits.flow_added = 1'b1;
      end
      CMD_MOVE_FLOW: begin
        traits.built      = 1'b1;
        traits.flow       = 1'b1;
        traits.tenant     = 1'b1;
        traits.configured = 1'b1;
        traits.capacity   = 1'b1;
        traits.flow_added = 1'b1;
      end
      CMD_SET_FLOW_WEIGHT: begin
        traits.built      = 1'b1;
        traits.flow       = 1'b1;
        traits.weight     = 1'b1;
        traits.flow_added = 1'b1;
      end
      CMD_SET_FLOW_RATE: begin
        traits.built      = 1'b1;
        traits.flow       = 1'b1;
        traits.pace_rate  = 1'b1;
        traits.flow_added = 1'b1;
      end
      CMD_SET_TENANT_WEIGHT: begin
        traits.built      = 1'b1;
        traits.tenant     = 1'b1;
        traits.configured = 1'b1;
        traits.weight     = 1'b1;
      end
      CMD_SET_TENANT_RATE: begin
        traits.built       = 1'b1;
        traits.tenant      = 1'b1;
        traits.configured  = 1'b1;
        traits.tenant_rate = 1'b1;
      end
      CMD_FLUSH_TENANT: begin
        traits.built      = 1'b1;
        traits.tenant     = 1'b1;
        traits.configured = 1'b1;
      end
      default: traits.defined = 1'b0;
    endcase
    return traits;
  endfunction

  // Commands that act on an added flow under its own tenant
  function automatic logic names_flow(input cmd_op_e opcode);
    return (opcode == CMD_REMOVE_FLOW) || (opcode == CMD_SET_FLOW_WEIGHT) ||
        (opcode == CMD_SET_FLOW_RATE);
  endfunction

  function automatic logic rate_in_range(input logic [31:0] value);
    return (value >= RATE_MIN) && (value <= RATE_MAX);
  endfunction

  // --------------------------------------------------------------------------
  // Initialization walk
  // --------------------------------------------------------------------------
  logic [FLOW_ADDR_W-1:0] walk_index;
  logic                   walk_done;
  logic                   walk_tenant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_index <= '0;
      walk_done  <= 1'b0;
    end else if (!walk_done) begin
      walk_index <= walk_index + FLOW_ADDR_W'(1);
      if (walk_index == FLOW_ADDR_W'(NUM_FLOWS - 1)) begin
        walk_done <= 1'b1;
      end
    end
  end

  assign walk_tenant = !walk_done && (walk_index < FLOW_ADDR_W'(NUM_TENANTS));
  assign init_done   = walk_done;

  // --------------------------------------------------------------------------
  // Command intake
  // --------------------------------------------------------------------------
  logic     [AGE_W-1:0] age;
  logic                 started;
  logic                 take;
  logic                 fast;
  logic                 check_start;
  logic                 matured;
  logic                 settled;
  logic                 effect_cycle;
  logic                 stale;
  logic                 restart;
  logic                 attempt;
  logic                 complete;
  logic                 flush_wait_q;
  logic                 remove_wait_q;
  logic     [     31:0] effect_time_q;
  cmd_op_e              opcode;
  logic     [     31:0] args          [CMD_ARGS];

  // Bits 27:26 of the first argument word are reserved.
  /* verilator lint_off UNUSEDSIGNAL */
  arg_ids_t             ids;
  /* verilator lint_on UNUSEDSIGNAL */
  traits_t              traits;
  sigma_t               sigma_snapshot[ CLASSES];

  assign started       = walk_done && ctl.sched_init_done && csr.init_done;
  assign csr.cmd_ready = started && (age == '0);
  assign take          = csr.cmd_valid && csr.cmd_ready;

  always_ff @(posedge clk) begin
    if (take) begin
      opcode <= csr.cmd_opcode;
      for (int word = 0; word < CMD_ARGS; word++) begin
        args[word] <= csr.cmd_args[word*32+:32];
      end
    end
  end

  // The class sigma visible at the effect cycle is the register value N_VIS
  // cycles earlier, which is the value when the command leaves the queue.
  always_ff @(posedge clk) begin
    if (take || restart) begin
      sigma_snapshot <= csr.class_sigma;
    end
  end

  assign ids         = arg_ids_t'(args[ARG_IDS]);
  assign traits      = traits_of(opcode);
  assign fast        = !traits.defined || (opcode == CMD_NOP);

  // Only commands that read the tables run the check pipelines, so that a
  // short command leaves no pipeline result behind for the next one.
  assign check_start = (age == AGE_W'(AGE_READ_FLOW)) && !fast;

  // Cycles since the command left the queue, held at AGE_HELD while the
  // scheduler holds the effect off
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
    end else if (take || restart) begin
      age <= AGE_W'(1);
    end else if (complete) begin
      age <= '0;
    end else if ((age != '0) && (age != AGE_W'(AGE_HELD))) begin
      age <= age + AGE_W'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Acceptance and walk end
  // --------------------------------------------------------------------------
  // Each acceptance runs through a delay line, and the count holds the
  // commands past N_VIS that have not taken effect. Commands take effect in
  // acceptance order, so the oldest one is past N_VIS while the count is
  // not zero.
  logic [    N_VIS-1:0] accept_line;
  logic [PENDING_W-1:0] matured_count;
  logic [    AGE_W-1:0] settle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_line   <= '0;
      matured_count <= '0;
    end else begin
      accept_line   <= {accept_line[N_VIS-2:0], csr.cmd_accepted};
      matured_count <= matured_count + PENDING_W'(accept_line[N_VIS-1]) - PENDING_W'(complete);
    end
  end

  assign matured = (matured_count != '0) || accept_line[N_VIS-1];

  // Commands accepted during the walk take effect from N_VIS after its end.
  always_ff @(posedge clk) begin
    if (!rst_n || !started) begin
      settle <= '0;
    end else if (settle != AGE_W'(N_VIS)) begin
      settle <= settle + AGE_W'(1);
    end
  end

  assign settled      = (settle == AGE_W'(N_VIS));
  assign effect_cycle = fast ? (age != '0) && matured && settled : (age >= AGE_W'(AGE_EFFECT));

  // --------------------------------------------------------------------------
  // Class sigma changes during a hold
  // --------------------------------------------------------------------------
  // A held effect moves E later, and with it the class sigma that E sees.
  // Each cycle records whether any class sigma differs from the snapshot,
  // and a held effect that finds a difference N_VIS cycles back runs the
  // checks again from the start.
  logic [N_VIS-1:0] sigma_moved;
  logic             sigma_differs;

  always_comb begin
    sigma_differs = 1'b0;
    for (int c = 0; c < CLASSES; c++) begin
      sigma_differs = sigma_differs || (csr.class_sigma[c] != sigma_snapshot[c]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sigma_moved <= '0;
    end else begin
      sigma_moved <= {sigma_moved[N_VIS-2:0], (age != '0) && sigma_differs};
    end
  end

  assign stale   = (age == AGE_W'(AGE_HELD)) && sigma_moved[N_VIS-1] && !flush_wait_q &&
      !remove_wait_q;
  assign restart = stale;

  // --------------------------------------------------------------------------
  // Shadow tables
  // --------------------------------------------------------------------------
  logic                               flow_read;
  logic           [  FLOW_ADDR_W-1:0] flow_read_addr;
  flow_shadow_t                       flow_read_data;
  logic                               flow_write;
  logic           [  FLOW_ADDR_W-1:0] flow_write_addr;
  flow_shadow_t                       flow_write_data;
  logic                               tenant_read;
  logic           [TENANT_ADDR_W-1:0] tenant_read_addr;
  tenant_shadow_t                     tenant_read_data;
  logic                               tenant_write;
  logic           [TENANT_ADDR_W-1:0] tenant_write_addr;
  tenant_shadow_t                     tenant_write_data;
  logic                               effect_flow;
  logic                               effect_tenant;
  logic                               note_take;
  flow_shadow_t                       note_entry;
  flow_shadow_t                       flow_state;
  flow_shadow_t                       flow_new;
  tenant_shadow_t                     tenant_new;

  assign flow_read = (age == AGE_W'(AGE_READ_FLOW));
  assign flow_read_addr = FLOW_ADDR_W'(ids.flow);
  // A move reads its old tenant one cycle after the new one.
  assign tenant_read = (age == AGE_W'(AGE_READ_TENANT)) ||
      ((age == AGE_W'(AGE_TENANT_DATA)) && (opcode == CMD_MOVE_FLOW));
  always_comb begin
    tenant_read_addr = TENANT_ADDR_W'(ids.tenant);
    if (age == AGE_W'(AGE_TENANT_DATA)) begin
      tenant_read_addr = TENANT_ADDR_W'(flow_state.tenant);
    end else if (names_flow(opcode)) begin
      tenant_read_addr = TENANT_ADDR_W'(flow_read_data.tenant);
    end
  end

  // The walk owns the write ports until it ends, and no command starts
  // before then.
  assign flow_write = !walk_done || effect_flow || note_take;
  always_comb begin
    flow_write_addr = walk_index;
    flow_write_data = '0;
    if (effect_flow) begin
      flow_write_addr = FLOW_ADDR_W'(ids.flow);
      flow_write_data = flow_new;
    end else if (note_take) begin
      flow_write_addr = FLOW_ADDR_W'(ctl.note_flow);
      flow_write_data = note_entry;
    end
  end
  // A move writes its new tenant at the effect and its old one a cycle
  // later, before the next command can read either.
  logic                               move_tail_q;
  logic           [TENANT_ADDR_W-1:0] move_from_q;
  tenant_shadow_t                     move_from_new_q;

  assign tenant_write = walk_tenant || effect_tenant || move_tail_q;
  always_comb begin
    tenant_write_addr = TENANT_ADDR_W'(ids.tenant);
    tenant_write_data = tenant_new;
    if (!walk_done) begin
      tenant_write_addr = TENANT_ADDR_W'(walk_index);
      tenant_write_data = '0;
    end else if (move_tail_q) begin
      tenant_write_addr = move_from_q;
      tenant_write_data = move_from_new_q;
    end else if (names_flow(opcode)) begin
      tenant_write_addr = TENANT_ADDR_W'(flow_state.tenant);
    end
  end

  nmt_ram_1r1w #(
      .WIDTH($bits(flow_shadow_t)),
      .DEPTH(NUM_FLOWS)
  ) u_flow_ram (
      .clk    (clk),
      .rd_en  (flow_read),
      .rd_addr(flow_read_addr),
      .rd_data(flow_read_data),
      .wr_en  (flow_write),
      .wr_addr(flow_write_addr),
      .wr_data(flow_write_data)
  );

  nmt_ram_1r1w #(
      .WIDTH($bits(tenant_shadow_t)),
      .DEPTH(NUM_TENANTS)
  ) u_tenant_ram (
      .clk    (clk),
      .rd_en  (tenant_read),
      .rd_addr(tenant_read_addr),
      .rd_data(tenant_read_data),
      .wr_en  (tenant_write),
      .wr_addr(tenant_write_addr),
      .wr_data(tenant_write_data)
  );

  flow_shadow_t   flow_stored;
  tenant_shadow_t tenant_state;
  tenant_shadow_t move_from_state;

  always_ff @(posedge clk) begin
    if (age == AGE_W'(AGE_READ_TENANT)) begin
      flow_stored <= flow_read_data;
    end
    if (age == AGE_W'(AGE_TENANT_DATA)) begin
      tenant_state <= tenant_read_data;
    end
    if (age == AGE_W'(AGE_BASES)) begin
      move_from_state <= tenant_read_data;
    end
  end

  // --------------------------------------------------------------------------
  // Notes from the scheduler
  // --------------------------------------------------------------------------
  // The scheduler reports each flow that a removal has made free, and each
  // flow that a flush has left with its removal pending. A note for the
  // flow of the command in hand overrides the record read for it, because
  // the read may have missed it.
  logic note_hit_q;
  logic note_free_q;

  assign ctl.note_ready = walk_done && !effect_flow && !ctl.apply_valid;
  assign note_take      = ctl.note_valid && ctl.note_ready;

  always_comb begin
    note_entry                 = '0;
    note_entry.added           = !ctl.note_free;
    note_entry.removal_pending = !ctl.note_free;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || take) begin
      note_hit_q <= 1'b0;
    end else if (note_take && (age != '0) && (ctl.note_flow == ids.flow)) begin
      note_hit_q  <= 1'b1;
      note_free_q <= ctl.note_free;
    end
  end

  always_comb begin
    flow_state = flow_stored;
    if (note_hit_q) begin
      flow_state.added           = !note_free_q;
      flow_state.removal_pending = !note_free_q;
    end
  end

  // --------------------------------------------------------------------------
  // Class weight sums
  // --------------------------------------------------------------------------
  weight_sum_t class_sum    [CLASSES];
  logic        effect_class;

  for (genvar c = 0; c < CLASSES; c++) begin : g_class_sum
    assign csr.class_weight_sum[c] = class_sum[c];
  end

  // --------------------------------------------------------------------------
  // Weight of the new inverse weight
  // --------------------------------------------------------------------------
  // The divider holds its result until the next command starts it, which is
  // after this command's effect, so the result is read in place.
  logic    recip_done;
  weight_t recip_weight;

  nmt_ctl_recip #(
      .WEIGHT_W(WEIGHT_W)
  ) u_recip (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (check_start),
      .inv_weight(args[ARG_INV_WEIGHT]),
      .done      (recip_done),
      .weight    (recip_weight)
  );

  // --------------------------------------------------------------------------
  // Weight sums the command would leave
  // --------------------------------------------------------------------------
  class_id_t   class_checked;
  logic        same_class;
  logic        same_tenant;
  logic        flow_live;
  weight_sum_t tenant_base;
  weight_sum_t class_base;
  weight_sum_t old_class_sum;
  logic        tenant_adds;
  logic        tenant_checked;
  logic        class_checked_applies;
  weight_sum_t tenant_sum_after;
  weight_sum_t class_sum_after;
  logic        sums_ready;

  assign class_checked = (opcode == CMD_CFG_TENANT) ? ids.cls[CLASS_ID_W-1:0] : tenant_state.cls;
  assign same_class    = tenant_state.configured && (tenant_state.cls == ids.cls[CLASS_ID_W-1:0]);
  assign same_tenant   = (flow_state.tenant == ids.tenant);

  always_ff @(posedge clk) begin
    if (age == AGE_W'(AGE_BASES)) begin
      unique case (opcode)
        CMD_SET_FLOW_WEIGHT, CMD_REMOVE_FLOW: begin
          tenant_base <= tenant_state.flow_sum - WEIGHT_SUM_W'(flow_state.weight);
        end
        CMD_MOVE_FLOW: begin
          tenant_base <= same_tenant ? tenant_state.flow_sum :
              tenant_state.flow_sum + WEIGHT_SUM_W'(flow_state.weight);
        end
        default: tenant_base <= tenant_state.flow_sum;
      endcase

      if (opcode == CMD_CFG_TENANT && !same_class) begin
        class_base <= class_sum[class_checked];
      end else begin
        class_base <= class_sum[class_checked] - WEIGHT_SUM_W'(tenant_state.weight);
      end
      old_class_sum <= class_sum[tenant_state.cls] - WEIGHT_SUM_W'(tenant_state.weight);
    end
  end

  assign tenant_adds = (opcode == CMD_ADD_FLOW) || (opcode == CMD_SET_FLOW_WEIGHT);

  // A command on a flow that it cannot change leaves every weight sum as it
  // was, so the rule is not checked and the flow-state checks decide.
  assign flow_live = flow_state.added && !flow_state.removal_pending;
  assign tenant_checked = (opcode == CMD_CFG_TENANT) ||
      ((opcode == CMD_ADD_FLOW) && !flow_state.added) ||
      (((opcode == CMD_MOVE_FLOW) || (opcode == CMD_SET_FLOW_WEIGHT)) && flow_live);
  assign class_checked_applies = (opcode == CMD_CFG_TENANT) || (opcode == CMD_SET_TENANT_WEIGHT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sums_ready <= 1'b0;
    end else begin
      sums_ready <= recip_done;
    end
  end

  always_ff @(posedge clk) begin
    if (recip_done) begin
      tenant_sum_after <= tenant_base + (tenant_adds ? WEIGHT_SUM_W'(recip_weight) : '0);
      class_sum_after  <= class_base + WEIGHT_SUM_W'(recip_weight);
    end
  end

  // --------------------------------------------------------------------------
  // Sigma rule
  // --------------------------------------------------------------------------
  sigma_t tenant_sigma;
  logic   tenant_sigma_done;
  logic   tenant_violation;
  logic   class_sigma_done;
  logic   class_violation;
  logic   sigma_bad;

  assign tenant_sigma = (opcode == CMD_CFG_TENANT) ? args[ARG_SIGMA] : tenant_state.sigma;

  nmt_csr_sigma_check #(
      .WEIGHT_SUM_W(WEIGHT_SUM_W)
  ) u_tenant_sigma (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (sums_ready),
      .sigma     (tenant_sigma),
      .weight_sum(tenant_sum_after),
      .done      (tenant_sigma_done),
      .violation (tenant_violation)
  );

  nmt_csr_sigma_check #(
      .WEIGHT_SUM_W(WEIGHT_SUM_W)
  ) u_class_sigma (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (sums_ready),
      .sigma     (sigma_snapshot[class_checked]),
      .weight_sum(class_sum_after),
      .done      (class_sigma_done),
      .violation (class_violation)
  );

  always_ff @(posedge clk) begin
    if (tenant_sigma_done && class_sigma_done) begin
      sigma_bad <= (tenant_checked && tenant_violation) ||
          (class_checked_applies && class_violation);
    end
  end

  // --------------------------------------------------------------------------
  // Rates
  // --------------------------------------------------------------------------
  logic      rate_done;
  logic      product_bad;
  logic      product_bad_q;
  rate_t     rate;
  inv_rate_t inv_rate;
  logic      pace_bad;
  logic      tenant_rate_pair;
  logic      tenant_rate_fits;
  logic      tenant_rate_bad;
  logic      rate_bad;

  assign rate     = args[ARG_RATE];
  assign inv_rate = args[ARG_INV_RATE];

  nmt_ctl_rate_check u_rate_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (check_start),
      .rate       (rate),
      .inv_rate   (inv_rate),
      .done       (rate_done),
      .product_bad(product_bad)
  );

  always_ff @(posedge clk) begin
    if (rate_done) begin
      product_bad_q <= product_bad;
    end
  end

  assign pace_bad = (inv_rate != '0) && !rate_in_range(inv_rate);
  assign tenant_rate_pair = (rate == '0) == (inv_rate == '0);
  assign tenant_rate_fits = rate_in_range(rate) && rate_in_range(inv_rate) && !product_bad_q;
  assign tenant_rate_bad = !tenant_rate_pair || ((rate != '0) && !tenant_rate_fits);
  assign rate_bad = (traits.pace_rate && pace_bad) || (traits.tenant_rate && tenant_rate_bad);

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  logic        own_move;
  logic        flow_bad;
  logic        tenant_bad;
  logic        class_bad;
  logic        weight_bad;
  cmd_status_e status;
  cmd_status_e status_q;

  // A move to the flow's own tenant brings no flow, so a full tenant passes.
  assign own_move = (opcode == CMD_MOVE_FLOW) && flow_live && same_tenant;
  assign flow_bad = traits.flow && ({1'b0, ids.flow} >= (FLOW_ID_W + 1)'(NUM_FLOWS));
  assign tenant_bad = traits.tenant && (({1'b0, ids.tenant} >= (TENANT_ID_W + 1)'(NUM_TENANTS)) ||
      (traits.configured && !tenant_state.configured) ||
      (traits.capacity && !own_move && (tenant_state.flow_count == FLOW_COUNT_W'(FLOW_LIMIT))));
  assign class_bad = traits.class_arg && (ids.cls > CLASS_MAX);
  assign weight_bad = traits.weight &&
      ((args[ARG_INV_WEIGHT] == '0) || (args[ARG_INV_WEIGHT] > INV_WEIGHT_MAX));

  always_comb begin
    if (!traits.defined) begin
      status = CMD_ERR_OPCODE;
    end else if (flow_bad) begin
      status = CMD_ERR_FLOW_ID;
    end else if (tenant_bad) begin
      status = CMD_ERR_TENANT_ID;
    end else if (class_bad) begin
      status = CMD_ERR_CLASS;
    end else if (weight_bad) begin
      status = CMD_ERR_WEIGHT;
    end else if (sigma_bad) begin
      status = CMD_ERR_SIGMA;
    end else if (rate_bad) begin
      status = CMD_ERR_RATE;
    end else if (traits.flow_free && flow_state.added) begin
      status = CMD_ERR_NOT_IDLE;
    end else if (traits.flow_added && !flow_state.added) begin
      status = CMD_ERR_IDLE;
    end else if (traits.flow_added && flow_state.removal_pending) begin
      status = CMD_ERR_NOT_READY;
    end else if (!traits.built) begin
      // Commands whose effect is not built refuse loudly after their checks.
      status = CMD_ERR_OPCODE;
    end else begin
      status = CMD_OK;
    end
  end

  always_ff @(posedge clk) begin
    if (age == AGE_W'(AGE_STATUS)) begin
      status_q <= status;
    end
  end

  // --------------------------------------------------------------------------
  // Effect
  // --------------------------------------------------------------------------
  logic        applies;
  logic        applied;
  logic        updated;
  logic        flush_done;
  logic        remove_noted;
  cmd_status_e status_final;

  assign status_final = fast ? (traits.defined ? CMD_OK : CMD_ERR_OPCODE) : status_q;
  assign applies = (status_final == CMD_OK) && traits.built && (opcode != CMD_NOP) && !own_move;
  assign attempt = effect_cycle && !stale;
  assign applied = ctl.apply_valid && !ctl.apply_hold;

  // A flush takes effect at E and posts its result, with the time of E, once
  // the scheduler has walked the tenant's flows. A remove does the same once
  // the scheduler has reported the flow free or pending, because only the
  // scheduler knows whether it was in service or waiting at E, and the next
  // command must read that outcome.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_wait_q  <= 1'b0;
      remove_wait_q <= 1'b0;
    end else begin
      if (applied && (opcode == CMD_FLUSH_TENANT)) begin
        flush_wait_q <= 1'b1;
      end else if (flush_done) begin
        flush_wait_q <= 1'b0;
      end
      if (applied && (opcode == CMD_REMOVE_FLOW)) begin
        remove_wait_q <= 1'b1;
      end else if (remove_noted) begin
        remove_wait_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (applied) begin
      effect_time_q <= csr.time_now[TIME_FRAC_W+:32];
    end
  end

  assign flush_done   = flush_wait_q && !ctl.flush_busy;
  assign remove_noted = remove_wait_q && note_take && (ctl.note_flow == ids.flow);

  always_comb begin
    if (applies && (opcode == CMD_FLUSH_TENANT)) begin
      complete = flush_done;
    end else if (applies && (opcode == CMD_REMOVE_FLOW)) begin
      complete = remove_noted;
    end else begin
      complete = attempt && !(applies && ctl.apply_hold);
    end
  end

  assign ctl.apply_valid = attempt && applies && !flush_wait_q && !remove_wait_q;

  // Warning one cycle ahead of every cycle in which apply_valid can rise,
  // so that no decision is issued in an effect cycle before its command is
  // queued. It is raised before the checks are known.
  assign ctl.apply_soon = !fast && !flush_wait_q && !remove_wait_q && (age >= AGE_W'(AGE_STATUS));

  assign ctl.apply_op = opcode;
  assign ctl.apply_flow = ids.flow;
  assign ctl.apply_tenant = (names_flow(
      opcode
  ) || (opcode == CMD_MOVE_FLOW)) ? flow_state.tenant : ids.tenant;
  assign ctl.apply_tenant_new = ids.tenant;
  assign ctl.apply_class = ids.cls[CLASS_ID_W-1:0];
  assign ctl.apply_inv_weight = args[ARG_INV_WEIGHT];
  assign ctl.apply_sigma = args[ARG_SIGMA];
  assign ctl.apply_rate = rate;
  assign ctl.apply_inv_rate = inv_rate;
  assign ctl.apply_burst = args[ARG_BURST][BURST_W-1:0];
  assign ctl.apply_pace_inv_rate = inv_rate;

  // Shadow updates
  // Every command but a flush updates the shadows at E. A removed flow is
  // written as pending and rewritten by the scheduler's note before the
  // remove completes.
  assign updated = (opcode == CMD_FLUSH_TENANT) ? flush_done : applied;
  assign effect_flow = updated &&
      ((opcode == CMD_ADD_FLOW) || (opcode == CMD_REMOVE_FLOW) ||
       (opcode == CMD_SET_FLOW_WEIGHT) || (opcode == CMD_MOVE_FLOW));
  assign effect_tenant = updated && (opcode != CMD_SET_FLOW_RATE) &&
      (opcode != CMD_SET_TENANT_RATE);
  assign effect_class = updated &&
      ((opcode == CMD_CFG_TENANT) || (opcode == CMD_SET_TENANT_WEIGHT));

  always_comb begin
    flow_new = flow_state;
    unique case (opcode)
      CMD_ADD_FLOW: begin
        flow_new        = '0;
        flow_new.added  = 1'b1;
        flow_new.tenant = ids.tenant;
        flow_new.weight = recip_weight;
      end
      CMD_REMOVE_FLOW: flow_new.removal_pending = 1'b1;
      CMD_MOVE_FLOW:   flow_new.tenant = ids.tenant;
      default:         flow_new.weight = recip_weight;
    endcase

    tenant_new = tenant_state;
    unique case (opcode)
      CMD_CFG_TENANT: begin
        tenant_new.configured = 1'b1;
        tenant_new.cls        = ids.cls[CLASS_ID_W-1:0];
        tenant_new.weight     = recip_weight;
        tenant_new.sigma      = args[ARG_SIGMA];
      end
      CMD_ADD_FLOW: begin
        tenant_new.flow_count = tenant_state.flow_count + FLOW_COUNT_W'(1);
        tenant_new.flow_sum   = tenant_sum_after;
      end
      CMD_REMOVE_FLOW: begin
        tenant_new.flow_count = tenant_state.flow_count - FLOW_COUNT_W'(1);
        tenant_new.flow_sum   = tenant_sum_after;
      end
      CMD_MOVE_FLOW: begin
        tenant_new.flow_count = tenant_state.flow_count + FLOW_COUNT_W'(1);
        tenant_new.flow_sum   = tenant_sum_after;
      end
      CMD_SET_TENANT_WEIGHT: tenant_new.weight = recip_weight;
      CMD_FLUSH_TENANT: begin
        tenant_new.flow_count = '0;
        tenant_new.flow_sum   = '0;
      end
      default:               tenant_new.flow_sum = tenant_sum_after;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      move_tail_q <= 1'b0;
    end else begin
      move_tail_q <= updated && (opcode == CMD_MOVE_FLOW);
    end
  end

  always_ff @(posedge clk) begin
    move_from_q                <= TENANT_ADDR_W'(flow_state.tenant);
    move_from_new_q            <= move_from_state;
    move_from_new_q.flow_count <= move_from_state.flow_count - FLOW_COUNT_W'(1);
    move_from_new_q.flow_sum   <= move_from_state.flow_sum - WEIGHT_SUM_W'(flow_state.weight);
  end

  // A tenant that changes class leaves its weight behind in the old class.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CLASSES; c++) begin
        class_sum[c] <= '0;
      end
    end else if (effect_class) begin
      if ((opcode == CMD_CFG_TENANT) && tenant_state.configured && !same_class) begin
        class_sum[tenant_state.cls] <= old_class_sum;
      end
      class_sum[class_checked] <= class_sum_after;
    end
  end

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  logic        refused;
  logic        result_held;
  cmd_result_t result;

  assign result_held         = flush_wait_q || remove_wait_q;
  assign result.opcode       = opcode;
  assign result.status       = status_final;
  assign refused             = complete && (status_final != CMD_OK);
  assign csr.result_valid    = complete;
  assign csr.result          = result;
  assign csr.result_time     = result_held ? effect_time_q : csr.time_now[TIME_FRAC_W+:32];
  assign csr.command_refused = refused;

  always_comb begin
    error_event                  = '0;
    error_event[ERR_CMD_REFUSED] = refused;
  end

  // --------------------------------------------------------------------------
  // Starvation alarm
  // --------------------------------------------------------------------------
  logic      [       31:0] age_limit_seen   [CLASSES];
  logic      [CLASSES-1:0] age_limit_change;
  logic                    may_leave;
  class_id_t               leave_class;
  logic      [CLASSES-1:0] leave_now;
  logic      [CLASSES-1:0] leave_pending_q;
  logic      [CLASSES-1:0] leave_hold;
  logic      [CLASSES-1:0] alarm_rise;
  logic      [CLASSES-1:0] alarm_q;

  // A command may take the last listed tenant out of its class at E, and the
  // scheduler applies it some cycles later. Until then the class count can
  // hold cycles that the command has ended.
  assign may_leave = (opcode == CMD_REMOVE_FLOW) || (opcode == CMD_MOVE_FLOW) ||
      (opcode == CMD_FLUSH_TENANT) ||
      ((opcode == CMD_CFG_TENANT) && tenant_state.configured && !same_class);
  assign leave_class = (opcode == CMD_MOVE_FLOW) ? move_from_state.cls : tenant_state.cls;
  assign leave_now = (applied && may_leave) ? (CLASSES'(1) << leave_class) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leave_pending_q <= '0;
    end else if (applied) begin
      leave_pending_q <= leave_pending_q | leave_now;
    end else if (!ctl.flush_busy) begin
      leave_pending_q <= '0;
    end
  end

  assign leave_hold = leave_pending_q | leave_now;

  nmt_ctl_age_limits u_age_limits (
      .clk          (clk),
      .rst_n        (rst_n),
      .limit_written(csr.class_age_limit),
      .limit_seen   (age_limit_seen),
      .limit_change (age_limit_change)
  );

  nmt_ctl_alarm u_alarm (
      .clk          (clk),
      .rst_n        (rst_n),
      .class_open   (root.class_open),
      .class_listed (ctl.alarm_listed),
      .dec_valid    (root.dec_valid),
      .dec_class    (root.take_class),
      .listing_valid(ctl.listing_valid),
      .listing_class(ctl.listing_class),
      .listing_lag  (ctl.listing_lag),
      .leave_pending(leave_hold),
      .age_limit    (age_limit_seen),
      .alarm        (alarm_rise)
  );

  // The age compare is too deep to reach a port, so the pulse leaves from a
  // flop. The register file shows it in the cycle it arrives, which keeps
  // ALARM and ERR_STARVATION in the cycle after the rise.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alarm_q <= '0;
    end else begin
      alarm_q <= alarm_rise;
    end
  end

  assign csr.class_alarm = alarm_q;

endmodule
