// ============================================================================
// nmt_flowtab_links.sv : per-tenant lists of added flows
// ============================================================================
module nmt_flowtab_links
  import nmt_pkg::*;
  import nmt_flowtab_pkg::*;
#(
    parameter int unsigned NUM_FLOWS   = FLOWS,
    parameter int unsigned NUM_TENANTS = TENANTS
) (
    input logic clk,
    input logic rst_n,

    // Initialization walk
    input logic                         init_en,
    input logic [$clog2(NUM_FLOWS)-1:0] init_addr,

    // Requests
    input  logic                               req_valid,
    output logic                               req_ready,
    input  link_op_e                           req_op,
    input  flow_id_t                           req_flow,
    input  logic     [$clog2(NUM_TENANTS)-1:0] req_tenant,

    // Responses
    output logic        rsp_valid,
    output link_op_e    rsp_op,
    output flow_link_t  rsp_head,
    output flow_count_t rsp_count,
    output flow_link_t  rsp_next
);

  localparam int unsigned FLOW_ADDR_W = $clog2(NUM_FLOWS);
  localparam int unsigned TENANT_ADDR_W = $clog2(NUM_TENANTS);

  typedef struct packed {
    flow_link_t  head;
    flow_count_t count;
  } tenant_list_t;

  localparam int unsigned TENANT_LIST_W = $bits(tenant_list_t);
  localparam int unsigned FLOW_LINK_W = $bits(flow_link_t);

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------
  // An operation reads in its first cycle and writes in its second. Add
  // needs a third cycle for the old head's back link, because the new flow's
  // own back link takes the prev port in the second.
  typedef enum logic [1:0] {
    SEQ_IDLE   = 2'd0,
    SEQ_UPDATE = 2'd1,
    SEQ_LINK   = 2'd2
  } seq_state_e;

  seq_state_e                     seq_state;
  link_op_e                       op_q;
  flow_id_t                       flow_q;
  logic       [  FLOW_ADDR_W-1:0] flow_addr_q;
  logic       [TENANT_ADDR_W-1:0] tenant_q;
  flow_link_t                     old_head_q;
  logic                           accept;

  assign req_ready = (seq_state == SEQ_IDLE) && !init_en;
  assign accept    = req_valid && req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_state <= SEQ_IDLE;
    end else begin
      case (seq_state)
        SEQ_IDLE:   seq_state <= accept ? SEQ_UPDATE : SEQ_IDLE;
        SEQ_UPDATE: seq_state <= (op_q == LINK_ADD) ? SEQ_LINK : SEQ_IDLE;
        default:    seq_state <= SEQ_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      op_q        <= req_op;
      flow_q      <= req_flow;
      flow_addr_q <= FLOW_ADDR_W'(req_flow);
      tenant_q    <= req_tenant;
    end
  end

  // --------------------------------------------------------------------------
  // RAMs
  // --------------------------------------------------------------------------
  tenant_list_t                     list_rd_data;
  tenant_list_t                     list_wr_data;
  logic                             list_wr_en;
  flow_link_t                       next_rd_data;
  flow_link_t                       next_wr_data;
  flow_link_t                       prev_rd_data;
  flow_link_t                       prev_wr_data;
  logic                             next_wr_en;
  logic                             prev_wr_en;

  logic         [TENANT_ADDR_W-1:0] list_wr_addr;
  logic         [  FLOW_ADDR_W-1:0] next_wr_addr;
  logic         [  FLOW_ADDR_W-1:0] prev_wr_addr;


  nmt_ram_1r1w #(
      .WIDTH(TENANT_LIST_W),
      .DEPTH(NUM_TENANTS)
  ) u_list_ram (
      .clk    (clk),
      .rd_en  (accept),
      .rd_addr(req_tenant),
      .rd_data(list_rd_data),
      .wr_en  (list_wr_en),
      .wr_addr(list_wr_addr),
      .wr_data(list_wr_data)
  );

  nmt_ram_1r1w #(
      .WIDTH(FLOW_LINK_W),
      .DEPTH(NUM_FLOWS)
  ) u_next_ram (
      .clk    (clk),
      .rd_en  (accept),
      .rd_addr(FLOW_ADDR_W'(req_flow)),
      .rd_data(next_rd_data),
      .wr_en  (next_wr_en),
      .wr_addr(next_wr_addr),
      .wr_data(next_wr_data)
  );

  nmt_ram_1r1w #(
      .WIDTH(FLOW_LINK_W),
      .DEPTH(NUM_FLOWS)
  ) u_prev_ram (
      .clk    (clk),
      .rd_en  (accept),
      .rd_addr(FLOW_ADDR_W'(req_flow)),
      .rd_data(prev_rd_data),
      .wr_en  (prev_wr_en),
      .wr_addr(prev_wr_addr),
      .wr_data(prev_wr_data)
  );

  // --------------------------------------------------------------------------
  // Updates
  // --------------------------------------------------------------------------
  logic updating;
  logic linking;

  assign updating = (seq_state == SEQ_UPDATE);
  assign linking  = (seq_state == SEQ_LINK);

  always_ff @(posedge clk) begin
    if (updating) begin
      old_head_q <= list_rd_data.head;
    end
  end

  always_comb begin
    list_wr_en   = 1'b0;
    list_wr_data = list_rd_data;
    next_wr_en   = 1'b0;
    next_wr_addr = flow_addr_q;
    next_wr_data = '0;
    prev_wr_en   = 1'b0;
    prev_wr_addr = flow_addr_q;
    prev_wr_data = '0;

    if (updating) begin
      case (op_q)
        // Insert at the head
        LINK_ADD: begin
          list_wr_en              = 1'b1;
          list_wr_data.head.valid = 1'b1;
          list_wr_data.head.flow  = flow_q;
          list_wr_data.count      = list_rd_data.count + 1'b1;
          next_wr_en              = 1'b1;
          next_wr_data            = list_rd_data.head;
          prev_wr_en              = 1'b1;
        end

        // Unlink from both neighbours
        LINK_REMOVE: begin
          list_wr_en         = 1'b1;
          list_wr_data.count = list_rd_data.count - 1'b1;
          if (prev_rd_data.valid) begin
            next_wr_en   = 1'b1;
            next_wr_addr = FLOW_ADDR_W'(prev_rd_data.flow);
            next_wr_data = next_rd_data;
          end else begin
            list_wr_data.head = next_rd_data;
          end
          if (next_rd_data.valid) begin
            prev_wr_en   = 1'b1;
            prev_wr_addr = FLOW_ADDR_W'(next_rd_data.flow);
            prev_wr_data = prev_rd_data;
          end
        end

        LINK_CLEAR: begin
          list_wr_en   = 1'b1;
          list_wr_data = '0;
        end

        default: begin
        end
      endcase
    end

    if (linking && old_head_q.valid) begin
      prev_wr_en         = 1'b1;
      prev_wr_addr       = FLOW_ADDR_W'(old_head_q.flow);
      prev_wr_data.valid = 1'b1;
      prev_wr_data.flow  = flow_q;
    end

    // The walk clears the tenant lists. Links need no clearing, because each
    // is written before it is read.
    list_wr_addr = tenant_q;
    if (init_en) begin
      list_wr_en   = {1'b0, init_addr} < (FLOW_ADDR_W + 1)'(NUM_TENANTS);
      list_wr_addr = TENANT_ADDR_W'(init_addr);
      list_wr_data = '0;
    end
  end

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------
  assign rsp_valid = updating;
  assign rsp_op    = op_q;
  assign rsp_head  = list_rd_data.head;
  assign rsp_count = list_rd_data.count;
  assign rsp_next  = next_rd_data;

endmodule
