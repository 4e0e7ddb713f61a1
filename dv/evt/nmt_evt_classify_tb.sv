// ============================================================================
// nmt_evt_classify_tb.sv : event classification against a flow state model
// ============================================================================
module nmt_evt_classify_tb;
  import nmt_pkg::*;
  import nmt_sched_pkg::*;

  localparam int unsigned NUM_FLOWS = 256;

  // Flows on both sides of the table row boundaries
  localparam int unsigned HOT_FLOWS = 8;
  localparam int unsigned HOT[HOT_FLOWS] = '{0, 1, 2, 31, 32, 33, 63, 64};
  localparam int unsigned CYCLES = 30000;
  localparam int unsigned RESET_AT = 17000;
  localparam int unsigned RESET_CYCLES = 3;

  // Stimulus rates in percent per cycle
  localparam int unsigned EVENT_RATE = 80;
  localparam int unsigned ADD_RATE = 2;
  localparam int unsigned GRANT_RATE = 30;

  logic                   clk;
  logic                   rst_n;
  logic                   walk_done;
  logic                   accept;
  event_t                 accept_event;
  logic                   command_valid;
  cmd_op_e                command_op;
  flow_id_t               command_flow;
  logic                   grant_valid;
  flow_id_t               grant_flow;
  cycle_t                 now;
  time_t                  time_now;
  logic                   due_valid;
  logic                   job_arriving;
  logic                   job_push;
  event_job_t             job;
  logic       [ERR_W-1:0] error_event;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  nmt_evt_classify #(
      .NUM_FLOWS(NUM_FLOWS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .walk_done    (walk_done),
      .accept       (accept),
      .accept_event (accept_event),
      .command_valid(command_valid),
      .command_op   (command_op),
      .command_flow (command_flow),
      .free_valid   (1'b0),
      .free_flow    ('0),
      .grant_valid  (grant_valid),
      .grant_flow   (grant_flow),
      .now          (now),
      .time_now     (time_now),
      .due_valid    (due_valid),
      .job_arriving (job_arriving),
      .job_push     (job_push),
      .job          (job),
      .error_event  (error_event)
  );

  // --------------------------------------------------------------------------
  // Model
  // --------------------------------------------------------------------------
  typedef struct {
    cycle_t due;
    event_t evt;
  } pending_t;

  bit          added       [NUM_FLOWS];
  bit          backlog     [NUM_FLOWS];
  bit          serving     [NUM_FLOWS];
  pending_t    pending     [        $];
  int unsigned errors;
  int unsigned checked;
  int unsigned jobs;
  int unsigned dropped;
  int unsigned coalesced;
  int unsigned warned_idle;

  function automatic void model_reset();
    for (int unsigned flow = 0; flow < NUM_FLOWS; flow++) begin
      added[flow]   = 1'b0;
      backlog[flow] = 1'b0;
      serving[flow] = 1'b0;
    end
    pending.delete();
  endfunction

  function automatic void classify(input event_t evt, output logic [ERR_W-1:0] error_bits,
                                   output bit push, output event_kind_e kind);
    bit          post_grant;
    bit          empty;
    int unsigned flow;
    post_grant = evt.flags[EVT_FLAG_POST_GRANT];
    empty      = evt.flags[EVT_FLAG_EMPTY];
    flow       = int'(evt.flow);
    error_bits = '0;
    push       = 1'b0;
    kind       = EVENT_NEW;
    if (flow >= NUM_FLOWS || !added[flow]) begin
      error_bits[ERR_EVT_FLOW] = 1'b1;
    end else if (empty && !post_grant) begin
      error_bits[ERR_EVT_UNEXPECTED] = 1'b1;
    end else if (!empty && (int'(evt.len) < LEN_MIN || int'(evt.len) > LEN_MAX)) begin
      error_bits[ERR_EVT_LEN] = 1'b1;
    end else if (!post_grant) begin
      if (!backlog[flow]) begin
        push          = 1'b1;
        backlog[flow] = 1'b1;
      end
    end else if (serving[flow]) begin
      push          = 1'b1;
      kind          = empty ? EVENT_EMPTY : EVENT_CONTINUED;
      serving[flow] = 1'b0;
      backlog[flow] = !empty;
    end else begin
      error_bits[ERR_EVT_UNEXPECTED] = 1'b1;
    end
  endfunction

  function automatic void fail(input string text);
    errors++;
    if (errors <= 20) begin
      $display("ERROR: cycle %0d: %s", now, text);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  function automatic bit chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic flow_id_t pick_flow();
    int unsigned draw;
    draw = $urandom % 100;
    if (draw < 5) begin
      return flow_id_t'(NUM_FLOWS + ($urandom % 8));
    end else if (draw < 7) begin
      return '1;
    end else if (draw < 70) begin
      return flow_id_t'(HOT[$urandom % HOT_FLOWS]);
    end
    return flow_id_t'($urandom % NUM_FLOWS);
  endfunction

  function automatic event_t pick_event();
    event_t      evt;
    int unsigned draw;
    int unsigned serving_flows[$];
    evt.flow = pick_flow();
    evt.len  = len_t'(LEN_MIN + ($urandom % (LEN_MAX - LEN_MIN + 1)));
    if (chance(4)) begin
      evt.len = chance(50) ? len_t'(LEN_MIN - 1) : len_t'(LEN_MAX + 1 + ($urandom % 100));
    end
    draw = $urandom % 100;
    if (draw < 50) begin
      evt.flags = 2'b00;
    end else if (draw < 80) begin
      evt.flags = 2'b01;
    end else if (draw < 95) begin
      evt.flags = 2'b11;
    end else begin
      evt.flags = 2'b10;
    end
    // Post-grant events mostly answer a flow now in service
    if (evt.flags[EVT_FLAG_POST_GRANT] && chance(70)) begin
      for (int unsigned flow = 0; flow < NUM_FLOWS; flow++) begin
        if (serving[flow]) serving_flows.push_back(flow);
      end
      if (serving_flows.size() != 0) begin
        evt.flow = flow_id_t'(serving_flows[$urandom % serving_flows.size()]);
      end
    end
    return evt;
  endfunction

  task automatic drive_idle();
    accept        = 1'b0;
    accept_event  = '0;
    command_valid = 1'b0;
    command_op    = CMD_NOP;
    command_flow  = '0;
    grant_valid   = 1'b0;
    grant_flow    = '0;
  endtask

  // One cycle: stimulus after the edge, the model in the logical order of
  // the cycle (command, grant, event), then the check before the next edge.
  task automatic step(input bit traffic);
    logic        [ERR_W-1:0] expected_errors;
    bit                      expected_push;
    event_kind_e             expected_kind;
    bit                      expected_due;
    event_t                  expected_event;
    int unsigned             candidates      [$];

    #1;
    drive_idle();
    if (traffic) begin
      if (chance(ADD_RATE)) begin
        // Half of the adds go to the flows that carry most events
        for (int unsigned flow = 0; flow < NUM_FLOWS; flow++) begin
          if (!added[flow]) candidates.push_back(flow);
        end
        if (chance(50)) begin
          candidates.delete();
          foreach (HOT[index]) if (!added[HOT[index]]) candidates.push_back(HOT[index]);
        end
        if (candidates.size() != 0) begin
          command_valid             = 1'b1;
          command_op                = CMD_ADD_FLOW;
          command_flow              = flow_id_t'(candidates[$urandom % candidates.size()]);
          added[int'(command_flow)] = 1'b1;
        end
      end else if (chance(1)) begin
        // Effects other than add leave the event view alone
        command_valid = 1'b1;
        command_op    = CMD_CFG_TENANT;
        command_flow  = flow_id_t'(HOT[$urandom % HOT_FLOWS]);
      end

      candidates.delete();
      // A grant follows the post-grant event of the one before, which here
      // may be in the same cycle
      if (chance(GRANT_RATE)) begin
        for (int unsigned flow = 0; flow < NUM_FLOWS; flow++) begin
          if (backlog[flow] && !serving[flow]) candidates.push_back(flow);
        end
        if (candidates.size() != 0) begin
          grant_valid               = 1'b1;
          grant_flow                = flow_id_t'(candidates[$urandom % candidates.size()]);
          serving[int'(grant_flow)]    = 1'b1;
        end
      end

      if (chance(EVENT_RATE)) begin
        accept       = 1'b1;
        accept_event = pick_event();
      end
    end

    expected_due    = pending.size() != 0 && pending[0].due == now;
    expected_errors = '0;
    expected_push   = 1'b0;
    expected_kind   = EVENT_NEW;
    expected_event  = '0;
    if (expected_due) begin
      expected_event = pending[0].evt;
      void'(pending.pop_front());
      classify(expected_event, expected_errors, expected_push, expected_kind);
    end
    if (accept) begin
      pending.push_back('{due: now + cycle_t'(N_VIS), evt: accept_event});
    end

    #3;
    checked++;
    if (due_valid !== expected_due) begin
      fail($sformatf("due_valid %b, expected %b", due_valid, expected_due));
    end
    if (error_event !== expected_errors) begin
      fail($sformatf(
           "flow %0d flags %b len %0d: errors %b, expected %b",
           expected_event.flow,
           expected_event.flags,
           expected_event.len,
           error_event,
           expected_errors
           ));
    end
    if (job_push !== expected_push) begin
      fail($sformatf(
           "flow %0d flags %b: job %b, expected %b",
           expected_event.flow,
           expected_event.flags,
           job_push,
           expected_push
           ));
    end else if (job_push) begin
      jobs++;
      if (job.kind !== expected_kind || job.evt !== expected_event || job.due !== now ||
          job.now !== time_now) begin
        fail($sformatf(
             "job %s flow %0d due %0d, expected %s flow %0d",
             job.kind.name(),
             job.evt.flow,
             job.due,
             expected_kind.name(),
             expected_event.flow
             ));
      end
      if (!job_arriving) begin
        fail("job pushed without its warning");
      end
    end
    if (expected_errors != '0) dropped++;
    if (expected_due && !expected_push && expected_errors == '0) coalesced++;
    if (job_arriving && !job_push) warned_idle++;
    @(posedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + cycle_t'(1);
    end
  end

  assign time_now = time_t'({now, 16'h0}) + time_t'(now);

  task automatic reset_and_walk(input int unsigned cycles);
    drive_idle();
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
    model_reset();
    while (!walk_done) @(posedge clk);
  endtask

  initial begin
    errors = 0;
    model_reset();
    drive_idle();
    rst_n = 1'b0;
    @(posedge clk);
    reset_and_walk(RESET_CYCLES);
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle == RESET_AT) begin
        reset_and_walk(RESET_CYCLES);
      end
      step(cycle % 4000 < 3800);
    end
    $display("checked %0d cycles: %0d jobs, %0d dropped, %0d coalesced, %0d warnings without a job",
             checked, jobs, dropped, coalesced, warned_idle);
    if (jobs == 0 || dropped == 0 || coalesced == 0) begin
      fail("stimulus missed a kind of outcome");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
