// ============================================================================
// nmt_sched_cmd.sv : flow and tenant command effects
// ============================================================================
module nmt_sched_cmd
  import nmt_pkg::*;
  import nmt_flowtab_pkg::flow_status_t;
  import nmt_flowtab_pkg::flow_tags_t;
  import nmt_flowtab_pkg::flow_link_t;
  import nmt_flowtab_pkg::link_op_e;
  import nmt_flowtab_pkg::LINK_REMOVE;
  import nmt_flowtab_pkg::LINK_READ_TENANT;
  import nmt_flowtab_pkg::LINK_READ_NEXT;
  import nmt_flowtab_pkg::LINK_CLEAR;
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
    output logic         write_tags_en,
    output flow_tags_t   write_tags,
    output logic         link_valid,
    input  logic         link_ready,
    output link_op_e     link_op,
    output flow_id_t     link_flow,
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
    output olist_entry_t tenants_entry,
    input  logic         tenants_rsp_valid,
    input  olist_op_e    tenants_rsp_op,

    // Clamp of V_t after a new head is chosen
    output logic vt_valid,
    input  logic vt_ready,
    output key_t vt_key,

    // Job end and tenant record changes, and effects still in hand
    output logic        busy,
    output logic        done,
    output logic        class_leave,
    output logic        record_load,
    output tenant_rec_t record_out,
    output logic        head_load,

    // Flows made free, from commands and from the event path
    input  logic     event_note_valid,
    input  flow_id_t event_note_flow,
    output logic     note_valid,
    input  logic     note_ready,
    output flow_id_t note_flow,
    output logic     note_free
);

  localparam int unsigned PRODUCT_W = LEN_W + INV_WEIGHT_W;

  typedef logic [PRODUCT_W-1:0] product_t;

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
    CS_FLOW_WRITE,
    CS_LINK,
    CS_WALK_START,
    CS_WALK_HEAD,
    CS_WALK_READ,
    CS_WALK_READ_WAIT,
    CS_WALK_EXTRACT,
    CS_WALK_EXTRACT_WAIT,
    CS_WALK_WRITE,
    CS_WALK_TENANT,
    CS_WALK_TENANT_WAIT,
    CS_WALK_CLEAR,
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
  flow_id_t     walk_flow_q;
  flow_link_t   walk_next_q;
  flow_status_t walk_status_q;
  logic         walk_linked_q;

  // --------------------------------------------------------------------------
  // Flow state of the command
  // --------------------------------------------------------------------------
  logic         flow_listed;
  logic         flow_head;
  logic         flow_busy;
  logic         tenant_listed;
  logic         rekey_flow;
  logic         rekey_tenant;

  assign flow_listed = (flow_status_q.state == FS_LISTED) || (flow_status_q.state == FS_PARKED);
  assign flow_head = flow_status_q.state == FS_HEAD;
  assign flow_busy = (flow_status_q.state == FS_IN_SERVICE) || (flow_status_q.state == FS_WAITING);
  assign tenant_listed = record_q.phase == TENANT_LISTED;

  assign rekey_flow = (cmd_op == CMD_SET_FLOW_WEIGHT) && flow_listed;
  assign rekey_tenant = tenant_listed &&
      ((cmd_op == CMD_SET_TENANT_WEIGHT) || ((cmd_op == CMD_REMOVE_FLOW) && flow_head));

  // --------------------------------------------------------------------------
  // Tag products
  // --------------------------------------------------------------------------
  // F = S + L x w^-1 of the flow with its new weight, and the tenant's start
  // tag recovered from its finish tag and the head it was keyed with.
  product_t    flow_product_q;
  product_t    tenant_old_product_q;
  product_t    tenant_new_product_q;
  len_t        tenant_new_len;
  inv_weight_t tenant_new_weight;

  // The record input holds the tenant as it stood at the effect cycle.
  assign tenant_new_len = head_found_q ? record_q.head_len : record.head_len;
  assign tenant_new_weight = (cmd_op == CMD_SET_TENANT_WEIGHT) ? cmd_inv_weight : record.inv_weight;

  always_ff @(posedge clk) begin
    flow_product_q       <= product_t'(flow_len_q) * product_t'(cmd_inv_weight);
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= CS_IDLE;
    end else begin
      unique case (state_q)
        CS_IDLE: begin
          if (active) begin
            unique case (cmd_op)
              CMD_SET_TENANT_WEIGHT: state_q <= CS_TENANT_PRODUCT;
              CMD_FLUSH_TENANT:      state_q <= CS_WALK_START;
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

        // A flow that is already free or leaving changes nothing. A removed
        // flow that is free at E is reported at once, so that the command
        // unit can take the next command on it.
        CS_CHOOSE: begin
          if (!flow_status_q.added || flow_status_q.remove_pending) begin
            state_q <= CS_DONE;
          end else begin
            unique case (cmd_op)
              CMD_REMOVE_FLOW: begin
                if (!flow_busy && !note_room) begin
                  state_q <= CS_CHOOSE;
                end else if (flow_listed) begin
                  state_q <= CS_FLOW_EXTRACT;
                end else if (flow_head) begin
                  state_q <= CS_DEQ;
                end else begin
                  state_q <= CS_FLOW_WRITE;
                end
              end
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
          if (rekey_tenant) begin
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

        CS_TENANT_EXTRACT_WAIT: begin
          if (tenants_answer) begin
            if ((cmd_op == CMD_SET_TENANT_WEIGHT) || head_found_q) begin
              state_q <= CS_TENANT_PUSH;
            end else begin
              state_q <= CS_FLOW_WRITE;
            end
          end
        end

        CS_TENANT_PUSH: begin
          if (tenants_ready) begin
            state_q <= (cmd_op == CMD_SET_TENANT_WEIGHT) ? CS_DONE : CS_FLOW_WRITE;
          end
        end

        CS_FLOW_WRITE: begin
          if (phase_1) begin
            state_q <= (cmd_op == CMD_REMOVE_FLOW) ? CS_LINK : CS_DONE;
          end
        end

        CS_LINK: begin
          if (link_ready) begin
            state_q <= CS_DONE;
          end
        end

        // Flush: one link read and one record read per flow of the tenant,
        // issued together
        CS_WALK_START: begin
          if (link_ready) begin
            state_q <= CS_WALK_HEAD;
          end
        end

        CS_WALK_HEAD: begin
          if (link_rsp_valid && (link_rsp_op == LINK_READ_TENANT)) begin
            state_q <= link_rsp_head.valid ? CS_WALK_READ : CS_WALK_TENANT;
          end
        end

        CS_WALK_READ: begin
          if (phase_1 && (walk_linked_q || link_ready)) begin
            state_q <= CS_WALK_READ_WAIT;
          end
        end

        CS_WALK_READ_WAIT: begin
          if (read_rsp_valid) begin
            if ((read_rsp_status.state == FS_LISTED) || (read_rsp_status.state == FS_PARKED)) begin
              state_q <= CS_WALK_EXTRACT;
            end else begin
              state_q <= CS_WALK_WRITE;
            end
          end
        end

        CS_WALK_EXTRACT: begin
          if (flows_ready) begin
            state_q <= CS_WALK_EXTRACT_WAIT;
          end
        end

        CS_WALK_EXTRACT_WAIT: begin
          if (flows_answer) begin
            state_q <= CS_WALK_WRITE;
          end
        end

        CS_WALK_WRITE: begin
          if (phase_1 && note_room) begin
            state_q <= walk_next_q.valid ? CS_WALK_READ : CS_WALK_TENANT;
          end
        end

        CS_WALK_TENANT: begin
          if (!tenant_listed) begin
            state_q <= CS_WALK_CLEAR;
          end else if (tenants_ready) begin
            state_q <= CS_WALK_TENANT_WAIT;
          end
        end

        CS_WALK_TENANT_WAIT: begin
          if (tenants_answer) begin
            state_q <= CS_WALK_CLEAR;
          end
        end

        CS_WALK_CLEAR: begin
          if (link_ready) begin
            state_q <= CS_DONE;
          end
        end

        CS_DONE: state_q <= CS_IDLE;

        default: state_q <= CS_IDLE;
      endcase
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

    if (state_q == CS_FLOW_EXTRACT_WAIT && flows_answer && (cmd_op == CMD_REMOVE_FLOW)) begin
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
      if (cmd_op == CMD_REMOVE_FLOW) begin
        record_q.head_valid <= head_found_q;
      end
    end

    if (state_q == CS_TENANT_EXTRACT_WAIT && tenants_answer) begin
      if ((cmd_op == CMD_SET_TENANT_WEIGHT) || head_found_q) begin
        record_q.finish <= tenant_finish_q;
      end else begin
        record_q.phase <= TENANT_INACTIVE;
      end
    end

    // Flush walk
    if (state_q == CS_WALK_HEAD) begin
      walk_flow_q <= link_rsp_head.flow;
    end
    if (state_q == CS_WALK_WRITE && phase_1 && note_room) begin
      walk_flow_q <= walk_next_q.flow;
    end
    if (link_rsp_valid && (link_rsp_op == LINK_READ_NEXT)) begin
      walk_next_q <= link_rsp_next;
    end
    if (state_q == CS_WALK_READ_WAIT) begin
      walk_status_q <= read_rsp_status;
    end
    if (state_q != CS_WALK_READ) begin
      walk_linked_q <= 1'b0;
    end else if (link_valid && link_ready) begin
      walk_linked_q <= 1'b1;
    end

    // Every flow leaves, so the tenant keeps no head and no listed flow. A
    // refilling tenant goes inactive at its outcome and a waiting one at its
    // release.
    if (state_q == CS_WALK_TENANT) begin
      record_q.head_valid <= 1'b0;
      record_q.flow_count <= '0;
    end
    if (state_q == CS_WALK_TENANT_WAIT && tenants_answer) begin
      record_q.phase <= TENANT_INACTIVE;
    end

    if (state_q == CS_DONE && cmd_op == CMD_SET_TENANT_WEIGHT) begin
      record_q.inv_weight <= cmd_inv_weight;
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
  logic       walk_busy;

  assign walk_busy = (walk_status_q.state == FS_IN_SERVICE) || (walk_status_q.state == FS_WAITING);

  always_comb begin
    tags_new = flow_tags_q;
    unique case (cmd_op)
      CMD_SET_FLOW_WEIGHT: begin
        tags_new.inv_weight = cmd_inv_weight;
        if (flow_listed || flow_head) begin
          tags_new.finish = flow_finish_q;
        end
      end
      CMD_SET_FLOW_RATE: tags_new.inv_rate = cmd_pace;
      default:           ;
    endcase
  end

  always_comb begin
    read_valid = 1'b0;
    read_flow = cmd_flow;
    write_valid = 1'b0;
    write_flow = cmd_flow;
    write_status_en = 1'b0;
    write_status = '0;
    write_tags_en = 1'b0;
    write_tags = tags_new;
    link_valid = 1'b0;
    link_op = LINK_REMOVE;
    link_flow = cmd_flow;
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
    tenants_entry = '{
        id: entry_id_t'(cmd_tenant),
        rank: tag_key(tenant_finish_q),
        key: tag_key(tenant_start_q)
    };
    vt_valid = 1'b0;
    vt_key = clamp_key_q;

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
      end
      CS_FLOW_WRITE: begin
        write_valid = phase_1;
        if (cmd_op == CMD_REMOVE_FLOW) begin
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
      CS_WALK_START: begin
        link_valid = 1'b1;
        link_op    = LINK_READ_TENANT;
      end
      CS_WALK_READ: begin
        link_valid = !walk_linked_q;
        link_op    = LINK_READ_NEXT;
        link_flow  = walk_flow_q;
        read_valid = phase_1 && (walk_linked_q || link_ready);
        read_flow  = walk_flow_q;
      end
      CS_WALK_EXTRACT: begin
        flows_valid    = 1'b1;
        flows_entry.id = entry_id_t'(walk_flow_q);
      end
      CS_WALK_WRITE: begin
        write_valid     = phase_1 && note_room;
        write_flow      = walk_flow_q;
        write_status_en = 1'b1;
        if (walk_busy) begin
          write_status                = walk_status_q;
          write_status.remove_pending = 1'b1;
        end
      end
      CS_WALK_TENANT:    tenants_valid = tenant_listed;
      CS_WALK_CLEAR: begin
        link_valid = 1'b1;
        link_op    = LINK_CLEAR;
      end
      default:           ;
    endcase
  end

  // --------------------------------------------------------------------------
  // Job end
  // --------------------------------------------------------------------------
  assign done = state_q == CS_DONE;
  assign record_load = state_q == CS_DONE;
  assign record_out = record_q;
  assign head_load = (state_q == CS_DONE) && head_found_q;
  assign class_leave = ((state_q == CS_TENANT_EXTRACT_WAIT) && tenants_answer &&
      (cmd_op == CMD_REMOVE_FLOW) && !head_found_q) ||
      ((state_q == CS_WALK_TENANT_WAIT) && tenants_answer);

  // --------------------------------------------------------------------------
  // Notes
  // --------------------------------------------------------------------------
  // A note is of a flow made free, or of a flushed flow whose removal is
  // pending. Sequencer jobs are serial, so a command and the event path
  // never post in one cycle.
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

  assign own_note = ((state_q == CS_CHOOSE) && (cmd_op == CMD_REMOVE_FLOW) &&
      flow_status_q.added && !flow_status_q.remove_pending && !flow_busy && note_in_ready) ||
      ((state_q == CS_WALK_WRITE) && phase_1 && note_in_ready);
  assign note_room = note_in_ready;
  assign note_push = own_note || event_note_valid;

  always_comb begin
    note_in.free = 1'b1;
    note_in.flow = cmd_flow;
    if (event_note_valid) begin
      note_in.flow = event_note_flow;
    end else if (state_q == CS_WALK_WRITE) begin
      note_in.free = !walk_busy;
      note_in.flow = walk_flow_q;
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
