// ============================================================================
// nmt_sched_requests.sv : sequencer requests to the tables and units
// ============================================================================
module nmt_sched_requests
  import nmt_pkg::*;
  import nmt_flowtab_pkg::flow_status_t;
  import nmt_flowtab_pkg::flow_tags_t;
  import nmt_flowtab_pkg::LINK_ADD;
  import nmt_flowtab_pkg::link_op_e;
  import nmt_vtime_pkg::*;
  import nmt_shaper_pkg::*;
  import nmt_sched_pkg::*;
  import nmt_release_pkg::release_kind_e;
  import nmt_release_pkg::REL_FLOW;
  import nmt_release_pkg::REL_TENANT;
#(
    parameter int unsigned NUM_TENANTS = TENANTS
) (
    input logic                       init_done,
          nmt_vtime_if.client         vt,
          nmt_shaper_if.client        sh,
          nmt_olist_if.client         flows,
          nmt_olist_if.client         tenants,
          nmt_flowtab_evt_if.client   ft_evt,
          nmt_flowtab_sched_if.client ft_sched,
          nmt_flowtab_cmd_if.client   ft_cmd,
          nmt_root_if.sched           root,
          nmt_evt_if.sched            evq,
          nmt_release_if.client       rel,

    // Job state
    input key_t                       class_clamp_q,
    input class_id_t                  class_q,
    input sigma_t                     class_sigma_q,
    input logic         [BURST_W-1:0] cmd_burst_q,
    input class_id_t                  cmd_class_q,
    input inv_rate_t                  cmd_inv_rate_q,
    input inv_weight_t                cmd_inv_weight_q,
    input cmd_op_e                    cmd_op_q,
    input inv_rate_t                  cmd_pace_q,
    input rate_t                      cmd_rate_q,
    input time_t                      dc_now_q,
    input flow_id_t                   flow_q,
    input len_t                       head_len_q        [NUM_TENANTS],
    input time_t                      job_now_q,
    input logic                       phase_0,
    input logic                       phase_1,
    // Whole records come in, and each request uses a few of their fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input tenant_rec_t                record_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input key_t                       refill_list_key,
    input tenant_id_t                 refill_list_parent,
    input logic                       refill_bound_valid,
    input olist_entry_t               refill_bound,
    input logic                       refill_list_valid,
    input flow_id_t                   refill_rd_flow,
    input logic                       refill_rd_valid,
    input key_t                       refill_vt_key,
    input len_t                       refill_vt_len,
    input vtime_op_e                  refill_vt_op,
    input tenant_id_t                 refill_vt_parent,
    input sigma_t                     refill_vt_sigma,
    input logic                       refill_vt_valid,
    input logic                       refill_vt_wait,
    input flow_id_t                   refill_wr_flow,
    input flow_status_t               refill_wr_status,
    input logic                       refill_wr_valid,
    input logic                       request_done_q,
    input seq_state_e                 state_q,
    // Whole records come in, and each request uses a few of their fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input tenant_rec_t                table_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // Commands leave only the tenant's virtual time in the tags.
    /* verilator lint_off UNUSEDSIGNAL */
    input flow_tags_t                 tags_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       take_decision,
    input logic                       decision_carry,
    input olist_entry_t               decision_entry,
    input tenant_id_t                 tenant_q,
    input logic                       tenants_done,
    input key_t                       vtime_key_q,
    input logic                       vtime_waited,
    input release_t                   wait_release_q,

    // Command effects on flows and tenants
    input logic         cmd_read_valid,
    input flow_id_t     cmd_read_flow,
    input logic         cmd_write_valid,
    input flow_id_t     cmd_write_flow,
    input logic         cmd_status_en,
    input flow_status_t cmd_write_status,
    input logic         cmd_write_tags_en,
    input flow_tags_t   cmd_write_tags,
    input logic         cmd_link_valid,
    input link_op_e     cmd_link_op,
    input flow_id_t     cmd_link_flow,
    input logic         cmd_flows_valid,
    input olist_op_e    cmd_flows_op,
    input olist_entry_t cmd_flows_entry,
    input key_t         cmd_flows_key,
    input logic         cmd_tenants_valid,
    input olist_op_e    cmd_tenants_op,
    input olist_entry_t cmd_tenants_entry,
    input logic         cmd_vt_valid,
    input key_t         cmd_vt_key,
    input vtime_op_e    cmd_vt_op,
    input vtime_level_e cmd_vt_level,
    input tenant_id_t   cmd_vt_parent,
    input class_id_t    cmd_tenants_parent,
    input tenant_id_t   cmd_vt_parent_new,
    input tag_t         cmd_vt_tag,
    input len_t         cmd_vt_len,
    input inv_weight_t  cmd_vt_inv_weight,
    input logic         cmd_vt_wait,
    input logic         cmd_tenant_en,
    input tenant_id_t   cmd_write_tenant,
    input tenant_id_t   cmd_link_tenant,

    // Event lane
    input  tenant_id_t       lane_tenant,
    input  class_id_t        pending_push_class,
    input  flow_id_t         lane_flow,
    input  len_t             lane_len,
    input  flow_tags_t       lane_tags,
    input  logic             lane_lookup_valid,
    input  logic             lane_write_valid,
    input  flow_status_t     lane_write_status,
    input  logic             lane_write_len_en,
    input  logic             lane_rekey_wr_valid,
    input  logic             lane_vt_valid,
    input  lane_vt_request_t lane_vt_request,
    output logic             lane_vt_ready,
    input  logic             lane_sh_valid,
    input  lane_sh_request_t lane_sh_request,
    output logic             lane_sh_ready,
    input  logic             lane_flows_valid,
    input  olist_entry_t     lane_flows_entry,
    output logic             lane_flows_ready,
    input  logic             pending_push_valid,
    input  olist_entry_t     pending_push_entry,
    output logic             pending_push_ready,
    input  logic             lane_rel_valid,
    input  release_kind_e    lane_rel_kind,
    input  entry_id_t        lane_rel_id,
    input  release_t         lane_rel_time,
    output logic             lane_rel_ready,

    // Table read and port grants
    output logic                           table_rd_en,
    output logic [$clog2(NUM_TENANTS)-1:0] table_rd_addr,
    output logic                           seq_vt_valid,
    output logic                           refill_vt_ready,
    output logic                           refill_list_ready,
    output logic                           refill_rd_ready,
    output logic                           refill_wr_ready
);

  localparam int unsigned TENANT_ADDR_W = $clog2(NUM_TENANTS);
  localparam int unsigned PACE_SHIFT_W = RELEASE_FRAC_W - TIME_FRAC_W;

  typedef logic [TENANT_ADDR_W-1:0] tenant_addr_t;

  logic seq_list_valid;
  logic seq_tags_valid;
  logic seq_tenants_valid;
  logic seq_sh_valid;
  logic seq_rel_valid;

  // The present scheduler programs one sigma per tenant and keeps no ready
  // weight, so its tenant charges take that sigma as their sigma_t.
  assign vt.req_tenant_sigma = READY_SIGMA_W'(vt.req_sigma);

  always_comb begin
    // Tenant table reads
    table_rd_en               = 1'b0;
    table_rd_addr             = tenant_addr_t'(tenant_q);

    // Tag unit
    vt.req_valid              = 1'b0;
    vt.req_op                 = VT_READ;
    vt.req_level              = VT_TENANT;
    vt.req_parent             = tenant_q;
    vt.req_parent_new         = tenant_q;
    vt.req_tag                = '0;
    vt.req_len                = '0;
    vt.req_inv_weight         = '0;
    vt.req_sigma              = '0;
    vt.req_key                = '0;
    vt.req_new_backlog        = 1'b0;
    vt.req_clamp              = 1'b0;
    vt.req_ctx                = CTX_W'(CTX_WAIT);

    // Shaper
    sh.req_valid              = 1'b0;
    sh.req_op                 = SH_FILL;
    sh.req_tenant             = tenant_q;
    sh.req_now                = job_now_q;
    sh.req_len                = record_q.head_len;
    sh.req_rate               = cmd_rate_q;
    sh.req_inv_rate           = cmd_inv_rate_q;
    sh.req_burst              = cmd_burst_q;
    sh.req_init               = 1'b0;
    sh.req_release            = '0;
    sh.req_new_backlog        = 1'b0;
    sh.req_ctx                = '0;

    // Flow list
    flows.dec_valid           = 1'b0;
    flows.dec_op              = OL_PUSH;
    flows.dec_parent          = tenant_q;
    flows.dec_entry           = '0;
    flows.dec_key             = vtime_key_q;
    flows.dec_tag             = '0;
    flows.dec_bound_valid     = 1'b0;
    flows.dec_bound           = '0;
    flows.dec_ext_valid       = 1'b0;
    flows.dec_ext_id          = '0;
    flows.mnt_valid           = 1'b0;
    flows.mnt_op              = OL_PUSH;
    flows.mnt_parent          = '0;
    flows.mnt_entry           = '0;
    flows.mnt_key             = '0;
    flows.mnt_tag             = '0;

    // Tenant list
    tenants.dec_valid         = 1'b0;
    tenants.dec_op            = OL_PUSH;
    tenants.dec_parent        = record_q.cls;
    tenants.dec_entry         = '0;
    tenants.dec_key           = '0;
    tenants.dec_tag           = '0;
    tenants.dec_bound_valid   = 1'b0;
    tenants.dec_bound         = '0;
    tenants.dec_ext_valid     = 1'b0;
    tenants.dec_ext_id        = '0;
    tenants.mnt_valid         = 1'b0;
    tenants.mnt_op            = OL_PUSH;
    tenants.mnt_parent        = '0;
    tenants.mnt_entry         = '0;
    tenants.mnt_key           = '0;
    tenants.mnt_tag           = '0;

    // Flow table
    ft_evt.lookup_valid       = lane_lookup_valid;
    ft_evt.lookup_flow        = lane_flow;
    ft_evt.write_valid        = lane_write_valid;
    ft_evt.write_flow         = lane_flow;
    ft_evt.write_status       = lane_write_status;
    ft_evt.write_len_en       = lane_write_len_en;
    ft_evt.write_len          = lane_len;
    ft_evt.rekey_rd_valid     = lane_lookup_valid;
    ft_evt.rekey_rd_flow      = lane_flow;
    ft_evt.rekey_wr_valid     = lane_rekey_wr_valid;
    ft_evt.rekey_wr_flow      = lane_flow;
    ft_evt.rekey_wr_tags      = lane_tags;
    ft_sched.grant_valid      = 1'b0;
    ft_sched.grant_flow       = record_q.head_flow;
    ft_sched.grant_status     = '0;
    ft_sched.refill_rd_valid  = 1'b0;
    ft_sched.refill_rd_flow   = flow_q;
    ft_sched.refill_wr_valid  = 1'b0;
    ft_sched.refill_wr_flow   = flow_q;
    ft_sched.refill_wr_status = '0;
    ft_sched.push_valid       = 1'b0;
    ft_sched.push_flow        = '0;
    ft_sched.push_status      = '0;
    ft_cmd.read_valid         = 1'b0;
    ft_cmd.read_flow          = flow_q;
    ft_cmd.write_valid        = 1'b0;
    ft_cmd.write_flow         = flow_q;
    ft_cmd.write_status_en    = 1'b1;
    ft_cmd.write_status       = '0;
    ft_cmd.write_tenant_en    = 1'b1;
    ft_cmd.write_tenant       = tenant_q;
    ft_cmd.write_tags_en      = 1'b1;
    ft_cmd.write_tags         = '0;
    ft_cmd.link_valid         = 1'b0;
    ft_cmd.link_op            = LINK_ADD;
    ft_cmd.link_flow          = flow_q;
    ft_cmd.link_tenant        = tenant_q;

    // Release list
    rel.push_valid            = 1'b0;
    rel.push_kind             = REL_FLOW;
    rel.push_id               = entry_id_t'(flow_q);
    rel.push_time             = '0;

    // Root and grant FIFO
    root.dec_valid            = 1'b0;
    root.charge_valid         = 1'b0;
    root.charge_len           = head_len_q[tenant_addr_t'(tenants.rsp_entry.id)];
    evq.grant_push            = 1'b0;
    evq.grant.flow            = record_q.head_flow;
    evq.grant.cls             = class_q;
    evq.grant.len             = record_q.head_len;
    evq.grant.time_ns         = dc_now_q[TIME_W-1:TIME_FRAC_W];

    // The root takes the length of a decision in the cycle of its answer
    root.charge_valid         = tenants_done;

    // Decision: class DEQ, or PUSH_DEQ with the pending tenant
    if (take_decision) begin
      root.dec_valid     = 1'b1;
      tenants.dec_valid  = 1'b1;
      tenants.dec_op     = decision_carry ? OL_PUSH_DEQ : OL_DEQ;
      tenants.dec_parent = root.take_class;
      tenants.dec_entry  = decision_entry;
      tenants.dec_key    = tag_key(vt.class_vtime[root.take_class]);
    end

    unique case (state_q)
      SQ_CMD_READ: table_rd_en = 1'b1;

      SQ_CMD_VTIME: begin
        vt.req_valid = !request_done_q;
        if (cmd_op_q == CMD_CFG_TENANT) begin
          vt.req_level  = VT_CLASS;
          vt.req_parent = tenant_id_t'(cmd_class_q);
          sh.req_valid  = vtime_waited;
          sh.req_op     = SH_CONFIG;
          sh.req_len    = '0;
          sh.req_init   = !record_q.configured;
        end
        if (cmd_op_q == CMD_SET_TENANT_RATE) begin
          sh.req_valid = vtime_waited;
          sh.req_op    = SH_CONFIG;
          sh.req_len   = '0;
        end
      end

      // Steps of nmt_sched_cmd, which asks for one port at a time
      SQ_CMD_RUN: begin
        ft_cmd.read_valid      = cmd_read_valid;
        ft_cmd.read_flow       = cmd_read_flow;
        ft_cmd.write_valid     = cmd_write_valid;
        ft_cmd.write_flow      = cmd_write_flow;
        ft_cmd.write_status_en = cmd_status_en;
        ft_cmd.write_status    = cmd_write_status;
        ft_cmd.write_tags_en   = cmd_write_tags_en;
        ft_cmd.write_tags      = cmd_write_tags;
        ft_cmd.link_valid      = cmd_link_valid;
        ft_cmd.link_op         = cmd_link_op;
        ft_cmd.link_flow       = cmd_link_flow;
        flows.dec_valid        = cmd_flows_valid;
        flows.dec_op           = cmd_flows_op;
        flows.dec_entry        = cmd_flows_entry;
        flows.dec_key          = cmd_flows_key;
        flows.dec_tag          = cmd_flows_valid ? '1 : '0;
        tenants.dec_valid      = cmd_tenants_valid;
        tenants.dec_op         = cmd_tenants_op;
        tenants.dec_entry      = cmd_tenants_entry;
        tenants.dec_parent     = cmd_tenants_parent;
        ft_cmd.write_tenant_en = cmd_tenant_en;
        ft_cmd.write_tenant    = cmd_write_tenant;
        ft_cmd.link_tenant     = cmd_link_tenant;
        vt.req_valid           = cmd_vt_valid;
        vt.req_op              = cmd_vt_op;
        vt.req_level           = cmd_vt_level;
        vt.req_parent          = cmd_vt_parent;
        vt.req_parent_new      = cmd_vt_parent_new;
        vt.req_key             = cmd_vt_key;
        vt.req_tag             = cmd_vt_tag;
        vt.req_len             = cmd_vt_len;
        vt.req_inv_weight      = cmd_vt_inv_weight;
        vt.req_ctx             = cmd_vt_wait ? CTX_W'(CTX_WAIT) : CTX_W'(CTX_NONE);
      end

      SQ_CMD_FLOW: begin
        ft_cmd.write_valid = phase_1;
        ft_cmd.write_status = '{
            added: 1'b1,
            remove_pending: 1'b0,
            move_pending: 1'b0,
            state: FS_IDLE
        };
        ft_cmd.write_tags.finish = tags_q.finish;
        ft_cmd.write_tags.inv_weight = cmd_inv_weight_q;
        ft_cmd.write_tags.inv_rate = cmd_pace_q;
        ft_cmd.write_tags.next_release = {job_now_q, PACE_SHIFT_W'(0)};
        ft_cmd.write_tags.rebase_tenant = tenant_q;
      end

      SQ_CMD_LINK: ft_cmd.link_valid = 1'b1;

      SQ_ACT_WAIT: begin
        rel.push_valid = 1'b1;
        rel.push_kind  = REL_TENANT;
        rel.push_id    = entry_id_t'(tenant_q);
        rel.push_time  = wait_release_q;
      end

      SQ_OC_TENANT: table_rd_en = 1'b1;

      SQ_OC_CHOOSE: begin
        if (table_rd_data.head_valid) begin
          vt.req_valid       = 1'b1;
          vt.req_op          = VT_TAG;
          vt.req_level       = VT_CLASS;
          vt.req_parent      = tenant_id_t'(table_rd_data.cls);
          vt.req_tag         = table_rd_data.finish;
          vt.req_len         = table_rd_data.head_len;
          vt.req_inv_weight  = table_rd_data.inv_weight;
          vt.req_new_backlog = 1'b1;
        end
      end

      SQ_DC_RESULT: table_rd_en = 1'b1;

      SQ_DC_GRANT: begin
        ft_sched.grant_valid = phase_0;
        ft_sched.grant_status = '{
            added: 1'b1,
            remove_pending: 1'b0,
            move_pending: 1'b0,
            state: FS_IN_SERVICE
        };
        evq.grant_push = phase_0;
        vt.req_valid = phase_0;
        vt.req_op = VT_CHARGE;
        vt.req_level = VT_CLASS;
        vt.req_parent = tenant_id_t'(class_q);
        vt.req_key = class_clamp_q;
        vt.req_len = record_q.head_len;
        vt.req_sigma = class_sigma_q;
        vt.req_ctx = CTX_W'(CTX_NONE);
      end

      SQ_DC_CHARGE: begin
        sh.req_valid = 1'b1;
        sh.req_op    = SH_FILL;
        sh.req_now   = dc_now_q;
        sh.req_ctx   = CTX_W'(CTX_GRANT);
      end

      SQ_RF_READ: table_rd_en = 1'b1;

      default: ;
    endcase

    // Event lane requests on ports that the sequencer leaves free
    seq_vt_valid  = vt.req_valid;
    lane_vt_ready = !seq_vt_valid && vt.req_ready && init_done;
    if (!seq_vt_valid && lane_vt_valid) begin
      vt.req_valid       = 1'b1;
      vt.req_op          = lane_vt_request.op;
      vt.req_level       = lane_vt_request.level;
      vt.req_parent      = lane_vt_request.parent;
      vt.req_parent_new  = lane_vt_request.parent_new;
      vt.req_tag         = lane_vt_request.tag;
      vt.req_len         = lane_vt_request.len;
      vt.req_inv_weight  = lane_vt_request.inv_weight;
      vt.req_new_backlog = lane_vt_request.new_backlog;
      vt.req_clamp       = lane_vt_request.clamp;
      vt.req_ctx         = CTX_W'(CTX_EVENT);
    end

    seq_sh_valid  = sh.req_valid;
    lane_sh_ready = !seq_sh_valid && sh.req_ready && init_done;
    if (!seq_sh_valid && lane_sh_valid) begin
      sh.req_valid       = 1'b1;
      sh.req_op          = lane_sh_request.op;
      sh.req_tenant      = lane_tenant;
      sh.req_now         = lane_sh_request.now;
      sh.req_len         = lane_sh_request.len;
      sh.req_release     = lane_sh_request.release_time;
      sh.req_inv_rate    = lane_sh_request.inv_rate;
      sh.req_new_backlog = lane_sh_request.new_backlog;
      sh.req_init        = 1'b0;
      sh.req_ctx         = CTX_W'(CTX_EVENT);
    end

    seq_tenants_valid  = tenants.dec_valid;
    pending_push_ready = !seq_tenants_valid && tenants.dec_ready && init_done;
    if (!seq_tenants_valid && pending_push_valid) begin
      tenants.dec_valid  = 1'b1;
      tenants.dec_op     = OL_PUSH;
      tenants.dec_parent = pending_push_class;
      tenants.dec_entry  = pending_push_entry;
      tenants.dec_key    = '0;
    end

    seq_rel_valid  = rel.push_valid;
    lane_rel_ready = !seq_rel_valid && rel.push_ready && init_done;
    if (!seq_rel_valid && lane_rel_valid) begin
      rel.push_valid = 1'b1;
      rel.push_kind  = lane_rel_kind;
      rel.push_id    = lane_rel_id;
      rel.push_time  = lane_rel_time;
    end

    // Refill requests on ports that neither the sequencer nor the lane use
    if (!seq_vt_valid && !lane_vt_valid && refill_vt_valid) begin
      vt.req_valid      = 1'b1;
      vt.req_op         = refill_vt_op;
      vt.req_level      = VT_TENANT;
      vt.req_parent     = refill_vt_parent;
      vt.req_len        = refill_vt_len;
      vt.req_sigma      = refill_vt_sigma;
      vt.req_key        = refill_vt_key;
      vt.req_parent_new = refill_vt_parent;
      vt.req_ctx        = refill_vt_wait ? CTX_W'(CTX_REFILL) : CTX_W'(CTX_NONE);
    end
    refill_vt_ready  = !seq_vt_valid && !lane_vt_valid && vt.req_ready && init_done;

    seq_list_valid   = flows.dec_valid;
    lane_flows_ready = !seq_list_valid && flows.dec_ready && init_done;
    if (!seq_list_valid && lane_flows_valid) begin
      flows.dec_valid  = 1'b1;
      flows.dec_op     = OL_PUSH;
      flows.dec_parent = lane_tenant;
      flows.dec_entry  = lane_flows_entry;
      flows.dec_tag    = '0;
    end
    if (!seq_list_valid && !lane_flows_valid && refill_list_valid) begin
      flows.dec_valid       = 1'b1;
      flows.dec_op          = OL_DEQ;
      flows.dec_parent      = refill_list_parent;
      flows.dec_entry       = '0;
      flows.dec_key         = refill_list_key;
      flows.dec_bound_valid = refill_bound_valid;
      flows.dec_bound       = refill_bound;
    end
    refill_list_ready = !seq_list_valid && !lane_flows_valid && flows.dec_ready && init_done;

    seq_tags_valid    = ft_evt.rekey_rd_valid;
    refill_rd_ready   = phase_0 && !seq_tags_valid && init_done;
    if (refill_rd_valid && refill_rd_ready) begin
      ft_sched.refill_rd_valid = 1'b1;
      ft_sched.refill_rd_flow  = refill_rd_flow;
      ft_evt.rekey_rd_valid    = 1'b1;
      ft_evt.rekey_rd_flow     = refill_rd_flow;
    end

    refill_wr_ready = phase_0 && init_done;
    if (refill_wr_valid && refill_wr_ready) begin
      ft_sched.refill_wr_valid  = 1'b1;
      ft_sched.refill_wr_flow   = refill_wr_flow;
      ft_sched.refill_wr_status = refill_wr_status;
    end

    // The sequencer state is not reset before the first reset edge, so no
    // request leaves until the walk has ended.
    if (!init_done) begin
      vt.req_valid             = 1'b0;
      sh.req_valid             = 1'b0;
      flows.dec_valid          = 1'b0;
      tenants.dec_valid        = 1'b0;
      ft_evt.lookup_valid      = 1'b0;
      ft_evt.write_valid       = 1'b0;
      ft_evt.rekey_rd_valid    = 1'b0;
      ft_evt.rekey_wr_valid    = 1'b0;
      ft_sched.grant_valid     = 1'b0;
      ft_sched.refill_rd_valid = 1'b0;
      ft_sched.refill_wr_valid = 1'b0;
      ft_cmd.write_valid       = 1'b0;
      ft_cmd.link_valid        = 1'b0;
      root.dec_valid           = 1'b0;
      root.charge_valid        = 1'b0;
      evq.grant_push           = 1'b0;
      table_rd_en              = 1'b0;
      rel.push_valid           = 1'b0;
    end
  end

endmodule
