// ============================================================================
// nmt_sched_cmd_flush.sv : flush walk over a tenant's flow links
// ============================================================================
module nmt_sched_cmd_flush
  import nmt_pkg::*;
  import nmt_flowtab_pkg::flow_status_t;
  import nmt_flowtab_pkg::flow_link_t;
  import nmt_flowtab_pkg::link_op_e;
  import nmt_flowtab_pkg::LINK_READ_TENANT;
  import nmt_flowtab_pkg::LINK_READ_NEXT;
  import nmt_flowtab_pkg::LINK_CLEAR;
#(
    parameter int unsigned FLIGHT_W = 4
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic phase_1,
    input logic tenant_listed,

    // Flow table
    output logic         read_valid,
    output flow_id_t     read_flow,
    input  logic         read_rsp_valid,
    input  flow_status_t read_rsp_status,
    output logic         write_valid,
    output flow_id_t     write_flow,
    output flow_status_t write_status,
    output logic         link_valid,
    input  logic         link_ready,
    output link_op_e     link_op,
    output flow_id_t     link_flow,
    input  logic         link_rsp_valid,
    input  link_op_e     link_rsp_op,
    input  flow_link_t   link_rsp_head,
    input  flow_link_t   link_rsp_next,

    // Flow and tenant lists
    output logic     flows_valid,
    input  logic     flows_ready,
    output flow_id_t flows_flow,
    input  logic     flows_answer,
    output logic     tenants_valid,
    input  logic     tenants_ready,
    input  logic     tenants_answer,

    // Flows made free or left pending
    input  logic     note_room,
    output logic     note_valid,
    output flow_id_t note_flow,
    output logic     note_free,

    // Tenant left without flows, leaving its class, and walk end
    output logic clear_tenant,
    output logic class_leave,
    output logic done
);

  typedef enum logic [3:0] {
    FW_IDLE,
    FW_START,
    FW_HEAD,
    FW_READ,
    FW_READ_WAIT,
    FW_EXTRACT,
    FW_WRITE,
    FW_TENANT,
    FW_TENANT_WAIT,
    FW_CLEAR,
    FW_DONE
  } walk_state_e;

  walk_state_e                 state_q;
  flow_id_t                    flow_q;
  flow_link_t                  next_q;
  flow_status_t                status_q;
  logic                        linked_q;
  logic                        next_known_q;
  logic                        step;
  logic         [FLIGHT_W-1:0] flight_q;
  logic                        busy_flow;
  logic                        listed_flow;

  assign busy_flow = (status_q.state == FS_IN_SERVICE) || (status_q.state == FS_WAITING);
  assign step = (state_q == FW_WRITE) && phase_1 && note_room && next_known_q;
  assign listed_flow = (read_rsp_status.state == FS_LISTED) || (read_rsp_status.state == FS_PARKED);

  // --------------------------------------------------------------------------
  // Steps
  // --------------------------------------------------------------------------
  // One link read and one record read per flow, issued together, and for
  // the next flow in the cycle that writes the last one. Extracts are not
  // waited for one by one, and the walk ends only when every answer is
  // back, so that no answer reaches the next command.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= FW_IDLE;
    end else begin
      unique case (state_q)
        FW_IDLE: begin
          if (start) begin
            state_q <= FW_START;
          end
        end

        FW_START: begin
          if (link_ready) begin
            state_q <= FW_HEAD;
          end
        end

        FW_HEAD: begin
          if (link_rsp_valid && (link_rsp_op == LINK_READ_TENANT)) begin
            state_q <= link_rsp_head.valid ? FW_READ : FW_TENANT;
          end
        end

        FW_READ: begin
          if (phase_1 && (linked_q || link_ready)) begin
            state_q <= FW_READ_WAIT;
          end
        end

        FW_READ_WAIT: begin
          if (read_rsp_valid) begin
            state_q <= listed_flow ? FW_EXTRACT : FW_WRITE;
          end
        end

        FW_EXTRACT: begin
          if (flows_ready) begin
            state_q <= FW_WRITE;
          end
        end

        FW_WRITE: begin
          if (step) begin
            if (!next_q.valid) begin
              state_q <= FW_TENANT;
            end else begin
              state_q <= link_ready ? FW_READ_WAIT : FW_READ;
            end
          end
        end

        FW_TENANT: begin
          if (flight_q == '0) begin
            if (!tenant_listed) begin
              state_q <= FW_CLEAR;
            end else if (tenants_ready) begin
              state_q <= FW_TENANT_WAIT;
            end
          end
        end

        FW_TENANT_WAIT: begin
          if (tenants_answer) begin
            state_q <= FW_CLEAR;
          end
        end

        FW_CLEAR: begin
          if (link_ready) begin
            state_q <= FW_DONE;
          end
        end

        FW_DONE: state_q <= FW_IDLE;

        default: state_q <= FW_IDLE;
      endcase
    end
  end

  // Extracts in flight, and the next link of the flow in hand, known once
  // its answer is back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_q     <= '0;
      next_known_q <= 1'b0;
    end else begin
      flight_q <= flight_q + FLIGHT_W'(flows_valid && flows_ready) - FLIGHT_W'(flows_answer);
      if (link_valid && link_ready && (link_op == LINK_READ_NEXT)) begin
        next_known_q <= 1'b0;
      end else if (link_rsp_valid && (link_rsp_op == LINK_READ_NEXT)) begin
        next_known_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Walk position
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (state_q == FW_HEAD) begin
      flow_q <= link_rsp_head.flow;
    end
    if (step) begin
      flow_q <= next_q.flow;
    end
    if (link_rsp_valid && (link_rsp_op == LINK_READ_NEXT)) begin
      next_q <= link_rsp_next;
    end

    if (state_q == FW_READ_WAIT) begin
      status_q <= read_rsp_status;
    end
    if (state_q != FW_READ) begin
      linked_q <= 1'b0;
    end else if (link_valid && link_ready) begin
      linked_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------
  always_comb begin
    read_valid    = 1'b0;
    read_flow     = flow_q;
    write_valid   = 1'b0;
    write_flow    = flow_q;
    write_status  = '0;
    link_valid    = 1'b0;
    link_op       = LINK_READ_NEXT;
    link_flow     = '0;
    flows_valid   = 1'b0;
    flows_flow    = flow_q;
    tenants_valid = 1'b0;

    unique case (state_q)
      FW_START: begin
        link_valid = 1'b1;
        link_op    = LINK_READ_TENANT;
      end
      FW_READ: begin
        link_valid = !linked_q;
        link_flow  = flow_q;
        read_valid = phase_1 && (linked_q || link_ready);
      end
      FW_EXTRACT: flows_valid = 1'b1;
      FW_WRITE: begin
        write_valid = step;
        link_valid  = step && next_q.valid;
        link_flow   = next_q.flow;
        read_valid  = step && next_q.valid && link_ready;
        read_flow   = next_q.flow;
        if (busy_flow) begin
          write_status                = status_q;
          write_status.remove_pending = 1'b1;
        end
      end
      FW_TENANT:  tenants_valid = tenant_listed && (flight_q == '0);
      FW_CLEAR: begin
        link_valid = 1'b1;
        link_op    = LINK_CLEAR;
      end
      default:    ;
    endcase
  end

  // --------------------------------------------------------------------------
  // Notes and walk end
  // --------------------------------------------------------------------------
  // Every flow leaves, so the tenant keeps no head and no listed flow. A
  // refilling tenant goes inactive at its outcome and a waiting one at its
  // release.
  assign note_valid   = step;
  assign note_flow    = flow_q;
  assign note_free    = !busy_flow;
  assign clear_tenant = state_q == FW_TENANT;
  assign class_leave  = (state_q == FW_TENANT_WAIT) && tenants_answer;
  assign done         = state_q == FW_DONE;

endmodule
