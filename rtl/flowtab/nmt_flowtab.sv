// ============================================================================
// nmt_flowtab.sv : per-flow state table
// ============================================================================
module nmt_flowtab
  import nmt_pkg::*;
  import nmt_flowtab_pkg::*;
#(
    parameter int unsigned NUM_FLOWS     = FLOWS,
    parameter int unsigned NUM_TENANTS   = TENANTS,
    parameter bit          RECORD_READ_2 = 1'b0
) (
    input logic clk,
    input logic rst_n,

    nmt_flowtab_evt_if.store   evt,
    nmt_flowtab_sched_if.store sched,
    nmt_flowtab_rel_if.store   rel,
    nmt_flowtab_cmd_if.store   cmd,

    output logic init_done
);

  localparam int unsigned FLOW_ADDR_W = $clog2(NUM_FLOWS);
  localparam int unsigned TENANT_ADDR_W = $clog2(NUM_TENANTS);
  localparam int unsigned READ_LATENCY = 2;
  localparam int unsigned STATUS_WRITES = 3;
  localparam int unsigned RECORD_READS = 2;
  localparam int unsigned STATUS_READS = RECORD_READ_2 ? 3 : 2;
  localparam int unsigned TAG_READS = 2;

  typedef logic [FLOW_ADDR_W-1:0] flow_addr_t;

  if (NUM_FLOWS < 2 || (1 << FLOW_ADDR_W) != NUM_FLOWS || NUM_FLOWS > (1 << FLOW_ID_W)) begin : g_flows_check
    $error("nmt_flowtab: NUM_FLOWS must be a power of two that fits a flow id");
  end
  if (NUM_TENANTS < 2 || NUM_TENANTS > NUM_FLOWS || NUM_TENANTS > (1 << TENANT_ID_W)) begin : g_tenants_check
    $error("nmt_flowtab: NUM_TENANTS must fit a tenant id and not exceed NUM_FLOWS");
  end

  // --------------------------------------------------------------------------
  // Slot phase and initialization walk
  // --------------------------------------------------------------------------
  logic       phase;
  logic       walking;
  flow_addr_t walk_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase     <= PHASE_0;
      walking   <= 1'b1;
      walk_addr <= '0;
      init_done <= 1'b0;
    end else begin
      phase <= ~phase;
      if (walking) begin
        walk_addr <= walk_addr + 1'b1;
        if (walk_addr == flow_addr_t'(NUM_FLOWS - 1)) begin
          walking   <= 1'b0;
          init_done <= 1'b1;
        end
      end
    end
  end

  assign evt.phase       = phase;
  assign evt.init_done   = init_done;
  assign sched.phase     = phase;
  assign sched.init_done = init_done;
  assign rel.phase       = phase;
  assign rel.init_done   = init_done;
  assign cmd.phase       = phase;
  assign cmd.init_done   = init_done;

  // --------------------------------------------------------------------------
  // Port map
  // --------------------------------------------------------------------------
  // Clients that share a RAM port take it on alternate phases of the slot.
  // The command unit uses its phase 1 share only while the paths are quiet.
  //
  //   status write 0  event (both phases), command (phase 1)
  //   status write 1  grant (phase 0), release (phase 1)
  //   status write 2  refill (phase 0), push (phase 1)
  //   record read 0   event lookup (both phases)
  //   record read 1   refill (both phases), command (phase 1)
  //   record read 2   event status (both phases)
  //   tags read 0     re-key (both phases)
  //   tags read 1     refill (both phases), command (phase 1)
  //   tags write      re-key (both phases), command (phase 1)
  logic                             on_phase_0;
  logic                             on_phase_1;
  logic                             cmd_read;
  logic                             status_read;

  logic         [STATUS_WRITES-1:0] status_wr_en;
  flow_addr_t                       status_wr_addr[STATUS_WRITES];
  flow_status_t                     status_wr_data[STATUS_WRITES];
  logic         [ RECORD_READS-1:0] record_rd_en;
  flow_addr_t                       record_rd_addr[ RECORD_READS];
  logic         [ STATUS_READS-1:0] status_rd_en;
  flow_addr_t                       status_rd_addr[ STATUS_READS];
  logic                             tenant_wr_en;
  logic                             len_wr_en;
  logic                             tags_wr_en;
  flow_addr_t                       tags_wr_addr;
  flow_tags_t                       tags_wr_data;
  logic         [    TAG_READS-1:0] tags_rd_en;
  flow_addr_t                       tags_rd_addr  [    TAG_READS];

  assign on_phase_0 = (phase == PHASE_0);
  assign on_phase_1 = (phase == PHASE_1);
  assign cmd_read   = on_phase_1 && cmd.read_valid && !sched.refill_rd_valid;

  always_comb begin
    status_wr_en[0]   = evt.write_valid || (on_phase_1 && cmd.write_valid && cmd.write_status_en);
    status_wr_addr[0] = flow_addr_t'(evt.write_valid ? evt.write_flow : cmd.write_flow);
    status_wr_data[0] = evt.write_valid ? evt.write_status : cmd.write_status;

    status_wr_en[1]   = on_phase_0 ? sched.grant_valid : rel.release_valid;
    status_wr_addr[1] = flow_addr_t'(on_phase_0 ? sched.grant_flow : rel.release_flow);
    status_wr_data[1] = on_phase_0 ? sched.grant_status : rel.release_status;

    status_wr_en[2]   = on_phase_0 ? sched.refill_wr_valid : sched.push_valid;
    status_wr_addr[2] = flow_addr_t'(on_phase_0 ? sched.refill_wr_flow : sched.push_flow);
    status_wr_data[2] = on_phase_0 ? sched.refill_wr_status : sched.push_status;

    record_rd_en[0]   = evt.lookup_valid;
    record_rd_addr[0] = flow_addr_t'(evt.lookup_flow);
    record_rd_en[1]   = sched.refill_rd_valid || cmd_read;
    record_rd_addr[1] = flow_addr_t'(sched.refill_rd_valid ? sched.refill_rd_flow : cmd.read_flow);

    tenant_wr_en      = on_phase_1 && cmd.write_valid && cmd.write_tenant_en;
    len_wr_en         = evt.write_valid && evt.write_len_en;

    tags_wr_en        = evt.rekey_wr_valid || (on_phase_1 && cmd.write_valid && cmd.write_tags_en);
    tags_wr_addr      = flow_addr_t'(evt.rekey_wr_valid ? evt.rekey_wr_flow : cmd.write_flow);
    tags_wr_data      = evt.rekey_wr_valid ? evt.rekey_wr_tags : cmd.write_tags;
    tags_rd_en[0]     = evt.rekey_rd_valid;
    tags_rd_addr[0]   = flow_addr_t'(evt.rekey_rd_flow);
    tags_rd_en[1]     = record_rd_en[1];
    tags_rd_addr[1]   = record_rd_addr[1];

    for (int unsigned port = 0; port < RECORD_READS; port++) begin
      status_rd_en[port]   = record_rd_en[port];
      status_rd_addr[port] = record_rd_addr[port];
    end
  end

  // Record read 2 exists only when the client drives it, so that a client
  // without it leaves the inputs unconnected.
  if (RECORD_READ_2) begin : g_status_read
    assign status_read = evt.status_rd_valid;
    always_comb begin
      status_rd_en[RECORD_READS]   = status_read;
      status_rd_addr[RECORD_READS] = flow_addr_t'(evt.status_rd_flow);
    end
  end else begin : g_no_status_read
    assign status_read = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Memories
  // --------------------------------------------------------------------------
  flow_status_t status_rd_data[STATUS_READS];
  tenant_id_t   tenant_rd_data[RECORD_READS];
  len_t         len_rd_data   [RECORD_READS];
  flow_tags_t   tags_rd_data  [   TAG_READS];
  tenant_id_t   tenant_wr_data[           1];
  len_t         len_wr_data   [           1];
  flow_addr_t   tenant_wr_addr[           1];
  flow_addr_t   len_wr_addr   [           1];
  flow_tags_t   tags_wr_word  [           1];
  flow_addr_t   tags_wr_index [           1];

  assign tenant_wr_addr[0] = flow_addr_t'(cmd.write_flow);
  assign tenant_wr_data[0] = cmd.write_tenant;
  assign len_wr_addr[0]    = flow_addr_t'(evt.write_flow);
  assign len_wr_data[0]    = evt.write_len;
  assign tags_wr_index[0]  = tags_wr_addr;
  assign tags_wr_word[0]   = tags_wr_data;

  nmt_flowtab_mem #(
      .WIDTH      (STATUS_W),
      .DEPTH      (NUM_FLOWS),
      .READ_PORTS (STATUS_READS),
      .WRITE_PORTS(STATUS_WRITES)
  ) u_status (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_en  (walking),
      .init_addr(walk_addr),
      .wr_en    (status_wr_en),
      .wr_addr  (status_wr_addr),
      .wr_data  (status_wr_data),
      .rd_en    (status_rd_en),
      .rd_addr  (status_rd_addr),
      .rd_data  (status_rd_data)
  );

  nmt_flowtab_mem #(
      .WIDTH      (TENANT_ID_W),
      .DEPTH      (NUM_FLOWS),
      .READ_PORTS (RECORD_READS),
      .WRITE_PORTS(1)
  ) u_tenant (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_en  (walking),
      .init_addr(walk_addr),
      .wr_en    (tenant_wr_en),
      .wr_addr  (tenant_wr_addr),
      .wr_data  (tenant_wr_data),
      .rd_en    (record_rd_en),
      .rd_addr  (record_rd_addr),
      .rd_data  (tenant_rd_data)
  );

  nmt_flowtab_mem #(
      .WIDTH      (LEN_W),
      .DEPTH      (NUM_FLOWS),
      .READ_PORTS (RECORD_READS),
      .WRITE_PORTS(1)
  ) u_len (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_en  (walking),
      .init_addr(walk_addr),
      .wr_en    (len_wr_en),
      .wr_addr  (len_wr_addr),
      .wr_data  (len_wr_data),
      .rd_en    (record_rd_en),
      .rd_addr  (record_rd_addr),
      .rd_data  (len_rd_data)
  );

  nmt_flowtab_mem #(
      .WIDTH      (TAGS_W),
      .DEPTH      (NUM_FLOWS),
      .READ_PORTS (TAG_READS),
      .WRITE_PORTS(1)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_en  (walking),
      .init_addr(walk_addr),
      .wr_en    (tags_wr_en),
      .wr_addr  (tags_wr_index),
      .wr_data  (tags_wr_word),
      .rd_en    (tags_rd_en),
      .rd_addr  (tags_rd_addr),
      .rd_data  (tags_rd_data)
  );

  // --------------------------------------------------------------------------
  // Read responses
  // --------------------------------------------------------------------------
  logic [READ_LATENCY-1:0] lookup_pipe;
  logic [READ_LATENCY-1:0] refill_pipe;
  logic [READ_LATENCY-1:0] cmd_read_pipe;
  logic [READ_LATENCY-1:0] rekey_pipe;
  logic [READ_LATENCY-1:0] status_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_pipe   <= '0;
      refill_pipe   <= '0;
      cmd_read_pipe <= '0;
      rekey_pipe    <= '0;
      status_pipe   <= '0;
    end else begin
      lookup_pipe   <= {lookup_pipe[0], evt.lookup_valid};
      refill_pipe   <= {refill_pipe[0], sched.refill_rd_valid};
      cmd_read_pipe <= {cmd_read_pipe[0], cmd_read};
      rekey_pipe    <= {rekey_pipe[0], evt.rekey_rd_valid};
      status_pipe   <= {status_pipe[0], status_read};
    end
  end

  assign evt.lookup_rsp_valid    = lookup_pipe[READ_LATENCY-1];
  assign evt.lookup_rsp_status   = status_rd_data[0];
  assign evt.lookup_rsp_tenant   = tenant_rd_data[0];
  assign evt.lookup_rsp_len      = len_rd_data[0];
  assign evt.rekey_rsp_valid     = rekey_pipe[READ_LATENCY-1];
  assign evt.rekey_rsp_tags      = tags_rd_data[0];

  assign sched.refill_rsp_valid  = refill_pipe[READ_LATENCY-1];
  assign sched.refill_rsp_status = status_rd_data[1];
  assign sched.refill_rsp_tenant = tenant_rd_data[1];
  assign sched.refill_rsp_len    = len_rd_data[1];
  assign sched.refill_rsp_tags   = tags_rd_data[1];

  assign evt.status_rsp_valid    = status_pipe[READ_LATENCY-1];
  assign evt.status_rsp_status   = RECORD_READ_2 ? status_rd_data[STATUS_READS-1] : '0;

  assign cmd.read_rsp_valid      = cmd_read_pipe[READ_LATENCY-1];
  assign cmd.read_rsp_status     = status_rd_data[1];
  assign cmd.read_rsp_tenant     = tenant_rd_data[1];
  assign cmd.read_rsp_len        = len_rd_data[1];
  assign cmd.read_rsp_tags       = tags_rd_data[1];

  // --------------------------------------------------------------------------
  // Tenant flow lists
  // --------------------------------------------------------------------------
  nmt_flowtab_links #(
      .NUM_FLOWS  (NUM_FLOWS),
      .NUM_TENANTS(NUM_TENANTS)
  ) u_links (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_en   (walking),
      .init_addr (walk_addr),
      .req_valid (cmd.link_valid),
      .req_ready (cmd.link_ready),
      .req_op    (cmd.link_op),
      .req_flow  (cmd.link_flow),
      .req_tenant(TENANT_ADDR_W'(cmd.link_tenant)),
      .rsp_valid (cmd.link_rsp_valid),
      .rsp_op    (cmd.link_rsp_op),
      .rsp_head  (cmd.link_rsp_head),
      .rsp_count (cmd.link_rsp_count),
      .rsp_next  (cmd.link_rsp_next)
  );

endmodule
