// ============================================================================
// nmt_sched_steps.sv : sequencer state and job steps
// ============================================================================
module nmt_sched_steps
  import nmt_pkg::*;
  import nmt_sched_pkg::*;
#(
    parameter int unsigned CLASS_COUNT_W = TENANT_ID_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Unit handshakes
    input logic listing_ready,
    input logic link_ready,
    input logic push_ready,
    input logic vt_req_ready,

    // Job state and choice
    input logic        class_listing,
    input class_id_t   listing_class,
    input class_id_t   class_q,
    input cmd_op_e     cmd_op_q,
    input logic        grant_due_q,
    input job_kind_e   job_kind_q,
    input logic        phase_0,
    input logic        phase_1,
    // Whole records come in, and the steps use a few of their fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input tenant_rec_t record_q,
    input tenant_rec_t table_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        seq_vt_valid,
    input logic        take_command,
    input logic        take_continue,
    input logic        take_outcome,
    input logic        take_release,
    input logic        take_result,
    input logic        tenants_done,
    input logic        vtime_waited,
    input logic        cmd_done,
    input logic        cmd_leave,
    input logic        cmd_join,
    input class_id_t   cmd_class_q,

    // Sequencer state
    output seq_state_e                     state_q,
    output logic                           request_done_q,
    output logic                           result_job_q,
    output logic       [CLASS_COUNT_W-1:0] class_count_q [CLASSES]
);

  typedef logic [CLASS_COUNT_W-1:0] class_count_t;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q        <= SQ_IDLE;
      request_done_q <= 1'b0;
      result_job_q   <= 1'b0;
      for (int unsigned index = 0; index < CLASSES; index++) begin
        class_count_q[index] <= '0;
      end
    end else begin
      unique case (state_q)
        SQ_IDLE: begin
          request_done_q <= 1'b0;
          result_job_q   <= take_result;
          if (take_result) begin
            state_q <= SQ_RF_READ;
          end else if (take_continue) begin
            state_q <= SQ_DC_RESULT;
          end else if (take_command) begin
            state_q <= SQ_CMD_READ;
          end else if (take_outcome || take_release) begin
            state_q <= SQ_OC_TENANT;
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

        SQ_CMD_RUN: begin
          if (cmd_done) begin
            state_q <= SQ_WRITE_BACK;
          end
        end

        // Tenant listed in its class
        // A refill outcome waits with the release time of the last grant
        // unless that time is due.
        SQ_ACT_TAG: begin
          if (vtime_waited) begin
            if ((job_kind_q == JOB_OUTCOME) && record_q.shaped && record_q.grant_wait &&
                !grant_due_q) begin
              state_q <= SQ_ACT_WAIT;
            end else begin
              state_q <= SQ_ACT_PUSH;
            end
          end
        end

        SQ_ACT_WAIT: begin
          if (push_ready) begin
            state_q <= SQ_WRITE_BACK;
          end
        end

        SQ_ACT_PUSH: begin
          if (listing_ready) begin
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
            class_count_t'(class_listing && (listing_class == class_id_t'(index))) -
            class_count_t'(tenants_done && (class_q == class_id_t'(index))) -
            class_count_t'(cmd_leave && (record_q.cls == class_id_t'(index))) +
            class_count_t'(cmd_join && (cmd_class_q == class_id_t'(index)));
      end
    end
  end

endmodule
