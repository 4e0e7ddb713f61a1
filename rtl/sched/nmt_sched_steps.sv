// ============================================================================
// nmt_sched_steps.sv : sequencer state and job steps
// ============================================================================
module nmt_sched_steps
  import nmt_pkg::*;
  import nmt_vtime_pkg::*;
  import nmt_sched_pkg::*;
  import nmt_release_pkg::release_kind_e;
  import nmt_release_pkg::REL_TENANT;
#(
    parameter int unsigned PROBES        = 4,
    parameter int unsigned PROBE_EVENT   = 2,
    parameter int unsigned CLASS_COUNT_W = TENANT_ID_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Unit handshakes
    input logic          flows_dec_ready,
    input logic          tenants_dec_ready,
    input logic          link_ready,
    input logic          lookup_rsp_valid,
    input logic          push_ready,
    input release_kind_e rel_kind,
    input logic          sh_req_ready,
    input logic          sh_req_valid,
    input logic          sh_rsp_due,
    input logic          sh_rsp_wait,
    input logic          vt_req_ready,

    // Job state and choice
    input logic        activation_q,
    input logic        becomes_head,
    input logic        class_listing,
    input logic        class_tagged_q,
    input class_id_t   class_q,
    input cmd_op_e     cmd_op_q,
    input backlog_e    event_backlog,
    input logic        event_in_class,
    input logic        grant_due_q,
    input job_kind_e   job_kind_q,
    input logic        pace_check,
    input logic        phase_0,
    input logic        phase_1,
    input logic        probe_busy    [PROBES],
    // Whole records come in, and the steps use a few of their fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input tenant_rec_t record_q,
    input logic        seq_vt_valid,
    input logic        shaper_waited,
    input tenant_rec_t table_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        take_command,
    input logic        take_continue,
    input logic        take_event,
    input logic        take_outcome,
    input logic        take_release,
    input logic        take_result,
    input logic        take_resume,
    input tenant_id_t  tenant_q,
    input logic        tenants_done,
    input logic        vtime_waited,
    input logic        cmd_done,
    input logic        cmd_leave,
    input logic        cmd_place,
    input logic        cmd_join,
    input class_id_t   cmd_class_q,
    input tenant_id_t  move_tenant,

    // Sequencer state
    output seq_state_e                     state_q,
    output logic                           request_done_q,
    output logic                           result_job_q,
    output logic                           event_held_q,
    output tenant_id_t                     held_tenant_q,
    output logic       [CLASS_COUNT_W-1:0] class_count_q [CLASSES]
);

  typedef logic [CLASS_COUNT_W-1:0] class_count_t;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q        <= SQ_IDLE;
      request_done_q <= 1'b0;
      result_job_q   <= 1'b0;
      event_held_q   <= 1'b0;
      for (int unsigned index = 0; index < CLASSES; index++) begin
        class_count_q[index] <= '0;
      end
    end else begin
      unique case (state_q)
        SQ_IDLE: begin
          request_done_q <= 1'b0;
          result_job_q   <= take_result;
          if (take_resume) begin
            event_held_q <= 1'b0;
          end
          if (take_result) begin
            state_q <= SQ_RF_READ;
          end else if (take_continue) begin
            state_q <= SQ_DC_RESULT;
          end else if (take_resume) begin
            state_q <= (job_kind_q == JOB_RELEASE) ? SQ_RL_LOOKUP : SQ_EV_LOOKUP;
          end else if (take_command) begin
            state_q <= SQ_CMD_READ;
          end else if (take_outcome) begin
            state_q <= SQ_OC_TENANT;
          end else if (take_release) begin
            state_q <= (rel_kind == REL_TENANT) ? SQ_OC_TENANT : SQ_RL_LOOKUP;
          end else if (take_event) begin
            state_q <= SQ_EV_LOOKUP;
          end
        end

        // Command effect
        SQ_CMD_READ: state_q <= SQ_CMD_VTIME;

        SQ_CMD_VTIME: begin
          if (seq_vt_valid && vt_req_ready) begin
            request_done_q <= 1'b1;
          end
          if (vtime_waited) begin
            request_done_q <= 1'b0;
            unique case (cmd_op_q)
              CMD_CFG_TENANT: begin
                if (record_q.configured && (record_q.cls != cmd_class_q)) begin
                  state_q <= SQ_CMD_RUN;
                end else begin
                  state_q <= SQ_WRITE_BACK;
                end
              end
              CMD_SET_TENANT_RATE: state_q <= SQ_WRITE_BACK;
              CMD_ADD_FLOW:        state_q <= SQ_CMD_FLOW;
              default:             state_q <= SQ_CMD_RUN;
            endcase
          end
        end

        SQ_CMD_FLOW: begin
          if (phase_1) begin
            state_q <= SQ_CMD_LINK;
          end
        end

        SQ_CMD_LINK: begin
          if (link_ready) begin
            state_q <= SQ_IDLE;
          end
        end

        // A moved flow is placed in its new tenant as a held release job.
        SQ_CMD_RUN: begin
          if (cmd_done) begin
            state_q <= SQ_WRITE_BACK;
          end
          if (cmd_place) begin
            event_held_q  <= 1'b1;
            held_tenant_q <= move_tenant;
          end
        end

        // Event at its visibility cycle
        SQ_EV_LOOKUP: begin
          if (phase_0) begin
            state_q <= SQ_EV_RECORD;
          end
        end

        SQ_EV_RECORD: begin
          if (lookup_rsp_valid) begin
            state_q <= SQ_EV_TENANT;
          end
        end

        // A released flow is looked up as an event job is, and then takes
        // the event path as a new backlog.
        SQ_RL_LOOKUP: begin
          if (phase_0) begin
            state_q <= SQ_RL_RECORD;
          end
        end

        SQ_RL_RECORD: begin
          if (lookup_rsp_valid) begin
            state_q <= SQ_EV_TENANT;
          end
        end

        // A tenant with a refill in flight holds its events, and the
        // sequencer writes refill results meanwhile.
        SQ_EV_TENANT: begin
          if (probe_busy[PROBE_EVENT] || event_in_class) begin
            event_held_q  <= 1'b1;
            held_tenant_q <= tenant_q;
            state_q       <= SQ_IDLE;
          end else begin
            state_q <= SQ_EV_CLASSIFY;
          end
        end

        SQ_EV_CLASSIFY: begin
          if (seq_vt_valid) begin
            state_q <= SQ_EV_TAG;
          end else if (pace_check) begin
            state_q <= SQ_EV_PACE;
          end else if (event_backlog == BACKLOG_EMPTY) begin
            state_q <= SQ_EV_IDLE;
          end else begin
            state_q <= SQ_IDLE;
          end
        end

        SQ_EV_PACE: begin
          if (sh_req_valid && sh_req_ready) begin
            request_done_q <= 1'b1;
          end
          if (shaper_waited) begin
            request_done_q <= 1'b0;
            if (event_backlog == BACKLOG_EMPTY) begin
              state_q <= SQ_EV_IDLE;
            end else if (sh_rsp_due) begin
              state_q <= SQ_EV_RETAG;
            end else begin
              state_q <= SQ_EV_WAIT;
            end
          end
        end

        SQ_EV_RETAG: state_q <= SQ_EV_TAG;

        SQ_EV_WAIT: begin
          if (phase_0) begin
            state_q <= SQ_EV_LIST;
          end
        end

        SQ_EV_LIST: begin
          if (push_ready) begin
            state_q <= SQ_IDLE;
          end
        end

        SQ_EV_TAG: begin
          if (seq_vt_valid && vt_req_ready) begin
            request_done_q <= 1'b1;
          end
          if (vtime_waited && ((record_q.phase != TENANT_INACTIVE) || request_done_q)) begin
            state_q <= SQ_EV_WRITE;
          end
        end

        SQ_EV_WRITE: begin
          request_done_q <= 1'b0;
          if (phase_0) begin
            if (record_q.phase == TENANT_INACTIVE) begin
              state_q <= SQ_ACT_TAG;
            end else begin
              state_q <= becomes_head ? SQ_WRITE_BACK : SQ_EV_PUSH;
            end
          end
        end

        SQ_EV_IDLE: begin
          if (phase_0) begin
            state_q <= SQ_IDLE;
          end
        end

        SQ_EV_PUSH: begin
          if (flows_dec_ready) begin
            state_q <= SQ_WRITE_BACK;
          end
        end

        // Tenant listed in its class
        // A new backlog fills the bucket and waits while the tokens are
        // negative. A refill outcome waits with the release time of the
        // last grant unless that time is due.
        SQ_ACT_TAG: begin
          if (vtime_waited || class_tagged_q) begin
            if (activation_q && record_q.shaped) begin
              state_q <= SQ_ACT_FILL;
            end else if (!activation_q && (job_kind_q == JOB_OUTCOME) && record_q.shaped &&
                         record_q.grant_wait && !grant_due_q) begin
              state_q <= SQ_ACT_WAIT;
            end else begin
              state_q <= SQ_ACT_PUSH;
            end
          end
        end

        SQ_ACT_FILL: begin
          if (sh_req_valid && sh_req_ready) begin
            request_done_q <= 1'b1;
          end
          if (shaper_waited) begin
            request_done_q <= 1'b0;
            state_q        <= sh_rsp_wait ? SQ_ACT_WAIT : SQ_ACT_PUSH;
          end
        end

        SQ_ACT_WAIT: begin
          if (push_ready) begin
            state_q <= SQ_WRITE_BACK;
          end
        end

        SQ_ACT_PUSH: begin
          if (tenants_dec_ready) begin
            state_q <= SQ_WRITE_BACK;
          end
        end

        // Refill outcome at its visibility cycle
        SQ_OC_TENANT: state_q <= SQ_OC_CHOOSE;

        SQ_OC_CHOOSE: begin
          if (table_rd_data.head_valid) begin
            state_q <= SQ_ACT_TAG;
          end else if ((table_rd_data.flow_count != '0) && (job_kind_q != JOB_RELEASE)) begin
            state_q <= SQ_IDLE;
          end else begin
            state_q <= SQ_WRITE_BACK;
          end
        end

        // Decision
        SQ_DC_RESULT: state_q <= SQ_DC_TENANT;

        SQ_DC_TENANT: state_q <= SQ_DC_GRANT;

        SQ_DC_GRANT: begin
          if (phase_0) begin
            state_q <= SQ_DC_CHARGE;
          end
        end

        SQ_DC_CHARGE: state_q <= SQ_IDLE;

        // Refill result
        SQ_RF_READ: state_q <= SQ_RF_RECORD;

        SQ_RF_RECORD: state_q <= SQ_WRITE_BACK;

        SQ_WRITE_BACK: state_q <= SQ_IDLE;

        default: state_q <= SQ_IDLE;
      endcase

      // Listed tenants per class
      for (int unsigned index = 0; index < CLASSES; index++) begin
        class_count_q[index] <= class_count_q[index] +
            class_count_t'(class_listing && (record_q.cls == class_id_t'(index))) -
            class_count_t'(tenants_done && (class_q == class_id_t'(index))) -
            class_count_t'(cmd_leave && (record_q.cls == class_id_t'(index))) +
            class_count_t'(cmd_join && (cmd_class_q == class_id_t'(index)));
      end
    end
  end

endmodule
