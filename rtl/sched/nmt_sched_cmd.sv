// ============================================================================
// nmt_sched_cmd.sv : flow and tenant command effects
// ============================================================================
module nmt_sched_cmd
  import nmt_pkg::*;
  import nmt_flowtab_pkg::flow_status_t;
  import nmt_flowtab_pkg::flow_tags_t;
  import nmt_flowtab_pkg::RELEASE_W;
  import nmt_flowtab_pkg::flow_link_t;
  import nmt_flowtab_pkg::link_op_e;
  import nmt_flowtab_pkg::LINK_ADD;
  import nmt_flowtab_pkg::LINK_REMOVE;
  import nmt_vtime_pkg::*;
  import nmt_sched_pkg::*;
#(
    parameter int unsigned NOTE_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Command job in hand, with the tenant record and V_t read for it
    input logic        active,
    input logic        phase_1,
    input cmd_op_e     cmd_op,
    input flow_id_t    cmd_flow,
    input tenant_id_t  cmd_tenant,
    input inv_weight_t cmd_inv_weight,
    input inv_rate_t   cmd_pace,
    input tenant_id_t  move_tenant,
    input class_id_t   cmd_class,
    input tag_t        tenant_vtime,
    input tenant_rec_t record,

    // Flow table
    output logic         read_valid,
    output flow_id_t     read_flow,
    input  logic         read_rsp_valid,
    input  flow_status_t read_rsp_status,
    input  len_t         read_rsp_len,
    input  flow_tags_t   read_rsp_tags,
    output logic         write_valid,
    output flow_id_t     write_flow,
    output logic         write_status_en,
    output flow_status_t write_status,
    output logic         write_tenant_en,
    output tenant_id_t   write_tenant,
    output logic         write_tags_en,
    output flow_tags_t   write_tags,
    output logic         link_valid,
    input  logic         link_ready,
    output link_op_e     link_op,
    output flow_id_t     link_flow,
    output tenant_id_t   link_tenant,
    input  logic         link_rsp_valid,
    input  link_op_e     link_rsp_op,
    input  flow_link_t   link_rsp_head,
    input  flow_link_t   link_rsp_next,

    // Flow list, tagged so that refills skip the answers
    output logic          flows_valid,
    input  logic          flows_ready,
    output olist_op_e     flows_op,
    output olist_entry_t  flows_entry,
    output key_t          flows_key,
    input  logic          flows_rsp_valid,
    input  olist_op_e     flows_rsp_op,
    input  logic          flows_rsp_tagged,
    input  olist_status_e flows_rsp_status,
    input  entry_id_t     flows_rsp_id,
    input  key_t          flows_rsp_key,

    // Tenant list
    output logic         tenants_valid,
    input  logic         tenants_ready,
    output olist_op_e    tenants_op,
    output class_id_t    tenants_parent,
    output olist_entry_t tenants_entry,
    input  logic         tenants_rsp_valid,
    input  olist_op_e    tenants_rsp_op,

    // Clamp of V_t after a new head is chosen, and the rebase of a move
    output logic         vt_valid,
    input  logic         vt_ready,
    output vtime_op_e    vt_op,
    output vtime_level_e vt_level,
    output tenant_id_t   vt_parent,
    output tenant_id_t   vt_parent_new,
    output key_t         vt_key,
    output tag_t         vt_tag,
    output len_t         vt_len,
    output inv_weight_t  vt_inv_weight,
    output logic         vt_wait,
    input  logic         vt_rsp_valid,
    input  tag_t         vt_rsp_start,
    input  tag_t         vt_rsp_finish,

    // Job end and tenant record changes, and effects still in hand
    output logic        busy,
    output logic        done,
    output logic        class_leave,
    output logic        class_join,
    output logic        record_load,
    output tenant_rec_t record_out,
    output logic        head_load,
    output logic        place,

    // Flows made free, from commands and from the event path
    input  logic     event_note_valid,
    input  flow_id_t event_note_flow,
    output logic     note_valid,
    input  logic     note_ready,
    output flow_id_t note_flow,
    output logic     note_free
);

  localparam int unsigned PRODUCT_W = LEN_W + INV_WEIGHT_W;
  localparam int unsigned RELEASE_HIGH_W = RELEASE_W - PRODUCT_W;

  typedef logic [PRODUCT_W-1:0] product_t;

  if (INV_RATE_W > INV_WEIGHT_W || RELEASE_W <= PRODUCT_W) begin : g_product_check
    $error("nmt_sched_cmd: the flow product must hold L x rho^-1 and fit a release time");
  end

  typedef enum logic [5:0] {
    CS_IDLE,
    CS_READ,
    CS_READ_WAIT,
    CS_PRODUCT,
    CS_CHOOSE,
    CS_FLOW_EXTRACT,
    CS_FLOW_EXTRACT_WAIT,
    CS_FLOW_PUSH,
    CS_DEQ,
    CS_DEQ_WAIT,
    CS_CLAMP,
    CS_HEAD_READ,
    CS_HEAD_READ_WAIT,
    CS_HEAD_WRITE,
    CS_TENANT_PRODUCT,
    CS_TENANT_TAGS,
    CS_TENANT_EXTRACT,
    CS_TENANT_EXTRACT_WAIT,
    CS_TENANT_PUSH,
    CS_REBASE,
    CS_REBASE_WAIT,
    CS_CLASS_REBASE,
    CS_CLASS_REBASE_WAIT,
    CS_FLOW_WRITE,
    CS_LINK,
    CS_LINK_ADD,
    CS_FLUSH,
    CS_ADVANCE,
    CS_DONE
  } cmd_state_e;

  cmd_state_e   state_q;
  flow_status_t flow_status_q;
  len_t         flow_len_q;
  flow_tags_t   flow_tags_q;
  tenant_rec_t  record_q;
  logic         head_found_q;
  flow_id_t     head_flow_q;
  flow_status_t head_status_q;
  key_t         clamp_key_q;
  tag_t         tenant_start_q;
  tag_t         tenant_finish_q;
  tag_t         flow_finish_q;
  tag_t         rebased_q;

  // --------------------------------------------------------------------------
  // Flow state of the command
  // --------------------------------------------------------------------------
  logic         flow_listed;
  logic         flow_head;
  logic         flow_busy;
  logic         tenant_listed;
  logic         rekey_flow;
  logic         rekey_tenant;
  logic         leaving;
  logic         moving;
  logic         move_now;
  logic         class_change;
  logic         retag_only;
  logic         advance;

  assign flow_listed = (flow_status_q.state == FS_LISTED) || (flow_status_q.state == FS_PARKED);
  assign flow_head = flow_status_q.state == FS_HEAD;
  assign flow_busy = (flow_status_q.state == FS_IN_SERVICE) || (flow_status_q.state == FS_WAITING);
  assign tenant_listed = record_q.phase == TENANT_LISTED;

  // A move takes the flow out of its tenant as a remove does. An idle,
  // listed or head flow is rebased at E, before a withdrawal can clamp the
  // old V_t. A flow in service or waiting takes its new tenant and links at
  // E and keeps the tenant it was tagged in until its post-grant event or
  // release rebases it.
  assign moving = cmd_op == CMD_MOVE_FLOW;
  assign leaving = (cmd_op == CMD_REMOVE_FLOW) || moving;
  assign move_now = moving && !flow_busy;

  // A configured tenant that changes class is rebased against V_c of the two
  // classes, and a listed one moves to the new class list.
  assign class_change = (cmd_op == CMD_CFG_TENANT) && (record_q.cls != cmd_class);
  assign retag_only = (cmd_op == CMD_SET_TENANT_WEIGHT) || class_change;

  // A flow in service was granted at its old rate, so a new rate first makes
  // the advance that its post-grant event owes, once per grant.
  assign advance = (cmd_op == CMD_SET_FLOW_RATE) && (flow_status_q.state == FS_IN_SERVICE) &&
      !flow_tags_q.release_advanced;

  assign rekey_flow = (cmd_op == CMD_SET_FLOW_WEIGHT) && flow_listed;
  assign rekey_tenant = tenant_listed &&
      ((cmd_op == CMD_SET_TENANT_WEIGHT) || (leaving && flow_head));

  // --------------------------------------------------------------------------
  // Tag products
  // --------------------------------------------------------------------------
  // F = S + L x w^-1 of the flow with its new weight, or L x rho^-1 at its
  // old rate, and the tenant's start tag recovered from its finish tag and
  // the head it was keyed with.
  product_t    flow_product_q;
  product_t    flow_factor;
  product_t    tenant_old_product_q;
  product_t    tenant_new_product_q;
  len_t        tenant_new_len;
  inv_weight_t tenant_new_weight;

  // The record input holds the tenant as it stood at the effect cycle.
  assign tenant_new_len = head_found_q ? record_q.head_len : record.head_len;
  assign tenant_new_weight = (cmd_op == CMD_SET_TENANT_WEIGHT) ? cmd_inv_weight : record.inv_weight;

  assign flow_factor = (cmd_op == CMD_SET_FLOW_RATE) ? product_t'(flow_tags_q.inv_rate) :
      product_t'(cmd_inv_weight);

  always_ff @(posedge clk) begin
    flow_product_q       <= product_t'(flow_len_q) * flow_factor;
    tenant_old_product_q <= product_t'(record.head_len) * product_t'(record.inv_weight);
    tenant_new_product_q <= product_t'(tenant_new_len) * product_t'(tenant_new_weight);
  end

  // --------------------------------------------------------------------------
  // Steps
  // --------------------------------------------------------------------------
  logic note_room;
  logic own_note;
  logic flows_answer;
  logic deq_answer;
  logic tenants_answer;

  assign flows_answer   = flows_rsp_valid && (flows_rsp_op == OL_EXTRACT);
  assign deq_answer     = flows_rsp_valid && (flows_rsp_op == OL_DEQ) && flows_rsp_tagged;
  assign tenants_answer = tenants_rsp_valid && (tenants_rsp_op == OL_EXTRACT);

  // --------------------------------------------------------------------------
  // Flush walk
  // --------------------------------------------------------------------------
  logic         flush_read_valid;
  flow_id_t     flush_read_flow;
  logic         flush_write_valid;
  flow_id_t     flush_write_flow;
  flow_status_t flush_write_status;
  logic         flush_link_valid;
  link_op_e     flush_link_op;
  flow_id_t     flush_link_flow;
  logic         flush_flows_valid;
  flow_id_t     flush_flows_flow;
  logic         flush_tenants_valid;
  logic         flush_note_valid;
  flow_id_t     flush_note_flow;
  logic         flush_note_free;
  logic         flush_clear;
  logic         flush_leave;
  logic         flush_done;

  nmt_sched_cmd_flush u_flush (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (active && (state_q == CS_IDLE) && (cmd_op == CMD_FLUSH_TENANT)),
      .phase_1        (phase_1),
      .tenant_listed  (tenant_listed),
      .read_valid     (flush_read_valid),
      .read_flow      (flush_read_flow),
      .read_rsp_valid (read_rsp_valid),
      .read_rsp_status(read_rsp_status),
      .write_valid    (flush_write_valid),
      .write_flow     (flush_write_flow),
      .write_status   (flush_write_status),
      .link_valid     (flush_link_valid),
      .link_ready     (link_ready),
      .link_op        (flush_link_op),
      .link_flow      (flush_link_flow),
      .link_rsp_valid (link_rsp_valid),
      .link_rsp_op    (link_rsp_op),
      .link_rsp_head  (link_rsp_head),
      .link_rsp_next  (link_rsp_next),
      .flows_valid    (flush_flows_valid),
      .flows_ready    (flows_ready),
      .flows_flow     (flush_flows_flow),
      .flows_answer   (flows_answer && (state_q == CS_FLUSH)),
      .tenants_valid  (flush_tenants_valid),
      .tenants_ready  (tenants_ready),
      .tenants_answer (tenants_answer),
      .note_room      (note_room),
      .note_valid     (flush_note_valid),
      .note_flow      (flush_note_flow),
      .note_free      (flush_note_free),
      .clear_tenant   (flush_clear),
      .class_leave    (flush_leave),
      .done           (flush_done)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= CS_IDLE;
    end else begin
      unique case (state_q)
        CS_IDLE: begin
          if (active) begin
            unique case (cmd_op)
              CMD_SET_TENANT_WEIGHT: state_q <= CS_TENANT_PRODUCT;
              CMD_CFG_TENANT:        state_q <= CS_TENANT_PRODUCT;
              CMD_FLUSH_TENANT:      state_q <= CS_FLUSH;
              default:               state_q <= CS_READ;
            endcase
          end
        end

        CS_READ: begin
          if (phase_1) begin
            state_q <= CS_READ_WAIT;
          end
        end

        CS_READ_WAIT: begin
          if (read_rsp_valid) begin
            state_q <= CS_PRODUCT;
          end
        end

        CS_PRODUCT: state_q <= CS_CHOOSE;

        // A flow that is already free or leaving changes nothing. Every
        // remove reports at once whether the flow is free at E or has its
        // removal pending, because the command unit posts the remove's
        // result and takes the next command only then.
        CS_CHOOSE: begin
          if ((cmd_op == CMD_REMOVE_FLOW) && !note_room) begin
            state_q <= CS_CHOOSE;
          end else if (!flow_status_q.added || flow_status_q.remove_pending) begin
            state_q <= CS_DONE;
          end else begin
            unique case (cmd_op)
              CMD_SET_FLOW_RATE:   state_q <= advance ? CS_ADVANCE : CS_FLOW_WRITE;
              CMD_REMOVE_FLOW: begin
                if (flow_listed) begin
                  state_q <= CS_FLOW_EXTRACT;
                end else if (flow_head) begin
                  state_q <= CS_DEQ;
                end else begin
                  state_q <= CS_FLOW_WRITE;
                end
              end
              CMD_MOVE_FLOW:       state_q <= flow_busy ? CS_FLOW_WRITE : CS_REBASE;
              CMD_SET_FLOW_WEIGHT: state_q <= rekey_flow ? CS_FLOW_EXTRACT : CS_FLOW_WRITE;
              default:             state_q <= CS_FLOW_WRITE;
            endcase
          end
        end

        CS_FLOW_EXTRACT: begin
          if (flows_ready) begin
            state_q <= CS_FLOW_EXTRACT_WAIT;
          end
        end

        CS_FLOW_EXTRACT_WAIT: begin
          if (flows_answer) begin
            state_q <= rekey_flow ? CS_FLOW_PUSH : CS_FLOW_WRITE;
          end
        end

        CS_FLOW_PUSH: begin
          if (flows_ready) begin
            state_q <= CS_FLOW_WRITE;
          end
        end

        // Withdrawal of a committed head: the tenant chooses again at once
        CS_DEQ: begin
          if (flows_ready) begin
            state_q <= CS_DEQ_WAIT;
          end
        end

        CS_DEQ_WAIT: begin
          if (deq_answer) begin
            state_q <= (flows_rsp_status == OLS_OK) ? CS_CLAMP : CS_TENANT_PRODUCT;
          end
        end

        CS_CLAMP: begin
          if (vt_ready) begin
            state_q <= CS_HEAD_READ;
          end
        end

        CS_HEAD_READ: begin
          if (phase_1) begin
            state_q <= CS_HEAD_READ_WAIT;
          end
        end

        CS_HEAD_READ_WAIT: begin
          if (read_rsp_valid) begin
            state_q <= CS_HEAD_WRITE;
          end
        end

        CS_HEAD_WRITE: begin
          if (phase_1) begin
            state_q <= CS_TENANT_PRODUCT;
          end
        end

        CS_TENANT_PRODUCT: state_q <= CS_TENANT_TAGS;

        CS_TENANT_TAGS: begin
          if (class_change) begin
            state_q <= CS_CLASS_REBASE;
          end else if (rekey_tenant) begin
            state_q <= CS_TENANT_EXTRACT;
          end else begin
            state_q <= (cmd_op == CMD_SET_TENANT_WEIGHT) ? CS_DONE : CS_FLOW_WRITE;
          end
        end

        CS_TENANT_EXTRACT: begin
          if (tenants_ready) begin
            state_q <= CS_TENANT_EXTRACT_WAIT;
          end
        end

        CS_CLASS_REBASE: begin
          if (vt_ready) begin
            state_q <= CS_CLASS_REBASE_WAIT;
          end
        end

        CS_CLASS_REBASE_WAIT: begin
          if (vt_rsp_valid) begin
            state_q <= tenant_listed ? CS_TENANT_EXTRACT : CS_DONE;
          end
        end

        CS_TENANT_EXTRACT_WAIT: begin
          if (tenants_answer) begin
            if (retag_only || head_found_q) begin
              state_q <= CS_TENANT_PUSH;
            end else begin
              state_q <= CS_FLOW_WRITE;
            end
          end
        end

        CS_TENANT_PUSH: begin
          if (tenants_ready) begin
            state_q <= retag_only ? CS_DONE : CS_FLOW_WRITE;
          end
        end

        CS_REBASE: begin
          if (vt_ready) begin
            state_q <= CS_REBASE_WAIT;
          end
        end

        CS_REBASE_WAIT: begin
          if (vt_rsp_valid) begin
            if (flow_listed) begin
              state_q <= CS_FLOW_EXTRACT;
            end else if (flow_head) begin
              state_q <= CS_DEQ;
            end else begin
              state_q <= CS_FLOW_WRITE;
            end
          end
        end

        CS_FLOW_WRITE: begin
          if (phase_1) begin
            state_q <= leaving ? CS_LINK : CS_DONE;
          end
        end

        CS_LINK: begin
          if (link_ready) begin
            state_q <= moving ? CS_LINK_ADD : CS_DONE;
          end
        end

        CS_LINK_ADD: begin
          if (link_ready) begin
            state_q <= CS_DONE;
          end
        end

        CS_FLUSH: begin
          if (flush_done) begin
            state_q <= CS_DONE;
          end
        end

        CS_ADVANCE: state_q <= CS_FLOW_WRITE;

        CS_DONE: state_q <= CS_IDLE;

        default: state_q <= CS_IDLE;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Pacing advance
  // --------------------------------------------------------------------------
  // R + L x rho^-1 over two cycles, the low half with the product first
  logic [     PRODUCT_W-1:0] release_low_q;
  logic                      release_carry_q;
  logic [RELEASE_HIGH_W-1:0] release_high_q;

  always_ff @(posedge clk) begin
    if (state_q == CS_CHOOSE) begin
      {release_carry_q, release_low_q} <= {1'b0, flow_tags_q.next_release[PRODUCT_W-1:0]} +
          {1'b0, flow_product_q};
    end
    if (state_q == CS_ADVANCE) begin
      release_high_q <= flow_tags_q.next_release[RELEASE_W-1:PRODUCT_W] +
          RELEASE_HIGH_W'(release_carry_q);
    end
  end

  // --------------------------------------------------------------------------
  // Job data
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (state_q == CS_IDLE) begin
      record_q     <= record;
      head_found_q <= 1'b0;
    end

    if (state_q == CS_READ_WAIT && read_rsp_valid) begin
      flow_status_q <= read_rsp_status;
      flow_len_q    <= read_rsp_len;
      flow_tags_q   <= read_rsp_tags;
    end

    if (state_q == CS_CHOOSE) begin
      flow_finish_q <= flow_tags_q.start + tag_t'(flow_product_q);
    end

    if (state_q == CS_FLOW_EXTRACT_WAIT && flows_answer && leaving) begin
      record_q.flow_count <= record_q.flow_count - flow_count_t'(1);
    end

    if (state_q == CS_DEQ_WAIT && deq_answer) begin
      clamp_key_q <= flows_rsp_key;
      head_flow_q <= flow_id_t'(flows_rsp_id);
      if (flows_rsp_status == OLS_OK) begin
        head_found_q        <= 1'b1;
        record_q.flow_count <= record_q.flow_count - flow_count_t'(1);
      end
    end

    if (state_q == CS_HEAD_READ_WAIT && read_rsp_valid) begin
      head_status_q            <= read_rsp_status;
      record_q.head_flow       <= head_flow_q;
      record_q.head_len        <= read_rsp_len;
      record_q.head_finish     <= read_rsp_tags.finish;
      record_q.head_inv_weight <= read_rsp_tags.inv_weight;
    end

    if (state_q == CS_TENANT_TAGS) begin
      tenant_start_q <= record.finish - tag_t'(tenant_old_product_q);
      tenant_finish_q <= record.finish - tag_t'(tenant_old_product_q) +
          tag_t'(tenant_new_product_q);
      if (leaving) begin
        record_q.head_valid <= head_found_q;
      end
    end

    if (state_q == CS_CLASS_REBASE_WAIT && vt_rsp_valid) begin
      tenant_start_q  <= vt_rsp_start;
      tenant_finish_q <= vt_rsp_finish;
      record_q.finish <= vt_rsp_start;
    end

    if (state_q == CS_TENANT_EXTRACT_WAIT && tenants_answer) begin
      if (retag_only || head_found_q) begin
        record_q.finish <= tenant_finish_q;
      end else begin
        record_q.phase <= TENANT_INACTIVE;
      end
    end

    if (state_q == CS_REBASE_WAIT && vt_rsp_valid) begin
      rebased_q <= vt_rsp_start;
    end

    // Flush walk end
    if (flush_clear) begin
      record_q.head_valid <= 1'b0;
      record_q.flow_count <= '0;
    end
    if (flush_leave) begin
      record_q.phase <= TENANT_INACTIVE;
    end

    // A committed head whose weight changes keeps its place
    if (state_q == CS_FLOW_WRITE && cmd_op == CMD_SET_FLOW_WEIGHT && flow_head) begin
      record_q.head_finish     <= flow_finish_q;
      record_q.head_inv_weight <= cmd_inv_weight;
    end
  end

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------
  flow_tags_t tags_new;

  always_comb begin
    tags_new = flow_tags_q;
    unique case (cmd_op)
      CMD_SET_FLOW_WEIGHT: begin
        tags_new.inv_weight = cmd_inv_weight;
        if (flow_listed || flow_head) begin
          tags_new.finish = flow_finish_q;
        end
      end
      CMD_SET_FLOW_RATE: begin
        tags_new.inv_rate = cmd_pace;
        if (advance) begin
          tags_new.next_release     = {release_high_q, release_low_q};
          tags_new.release_advanced = 1'b1;
        end
      end
      CMD_MOVE_FLOW: begin
        if (flow_busy) begin
          if (!flow_status_q.move_pending) begin
            tags_new.rebase_tenant = cmd_tenant;
          end
        end else begin
          tags_new.finish = rebased_q;
          if (flow_listed || flow_head) begin
            tags_new.start = rebased_q;
          end
        end
      end
      default: ;
    endcase
  end

  // A listed or head flow that moves is listed again in its new tenant by
  // the release path, so it reads as listed until then and events for it
  // are coalesced.
  flow_status_t move_status;

  always_comb begin
    move_status = flow_status_q;
    if (flow_busy) begin
      move_status.move_pending = 1'b1;
    end else if (flow_listed || flow_head) begin
      move_status.state = FS_LISTED;
    end
  end

  always_comb begin
    read_valid = 1'b0;
    read_flow = cmd_flow;
    write_valid = 1'b0;
    write_flow = cmd_flow;
    write_status_en = 1'b0;
    write_status = '0;
    write_tenant_en = 1'b0;
    write_tenant = move_tenant;
    write_tags_en = 1'b0;
    write_tags = tags_new;
    link_valid = 1'b0;
    link_op = LINK_REMOVE;
    link_flow = cmd_flow;
    link_tenant = cmd_tenant;
    flows_valid = 1'b0;
    flows_op = OL_EXTRACT;
    flows_entry = '{
        id: entry_id_t'(cmd_flow),
        rank: tag_key(flow_finish_q),
        key: tag_key(flow_tags_q.start)
    };
    flows_key = tag_key(tenant_vtime);
    tenants_valid = 1'b0;
    tenants_op = OL_EXTRACT;
    tenants_parent = record.cls;
    tenants_entry = '{
        id: entry_id_t'(cmd_tenant),
        rank: tag_key(tenant_finish_q),
        key: tag_key(tenant_start_q)
    };
    vt_valid = 1'b0;
    vt_op = VT_CLAMP;
    vt_level = VT_TENANT;
    vt_parent = cmd_tenant;
    vt_parent_new = move_tenant;
    vt_key = clamp_key_q;
    vt_tag = (flow_listed || flow_head) ? flow_tags_q.start : flow_tags_q.finish;
    vt_len = flow_len_q;
    vt_inv_weight = flow_tags_q.inv_weight;
    vt_wait = 1'b0;

    unique case (state_q)
      CS_READ:           read_valid = phase_1;
      CS_FLOW_EXTRACT:   flows_valid = 1'b1;
      CS_FLOW_PUSH: begin
        flows_valid = 1'b1;
        flows_op    = OL_PUSH;
      end
      CS_DEQ: begin
        flows_valid = 1'b1;
        flows_op    = OL_DEQ;
      end
      CS_CLAMP:          vt_valid = 1'b1;
      CS_HEAD_READ: begin
        read_valid = phase_1;
        read_flow  = head_flow_q;
      end
      CS_HEAD_WRITE: begin
        write_valid        = phase_1;
        write_flow         = head_flow_q;
        write_status_en    = 1'b1;
        write_status       = head_status_q;
        write_status.state = FS_HEAD;
      end
      CS_TENANT_EXTRACT: tenants_valid = 1'b1;
      CS_TENANT_PUSH: begin
        tenants_valid = 1'b1;
        tenants_op    = OL_PUSH;
        if (class_change) begin
          tenants_parent = cmd_class;
        end
      end
      CS_CLASS_REBASE: begin
        vt_valid      = 1'b1;
        vt_op         = VT_REBASE;
        vt_level      = VT_CLASS;
        vt_parent     = tenant_id_t'(record.cls);
        vt_parent_new = tenant_id_t'(cmd_class);
        vt_tag        = tenant_listed ? tenant_start_q : record.finish;
        vt_len        = record.head_len;
        vt_inv_weight = cmd_inv_weight;
        vt_wait       = 1'b1;
      end
      CS_REBASE: begin
        vt_valid = 1'b1;
        vt_op    = VT_REBASE;
        vt_wait  = 1'b1;
      end
      CS_FLOW_WRITE: begin
        write_valid = phase_1;
        if (moving) begin
          write_status_en = 1'b1;
          write_status    = move_status;
          write_tenant_en = 1'b1;
          write_tags_en   = 1'b1;
        end else if (cmd_op == CMD_REMOVE_FLOW) begin
          write_status_en = 1'b1;
          if (flow_busy) begin
            write_status                = flow_status_q;
            write_status.remove_pending = 1'b1;
          end
        end else begin
          write_tags_en = 1'b1;
        end
      end
      CS_LINK:           link_valid = 1'b1;
      CS_LINK_ADD: begin
        link_valid  = 1'b1;
        link_op     = LINK_ADD;
        link_tenant = move_tenant;
      end
      CS_FLUSH: begin
        read_valid      = flush_read_valid;
        read_flow       = flush_read_flow;
        write_valid     = flush_write_valid;
        write_flow      = flush_write_flow;
        write_status_en = 1'b1;
        write_status    = flush_write_status;
        link_valid      = flush_link_valid;
        link_op         = flush_link_op;
        link_flow       = flush_link_flow;
        flows_valid     = flush_flows_valid;
        flows_entry.id  = entry_id_t'(flush_flows_flow);
        tenants_valid   = flush_tenants_valid;
      end
      default:           ;
    endcase
  end

  // --------------------------------------------------------------------------
  // Job end
  // --------------------------------------------------------------------------
  assign done        = state_q == CS_DONE;
  assign record_load = state_q == CS_DONE;

  // The new weight and class go out with the record in the cycle it is
  // loaded.
  always_comb begin
    record_out = record_q;
    if (retag_only) begin
      record_out.inv_weight = cmd_inv_weight;
    end
    if (class_change) begin
      record_out.cls = cmd_class;
    end
  end

  assign head_load = (state_q == CS_DONE) && head_found_q;
  assign place = (state_q == CS_DONE) && move_now && (flow_listed || flow_head) &&
      flow_status_q.added && !flow_status_q.remove_pending;
  assign class_join = (state_q == CS_TENANT_PUSH) && tenants_ready && class_change;
  assign class_leave = ((state_q == CS_TENANT_EXTRACT_WAIT) && tenants_answer && leaving &&
      !head_found_q) || ((state_q == CS_TENANT_EXTRACT_WAIT) && tenants_answer && class_change) ||
      flush_leave;

  // --------------------------------------------------------------------------
  // Notes
  // --------------------------------------------------------------------------
  // A note is of a flow made free, or of a removed or flushed flow whose
  // removal is pending. Sequencer jobs are serial, so a command and the
  // event path never post in one cycle.
  typedef struct packed {
    logic           free;
    flow_id_t flow;
  } note_t;

  logic                             note_push;
  note_t                            note_in;
  logic                             note_in_ready;
  note_t                            note_out;
  // Level and flags are for the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [$clog2(NOTE_DEPTH+1)-1:0] note_level;
  logic                             note_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             note_empty;

  logic                             remove_free;

  assign remove_free = !flow_status_q.added || (!flow_status_q.remove_pending && !flow_busy);
  assign own_note = ((state_q == CS_CHOOSE) && (cmd_op == CMD_REMOVE_FLOW) && note_in_ready) ||
      flush_note_valid;
  assign note_room = note_in_ready;
  assign note_push = own_note || event_note_valid;

  always_comb begin
    note_in.free = remove_free;
    note_in.flow = cmd_flow;
    if (event_note_valid) begin
      note_in.free = 1'b1;
      note_in.flow = event_note_flow;
    end else if (state_q == CS_FLUSH) begin
      note_in.free = flush_note_free;
      note_in.flow = flush_note_flow;
    end
  end

  nmt_fifo_flop #(
      .WIDTH($bits(note_t)),
      .DEPTH(NOTE_DEPTH)
  ) u_notes (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (note_push),
      .in_ready (note_in_ready),
      .in_data  (note_in),
      .out_valid(note_valid),
      .out_ready(note_ready),
      .out_data (note_out),
      .level    (note_level),
      .full     (note_full),
      .empty    (note_empty)
  );

  assign busy      = (state_q != CS_IDLE) || !note_empty;
  assign note_flow = note_out.flow;
  assign note_free = note_out.free;

endmodule
