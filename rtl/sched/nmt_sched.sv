// ============================================================================
// nmt_sched.sv : decisions, refills and command effects in logical order
// ============================================================================
module nmt_sched
  import nmt_pkg::*;
  import nmt_flowtab_pkg::flow_status_t;
  import nmt_flowtab_pkg::flow_tags_t;
  import nmt_flowtab_pkg::PHASE_0;
  import nmt_flowtab_pkg::PHASE_1;
  import nmt_flowtab_pkg::LINK_ADD;
  import nmt_flowtab_pkg::link_op_e;
  import nmt_vtime_pkg::*;
  import nmt_shaper_pkg::*;
  import nmt_sched_pkg::*;
  import nmt_release_pkg::release_kind_e;
  import nmt_release_pkg::REL_FLOW;
  import nmt_release_pkg::REL_TENANT;
  import nmt_release_pkg::FRONT_HISTORY;
#(
    // Event jobs arrive with their flow already checked, so the flow count
    // is unused here.
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_FLOWS     = FLOWS,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned NUM_TENANTS   = TENANTS,
    parameter int unsigned OUTCOME_DEPTH = 128,
    parameter int unsigned COMMAND_DEPTH = 4,
    parameter int unsigned PENDING       = 16
) (
    input logic clk,
    input logic rst_n,

    nmt_evt_if.sched            evq,
    nmt_root_if.sched           root,
    nmt_ctl_if.sched            ctl,
    nmt_csr_if.monitor          regs,
    nmt_flowtab_evt_if.client   ft_evt,
    nmt_flowtab_sched_if.client ft_sched,
    nmt_flowtab_cmd_if.client   ft_cmd,
    nmt_vtime_if.client         vt,
    nmt_shaper_if.client        sh,
    nmt_olist_if.client         flows,
    nmt_olist_if.client         tenants,
    nmt_release_if.client       rel,

    // Walk end of every unit behind the scheduler
    output logic init_done,

    // Counter pulses
    output logic      grant,
    output class_id_t grant_class,
    output len_t      grant_len,
    output logic      decision_held,
    output logic      pending_full_slot,
    output logic      command_slot,

    // Room for one more time increment change
    output logic time_inc_room
);

  localparam int unsigned TENANT_ADDR_W = $clog2(NUM_TENANTS);
  localparam int unsigned OUTCOME_W = $bits(outcome_t);
  localparam int unsigned COMMAND_W = $bits(queued_command_t);
  localparam int unsigned LEVEL_W = $clog2(OUTCOME_DEPTH + 1);
  localparam int unsigned CLASS_COUNT_W = TENANT_ID_W + 1;

  typedef logic [TENANT_ADDR_W-1:0] tenant_addr_t;
  typedef logic [CLASS_COUNT_W-1:0] class_count_t;

  seq_state_e   state_q;
  job_kind_e    job_kind_q;

  // --------------------------------------------------------------------------
  // Cycle count and walk
  // --------------------------------------------------------------------------
  cycle_t       now_q;
  logic         walking_q;
  tenant_addr_t walk_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q       <= '0;
      walking_q   <= 1'b1;
      walk_addr_q <= '0;
    end else begin
      now_q <= now_q + cycle_t'(1);
      if (walking_q) begin
        walk_addr_q <= walk_addr_q + tenant_addr_t'(1);
        if (walk_addr_q == tenant_addr_t'(NUM_TENANTS - 1)) begin
          walking_q <= 1'b0;
        end
      end
    end
  end

  assign evq.now = now_q;

  assign init_done = rst_n && !walking_q && flows.init_done && tenants.init_done &&
      ft_evt.init_done && vt.init_done && sh.init_done && rel.init_done;
  assign ctl.sched_init_done = init_done;

  // --------------------------------------------------------------------------
  // Class sigma at its visibility cycle
  // --------------------------------------------------------------------------
  sigma_t class_sigma_seen[CLASSES];

  nmt_sched_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .class_sigma     (regs.class_sigma),
      .class_sigma_seen(class_sigma_seen)
  );

  // --------------------------------------------------------------------------
  // Tenant table
  // --------------------------------------------------------------------------
  // One record per tenant, read and written by the sequencer only. Head
  // lengths are also kept in flops, because a decision's length must reach
  // the root within its charge deadline.
  logic         table_rd_en;
  tenant_addr_t table_rd_addr;
  tenant_rec_t  table_rd_data;
  logic         table_wr_en;
  tenant_addr_t table_wr_addr;
  tenant_rec_t  table_wr_data;
  tenant_rec_t  record_q;
  tenant_id_t   tenant_q;
  len_t         head_len_q    [NUM_TENANTS];

  nmt_ram_1r1w #(
      .WIDTH(TENANT_REC_W),
      .DEPTH(NUM_TENANTS)
  ) u_table (
      .clk    (clk),
      .rd_en  (table_rd_en),
      .rd_addr(table_rd_addr),
      .rd_data(table_rd_data),
      .wr_en  (table_wr_en),
      .wr_addr(table_wr_addr),
      .wr_data(table_wr_data)
  );

  // The sequencer reads and writes first, and the event lane takes the port
  // in cycles that the sequencer leaves free.
  logic         seq_table_rd_en;
  tenant_addr_t seq_table_rd_addr;
  logic         seq_table_wr_en;
  logic         lane_table_rd_valid;
  logic         lane_table_rd_ready;
  logic         lane_table_wr_valid;
  logic         lane_table_wr_ready;
  tenant_rec_t  lane_record;
  tenant_id_t   lane_tenant;

  assign seq_table_wr_en = init_done && (state_q == SQ_WRITE_BACK);
  assign lane_table_rd_ready = init_done && !seq_table_rd_en;
  assign lane_table_wr_ready = init_done && !walking_q && !seq_table_wr_en;

  assign table_rd_en = seq_table_rd_en || (lane_table_rd_valid && lane_table_rd_ready);
  assign table_rd_addr = seq_table_rd_en ? seq_table_rd_addr : tenant_addr_t'(lane_tenant);
  assign table_wr_en = walking_q || seq_table_wr_en || (lane_table_wr_valid && lane_table_wr_ready);
  assign table_wr_addr = walking_q ? walk_addr_q :
      (seq_table_wr_en ? tenant_addr_t'(tenant_q) : tenant_addr_t'(lane_tenant));
  assign table_wr_data = walking_q ? '0 : (seq_table_wr_en ? record_q : lane_record);

  // --------------------------------------------------------------------------
  // Refill outcomes
  // --------------------------------------------------------------------------
  logic                     outcome_push;
  outcome_t                 outcome_in;
  logic                     outcome_in_ready;
  logic                     outcome_valid;
  logic                     outcome_pop;
  logic     [OUTCOME_W-1:0] outcome_out;
  outcome_t                 outcome_head;
  logic     [  LEVEL_W-1:0] outcome_level;
  logic                     outcome_full;
  logic                     outcome_empty;

  nmt_fifo_flop #(
      .WIDTH(OUTCOME_W),
      .DEPTH(OUTCOME_DEPTH)
  ) u_outcomes (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (outcome_push),
      .in_ready (outcome_in_ready),
      .in_data  (outcome_in),
      .out_valid(outcome_valid),
      .out_ready(outcome_pop),
      .out_data (outcome_out),
      .level    (outcome_level),
      .full     (outcome_full),
      .empty    (outcome_empty)
  );

  assign outcome_head = outcome_t'(outcome_out);

  // --------------------------------------------------------------------------
  // Command effects
  // --------------------------------------------------------------------------
  // An effect is taken in its effect cycle and applied in logical order, so
  // the sequencer never holds a command back while it has room.
  logic                                          command_in_ready;
  queued_command_t                               command_in;
  logic                                          command_valid;
  logic                                          command_pop;
  logic            [              COMMAND_W-1:0] command_out;
  queued_command_t                               command_head;
  logic            [$clog2(COMMAND_DEPTH+1)-1:0] command_level;
  logic                                          command_full;
  logic                                          command_empty;

  always_comb begin
    command_in.op            = ctl.apply_op;
    command_in.flow          = ctl.apply_flow;
    command_in.tenant        = ctl.apply_tenant;
    command_in.tenant_new    = ctl.apply_tenant_new;
    command_in.cls           = ctl.apply_class;
    command_in.inv_weight    = ctl.apply_inv_weight;
    command_in.sigma         = ctl.apply_sigma;
    command_in.rate          = ctl.apply_rate;
    command_in.inv_rate      = ctl.apply_inv_rate;
    command_in.burst         = ctl.apply_burst;
    command_in.pace_inv_rate = ctl.apply_pace_inv_rate;
    command_in.due           = now_q;
    command_in.now           = regs.time_now;
  end

  assign ctl.apply_hold = !init_done || !command_in_ready;

  nmt_fifo_flop #(
      .WIDTH(COMMAND_W),
      .DEPTH(COMMAND_DEPTH)
  ) u_commands (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ctl.apply_valid && !ctl.apply_hold),
      .in_ready (command_in_ready),
      .in_data  (command_in),
      .out_valid(command_valid),
      .out_ready(command_pop),
      .out_data (command_out),
      .level    (command_level),
      .full     (command_full),
      .empty    (command_empty)
  );

  assign command_head = queued_command_t'(command_out);

  // A command reaches the queue output only in the cycle after its effect
  // cycle, so the warning of the cycle before holds the decision of E.
  logic command_arriving_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_arriving_q <= 1'b0;
    end else begin
      command_arriving_q <= ctl.apply_soon;
    end
  end

  // A moved flow to be placed in its new tenant as the command ends
  logic cmd_place;

  // --------------------------------------------------------------------------
  // Tenant list requests in flight
  // --------------------------------------------------------------------------
  // Pushes are not waited for, because the engine orders them ahead of every
  // later request. A class DEQ must be taken in its decision cycle, so it is
  // issued only when no tenant list request is in flight.
  localparam int unsigned FLIGHT_W = 4;

  logic [FLIGHT_W-1:0] tenants_flight_q;
  logic                tenants_quiet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tenants_flight_q <= '0;
    end else begin
      tenants_flight_q <= tenants_flight_q + FLIGHT_W'(tenants.dec_valid && tenants.dec_ready) -
          FLIGHT_W'(tenants.rsp_valid);
    end
  end

  assign tenants_quiet = tenants_flight_q == '0;

  // --------------------------------------------------------------------------
  // Class pending set
  // --------------------------------------------------------------------------
  // A listed tenant waits in the set until a decision of its class carries
  // it in its PUSH_DEQ or a plain PUSH drains it into the class list.
  localparam int unsigned PENDING_LEVEL_W = $clog2(PENDING + 1);

  typedef logic [PENDING_LEVEL_W-1:0] pending_level_t;

  logic         listing_room;
  logic         pending_ready;
  logic         pending_empty;
  logic         decision_carry;
  olist_entry_t decision_entry;
  logic         drain_request;
  logic         drain_hold_q;
  olist_entry_t drain_entry_q;
  class_id_t    drain_class_q;
  logic         drain_push_ready;
  logic         listed_last_q;
  logic         tie_push;
  logic         tie_drain;
  logic         tie_hold_q;
  logic         key_settled;

  // --------------------------------------------------------------------------
  // Refills in flight
  // --------------------------------------------------------------------------
  // A refill runs beside later jobs. A job on a tenant whose refill is in
  // flight waits for the refill's record change, and nothing visible at or
  // after a refill's outcome cycle is applied before that outcome is queued.
  localparam int unsigned PROBE_COMMAND = 0;
  localparam int unsigned PROBE_OUTCOME = 1;
  localparam int unsigned PROBE_EVENT = 2;
  localparam int unsigned PROBE_RELEASE = 3;
  localparam int unsigned PROBE_MOVE = 4;
  localparam int unsigned PROBES = 5;

  logic            take_decision;
  logic            refill_post;
  refill_request_t refill_request;
  logic            refill_room;
  tenant_id_t      probe_tenant       [PROBES];
  logic            probe_busy         [PROBES];
  logic            refill_late;
  cycle_t          refill_late_due;
  logic            result_valid;
  refill_result_t  result;
  logic            result_done;
  refill_result_t  result_q;
  logic            result_job_q;
  logic            refill_vt_valid;
  logic            refill_vt_ready;
  vtime_op_e       refill_vt_op;
  tenant_id_t      refill_vt_parent;
  len_t            refill_vt_len;
  sigma_t          refill_vt_sigma;
  key_t            refill_vt_key;
  logic            refill_vt_wait;
  logic            refill_list_valid;
  logic            refill_list_ready;
  tenant_id_t      refill_list_parent;
  key_t            refill_list_key;
  logic            refill_bound_valid;
  olist_entry_t    refill_bound;
  logic            refill_rd_valid;
  logic            refill_rd_ready;
  flow_id_t        refill_rd_flow;
  logic            refill_wr_valid;
  logic            refill_wr_ready;
  flow_id_t        refill_wr_flow;
  flow_status_t    refill_wr_status;
  logic            refill_deferral;
  tenant_id_t      refill_tenant;
  logic            refill_port_wait;
  logic            seq_vt_valid;
  logic            lane_hold_valid;
  logic            lane_hold_ready;
  logic            lane_hold_fill;
  logic            lane_hold_void;
  refill_request_t lane_hold_request;
  logic            lane_tag_pending;
  logic            lane_push_pending;

  assign probe_tenant[PROBE_COMMAND] = command_head.tenant;
  assign probe_tenant[PROBE_OUTCOME] = outcome_head.tenant;
  assign probe_tenant[PROBE_EVENT]   = lane_tenant;
  assign probe_tenant[PROBE_RELEASE] = tenant_id_t'(rel.rel_id);
  assign probe_tenant[PROBE_MOVE]    = command_head.tenant_new;

  nmt_sched_refill #(
      .DEPTH (REFILL_DEPTH),
      .PROBES(PROBES)
  ) u_refill (
      .clk                (clk),
      .rst_n              (rst_n),
      .now                (now_q),
      .reserve_valid      (take_decision),
      .reserve_start      (now_q),
      .post_valid         (refill_post),
      .post_fill          (state_q == SQ_DC_TENANT),
      .post               (refill_request),
      .post_room          (refill_room),
      .hold_valid         (init_done && lane_hold_valid),
      .hold               (lane_hold_request),
      .hold_ready         (lane_hold_ready),
      .hold_fill          (init_done && lane_hold_fill),
      .hold_void          (lane_hold_void),
      .lane_tenant        (lane_tenant),
      .lane_tag_pending   (lane_tag_pending),
      .lane_push_pending  (lane_push_pending),
      .bucket_valid       (sh.rsp_valid && (sh.rsp_ctx == CTX_W'(CTX_GRANT))),
      .bucket_wait        (sh.rsp_wait),
      .bucket_release     (grant_release_t'(sh.rsp_release)),
      .probe_tenant       (probe_tenant),
      .probe_busy         (probe_busy),
      .late               (refill_late),
      .late_due           (refill_late_due),
      .result_valid       (result_valid),
      .result             (result),
      .result_done        (result_done),
      .vt_req_valid       (refill_vt_valid),
      .vt_req_ready       (refill_vt_ready),
      .vt_req_op          (refill_vt_op),
      .vt_req_parent      (refill_vt_parent),
      .vt_req_len         (refill_vt_len),
      .vt_req_sigma       (refill_vt_sigma),
      .vt_req_key         (refill_vt_key),
      .vt_req_wait        (refill_vt_wait),
      .vt_rsp_valid       (vt.rsp_valid && (vt.rsp_ctx == CTX_W'(CTX_REFILL))),
      .vt_rsp_start_key   (vt.rsp_start_key),
      .list_req_valid     (refill_list_valid),
      .list_req_ready     (refill_list_ready),
      .list_req_parent    (refill_list_parent),
      .list_req_key       (refill_list_key),
      .list_bound_valid   (refill_bound_valid),
      .list_bound         (refill_bound),
      .list_rsp_valid     (flows.rsp_valid && (flows.rsp_op == OL_DEQ) && (flows.rsp_tag == '0)),
      .list_rsp_status    (flows.rsp_status),
      .list_rsp_id        (flows.rsp_entry.id),
      .list_rsp_key       (flows.rsp_key),
      .list_rsp_bound     (flows.rsp_bound),
      .flow_rd_valid      (refill_rd_valid),
      .flow_rd_ready      (refill_rd_ready),
      .flow_rd_flow       (refill_rd_flow),
      .flow_rsp_valid     (ft_sched.refill_rsp_valid),
      .flow_rsp_status    (ft_sched.refill_rsp_status),
      .flow_rsp_len       (ft_sched.refill_rsp_len),
      .flow_rsp_finish    (ft_evt.rekey_rsp_tags.finish),
      .flow_rsp_inv_weight(ft_evt.rekey_rsp_tags.inv_weight),
      .flow_wr_valid      (refill_wr_valid),
      .flow_wr_ready      (refill_wr_ready),
      .flow_wr_flow       (refill_wr_flow),
      .flow_wr_status     (refill_wr_status),
      .deferral_taken     (refill_deferral),
      .tenant             (refill_tenant),
      .port_wait          (refill_port_wait)
  );

  // --------------------------------------------------------------------------
  // Job choice
  // --------------------------------------------------------------------------
  // Inputs are applied in visibility order and, within one cycle, command,
  // refill outcomes, event, decision. A decision is issued only when nothing
  // visible at or before its cycle is still waiting. Refill results are
  // written first, because later jobs on their tenants wait for them.
  logic   command_due;
  logic   event_due;
  logic   outcome_due;
  logic   caught_up;
  logic   command_before_outcome;
  logic   command_before_event;
  logic   command_first;
  logic   outcome_first;
  logic   pick_command;
  logic   pick_outcome;
  logic   pick_event;
  logic   pick_release;
  logic   release_blocked;
  logic   command_blocked;
  logic   outcome_blocked;
  logic   event_blocked;
  logic   job_open;
  logic   take_result;
  logic   take_command;
  logic   take_outcome;
  logic   take_event;
  logic   interlock_wait;
  logic   lane_wait;
  logic   decision_wait;
  logic   idle;

  // Releases come after the command and the refill outcomes of their cycle
  // and before its event. No input is applied, and no decision issued,
  // while a release visible at or before its cycle may still be unknown:
  // the bound is the next queued release or the release list's horizon.
  logic   release_due;
  logic   release_first;
  logic   event_first;
  logic   take_release;
  logic   take_release_seq;
  logic   take_release_lane;
  cycle_t release_bound;

  assign release_bound = rel.rel_valid ? rel.rel_cycle : rel.horizon;
  assign release_due   = rel.rel_valid && cycle_le(rel.rel_cycle, now_q);

  // Class key lag
  // A decision reads the class virtual time D_V charges back, which is exact
  // only once the previous decision's class charge has landed in the tag
  // unit, so a decision waits out the charge latency.
  localparam int unsigned CHARGE_WAIT_W = $clog2(VT_LATENCY + 1);

  logic [CHARGE_WAIT_W-1:0] charge_wait_q;
  logic                     class_charge;

  assign class_charge = seq_vt_valid && (state_q == SQ_DC_GRANT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      charge_wait_q <= '0;
    end else if (class_charge) begin
      charge_wait_q <= CHARGE_WAIT_W'(VT_LATENCY);
    end else if (charge_wait_q != '0) begin
      charge_wait_q <= charge_wait_q - CHARGE_WAIT_W'(1);
    end
  end

  // Decision in flight
  // After a decision is issued the sequencer goes on with later jobs while
  // the class request is answered, except jobs that could touch the chosen
  // tenant or the class virtual time of the decision: commands, outcomes of
  // the class, and events for a tenant of the class that is listed or
  // inactive. The answer is completed as a job of its own.
  logic       dc_pending_q;
  class_id_t  class_q;
  logic       tenants_done;
  logic       dc_answered_q;
  tenant_id_t dc_tenant_q;
  cycle_t     dc_time_q;
  time_t      dc_now_q;
  class_id_t  tenant_class_q   [NUM_TENANTS];
  logic       tenant_away_q    [NUM_TENANTS];
  logic       take_continue;
  logic       outcome_in_class;
  logic       release_in_class;
  logic       decision_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dc_pending_q  <= 1'b0;
      dc_answered_q <= 1'b0;
    end else begin
      if (take_decision) begin
        dc_pending_q <= 1'b1;
      end
      if (tenants_done) begin
        dc_answered_q <= 1'b1;
      end
      if (take_continue) begin
        dc_pending_q  <= 1'b0;
        dc_answered_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_decision) begin
      dc_time_q <= now_q;
      dc_now_q  <= regs.time_now;
    end
    if (tenants_done) begin
      dc_tenant_q <= tenant_id_t'(tenants.rsp_entry.id);
    end
  end

  // Class and refill phase of every tenant, written with the tenant table
  always_ff @(posedge clk) begin
    if (table_wr_en) begin
      tenant_class_q[table_wr_addr] <= table_wr_data.cls;
      tenant_away_q[table_wr_addr]  <= (table_wr_data.phase == TENANT_REFILLING) ||
          (table_wr_data.phase == TENANT_DEFERRED) || (table_wr_data.phase == TENANT_WAITING);
    end
  end

  assign outcome_in_class = dc_pending_q &&
      (tenant_class_q[tenant_addr_t'(outcome_head.tenant)] == class_q);
  assign release_in_class = dc_pending_q && (rel.rel_kind == REL_TENANT) &&
      (tenant_class_q[tenant_addr_t'(rel.rel_id)] == class_q);

  // The class charge of a decision leaves in SQ_DC_GRANT, so an event job
  // that tags against the class virtual time waits until then.
  assign decision_busy = dc_pending_q || (state_q == SQ_DC_RESULT) ||
      (state_q == SQ_DC_TENANT) || (state_q == SQ_DC_GRANT);

  // --------------------------------------------------------------------------
  // Event lane interlocks
  // --------------------------------------------------------------------------
  // Jobs of the lane and the sequencer on one tenant never overlap. A lane
  // job is heavy until its tenant is known, and stays heavy when it may list
  // a tenant or push into the release list. While it is heavy the sequencer
  // starts no input job and no decision. A decision may choose the tenant of
  // a light job, and its refill then waits for the job (nmt_sched_refill).
  logic      lane_busy;
  logic      lane_settled;
  logic      lane_known;
  logic      lane_pace;
  logic      lane_heavy;
  class_id_t lane_class;
  cycle_t    lane_time;
  logic      lane_hold;
  logic      lane_in_class;
  logic      lane_open;
  logic      lane_order_hold;
  logic      lane_younger_q;
  logic      seq_job_q;
  logic      seq_command;
  logic      lane_light;
  logic      lane_allows_outcome;
  logic      lane_allows_release;
  logic      lane_allows_decision;

  assign seq_command = seq_job_q && (job_kind_q == JOB_COMMAND);

  assign lane_in_class = decision_busy &&
      (tenant_class_q[tenant_addr_t'(lane_tenant)] == class_q) &&
      !tenant_away_q[tenant_addr_t'(lane_tenant)];
  assign lane_hold = probe_busy[PROBE_EVENT] || lane_in_class ||
      (seq_job_q && (tenant_q == lane_tenant));
  assign lane_order_hold = lane_younger_q && seq_job_q;

  // Before its record is read, a lane job whose tenant is away from its
  // class or refilling can only list a flow in that tenant, and a refill
  // that it may start has its entry held already, so it is light unless the
  // flow is paced.
  assign lane_light = lane_known && (lane_settled ? !lane_heavy : (!lane_pace &&
      (tenant_away_q[tenant_addr_t'(lane_tenant)] || probe_busy[PROBE_EVENT])));

  assign lane_allows_outcome = !lane_busy || (lane_light && (lane_tenant != outcome_head.tenant));
  assign lane_allows_release = !lane_busy ||
      (lane_light && (lane_tenant != tenant_id_t'(rel.rel_id)));
  assign lane_allows_decision = !lane_busy || lane_light;

  // A sequencer job taken while the lane runs is younger, and a lane job
  // taken while the sequencer runs one waits for it at every ordered push.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_job_q      <= 1'b0;
      lane_younger_q <= 1'b0;
    end else begin
      if (take_command || take_outcome || take_release_seq) begin
        seq_job_q <= 1'b1;
      end else if (state_q == SQ_IDLE) begin
        seq_job_q <= 1'b0;
      end
      if (take_event || take_release_lane || cmd_place) begin
        lane_younger_q <= seq_job_q;
      end else if (!seq_job_q) begin
        lane_younger_q <= 1'b0;
      end
    end
  end

  assign idle = (state_q == SQ_IDLE) && init_done;
  assign event_due = evq.event_valid && cycle_le(evq.event_head.due, now_q);
  assign outcome_due = outcome_valid && cycle_le(outcome_head.due, now_q);
  assign command_due = command_valid && cycle_le(command_head.due, now_q);
  assign caught_up = !event_due && !outcome_due && !command_due && !command_arriving_q &&
      !evq.event_arriving && !release_due && !cycle_le(
      release_bound, now_q
  );

  assign command_before_outcome = !outcome_due || cycle_le(command_head.due, outcome_head.due);
  assign command_before_event = !event_due || cycle_le(command_head.due, evq.event_head.due);
  assign command_first = command_before_outcome && command_before_event &&
      (!release_due || cycle_le(
      command_head.due, rel.rel_cycle
  ));
  assign outcome_first = (!event_due || cycle_le(
      outcome_head.due, evq.event_head.due
  )) && (!command_due || !cycle_le(
      command_head.due, outcome_head.due
  )) && (!release_due || cycle_le(
      outcome_head.due, rel.rel_cycle
  ));
  assign release_first = (!command_due || !cycle_le(
      command_head.due, rel.rel_cycle
  )) && (!outcome_due || !cycle_le(
      outcome_head.due, rel.rel_cycle
  )) && (!event_due || cycle_le(
      rel.rel_cycle, evq.event_head.due
  ));
  assign event_first = (!command_due || !cycle_le(
      command_head.due, evq.event_head.due
  )) && (!outcome_due || !cycle_le(
      outcome_head.due, evq.event_head.due
  )) && (!release_due || !cycle_le(
      rel.rel_cycle, evq.event_head.due
  ));

  assign pick_command = command_due && command_first && cycle_le(command_head.due, release_bound);
  assign pick_outcome = outcome_due && outcome_first && cycle_le(outcome_head.due, release_bound);
  assign pick_release = release_due && release_first;
  assign pick_event = event_due && event_first && !cycle_le(release_bound, evq.event_head.due);

  assign command_blocked = dc_pending_q || probe_busy[PROBE_COMMAND] ||
      ((command_head.op == CMD_MOVE_FLOW) && probe_busy[PROBE_MOVE]) || (refill_late && cycle_le(
      refill_late_due, command_head.due
  ));
  assign outcome_blocked = probe_busy[PROBE_OUTCOME] || outcome_in_class;
  assign release_blocked = release_in_class ||
      ((rel.rel_kind == REL_TENANT) && probe_busy[PROBE_RELEASE]) ||
      (refill_late && cycle_le(
      refill_late_due, rel.rel_cycle
  ));
  assign event_blocked = refill_late && cycle_le(refill_late_due, evq.event_head.due);

  // Every job starts at most one refill, so one free entry at its start is
  // enough. Events and flow releases go to the event lane, which takes them
  // in logical order with the sequencer's jobs.
  assign take_result = idle && result_valid && !(lane_settled && (lane_tenant == result.tenant));
  assign take_continue = idle && !result_valid && dc_answered_q;
  assign job_open = idle && !result_valid && !dc_answered_q && refill_room;
  assign lane_open = init_done && !lane_busy && !seq_command;
  assign take_command = job_open && pick_command && !command_blocked && !lane_busy && pending_empty;
  assign take_outcome = job_open && pick_outcome && !outcome_blocked && lane_allows_outcome;
  assign take_release_seq = job_open && pick_release && (rel.rel_kind == REL_TENANT) &&
      !release_blocked && lane_allows_release;
  assign take_release_lane = lane_open && pick_release && (rel.rel_kind == REL_FLOW) &&
      !release_blocked;
  assign take_release = take_release_seq || take_release_lane;
  assign take_event = lane_open && pick_event && !event_blocked;
  assign take_decision = job_open && !dc_pending_q && caught_up && !refill_late &&
      (charge_wait_q == '0) &&
      root.take_valid &&
      tenants_quiet && evq.grant_room &&
      (outcome_level < LEVEL_W'(OUTCOME_DEPTH - 1 - REFILL_DEPTH)) &&
      lane_allows_decision && pending_ready;

  assign command_pop = take_command;
  assign evq.event_pop = take_event;
  assign outcome_pop = take_outcome;
  assign rel.rel_ready = take_release;

  // Cycles in which the sequencer could start a job but a refill holds it
  logic idle_start;

  assign idle_start = take_result || take_continue || take_command || take_outcome ||
      take_release_seq || take_decision;
  assign interlock_wait = idle && !idle_start &&
      (!refill_room || (pick_command && command_blocked) ||
       (pick_outcome && outcome_blocked) || (pick_event && event_blocked) ||
       (pick_release && release_blocked) ||
       (caught_up && refill_late));
  assign decision_wait = interlock_wait && root.take_valid && evq.grant_room;

  // Cycles in which the sequencer waits for the event lane
  assign lane_wait = idle && !idle_start && !interlock_wait &&
      ((pick_command && lane_busy) || (pick_outcome && !lane_allows_outcome) ||
       (pick_release && (rel.rel_kind == REL_TENANT) && !lane_allows_release) ||
       ((pick_event || (pick_release && (rel.rel_kind == REL_FLOW))) && !lane_open) ||
       (caught_up && !lane_allows_decision && root.take_valid && evq.grant_room));

  // --------------------------------------------------------------------------
  // Job registers
  // --------------------------------------------------------------------------
  cycle_t                     job_time_q;
  time_t                      job_now_q;
  flow_id_t                   flow_q;
  flow_tags_t                 tags_q;
  sigma_t                     class_sigma_q;
  key_t                       class_clamp_q;
  key_t                       vtime_key_q;
  cmd_op_e                    cmd_op_q;
  class_id_t                  cmd_class_q;
  inv_weight_t                cmd_inv_weight_q;
  tenant_id_t                 move_tenant_q;
  sigma_t                     cmd_sigma_q;
  rate_t                      cmd_rate_q;
  inv_rate_t                  cmd_inv_rate_q;
  logic         [BURST_W-1:0] cmd_burst_q;
  inv_rate_t                  cmd_pace_q;
  logic                       request_done_q;
  class_count_t               class_count_q    [CLASSES];

  // Token waits
  time_ns_t                   grant_ceil_q;
  logic                       grant_due_q;
  release_t                   wait_release_q;

  // A tenant keeps its tags when it goes to the release list, and is tagged
  // again at its release.
  tag_t                       listed_finish_q;

  // --------------------------------------------------------------------------
  // Logical cycle and its time base
  // --------------------------------------------------------------------------
  // The release list follows the oldest job still to be applied: the job of
  // the sequencer and of the event lane, the head of every input queue, the
  // oldest late refill outcome and the next release, whatever the sequencer
  // is doing. Each queue is filled in logical order, so its head is its
  // oldest entry. A job that reads the time base of its own cycle takes it
  // from a second read of the history, asked in the cycle the job is taken.
  localparam int unsigned WAIT_JOB = 0;
  localparam int unsigned WAIT_LANE = 1;
  localparam int unsigned WAIT_RELEASE = 2;
  localparam int unsigned WAIT_EVENT = 3;
  localparam int unsigned WAIT_OUTCOME = 4;
  localparam int unsigned WAIT_COMMAND = 5;
  localparam int unsigned WAIT_REFILL = 6;
  localparam int unsigned WAITS = 7;

  cycle_t front_request;
  cycle_t front_cycle;
  time_t  front_time;
  cycle_t job_request;
  time_t  job_time_base;
  logic   time_load_q;
  logic   lane_time_load_q;
  cycle_t waiting_cycle    [  WAITS];
  cycle_t waiting_pair     [WAITS/2];

  // A moved listed or head flow is placed in its new tenant by a flow
  // release job of the lane, taken as its command ends.
  logic   place_load_q;

  function automatic cycle_t older(input cycle_t first, input cycle_t second);
    return cycle_le(first, second) ? first : second;
  endfunction

  // Release list occupancy
  // A release not yet queued comes at the horizon or later, and two cycles
  // or more after the release before it. The list's cycle is held there
  // only while the release list holds an entry, because the list time then
  // gains at most N_REL + 1 cycles per round trip through the release list.
  localparam int unsigned LISTED_W = $bits(entry_id_t) + 1;

  logic   [LISTED_W-1:0] listed_q;
  logic                  released_q;
  cycle_t                release_next_q;
  cycle_t                release_floor;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      listed_q   <= '0;
      released_q <= 1'b0;
    end else begin
      listed_q <= listed_q + LISTED_W'(rel.push_valid && rel.push_ready) -
          LISTED_W'(rel.rel_valid && rel.rel_ready);
      if (rel.rel_valid && rel.rel_ready) begin
        released_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rel.rel_valid && rel.rel_ready) begin
      release_next_q <= rel.rel_cycle + cycle_t'(2);
    end
  end

  assign release_floor = (released_q && cycle_le(
      rel.horizon, release_next_q
  )) ? release_next_q : rel.horizon;

  // Every waiting cycle but a release is at or before now, which stands in
  // for an empty place
  assign waiting_cycle[WAIT_JOB] = seq_job_q ? job_time_q : now_q;
  assign waiting_cycle[WAIT_LANE] = lane_busy ? lane_time : now_q;
  assign waiting_cycle[WAIT_RELEASE] = rel.rel_valid ? rel.rel_cycle :
      ((listed_q != '0) ? release_floor : now_q);
  assign waiting_cycle[WAIT_EVENT] = event_due ? evq.event_head.due : now_q;
  assign waiting_cycle[WAIT_OUTCOME] = outcome_due ? outcome_head.due : now_q;
  assign waiting_cycle[WAIT_COMMAND] = command_due ? command_head.due : now_q;
  assign waiting_cycle[WAIT_REFILL] = refill_late ? refill_late_due : now_q;

  // Oldest of them, as a tree
  assign waiting_pair[0] = older(waiting_cycle[WAIT_JOB], waiting_cycle[WAIT_LANE]);
  assign waiting_pair[1] = older(waiting_cycle[WAIT_RELEASE], waiting_cycle[WAIT_EVENT]);
  assign waiting_pair[2] = older(waiting_cycle[WAIT_OUTCOME], waiting_cycle[WAIT_COMMAND]);
  assign front_request = older(
      older(waiting_pair[0], waiting_pair[1]), older(waiting_pair[2], waiting_cycle[WAIT_REFILL])
  );

  always_comb begin
    job_request = now_q;
    if (take_outcome) begin
      job_request = outcome_head.due;
    end else if (take_release) begin
      job_request = rel.rel_cycle;
    end
  end

  // The release list steps from each of its cycles with the increment that
  // follows that cycle, which this history gives with the cycle.
  logic [TIME_INC_W-1:0] front_inc;

  // The change store matches the one of the release list, so that the changes
  // held here and those ahead of its list time are counted against one limit.
  nmt_sched_release_time #(
      .CHANGES(FRONT_HISTORY)
  ) u_past (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now_q),
      .time_now     (regs.time_now),
      .time_inc     (regs.time_inc),
      .change_room  (time_inc_room),
      .horizon      (rel.horizon),
      .front_request(front_request),
      .front_cycle  (front_cycle),
      .front_time   (front_time),
      .front_inc    (front_inc),
      .job_request  (job_request),
      .job_time     (job_time_base)
  );

  assign rel.front_cycle = front_cycle;
  assign rel.front_time  = front_time;
  assign rel.time_inc    = front_inc;

  // Requests
  // --------------------------------------------------------------------------
  logic phase_0;
  logic phase_1;
  logic vtime_waited;

  assign phase_0 = ft_evt.phase == PHASE_0;
  assign phase_1 = ft_cmd.phase == PHASE_1;
  assign vtime_waited = vt.rsp_valid && (vt.rsp_ctx == CTX_W'(CTX_WAIT));
  assign tenants_done = tenants.rsp_valid &&
      ((tenants.rsp_op == OL_DEQ) || (tenants.rsp_op == OL_PUSH_DEQ));

  // Command effect signals
  logic             cmd_done;
  logic             cmd_leave;
  logic             cmd_record_load;
  tenant_rec_t      cmd_record;
  logic             cmd_head_load;
  logic             cmd_read_valid;
  flow_id_t         cmd_read_flow;
  logic             cmd_write_valid;
  flow_id_t         cmd_write_flow;
  logic             cmd_status_en;
  flow_status_t     cmd_write_status;
  logic             cmd_write_tags_en;
  flow_tags_t       cmd_write_tags;
  logic             cmd_link_valid;
  link_op_e         cmd_link_op;
  flow_id_t         cmd_link_flow;
  logic             cmd_busy;
  logic             cmd_flows_valid;
  olist_op_e        cmd_flows_op;
  olist_entry_t     cmd_flows_entry;
  key_t             cmd_flows_key;
  logic             cmd_tenants_valid;
  olist_op_e        cmd_tenants_op;
  olist_entry_t     cmd_tenants_entry;
  logic             cmd_vt_valid;
  key_t             cmd_vt_key;
  vtime_op_e        cmd_vt_op;
  tenant_id_t       cmd_vt_parent_new;
  tag_t             cmd_vt_tag;
  len_t             cmd_vt_len;
  inv_weight_t      cmd_vt_inv_weight;
  logic             cmd_vt_wait;
  logic             cmd_tenant_en;
  tenant_id_t       cmd_write_tenant;
  tenant_id_t       cmd_link_tenant;
  logic             cmd_join;
  class_id_t        cmd_tenants_parent;
  vtime_level_e     cmd_vt_level;
  tenant_id_t       cmd_vt_parent;

  // Event lane ports
  flow_id_t         lane_flow;
  len_t             lane_len;
  flow_tags_t       lane_tags;
  logic             lane_lookup_valid;
  logic             lane_write_valid;
  flow_status_t     lane_write_status;
  logic             lane_write_len_en;
  logic             lane_rekey_wr_valid;
  logic             lane_vt_valid;
  lane_vt_request_t lane_vt_request;
  logic             lane_vt_ready;
  logic             lane_sh_valid;
  lane_sh_request_t lane_sh_request;
  logic             lane_sh_ready;
  logic             lane_flows_valid;
  olist_entry_t     lane_flows_entry;
  logic             lane_flows_ready;
  logic             lane_tenants_valid;
  olist_entry_t     lane_tenants_entry;
  logic             lane_tenants_ready;
  logic             lane_rel_valid;
  release_kind_e    lane_rel_kind;
  entry_id_t        lane_rel_id;
  release_t         lane_rel_time;
  logic             lane_rel_ready;
  logic             lane_head_valid;
  logic             lane_note_valid;
  event_state_e     lane_state;
  lane_wait_e       lane_wait_reason;
  event_kind_e      lane_kind;
  logic             lane_lookup;

  nmt_sched_requests #(
      .NUM_TENANTS(NUM_TENANTS)
  ) u_requests (
      .init_done          (init_done),
      .vt                 (vt),
      .sh                 (sh),
      .flows              (flows),
      .tenants            (tenants),
      .ft_evt             (ft_evt),
      .ft_sched           (ft_sched),
      .ft_cmd             (ft_cmd),
      .root               (root),
      .evq                (evq),
      .rel                (rel),
      .class_clamp_q      (class_clamp_q),
      .class_q            (class_q),
      .class_sigma_q      (class_sigma_q),
      .cmd_burst_q        (cmd_burst_q),
      .cmd_class_q        (cmd_class_q),
      .cmd_inv_rate_q     (cmd_inv_rate_q),
      .cmd_inv_weight_q   (cmd_inv_weight_q),
      .cmd_op_q           (cmd_op_q),
      .cmd_pace_q         (cmd_pace_q),
      .cmd_rate_q         (cmd_rate_q),
      .dc_now_q           (dc_now_q),
      .flow_q             (flow_q),
      .head_len_q         (head_len_q),
      .job_now_q          (job_now_q),
      .phase_0            (phase_0),
      .phase_1            (phase_1),
      .record_q           (record_q),
      .refill_list_key    (refill_list_key),
      .refill_list_parent (refill_list_parent),
      .refill_bound_valid (refill_bound_valid),
      .refill_bound       (refill_bound),
      .refill_list_valid  (refill_list_valid),
      .refill_rd_flow     (refill_rd_flow),
      .refill_rd_valid    (refill_rd_valid),
      .refill_vt_key      (refill_vt_key),
      .refill_vt_len      (refill_vt_len),
      .refill_vt_op       (refill_vt_op),
      .refill_vt_parent   (refill_vt_parent),
      .refill_vt_sigma    (refill_vt_sigma),
      .refill_vt_valid    (refill_vt_valid),
      .refill_vt_wait     (refill_vt_wait),
      .refill_wr_flow     (refill_wr_flow),
      .refill_wr_status   (refill_wr_status),
      .refill_wr_valid    (refill_wr_valid),
      .request_done_q     (request_done_q),
      .state_q            (state_q),
      .table_rd_data      (table_rd_data),
      .tags_q             (tags_q),
      .take_decision      (take_decision),
      .decision_carry     (decision_carry),
      .decision_entry     (decision_entry),
      .tenant_q           (tenant_q),
      .tenants_done       (tenants_done),
      .vtime_key_q        (vtime_key_q),
      .vtime_waited       (vtime_waited),
      .wait_release_q     (wait_release_q),
      .cmd_read_valid     (cmd_read_valid),
      .cmd_read_flow      (cmd_read_flow),
      .cmd_write_valid    (cmd_write_valid),
      .cmd_write_flow     (cmd_write_flow),
      .cmd_status_en      (cmd_status_en),
      .cmd_write_status   (cmd_write_status),
      .cmd_write_tags_en  (cmd_write_tags_en),
      .cmd_write_tags     (cmd_write_tags),
      .cmd_link_valid     (cmd_link_valid),
      .cmd_link_op        (cmd_link_op),
      .cmd_link_flow      (cmd_link_flow),
      .cmd_flows_valid    (cmd_flows_valid),
      .cmd_flows_op       (cmd_flows_op),
      .cmd_flows_entry    (cmd_flows_entry),
      .cmd_flows_key      (cmd_flows_key),
      .cmd_tenants_valid  (cmd_tenants_valid),
      .cmd_tenants_op     (cmd_tenants_op),
      .cmd_tenants_entry  (cmd_tenants_entry),
      .cmd_vt_valid       (cmd_vt_valid),
      .cmd_vt_key         (cmd_vt_key),
      .cmd_vt_op          (cmd_vt_op),
      .cmd_vt_level       (cmd_vt_level),
      .cmd_vt_parent      (cmd_vt_parent),
      .cmd_tenants_parent (cmd_tenants_parent),
      .cmd_vt_parent_new  (cmd_vt_parent_new),
      .cmd_vt_tag         (cmd_vt_tag),
      .cmd_vt_len         (cmd_vt_len),
      .cmd_vt_inv_weight  (cmd_vt_inv_weight),
      .cmd_vt_wait        (cmd_vt_wait),
      .cmd_tenant_en      (cmd_tenant_en),
      .cmd_write_tenant   (cmd_write_tenant),
      .cmd_link_tenant    (cmd_link_tenant),
      .lane_tenant        (lane_tenant),
      .pending_push_class (drain_class_q),
      .lane_flow          (lane_flow),
      .lane_len           (lane_len),
      .lane_tags          (lane_tags),
      .lane_lookup_valid  (lane_lookup_valid),
      .lane_write_valid   (lane_write_valid),
      .lane_write_status  (lane_write_status),
      .lane_write_len_en  (lane_write_len_en),
      .lane_rekey_wr_valid(lane_rekey_wr_valid),
      .lane_vt_valid      (lane_vt_valid),
      .lane_vt_request    (lane_vt_request),
      .lane_vt_ready      (lane_vt_ready),
      .lane_sh_valid      (lane_sh_valid),
      .lane_sh_request    (lane_sh_request),
      .lane_sh_ready      (lane_sh_ready),
      .lane_flows_valid   (lane_flows_valid),
      .lane_flows_entry   (lane_flows_entry),
      .lane_flows_ready   (lane_flows_ready),
      .pending_push_valid (drain_hold_q),
      .pending_push_entry (drain_entry_q),
      .pending_push_ready (drain_push_ready),
      .lane_rel_valid     (lane_rel_valid),
      .lane_rel_kind      (lane_rel_kind),
      .lane_rel_id        (lane_rel_id),
      .lane_rel_time      (lane_rel_time),
      .lane_rel_ready     (lane_rel_ready),
      .table_rd_en        (seq_table_rd_en),
      .table_rd_addr      (seq_table_rd_addr),
      .seq_vt_valid       (seq_vt_valid),
      .refill_vt_ready    (refill_vt_ready),
      .refill_list_ready  (refill_list_ready),
      .refill_rd_ready    (refill_rd_ready),
      .refill_wr_ready    (refill_wr_ready)
  );

  // --------------------------------------------------------------------------
  // Event lane
  // --------------------------------------------------------------------------
  nmt_sched_events u_events (
      .clk              (clk),
      .rst_n            (rst_n),
      .phase_0          (phase_0),
      .take_event       (take_event),
      .event_job        (evq.event_head),
      .take_release     (take_release_lane || cmd_place),
      .release_flow     (cmd_place ? flow_q : flow_id_t'(rel.rel_id)),
      .release_cycle    (cmd_place ? job_time_q : rel.rel_cycle),
      .time_load        (lane_time_load_q || place_load_q),
      .time_loaded      (place_load_q ? job_now_q : job_time_base),
      .lookup_rsp_valid (ft_evt.lookup_rsp_valid),
      .lookup_rsp_status(ft_evt.lookup_rsp_status),
      .lookup_rsp_tenant(ft_evt.lookup_rsp_tenant),
      .lookup_rsp_len   (ft_evt.lookup_rsp_len),
      .rekey_rsp_tags   (ft_evt.rekey_rsp_tags),
      .table_rd_valid   (lane_table_rd_valid),
      .table_rd_ready   (lane_table_rd_ready),
      .table_rd_data    (table_rd_data),
      .table_wr_valid   (lane_table_wr_valid),
      .table_wr_ready   (lane_table_wr_ready),
      .record           (lane_record),
      .tenant_hold      (lane_hold),
      .order_hold       (lane_order_hold),
      .vt_valid         (lane_vt_valid),
      .vt_ready         (lane_vt_ready),
      .vt_request       (lane_vt_request),
      .vt_rsp_valid     (vt.rsp_valid && (vt.rsp_ctx == CTX_W'(CTX_EVENT))),
      .vt_rsp_start     (vt.rsp_start),
      .vt_rsp_finish    (vt.rsp_finish),
      .vt_rsp_start_key (vt.rsp_start_key),
      .sh_valid         (lane_sh_valid),
      .sh_ready         (lane_sh_ready),
      .sh_request       (lane_sh_request),
      .sh_rsp_valid     (sh.rsp_valid && (sh.rsp_ctx == CTX_W'(CTX_EVENT))),
      .sh_rsp_release   (sh.rsp_release),
      .sh_rsp_due       (sh.rsp_due),
      .sh_rsp_wait      (sh.rsp_wait),
      .ft_lookup_valid  (lane_lookup_valid),
      .ft_write_valid   (lane_write_valid),
      .ft_write_status  (lane_write_status),
      .ft_write_len_en  (lane_write_len_en),
      .ft_rekey_wr_valid(lane_rekey_wr_valid),
      .flow             (lane_flow),
      .len              (lane_len),
      .tags             (lane_tags),
      .flows_valid      (lane_flows_valid),
      .flows_ready      (lane_flows_ready),
      .flows_entry      (lane_flows_entry),
      .tenants_valid    (lane_tenants_valid),
      .tenants_ready    (lane_tenants_ready),
      .tenants_entry    (lane_tenants_entry),
      .rel_valid        (lane_rel_valid),
      .rel_ready        (lane_rel_ready),
      .rel_kind         (lane_rel_kind),
      .rel_id           (lane_rel_id),
      .rel_time         (lane_rel_time),
      .hold_valid       (lane_hold_valid),
      .hold_ready       (lane_hold_ready),
      .hold_fill        (lane_hold_fill),
      .hold_void        (lane_hold_void),
      .head_valid       (lane_head_valid),
      .note_valid       (lane_note_valid),
      .busy             (lane_busy),
      .tenant           (lane_tenant),
      .job_time         (lane_time),
      .known            (lane_known),
      .pace             (lane_pace),
      .tag_pending      (lane_tag_pending),
      .push_pending     (lane_push_pending),
      .settled          (lane_settled),
      .heavy            (lane_heavy),
      .cls              (lane_class),
      .state            (lane_state),
      .wait_reason      (lane_wait_reason),
      .kind             (lane_kind),
      .lookup           (lane_lookup)
  );

  assign outcome_in.tenant = tenant_q;
  assign outcome_in.due = result_q.start + cycle_t'(N_REF);

  // Refill results and the refills that jobs start
  // A decision starts its refill as soon as the record of the chosen tenant
  // is read, so that the V_t charge goes ahead of the grant.
  assign outcome_push = init_done && (state_q == SQ_WRITE_BACK) && result_job_q &&
      !result_q.deferred;
  assign result_done = init_done && (state_q == SQ_WRITE_BACK) && result_job_q;

  always_comb begin
    refill_post                    = 1'b0;
    refill_request                 = '0;
    refill_request.tenant          = tenant_q;
    refill_request.start           = (state_q == SQ_DC_TENANT) ? dc_time_q : job_time_q;
    refill_request.decision        = state_q == SQ_DC_TENANT;
    refill_request.head_flow       = table_rd_data.head_flow;
    refill_request.head_len        = table_rd_data.head_len;
    refill_request.head_finish     = table_rd_data.head_finish;
    refill_request.head_inv_weight = table_rd_data.head_inv_weight;
    refill_request.sigma           = table_rd_data.sigma;
    unique case (state_q)
      SQ_DC_TENANT: refill_post = 1'b1;
      SQ_OC_CHOOSE:
      refill_post = !table_rd_data.head_valid && (table_rd_data.flow_count != '0) &&
          (job_kind_q != JOB_RELEASE);
      default: ;
    endcase
    if (!init_done) begin
      refill_post = 1'b0;
    end
  end

  // Refill entry held by the event lane
  always_comb begin
    lane_hold_request        = '0;
    lane_hold_request.tenant = lane_tenant;
    lane_hold_request.start  = lane_time;
  end

  // --------------------------------------------------------------------------
  // Command effects on flows and tenants
  // --------------------------------------------------------------------------
  // A flow whose removal is pending leaves its post-grant event or its
  // release as a free flow, through the idle-flow write of the event path.


  nmt_sched_cmd u_cmd (
      .clk              (clk),
      .rst_n            (rst_n),
      .active           (init_done && (state_q == SQ_CMD_RUN)),
      .phase_1          (phase_1),
      .cmd_op           (cmd_op_q),
      .cmd_flow         (flow_q),
      .cmd_tenant       (tenant_q),
      .cmd_inv_weight   (cmd_inv_weight_q),
      .cmd_pace         (cmd_pace_q),
      .move_tenant      (move_tenant_q),
      .cmd_class        (cmd_class_q),
      .tenant_vtime     (tags_q.finish),
      .record           (record_q),
      .read_valid       (cmd_read_valid),
      .read_flow        (cmd_read_flow),
      .read_rsp_valid   (ft_cmd.read_rsp_valid),
      .read_rsp_status  (ft_cmd.read_rsp_status),
      .read_rsp_len     (ft_cmd.read_rsp_len),
      .read_rsp_tags    (ft_cmd.read_rsp_tags),
      .write_valid      (cmd_write_valid),
      .write_flow       (cmd_write_flow),
      .write_status_en  (cmd_status_en),
      .write_status     (cmd_write_status),
      .write_tenant_en  (cmd_tenant_en),
      .write_tenant     (cmd_write_tenant),
      .write_tags_en    (cmd_write_tags_en),
      .write_tags       (cmd_write_tags),
      .link_valid       (cmd_link_valid),
      .link_ready       (ft_cmd.link_ready),
      .link_op          (cmd_link_op),
      .link_flow        (cmd_link_flow),
      .link_tenant      (cmd_link_tenant),
      .link_rsp_valid   (ft_cmd.link_rsp_valid),
      .link_rsp_op      (ft_cmd.link_rsp_op),
      .link_rsp_head    (ft_cmd.link_rsp_head),
      .link_rsp_next    (ft_cmd.link_rsp_next),
      .flows_valid      (cmd_flows_valid),
      .flows_ready      (flows.dec_ready),
      .flows_op         (cmd_flows_op),
      .flows_entry      (cmd_flows_entry),
      .flows_key        (cmd_flows_key),
      .flows_rsp_valid  (flows.rsp_valid),
      .flows_rsp_op     (flows.rsp_op),
      .flows_rsp_tagged (flows.rsp_tag != '0),
      .flows_rsp_status (flows.rsp_status),
      .flows_rsp_id     (flows.rsp_entry.id),
      .flows_rsp_key    (flows.rsp_key),
      .tenants_valid    (cmd_tenants_valid),
      .tenants_ready    (tenants.dec_ready),
      .tenants_op       (cmd_tenants_op),
      .tenants_parent   (cmd_tenants_parent),
      .tenants_entry    (cmd_tenants_entry),
      .tenants_rsp_valid(tenants.rsp_valid),
      .tenants_rsp_op   (tenants.rsp_op),
      .vt_valid         (cmd_vt_valid),
      .vt_ready         (vt.req_ready),
      .vt_op            (cmd_vt_op),
      .vt_level         (cmd_vt_level),
      .vt_parent        (cmd_vt_parent),
      .vt_parent_new    (cmd_vt_parent_new),
      .vt_key           (cmd_vt_key),
      .vt_tag           (cmd_vt_tag),
      .vt_len           (cmd_vt_len),
      .vt_inv_weight    (cmd_vt_inv_weight),
      .vt_wait          (cmd_vt_wait),
      .vt_rsp_valid     (vtime_waited),
      .vt_rsp_start     (vt.rsp_start),
      .vt_rsp_finish    (vt.rsp_finish),
      .busy             (cmd_busy),
      .done             (cmd_done),
      .class_leave      (cmd_leave),
      .class_join       (cmd_join),
      .record_load      (cmd_record_load),
      .record_out       (cmd_record),
      .head_load        (cmd_head_load),
      .place            (cmd_place),
      .event_note_valid (init_done && lane_note_valid),
      .event_note_flow  (lane_flow),
      .note_valid       (ctl.note_valid),
      .note_ready       (ctl.note_ready),
      .note_flow        (ctl.note_flow),
      .note_free        (ctl.note_free)
  );

  // Command effects still in hand, so that a flush result is posted only
  // when every flow it visited is known free or pending
  assign ctl.flush_busy = command_valid || cmd_busy || (state_q == SQ_CMD_READ) ||
      (state_q == SQ_CMD_VTIME) || (state_q == SQ_CMD_FLOW) || (state_q == SQ_CMD_LINK) ||
      (state_q == SQ_CMD_RUN) || ((state_q == SQ_WRITE_BACK) && (job_kind_q == JOB_COMMAND));

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------
  logic      seq_listing;
  logic      lane_listing;
  logic      class_listing;
  class_id_t listing_class;

  assign seq_listing   = (state_q == SQ_ACT_PUSH) && listing_room;
  assign lane_listing  = lane_tenants_valid && lane_tenants_ready;
  assign class_listing = seq_listing || lane_listing;
  assign listing_class = seq_listing ? record_q.cls : lane_class;

  // Class pending set
  // One listing enters the set per cycle, the sequencer's ahead of the
  // lane's, so the set's listing order is the order of the inputs.
  logic                         pending_full;
  pending_level_t               pending_level;
  logic                         drain_found;
  tenant_id_t                   drain_tenant;
  class_id_t                    drain_class;
  key_t                         drain_start;
  key_t                         drain_finish;
  logic           [CLASSES-1:0] best_valid;
  logic           [CLASSES-1:0] best_tied;
  tenant_id_t                   best_tenant   [CLASSES];
  key_t                         best_start    [CLASSES];
  key_t                         best_finish   [CLASSES];
  key_t                         class_key     [CLASSES];
  key_t                         class_key_q   [CLASSES];
  key_t                         class_key_qq  [CLASSES];

  for (genvar index = 0; index < CLASSES; index++) begin : g_class_key
    assign class_key[index] = tag_key(vt.class_vtime[index]);
  end

  assign listing_room = !pending_full;
  assign lane_tenants_ready = init_done && listing_room && (state_q != SQ_ACT_PUSH) &&
      !take_decision;

  nmt_sched_pending #(
      .PENDING(PENDING)
  ) u_pending (
      .clk             (clk),
      .rst_n           (rst_n),
      .outcome_valid   (seq_listing && (job_kind_q == JOB_OUTCOME)),
      .outcome_tenant  (tenant_q),
      .outcome_class   (record_q.cls),
      .outcome_start   (vtime_key_q),
      .outcome_finish  (tag_key(listed_finish_q)),
      .release_valid   (seq_listing && (job_kind_q != JOB_OUTCOME)),
      .release_tenant  (tenant_q),
      .release_class   (record_q.cls),
      .release_start   (vtime_key_q),
      .release_finish  (tag_key(listed_finish_q)),
      .event_valid     (lane_listing),
      .event_tenant    (tenant_id_t'(lane_tenants_entry.id)),
      .event_class     (lane_class),
      .event_start     (lane_tenants_entry.key),
      .event_finish    (lane_tenants_entry.rank),
      .class_key       (class_key),
      .best_valid      (best_valid),
      .best_tenant     (best_tenant),
      .best_start      (best_start),
      .best_finish     (best_finish),
      .best_tied       (best_tied),
      .take_valid      (take_decision && decision_carry),
      .take_class      (root.take_class),
      .drain_valid     (drain_request),
      .drain_any       (1'b1),
      .drain_skip_class(root.take_class),
      .drain_tie       (tie_drain),
      .drain_tie_class (root.take_class),
      .drain_found     (drain_found),
      .drain_tenant    (drain_tenant),
      .drain_class     (drain_class),
      .drain_start     (drain_start),
      .drain_finish    (drain_finish),
      .full            (pending_full),
      .level           (pending_level)
  );

  // A decision carries the best pending tenant of its class. When an older
  // pending tenant of the class has the same rank, the slot goes to a plain
  // PUSH of that tenant instead, because a carried tenant that loses would be
  // placed ahead of it in the class list.
  assign decision_carry = best_valid[root.take_class];
  assign tie_push = root.take_valid && best_tied[root.take_class];
  assign tie_drain = !pending_full && !command_valid;
  assign decision_entry = '{
          id: entry_id_t'(best_tenant[root.take_class]),
          rank: best_finish[root.take_class],
          key: best_start[root.take_class]
      };

  // A listing and a class key count for the set's results two cycles on,
  // and a drained entry is in neither the set nor the list until its push
  // leaves.
  assign key_settled = (class_key[root.take_class] == class_key_q[root.take_class]) &&
      (class_key[root.take_class] == class_key_qq[root.take_class]);
  assign pending_ready = !listed_last_q && !drain_hold_q && key_settled && !tie_push;
  assign pending_empty = (pending_level == '0) && !drain_hold_q;

  // Drains go oldest first for a full set and ahead of a command, and take
  // the tie of the class chosen by the root otherwise.
  assign drain_request = init_done && !drain_hold_q && !take_decision &&
      (pending_level != '0) && (pending_full || command_valid || tie_push);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_hold_q  <= 1'b0;
      tie_hold_q    <= 1'b0;
      listed_last_q <= 1'b0;
    end else begin
      listed_last_q <= class_listing;
      if (drain_found) begin
        drain_hold_q <= 1'b1;
        tie_hold_q   <= tie_drain;
      end else if (drain_push_ready) begin
        drain_hold_q <= 1'b0;
        tie_hold_q   <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    class_key_q  <= class_key;
    class_key_qq <= class_key_q;
  end

  always_ff @(posedge clk) begin
    if (drain_found) begin
      drain_class_q <= drain_class;
      drain_entry_q <= '{id: entry_id_t'(drain_tenant), rank: drain_finish, key: drain_start};
    end
  end

  // Slot counters
  // A decision slot without a decision is counted as held when an input
  // whose visibility cycle has come is still being applied or a tie of the
  // pending set is pushed, and as a command slot while a command is due or
  // in hand. Slots lost to the decision before it are in neither count.
  logic slot_open;
  logic decision_in_hand;

  assign slot_open = init_done && phase_0 && root.take_valid && evq.grant_room && !take_decision;
  assign decision_in_hand = dc_pending_q || (charge_wait_q != '0) ||
      (state_q == SQ_DC_RESULT) || (state_q == SQ_DC_TENANT) || (state_q == SQ_DC_GRANT) ||
      (state_q == SQ_DC_CHARGE);

  assign command_slot = slot_open && !decision_in_hand &&
      (seq_command || command_due || command_arriving_q);
  assign decision_held = slot_open && !decision_in_hand && !seq_command && !command_due &&
      !command_arriving_q &&
      (!caught_up || refill_late || seq_job_q || lane_busy || tie_push || tie_hold_q);

  // The full-set pulse is registered here, off the root's class select, and
  // nmt_csr_counters adds it without an input flop of its own.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_full_slot <= 1'b0;
    end else begin
      pending_full_slot <= init_done && pending_full && drain_found && root.take_valid &&
          evq.grant_room;
    end
  end

  nmt_sched_steps #(
      .CLASS_COUNT_W(CLASS_COUNT_W)
  ) u_steps (
      .clk           (clk),
      .rst_n         (rst_n),
      .listing_ready (listing_room),
      .link_ready    (ft_cmd.link_ready),
      .push_ready    (rel.push_ready),
      .vt_req_ready  (vt.req_ready),
      .class_listing (class_listing),
      .listing_class (listing_class),
      .class_q       (class_q),
      .cmd_op_q      (cmd_op_q),
      .grant_due_q   (grant_due_q),
      .job_kind_q    (job_kind_q),
      .phase_0       (phase_0),
      .phase_1       (phase_1),
      .record_q      (record_q),
      .seq_vt_valid  (seq_vt_valid),
      .table_rd_data (table_rd_data),
      .take_command  (take_command),
      .take_continue (take_continue),
      .take_outcome  (take_outcome),
      .take_release  (take_release_seq),
      .take_result   (take_result),
      .tenants_done  (tenants_done),
      .vtime_waited  (vtime_waited),
      .cmd_done      (cmd_done),
      .cmd_leave     (cmd_leave),
      .cmd_join      (cmd_join),
      .cmd_class_q   (cmd_class_q),
      .state_q       (state_q),
      .request_done_q(request_done_q),
      .result_job_q  (result_job_q),
      .class_count_q (class_count_q)
  );

  // --------------------------------------------------------------------------
  // Job data
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (time_load_q) begin
      job_now_q <= job_time_base;
    end
    if (lane_head_valid) begin
      head_len_q[tenant_addr_t'(lane_tenant)] <= lane_len;
    end
    if (take_command) begin
      tags_q           <= '0;
      job_kind_q       <= JOB_COMMAND;
      job_time_q       <= command_head.due;
      job_now_q        <= command_head.now;
      cmd_op_q         <= command_head.op;
      tenant_q         <= command_head.tenant;
      flow_q           <= command_head.flow;
      cmd_class_q      <= command_head.cls;
      cmd_inv_weight_q <= command_head.inv_weight;
      move_tenant_q    <= command_head.tenant_new;
      cmd_sigma_q      <= command_head.sigma;
      cmd_rate_q       <= command_head.rate;
      cmd_inv_rate_q   <= command_head.inv_rate;
      cmd_burst_q      <= command_head.burst;
      cmd_pace_q       <= command_head.pace_inv_rate;
    end
    if (take_outcome) begin
      job_kind_q <= JOB_OUTCOME;
      job_time_q <= outcome_head.due;
      tenant_q   <= outcome_head.tenant;
    end
    if (take_result) begin
      tenant_q <= result.tenant;
      result_q <= result;
    end
    if (take_release_seq) begin
      job_kind_q <= JOB_RELEASE;
      job_time_q <= rel.rel_cycle;
      tenant_q   <= tenant_id_t'(rel.rel_id);
    end
    if (take_continue) begin
      tenant_q <= dc_tenant_q;
    end
    if (take_decision) begin
      class_q       <= root.take_class;
      class_sigma_q <= class_sigma_seen[root.take_class];
    end

    if (tenants_done) begin
      class_clamp_q <= tenants.rsp_key;
    end

    unique case (state_q)
      SQ_CMD_VTIME: begin
        if (!request_done_q) begin
          record_q <= table_rd_data;
        end
        if (vtime_waited) begin
          tags_q.finish <= vt.rsp_start;
          if (cmd_op_q == CMD_CFG_TENANT) begin
            // A class change keeps the old weight for its rebase, which sets
            // the new one.
            if (!record_q.configured || (record_q.cls == cmd_class_q)) begin
              record_q.inv_weight <= cmd_inv_weight_q;
            end
            record_q.sigma  <= cmd_sigma_q;
            record_q.shaped <= cmd_rate_q != '0;
            if (!record_q.configured) begin
              record_q.configured <= 1'b1;
              record_q.phase      <= TENANT_INACTIVE;
              record_q.cls        <= cmd_class_q;
              record_q.finish     <= vt.rsp_start;
              record_q.head_valid <= 1'b0;
              record_q.flow_count <= '0;
            end
          end
          if (cmd_op_q == CMD_SET_TENANT_RATE) begin
            record_q.shaped <= cmd_rate_q != '0;
          end
        end
      end

      SQ_CMD_RUN: begin
        if (cmd_record_load) begin
          record_q <= cmd_record;
        end
        if (cmd_head_load) begin
          head_len_q[tenant_addr_t'(tenant_q)] <= cmd_record.head_len;
        end
      end

      SQ_ACT_TAG: begin
        grant_due_q    <= grant_ceil_q <= job_now_q[TIME_W-1:TIME_FRAC_W];
        wait_release_q <= record_q.grant_release;
        if (vtime_waited) begin
          listed_finish_q <= vt.rsp_finish;
          vtime_key_q     <= vt.rsp_start_key;
        end
      end

      SQ_ACT_WAIT: begin
        if (rel.push_ready) begin
          record_q.phase <= TENANT_WAITING;
        end
      end

      SQ_ACT_PUSH: begin
        if (listing_room) begin
          record_q.phase  <= TENANT_LISTED;
          record_q.finish <= listed_finish_q;
        end
      end

      SQ_OC_CHOOSE: begin
        record_q <= table_rd_data;
        if (!table_rd_data.head_valid &&
            (table_rd_data.flow_count == '0 || job_kind_q == JOB_RELEASE)) begin
          record_q.phase <= TENANT_INACTIVE;
        end
        grant_ceil_q <= table_rd_data.grant_release[RELEASE_W-1:RELEASE_FRAC_W] +
            TIME_NS_W'(table_rd_data.grant_release[RELEASE_FRAC_W-1:0] != '0);
      end

      SQ_DC_TENANT: record_q <= table_rd_data;

      SQ_RF_RECORD: begin
        record_q            <= table_rd_data;
        record_q.head_valid <= result_q.head_valid;
        if (result_q.deferred) begin
          record_q.phase         <= TENANT_DEFERRED;
          record_q.deferred_flow <= result_q.flow;
        end else begin
          record_q.phase <= TENANT_REFILLING;
        end
        if (result_q.head_valid) begin
          record_q.head_flow                   <= result_q.flow;
          record_q.head_len                    <= result_q.len;
          record_q.head_finish                 <= result_q.finish;
          record_q.head_inv_weight             <= result_q.inv_weight;
          record_q.flow_count                  <= table_rd_data.flow_count - flow_count_t'(1);
          head_len_q[tenant_addr_t'(tenant_q)] <= result_q.len;
        end
        if (result_q.grant) begin
          record_q.grant_wait    <= result_q.grant_wait;
          record_q.grant_release <= result_q.grant_release;
        end
      end

      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_load_q      <= 1'b0;
      lane_time_load_q <= 1'b0;
      place_load_q     <= 1'b0;
    end else begin
      time_load_q      <= take_outcome || take_release_seq;
      lane_time_load_q <= take_release_lane;
      place_load_q     <= cmd_place;
    end
  end

  // --------------------------------------------------------------------------
  // Class offer and counters
  // --------------------------------------------------------------------------
  for (genvar index = 0; index < CLASSES; index++) begin : g_listed
    assign root.class_listed[index] = class_count_q[index] != '0;
  end

  // First tenant of a class listed, with the cycles since its logical
  // listing, so that the starvation age can start there. A class change
  // lists its tenant into the new class at the command's effect cycle. A
  // command runs only while the event lane is idle, so a class change and a
  // lane listing never meet.
  logic      alarm_listing;
  class_id_t alarm_class;

  assign alarm_listing = class_listing || cmd_join;
  assign alarm_class = cmd_join ? cmd_class_q : listing_class;

  assign ctl.listing_valid = init_done && alarm_listing && (class_count_q[alarm_class] == '0);
  assign ctl.listing_class = alarm_class;
  assign ctl.listing_lag = now_q - ((seq_listing || cmd_join) ? job_time_q : lane_time) +
      cycle_t'(1);

  // The tenant of a decision leaves its class at the decision, and the class
  // count follows at the tenant-list answer, so the alarm leaves it out in
  // between.
  logic decision_open;

  assign decision_open = dc_pending_q && !dc_answered_q;

  for (genvar index = 0; index < CLASSES; index++) begin : g_alarm_listed
    assign ctl.alarm_listed[index] = class_count_q[index] >
        class_count_t'(decision_open && (class_q == class_id_t'(index)));
  end

  // --------------------------------------------------------------------------
  // Checker views
  // --------------------------------------------------------------------------
  logic configure_same_class;
  logic deferral_taken;
  logic class_result;
  logic lane_ordered_push;

  assign configure_same_class = !(state_q == SQ_CMD_RUN && cmd_done &&
      cmd_op_q == CMD_CFG_TENANT && cmd_class_q != cmd_record.cls);
  assign deferral_taken = refill_deferral;
  assign class_result = tenants_done;
  assign lane_ordered_push = (lane_tenants_valid && lane_tenants_ready) ||
      (lane_rel_valid && lane_rel_ready) || (lane_hold_valid && lane_hold_ready);
  assign grant = evq.grant_push;
  assign grant_class = class_q;
  assign grant_len = record_q.head_len;

endmodule
