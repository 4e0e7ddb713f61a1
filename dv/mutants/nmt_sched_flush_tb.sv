// ============================================================================
// nmt_sched_flush_tb.sv : flush walk against flow table and list models
// ============================================================================
`timescale 1ns / 1ps

module nmt_sched_flush_tb
  import nmt_pkg::*;
  import nmt_flowtab_pkg::*;
#(
    parameter int unsigned FLUSHES   = 300,
    parameter int unsigned MAX_FLOWS = 8
);

  localparam int unsigned LATENCY = 3;
  localparam int unsigned WATCHDOG = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  logic         start;
  logic         phase_1;
  logic         tenant_listed;
  logic         read_valid;
  flow_id_t     read_flow;
  logic         read_rsp_valid;
  flow_status_t read_rsp_status;
  logic         write_valid;
  flow_id_t     write_flow;
  flow_status_t write_status;
  logic         link_valid;
  logic         link_ready;
  link_op_e     link_op;
  flow_id_t     link_flow;
  logic         link_rsp_valid;
  link_op_e     link_rsp_op;
  flow_link_t   link_rsp_head;
  flow_link_t   link_rsp_next;
  logic         flows_valid;
  logic         flows_ready;
  flow_id_t     flows_flow;
  logic         flows_answer;
  logic         tenants_valid;
  logic         tenants_ready;
  logic         tenants_answer;
  logic         note_room;
  logic         note_valid;
  flow_id_t     note_flow;
  logic         note_free;
  logic         clear_tenant;
  logic         class_leave;
  logic         done;

  nmt_sched_cmd_flush u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .phase_1        (phase_1),
      .tenant_listed  (tenant_listed),
      .read_valid     (read_valid),
      .read_flow      (read_flow),
      .read_rsp_valid (read_rsp_valid),
      .read_rsp_status(read_rsp_status),
      .write_valid    (write_valid),
      .write_flow     (write_flow),
      .write_status   (write_status),
      .link_valid     (link_valid),
      .link_ready     (link_ready),
      .link_op        (link_op),
      .link_flow      (link_flow),
      .link_rsp_valid (link_rsp_valid),
      .link_rsp_op    (link_rsp_op),
      .link_rsp_head  (link_rsp_head),
      .link_rsp_next  (link_rsp_next),
      .flows_valid    (flows_valid),
      .flows_ready    (flows_ready),
      .flows_flow     (flows_flow),
      .flows_answer   (flows_answer),
      .tenants_valid  (tenants_valid),
      .tenants_ready  (tenants_ready),
      .tenants_answer (tenants_answer),
      .note_room      (note_room),
      .note_valid     (note_valid),
      .note_flow      (note_flow),
      .note_free      (note_free),
      .clear_tenant   (clear_tenant),
      .class_leave    (class_leave),
      .done           (done)
  );

  // --------------------------------------------------------------------------
  // Flow table and tenant models
  // --------------------------------------------------------------------------
  // The tenant's flows form a linked list from its head. Link and record
  // reads answer LATENCY cycles after they are taken, and so do extracts
  // and the tenant-list request.
  flow_id_t     chain         [        $];
  flow_status_t status        [flow_id_t];
  logic         head_valid;
  int unsigned  noted         [flow_id_t];
  int unsigned  extracted     [flow_id_t];
  int unsigned  written       [flow_id_t];
  int unsigned  tenant_calls;
  int unsigned  leaves;
  int unsigned  errors = 0;
  longint       cycle = 0;

  logic         link_pipe     [  LATENCY];
  link_op_e     link_op_pipe  [  LATENCY];
  flow_id_t     link_flow_pipe[  LATENCY];
  logic         read_pipe     [  LATENCY];
  flow_id_t     read_flow_pipe[  LATENCY];
  logic         flows_pipe    [  LATENCY];
  logic         tenants_pipe  [  LATENCY];

  task automatic error(input string text);
    if (errors < 10) begin
      $display("ERROR: cycle %0d: %s", cycle, text);
    end
    errors++;
  endtask

  function automatic flow_link_t next_of(input flow_id_t flow);
    flow_link_t link;
    link = '0;
    for (int i = 0; i < chain.size(); i++) begin
      if (chain[i] == flow && i + 1 < chain.size()) begin
        link.valid = 1'b1;
        link.flow  = chain[i+1];
      end
    end
    return link;
  endfunction

  function automatic logic busy(input flow_status_t value);
    return value.state == FS_IN_SERVICE || value.state == FS_WAITING;
  endfunction

  // Answers, driven after the falling edge from requests taken at the
  // rising edge before it
  always @(negedge clk) begin
    cycle++;
    link_rsp_valid = link_pipe[LATENCY-1];
    link_rsp_op = link_op_pipe[LATENCY-1];
    link_rsp_head = '{
        valid: head_valid && chain.size() != 0,
        flow : chain.size() != 0 ? chain[0] : '0
    };
    link_rsp_next = next_of(link_flow_pipe[LATENCY-1]);
    read_rsp_valid = read_pipe[LATENCY-1];
    read_rsp_status = status.exists(read_flow_pipe[LATENCY-1]) ? status[read_flow_pipe[LATENCY-1]] :
        '0;
    flows_answer = flows_pipe[LATENCY-1];
    tenants_answer = tenants_pipe[LATENCY-1];
    link_ready = $urandom_range(3) != 0;
    flows_ready = $urandom_range(3) != 0;
    tenants_ready = $urandom_range(1) != 0;
    note_room = $urandom_range(7) != 0;
  end

  always @(posedge clk) begin
    phase_1 <= rst_n ? !phase_1 : 1'b0;
    for (int i = LATENCY - 1; i > 0; i--) begin
      link_pipe[i]      <= link_pipe[i-1];
      link_op_pipe[i]   <= link_op_pipe[i-1];
      link_flow_pipe[i] <= link_flow_pipe[i-1];
      read_pipe[i]      <= read_pipe[i-1];
      read_flow_pipe[i] <= read_flow_pipe[i-1];
      flows_pipe[i]     <= flows_pipe[i-1];
      tenants_pipe[i]   <= tenants_pipe[i-1];
    end
    link_pipe[0]      <= rst_n && link_valid && link_ready && link_op != LINK_CLEAR;
    link_op_pipe[0]   <= link_op;
    link_flow_pipe[0] <= link_flow;
    read_pipe[0]      <= rst_n && read_valid;
    read_flow_pipe[0] <= read_flow;
    flows_pipe[0]     <= rst_n && flows_valid && flows_ready;
    tenants_pipe[0]   <= rst_n && tenants_valid && tenants_ready;

    if (rst_n) begin
      if (link_valid && link_ready && link_op == LINK_CLEAR) begin
        head_valid <= 1'b0;
      end
      if (flows_valid && flows_ready) begin
        extracted[flows_flow] = extracted.exists(flows_flow) ? extracted[flows_flow] + 1 : 1;
      end
      if (tenants_valid && tenants_ready) begin
        tenant_calls++;
      end
      if (class_leave) begin
        leaves++;
      end
      if (note_valid) begin
        noted[note_flow] = noted.exists(note_flow) ? noted[note_flow] + 1 : 1;
        if (!status.exists(note_flow)) begin
          error($sformatf("note of flow %0d, not of the tenant", note_flow));
        end else if (note_free == busy(status[note_flow])) begin
          error($sformatf(
                "flow %0d noted free %0b in state %s",
                note_flow,
                note_free,
                status[note_flow].state.name()
                ));
        end
      end
      if (write_valid) begin
        written[write_flow] = written.exists(write_flow) ? written[write_flow] + 1 : 1;
        if (!status.exists(write_flow)) begin
          error($sformatf("write of flow %0d, not of the tenant", write_flow));
        end else if (busy(
                status[write_flow]
            ) ? !write_status.remove_pending || write_status.state != status[write_flow].state :
                write_status != '0) begin
          error($sformatf(
                "flow %0d in state %s written as %p",
                write_flow,
                status[write_flow].state.name(),
                write_status
                ));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Flushes
  // --------------------------------------------------------------------------
  initial begin
    int unsigned  flows;
    int unsigned  waited;
    flow_status_t value;

    start         = 1'b0;
    tenant_listed = 1'b0;
    phase_1       = 1'b0;
    head_valid    = 1'b0;
    for (int i = 0; i < LATENCY; i++) begin
      link_pipe[i]    = 1'b0;
      read_pipe[i]    = 1'b0;
      flows_pipe[i]   = 1'b0;
      tenants_pipe[i] = 1'b0;
    end
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned flush = 0; flush < FLUSHES; flush++) begin
      // A tenant of up to MAX_FLOWS flows in every state
      chain.delete();
      status.delete();
      noted.delete();
      extracted.delete();
      written.delete();
      tenant_calls = 0;
      leaves       = 0;
      flows        = $urandom_range(MAX_FLOWS);
      for (int unsigned i = 0; i < flows; i++) begin
        flow_id_t flow;
        flow        = flow_id_t'(flush * MAX_FLOWS + i + 1);
        value       = '0;
        value.added = 1'b1;
        value.state = flow_state_e'($urandom_range(5));
        chain.push_back(flow);
        status[flow] = value;
      end
      head_valid    = 1'b1;
      tenant_listed = $urandom_range(1) != 0;

      @(negedge clk);
      start = 1'b1;
      @(negedge clk);
      start  = 1'b0;
      waited = 0;
      while (!done && waited < WATCHDOG) begin
        @(negedge clk);
        waited++;
      end
      if (!done) begin
        error($sformatf("flush %0d of %0d flows: watchdog, walk not done", flush, flows));
        break;
      end
      repeat (LATENCY + 2) @(negedge clk);

      // Every flow visited once, the listed ones extracted, the list cleared
      foreach (chain[i]) begin
        flow_id_t flow;
        logic     listed;
        flow   = chain[i];
        listed = status[flow].state == FS_LISTED || status[flow].state == FS_PARKED;
        if (!noted.exists(flow) || noted[flow] != 1) begin
          error($sformatf(
                "flush %0d: flow %0d noted %0d times",
                flush,
                flow,
                noted.exists(
                    flow
                ) ? noted[flow] : 0
                ));
        end
        if (!written.exists(flow) || written[flow] != 1) begin
          error($sformatf(
                "flush %0d: flow %0d written %0d times",
                flush,
                flow,
                written.exists(
                    flow
                ) ? written[flow] : 0
                ));
        end
        if ((extracted.exists(flow) ? extracted[flow] : 0) != (listed ? 1 : 0)) begin
          error($sformatf(
                "flush %0d: flow %0d in state %s extracted %0d times",
                flush,
                flow,
                status[flow].state.name(),
                extracted.exists(
                    flow
                ) ? extracted[flow] : 0
                ));
        end
      end
      if (extracted.size() > chain.size()) begin
        error($sformatf("flush %0d: extract of a flow not of the tenant", flush));
      end
      if (head_valid) begin
        error($sformatf("flush %0d of %0d flows: tenant's flow list not cleared", flush, flows));
      end
      if (tenant_calls != (tenant_listed ? 1 : 0) || leaves != tenant_calls) begin
        error($sformatf(
              "flush %0d: %0d tenant-list requests and %0d class leaves, listed %0b",
              flush,
              tenant_calls,
              leaves,
              tenant_listed
              ));
      end
    end

    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $display("PASS: %0d flushes of up to %0d flows", FLUSHES, MAX_FLOWS);
    $finish;
  end

endmodule
