// ============================================================================
// nmt_sched_events.sv : event and flow release jobs beside the sequencer
// ============================================================================
module nmt_sched_events
  import nmt_pkg::*;
  import nmt_flowtab_pkg::flow_status_t;
  import nmt_flowtab_pkg::flow_tags_t;
  import nmt_vtime_pkg::*;
  import nmt_shaper_pkg::*;
  import nmt_sched_pkg::*;
  import nmt_release_pkg::release_kind_e;
  import nmt_release_pkg::REL_FLOW;
  import nmt_release_pkg::REL_TENANT;
(
    input logic clk,
    input logic rst_n,
    input logic phase_0,

    // Jobs from the dispatcher
    input logic       take_event,
    input event_job_t event_job,
    input logic       take_release,
    input flow_id_t   release_flow,
    input cycle_t     release_cycle,
    input logic       time_load,
    input time_t      time_loaded,

    // Flow table lookup
    input logic         lookup_rsp_valid,
    input flow_status_t lookup_rsp_status,
    input tenant_id_t   lookup_rsp_tenant,
    input len_t         lookup_rsp_len,
    input flow_tags_t   rekey_rsp_tags,

    // Tenant table
    output logic        table_rd_valid,
    input  logic        table_rd_ready,
    input  tenant_rec_t table_rd_data,
    output logic        table_wr_valid,
    input  logic        table_wr_ready,
    output tenant_rec_t record,

    // Holds set by the sequencer
    input logic tenant_hold,
    input logic order_hold,

    // Tag unit
    output logic             vt_valid,
    input  logic             vt_ready,
    output lane_vt_request_t vt_request,
    input  logic             vt_rsp_valid,
    input  tag_t             vt_rsp_start,
    input  tag_t             vt_rsp_finish,
    input  key_t             vt_rsp_start_key,

    // Shaper
    output logic             sh_valid,
    input  logic             sh_ready,
    output lane_sh_request_t sh_request,
    input  logic             sh_rsp_valid,
    input  release_t         sh_rsp_release,
    input  logic             sh_rsp_due,
    input  logic             sh_rsp_wait,

    // Flow table, phase 0
    output logic         ft_lookup_valid,
    output logic         ft_write_valid,
    output flow_status_t ft_write_status,
    output logic         ft_write_len_en,
    output logic         ft_rekey_wr_valid,
    output flow_id_t     flow,
    output len_t         len,
    output flow_tags_t   tags,

    // Flow list, tenant list and release list pushes
    output logic          flows_valid,
    input  logic          flows_ready,
    output olist_entry_t  flows_entry,
    output logic          tenants_valid,
    input  logic          tenants_ready,
    output olist_entry_t  tenants_entry,
    output logic          rel_valid,
    input  logic          rel_ready,
    output release_kind_e rel_kind,
    output entry_id_t     rel_id,
    output release_t      rel_time,

    // Refill entry held for a post-grant event, filled at the end of the job
    output logic hold_valid,
    input  logic hold_ready,
    output logic hold_fill,
    output logic hold_void,

    // Head length of a tenant and the freed-flow note
    output logic head_valid,
    output logic note_valid,

    // Job view for the dispatcher and decisions
    output logic         busy,
    output tenant_id_t   tenant,
    output cycle_t       job_time,
    output logic         known,
    output logic         pace,
    output logic         tag_pending,
    output logic         push_pending,
    output logic         settled,
    output logic         heavy,
    output class_id_t    cls,
    output event_state_e state,
    output lane_wait_e   wait_reason,
    output event_kind_e  kind,
    output logic         lookup
);

  localparam int unsigned PACE_SHIFT_W = RELEASE_FRAC_W - TIME_FRAC_W;

  event_state_e state_q;
  logic         release_job_q;
  cycle_t       job_time_q;
  time_t        job_now_q;
  event_t       event_q;
  event_kind_e  event_kind_q;
  tenant_id_t   tenant_q;
  flow_status_t status_q;
  flow_tags_t   tags_q;
  len_t         served_len_q;
  logic         advanced_q;
  logic         freeing_q;
  tenant_rec_t  record_q;
  logic         fresh_q;
  logic         settled_q;
  logic         heavy_q;
  logic         refill_after_q;
  logic         request_done_q;
  logic         flow_tagged_q;
  logic         class_tagged_q;
  tag_t         listed_finish_q;
  key_t         vtime_key_q;
  release_t     wait_release_q;
  logic         held_q;
  logic         listed;
  logic         moving_q;
  logic         move_turn_q;
  tenant_id_t   move_to_q;
  logic         move_refill_q;

  // --------------------------------------------------------------------------
  // Job kind and record view
  // --------------------------------------------------------------------------
  backlog_e     backlog;
  logic         post_grant;
  logic         rebasing;
  logic         pace_check;
  // The view feeds the classification, which uses a few of its fields.
  /* verilator lint_off UNUSEDSIGNAL */
  tenant_rec_t  view;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         becomes_head;
  logic         view_becomes_head;
  logic         refill_after;
  release_t     now_release;

  always_comb begin
    unique case (event_kind_q)
      EVENT_NEW:       backlog = BACKLOG_NEW;
      EVENT_CONTINUED: backlog = BACKLOG_CONTINUED;
      EVENT_EMPTY:     backlog = BACKLOG_EMPTY;
      default:         backlog = BACKLOG_NONE;
    endcase
  end

  assign post_grant = event_q.flags[EVT_FLAG_POST_GRANT];

  // A flow moved while in service or waiting is first seen in its old
  // tenant, to end a deferral there, and then in its new one, where it is
  // rebased before it is classified.
  assign rebasing = moving_q && status_q.move_pending;
  assign now_release = {job_now_q, PACE_SHIFT_W'(0)};

  // A released flow has already waited for its pacing time
  assign pace_check = (tags_q.inv_rate != '0) && !release_job_q && (backlog != BACKLOG_NONE) &&
      !rebasing;

  // The record read lands one cycle after the read, and is kept from then on
  assign view = fresh_q ? table_rd_data : record_q;

  // A flow becomes the head of an inactive tenant, or of a waiting tenant
  // whose head was withdrawn.
  assign becomes_head = (record_q.phase == TENANT_INACTIVE) ||
      ((record_q.phase == TENANT_WAITING) && !record_q.head_valid);
  assign view_becomes_head = (view.phase == TENANT_INACTIVE) ||
      ((view.phase == TENANT_WAITING) && !view.head_valid);

  assign refill_after = post_grant && (view.phase == TENANT_DEFERRED) &&
      (view.deferred_flow == event_q.flow);

  // --------------------------------------------------------------------------
  // Tag and shaper answers
  // --------------------------------------------------------------------------
  // The flow tag is asked first and answers first. An inactive tenant's own
  // tag follows it.
  logic flow_tag_now;
  logic class_tag_now;
  logic tagging;
  logic shaper_now;

  assign tagging       = (state_q == EV_TAG) || (state_q == EV_WRITE) || (state_q == EV_ACT_TAG);
  assign flow_tag_now  = tagging && vt_rsp_valid && !flow_tagged_q;
  assign class_tag_now = tagging && vt_rsp_valid && flow_tagged_q;
  assign shaper_now    = sh_rsp_valid;

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------
  logic tag_flow_request;
  logic tag_class_request;

  logic rebase_request;

  assign tag_flow_request = ((state_q == EV_CLASSIFY) && !pace_check && !rebasing &&
      ((backlog == BACKLOG_NEW) || (backlog == BACKLOG_CONTINUED))) || (state_q == EV_RETAG);
  assign rebase_request = (state_q == EV_REBASE) && !request_done_q;
  assign tag_class_request = (state_q == EV_TAG) && (record_q.phase == TENANT_INACTIVE) &&
      !request_done_q;

  always_comb begin
    vt_valid               = tag_flow_request || tag_class_request || rebase_request;
    vt_request             = '0;
    vt_request.op          = VT_TAG;
    vt_request.level       = VT_TENANT;
    vt_request.parent      = tenant_q;
    vt_request.parent_new  = tenant_q;
    vt_request.tag         = tags_q.finish;
    vt_request.len         = event_q.len;
    vt_request.inv_weight  = tags_q.inv_weight;
    vt_request.new_backlog = (backlog == BACKLOG_NEW) || moving_q;
    vt_request.clamp       = (state_q == EV_CLASSIFY) ? view_becomes_head : becomes_head;
    if (rebase_request) begin
      vt_request.op     = VT_REBASE;
      vt_request.parent = tags_q.rebase_tenant;
      vt_request.clamp  = 1'b0;
    end
    if (tag_class_request) begin
      vt_request.level       = VT_CLASS;
      vt_request.parent      = tenant_id_t'(record_q.cls);
      vt_request.tag         = record_q.finish;
      vt_request.inv_weight  = record_q.inv_weight;
      vt_request.new_backlog = 1'b1;
      vt_request.clamp       = 1'b0;
    end
  end

  // Release time on a new backlog or after a grant, and the bucket fill of a
  // new tenant backlog. A grant whose advance a rate command has already made
  // asks with a length of zero, so that only the due check is made.
  always_comb begin
    sh_valid = ((state_q == EV_PACE) || (state_q == EV_ACT_FILL)) && !request_done_q;
    sh_request = '0;
    sh_request.op = (state_q == EV_PACE) ? SH_PACE : SH_FILL;
    sh_request.now = job_now_q;
    sh_request.release_time = tags_q.next_release;
    sh_request.len = ((state_q == EV_PACE) && (backlog != BACKLOG_NEW) && !advanced_q) ?
        served_len_q : '0;
    sh_request.inv_rate = tags_q.inv_rate;
    sh_request.new_backlog = (state_q == EV_PACE) && (backlog == BACKLOG_NEW);
  end

  assign table_rd_valid = (state_q == EV_TENANT) && !tenant_hold;
  assign table_wr_valid = state_q == EV_WRITE_BACK;
  assign record = record_q;

  assign ft_lookup_valid = (state_q == EV_LOOKUP) && phase_0;
  assign ft_write_valid    = phase_0 &&
      ((state_q == EV_WAIT) || (state_q == EV_WRITE) || (state_q == EV_EMPTY));
  assign ft_write_len_en = state_q != EV_EMPTY;
  assign ft_rekey_wr_valid = phase_0 && ((state_q == EV_WAIT) || (state_q == EV_WRITE) ||
      ((state_q == EV_EMPTY) && ((tags_q.inv_rate != '0) || moving_q || advanced_q)));
  assign flow = event_q.flow;
  assign len = event_q.len;
  assign tags = tags_q;

  always_comb begin
    ft_write_status = status_q;
    unique case (state_q)
      EV_WAIT:  ft_write_status.state = FS_WAITING;
      EV_WRITE: ft_write_status.state = becomes_head ? FS_HEAD : FS_LISTED;
      default:  ft_write_status.state = FS_IDLE;
    endcase
  end

  assign flows_valid = state_q == EV_PUSH;
  assign flows_entry = '{
          id: entry_id_t'(event_q.flow),
          rank: tag_key(tags_q.finish),
          key: tag_key(tags_q.start)
      };

  assign tenants_valid = (state_q == EV_ACT_PUSH) && !order_hold;
  assign tenants_entry = '{
          id: entry_id_t'(tenant_q),
          rank: tag_key(listed_finish_q),
          key: vtime_key_q
      };

  always_comb begin
    rel_valid = !order_hold && ((state_q == EV_LIST) || (state_q == EV_ACT_WAIT));
    rel_kind  = REL_FLOW;
    rel_id    = entry_id_t'(event_q.flow);
    rel_time  = tags_q.next_release;
    if (state_q == EV_ACT_WAIT) begin
      rel_kind = REL_TENANT;
      rel_id   = entry_id_t'(tenant_q);
      rel_time = wait_release_q;
    end
  end

  // A post-grant event holds a refill entry in logical order before it reads
  // the tenant, because the tenant may be deferred for this flow and then
  // refills from the event's cycle. The entry is filled once the flow is
  // placed, or made void.
  logic finishing;
  logic refill_now;

  assign hold_valid = (state_q == EV_RESERVE) && !order_hold;
  assign refill_now = fresh_q ? refill_after : refill_after_q;

  always_comb begin
    unique case (state_q)
      EV_CLASSIFY: finishing = !vt_valid && !pace_check && !rebasing && (backlog != BACKLOG_EMPTY);
      EV_LIST:     finishing = rel_valid && rel_ready;
      EV_EMPTY:    finishing = phase_0;
      EV_PUSH:     finishing = flows_ready;
      EV_WRITE:    finishing = phase_0 && (record_q.phase != TENANT_INACTIVE) && becomes_head;
      EV_ACT_WAIT: finishing = rel_valid && rel_ready;
      EV_ACT_PUSH: finishing = tenants_valid && tenants_ready;
      default:     finishing = 1'b0;
    endcase
  end

  // The old tenant of a moved flow starts its refill without it, once the
  // rebase has read both virtual times.
  logic rebased;

  assign rebased = (state_q == EV_REBASE) && vt_rsp_valid;
  assign hold_fill = (finishing || rebased) && held_q;
  assign hold_void = (state_q == EV_REBASE) ? !move_refill_q : !refill_now;
  assign head_valid = (state_q == EV_WRITE) && phase_0 && becomes_head;
  assign note_valid = (state_q == EV_EMPTY) && phase_0 && freeing_q;

  // --------------------------------------------------------------------------
  // Job view
  // --------------------------------------------------------------------------
  assign busy = state_q != EV_IDLE;
  assign tenant = tenant_q;
  assign job_time = job_time_q;
  assign known        = busy && (state_q != EV_LOOKUP) && (state_q != EV_RECORD) &&
      (state_q != EV_RESERVE) && !moving_q;
  assign pace = pace_check;

  // A decision may take a listed tenant while a light job on it is in
  // flight. Its refill then waits until the job's flow tag has left for the
  // tag unit and its flow is pushed, because the event is older.
  assign listed = settled_q && (record_q.phase == TENANT_LISTED);
  assign tag_pending = listed && (state_q == EV_CLASSIFY);
  assign push_pending = listed && ((state_q == EV_CLASSIFY) || (state_q == EV_TAG) ||
      (state_q == EV_WRITE) || (state_q == EV_PUSH));
  assign settled = settled_q;
  assign heavy = !settled_q || heavy_q || moving_q;
  assign cls = record_q.cls;
  assign state = state_q;
  assign kind = event_kind_q;
  assign lookup = (state_q == EV_RECORD) && lookup_rsp_valid && !release_job_q;

  always_comb begin
    wait_reason = LANE_RUN;
    unique case (state_q)
      EV_LOOKUP, EV_WAIT, EV_WRITE, EV_EMPTY: begin
        if (!phase_0) wait_reason = LANE_PHASE;
      end
      EV_RECORD: begin
        if (!lookup_rsp_valid) wait_reason = LANE_UNIT;
      end
      EV_TENANT: begin
        if (tenant_hold) wait_reason = LANE_TENANT;
        else if (!table_rd_ready) wait_reason = LANE_PORT;
      end
      EV_CLASSIFY, EV_RETAG: begin
        if (vt_valid && !vt_ready) wait_reason = LANE_PORT;
      end
      EV_TAG, EV_ACT_TAG, EV_PACE, EV_ACT_FILL, EV_REBASE: begin
        if ((vt_valid && !vt_ready) || (sh_valid && !sh_ready)) wait_reason = LANE_PORT;
        else wait_reason = LANE_UNIT;
      end
      EV_PUSH: begin
        if (!flows_ready) wait_reason = LANE_PORT;
      end
      EV_LIST, EV_ACT_WAIT: begin
        if (order_hold) wait_reason = LANE_ORDER;
        else if (!rel_ready) wait_reason = LANE_PORT;
      end
      EV_RESERVE: begin
        if (order_hold) wait_reason = LANE_ORDER;
        else if (!hold_ready) wait_reason = LANE_PORT;
      end
      EV_ACT_PUSH: begin
        if (order_hold) wait_reason = LANE_ORDER;
        else if (!tenants_ready) wait_reason = LANE_PORT;
      end
      EV_WRITE_BACK: begin
        if (!table_wr_ready) wait_reason = LANE_PORT;
      end
      default: ;
    endcase
  end

  // --------------------------------------------------------------------------
  // Steps
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q        <= EV_IDLE;
      held_q         <= 1'b0;
      fresh_q        <= 1'b0;
      settled_q      <= 1'b0;
      request_done_q <= 1'b0;
      moving_q       <= 1'b0;
    end else begin
      fresh_q <= 1'b0;
      if (hold_valid && hold_ready) begin
        held_q <= 1'b1;
      end else if (hold_fill) begin
        held_q <= 1'b0;
      end
      unique case (state_q)
        EV_IDLE: begin
          settled_q <= 1'b0;
          moving_q  <= 1'b0;
          if (take_event || take_release) begin
            state_q <= EV_LOOKUP;
          end
        end

        EV_LOOKUP: begin
          if (phase_0) begin
            state_q <= EV_RECORD;
          end
        end

        EV_RECORD: begin
          if (lookup_rsp_valid) begin
            state_q <= post_grant ? EV_RESERVE : EV_TENANT;
            moving_q <= lookup_rsp_status.move_pending && !lookup_rsp_status.remove_pending &&
                (post_grant || release_job_q);
          end
        end

        EV_RESERVE: begin
          if (hold_valid && hold_ready) begin
            state_q <= EV_TENANT;
          end
        end

        // A tenant with a refill in flight, a decision of its class in hand
        // or a sequencer job holds the event here.
        EV_TENANT: begin
          if (table_rd_valid && table_rd_ready) begin
            state_q <= EV_CLASSIFY;
            fresh_q <= 1'b1;
          end
        end

        EV_CLASSIFY: begin
          settled_q <= 1'b1;
          if (rebasing) begin
            state_q <= move_turn_q ? EV_REBASE : EV_TENANT;
          end else if (vt_valid) begin
            if (vt_ready) begin
              state_q <= EV_TAG;
            end
          end else if (pace_check) begin
            state_q <= EV_PACE;
          end else if (backlog == BACKLOG_EMPTY) begin
            state_q <= EV_EMPTY;
          end else begin
            state_q <= EV_IDLE;
          end
        end

        EV_PACE: begin
          if (sh_valid && sh_ready) begin
            request_done_q <= 1'b1;
          end
          if (shaper_now) begin
            request_done_q <= 1'b0;
            if (backlog == BACKLOG_EMPTY) begin
              state_q <= EV_EMPTY;
            end else if (sh_rsp_due) begin
              state_q <= EV_RETAG;
            end else begin
              state_q <= EV_WAIT;
            end
          end
        end

        EV_RETAG: begin
          if (vt_ready) begin
            state_q <= EV_TAG;
          end
        end

        EV_REBASE: begin
          if (vt_valid && vt_ready) begin
            request_done_q <= 1'b1;
          end
          if (vt_rsp_valid) begin
            request_done_q <= 1'b0;
            state_q        <= EV_CLASSIFY;
          end
        end

        EV_WAIT: begin
          if (phase_0) begin
            state_q <= EV_LIST;
          end
        end

        EV_LIST: begin
          if (rel_valid && rel_ready) begin
            state_q <= EV_IDLE;
          end
        end

        EV_TAG: begin
          if (vt_valid && vt_ready) begin
            request_done_q <= 1'b1;
          end
          if ((flow_tagged_q || flow_tag_now) &&
              ((record_q.phase != TENANT_INACTIVE) || request_done_q)) begin
            state_q <= EV_WRITE;
          end
        end

        EV_WRITE: begin
          request_done_q <= 1'b0;
          if (phase_0) begin
            if (record_q.phase == TENANT_INACTIVE) begin
              state_q <= EV_ACT_TAG;
            end else begin
              state_q <= becomes_head ? EV_WRITE_BACK : EV_PUSH;
            end
          end
        end

        EV_EMPTY: begin
          if (phase_0) begin
            state_q <= EV_IDLE;
          end
        end

        EV_PUSH: begin
          if (flows_ready) begin
            state_q <= EV_WRITE_BACK;
          end
        end

        // Tenant listed in its class, or sent to wait for tokens
        EV_ACT_TAG: begin
          if (class_tagged_q || class_tag_now) begin
            state_q <= record_q.shaped ? EV_ACT_FILL : EV_ACT_PUSH;
          end
        end

        EV_ACT_FILL: begin
          if (sh_valid && sh_ready) begin
            request_done_q <= 1'b1;
          end
          if (shaper_now) begin
            request_done_q <= 1'b0;
            state_q        <= sh_rsp_wait ? EV_ACT_WAIT : EV_ACT_PUSH;
          end
        end

        EV_ACT_WAIT: begin
          if (rel_valid && rel_ready) begin
            state_q <= EV_WRITE_BACK;
          end
        end

        EV_ACT_PUSH: begin
          if (tenants_valid && tenants_ready) begin
            state_q <= EV_WRITE_BACK;
          end
        end

        EV_WRITE_BACK: begin
          if (table_wr_ready) begin
            state_q <= EV_IDLE;
          end
        end

        default: state_q <= EV_IDLE;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Job data
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (take_event) begin
      release_job_q  <= 1'b0;
      job_time_q     <= event_job.due;
      job_now_q      <= event_job.now;
      event_q        <= event_job.evt;
      event_kind_q   <= event_job.kind;
      refill_after_q <= 1'b0;
      heavy_q        <= 1'b1;
    end
    if (take_release) begin
      release_job_q  <= 1'b1;
      job_time_q     <= release_cycle;
      event_q.flow   <= release_flow;
      event_q.flags  <= '0;
      event_kind_q   <= EVENT_NEW;
      refill_after_q <= 1'b0;
      heavy_q        <= 1'b1;
    end
    if (time_load && release_job_q) begin
      job_now_q <= time_loaded;
    end

    if (flow_tag_now) begin
      tags_q.start  <= vt_rsp_start;
      tags_q.finish <= vt_rsp_finish;
      flow_tagged_q <= 1'b1;
    end
    if (class_tag_now) begin
      listed_finish_q <= vt_rsp_finish;
      vtime_key_q     <= vt_rsp_start_key;
      class_tagged_q  <= 1'b1;
    end

    unique case (state_q)
      EV_RECORD: begin
        if (lookup_rsp_valid) begin
          status_q    <= lookup_rsp_status;
          tenant_q    <= lookup_rsp_tenant;
          tags_q      <= rekey_rsp_tags;
          move_to_q   <= lookup_rsp_tenant;
          move_turn_q <= 1'b0;
          if (lookup_rsp_status.move_pending) begin
            tenant_q <= rekey_rsp_tags.rebase_tenant;
          end
          freeing_q <= lookup_rsp_status.remove_pending;
          if (release_job_q) begin
            event_q.len <= lookup_rsp_len;
          end else begin
            served_len_q <= lookup_rsp_len;
          end

          // Advance flag, cleared in every write-back of the job
          advanced_q              <= rekey_rsp_tags.release_advanced;
          tags_q.release_advanced <= 1'b0;

          if (lookup_rsp_status.remove_pending) begin
            status_q     <= '0;
            event_kind_q <= EVENT_EMPTY;
          end
        end
      end

      EV_CLASSIFY: begin
        flow_tagged_q  <= 1'b0;
        class_tagged_q <= 1'b0;
        if (rebasing && !move_turn_q) begin
          tenant_q      <= move_to_q;
          move_turn_q   <= 1'b1;
          move_refill_q <= refill_after;
        end
        if (fresh_q) begin
          record_q       <= table_rd_data;
          refill_after_q <= refill_after;
          heavy_q        <= (table_rd_data.phase == TENANT_INACTIVE) || pace_check;
          if ((tags_q.inv_rate == '0) && (backlog == BACKLOG_NEW) && !release_job_q &&
              (tags_q.next_release < now_release)) begin
            tags_q.next_release <= now_release;
          end
        end
      end

      EV_PACE: begin
        if (shaper_now) begin
          tags_q.next_release <= sh_rsp_release;
        end
      end

      EV_RETAG: flow_tagged_q <= 1'b0;

      EV_REBASE: begin
        if (vt_rsp_valid) begin
          tags_q.finish         <= vt_rsp_start;
          status_q.move_pending <= 1'b0;
        end
      end

      EV_WRITE: begin
        if (phase_0) begin
          status_q.state <= becomes_head ? FS_HEAD : FS_LISTED;
          if (becomes_head) begin
            record_q.head_valid      <= 1'b1;
            record_q.head_flow       <= event_q.flow;
            record_q.head_len        <= event_q.len;
            record_q.head_finish     <= tags_q.finish;
            record_q.head_inv_weight <= tags_q.inv_weight;
          end
        end
      end

      EV_PUSH: begin
        if (flows_ready) begin
          record_q.flow_count <= record_q.flow_count + flow_count_t'(1);
        end
      end

      EV_ACT_FILL: begin
        if (shaper_now) begin
          wait_release_q <= sh_rsp_release;
        end
      end

      EV_ACT_WAIT: begin
        if (rel_valid && rel_ready) begin
          record_q.phase <= TENANT_WAITING;
        end
      end

      EV_ACT_PUSH: begin
        if (tenants_valid && tenants_ready) begin
          record_q.phase  <= TENANT_LISTED;
          record_q.finish <= listed_finish_q;
        end
      end

      default: ;
    endcase
  end

endmodule
