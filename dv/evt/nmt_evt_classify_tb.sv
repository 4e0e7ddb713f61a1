// ============================================================================
// nmt_evt_classify_tb.sv : event classification against a flow state model
// ============================================================================
module nmt_evt_classify_tb;
  import nmt_pkg::*;
  import nmt_sched_pkg::*;

  localparam int unsigned NUM_FLOWS = 256;
  localparam int unsigned TENANTS = 4;

  // Flows on both sides of the table row boundaries
  localparam int unsigned HOT_FLOWS = 8;
  localparam int unsigned HOT[HOT_FLOWS] = '{0, 1, 2, 31, 32, 33, 63, 64};
  localparam int unsigned CYCLES = 30000;
  localparam int unsigned RESET_AT = 17000;
  localparam int unsigned RESET_CYCLES = 3;

  // Stimulus rates in percent per cycle, and per mille for flushes
  localparam int unsigned EVENT_RATE = 80;
  localparam int unsigned ADD_RATE = 2;
  localparam int unsigned REMOVE_RATE = 2;
  localparam int unsigned MOVE_RATE = 1;
  localparam int unsigned RATE_RATE = 1;
  localparam int unsigned GRANT_RATE = 30;
  localparam int unsigned NOTE_RATE = 30;
  localparam int unsigned FLUSH_RATE = 2;

  logic                   clk;
  logic                   rst_n;
  logic                   walk_done;
  logic                   accept;
  event_t                 accept_event;
  logic                   command_valid;
  cmd_op_e                command_op;
  flow_id_t               command_flow;
  tenant_id_t             command_tenant;
  logic                   command_paced;
  logic                   grant_valid;
  flow_id_t               grant_flow;
  logic                   note_valid;
  flow_id_t               note_flow;
  logic                   note_free;
  logic                   flush_busy;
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
      .clk           (clk),
      .rst_n         (rst_n),
      .walk_done     (walk_done),
      .accept        (accept),
      .accept_event  (accept_event),
      .command_valid (command_valid),
      .command_op    (command_op),
      .command_flow  (command_flow),
      .command_tenant(command_tenant),
      .command_paced (command_paced),
      .grant_valid   (grant_valid),
      .grant_flow    (grant_flow),
      .note_valid    (note_valid),
      .note_flow     (note_flow),
      .note_free     (note_free),
      .flush_busy    (flush_busy),
      .now           (now),
      .time_now      (time_now),
      .due_valid     (due_valid),
      .job_arriving  (job_arriving),
      .job_push      (job_push),
      .job           (job),
      .error_event   (error_event)
  );

  // --------------------------------------------------------------------------
  // Model
  // --------------------------------------------------------------------------
  // The model follows the block specification where the unit can know the
  // flow state. A removed flow that is backlogged and paced may be waiting,
  // which only the scheduler knows, so it is removal-pending until a note
  // reports it free. The testbench plays the scheduler: it sends that note,
  // and the notes of a flush walk, and holds flush_busy until the last one.
  typedef struct {
    cycle_t due;
    event_t evt;
  } pending_t;

  typedef struct {
    int unsigned flow;
    bit                free;
  } note_t;

  bit          added             [NUM_FLOWS];
  bit          backlog           [NUM_FLOWS];
  bit          serving           [NUM_FLOWS];
  bit          paced             [NUM_FLOWS];
  bit          waiting           [NUM_FLOWS];
  bit          unresolved        [NUM_FLOWS];
  int unsigned tenant            [NUM_FLOWS];
  pending_t    pending           [        $];
  note_t       notes             [        $];
  note_t       walk_notes        [        $];
  int unsigned notes_queued      [NUM_FLOWS];
  bit          ever_added        [NUM_FLOWS];
  bit          flushed           [NUM_FLOWS];
  bit          flush_open;
  int unsigned flush_tenant;
  int unsigned flush_tail;
  int unsigned errors;
  int unsigned checked;
  int unsigned jobs;
  int unsigned dropped;
  int unsigned coalesced;
  int unsigned warned_idle;
  int unsigned readds;
  int unsigned pending_coalesced;
  int unsigned flushed_dropped;
  int unsigned flushes;

  function automatic void model_reset();
    for (int unsigned flow = 0; flow < NUM_FLOWS; flow ++) begin
      added[flow]        = 1'b0;
      backlog[flow]      = 1'b0;
      serving[flow]      = 1'b0;
      paced[flow]        = 1'b0;
      waiting[flow]      = 1'b0;
      unresolved[flow]   = 1'b0;
      tenant[flow]       = 0;
      notes_queued[flow] = 0;
      flushed[flow]      = 1'b0;
    end
    pending.delete();
    notes.delete();
    walk_notes.delete();
    flush_open = 1'b0;
    flush_tail = 0;
  endfunction

  function automatic bit live(input int unsigned flow);
    return added[flow] && !(flush_open && tenant[flow] == flush_tenant);
  endfunction

  // Backlogged as the unit sees it, removal-pending flows included
  function automatic bit held(input int unsigned flow);
    return backlog[flow] && (live(flow) || serving[flow] || (paced[flow] && unresolved[flow]));
  endfunction

  function automatic bit free_now(input int unsigned flow);
    return !added[flow] && !held(flow) && !unresolved[flow];
  endfunction

  // A flow leaves its tenant at E. Only a paced, backlogged flow that is not
  // in service waits for a note.
  function automatic void remove_flow(input int unsigned flow);
    added[flow] = 1'b0;
    if (backlog[flow] && !serving[flow]) begin
      if (paced[flow]) begin
        unresolved[flow] = 1'b1;
      end else begin
        backlog[flow] = 1'b0;
      end
    end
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
    if (flow >= NUM_FLOWS || (!live(flow) && !held(flow))) begin
      error_bits[ERR_EVT_FLOW] = 1'b1;
      if (flow < NUM_FLOWS && flushed[flow]) flushed_dropped++;
    end else if (empty && !post_grant) begin
      error_bits[ERR_EVT_UNEXPECTED] = 1'b1;
    end else if (!empty && (int'(evt.len) < LEN_MIN || int'(evt.len) > LEN_MAX)) begin
      error_bits[ERR_EVT_LEN] = 1'b1;
    end else if (!post_grant) begin
      if (!held(flow)) begin
        push          = 1'b1;
        backlog[flow] = 1'b1;
        waiting[flow] = paced[flow] && ($urandom % 2 == 0);
      end else if (!live(flow)) begin
        pending_coalesced++;
      end
    end else if (serving[flow]) begin
      push          = 1'b1;
      kind          = empty ? EVENT_EMPTY : EVENT_CONTINUED;
      serving[flow] = 1'b0;
      backlog[flow] = !empty && live(flow);
      waiting[flow] = paced[flow] && ($urandom % 2 == 0);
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
      return flow_id_t'(HOT[$urandom%HOT_FLOWS]);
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
      for (int unsigned flow = 0; flow < NUM_FLOWS; flow ++) begin
        if (serving[flow]) serving_flows.push_back(flow);
      end
      if (serving_flows.size() != 0) begin
        evt.flow = flow_id_t'(serving_flows[$urandom%serving_flows.size()]);
      end
    end
    return evt;
  endfunction

  task automatic drive_idle();
    accept         = 1'b0;
    accept_event   = '0;
    command_valid  = 1'b0;
    command_op     = CMD_NOP;
    command_flow   = '0;
    command_tenant = '0;
    command_paced  = 1'b0;
    grant_valid    = 1'b0;
    grant_flow     = '0;
    note_valid     = 1'b0;
    note_flow      = '0;
    note_free      = 1'b0;
  endtask

  function automatic void queue_note(input int unsigned flow, input bit free);
    notes.push_back('{flow : flow, free: free});
    notes_queued[flow]++;
  endfunction

  function automatic void apply_note(input note_t note);
    if (note.free) begin
      paced[note.flow]      = 1'b0;
      unresolved[note.flow] = 1'b0;
      if (!serving[note.flow]) backlog[note.flow] = 1'b0;
    end
  endfunction

  function automatic int unsigned pick_live();
    int unsigned candidates[$];
    for (int unsigned flow = 0; flow < NUM_FLOWS; flow ++) begin
      if (added[flow]) candidates.push_back(flow);
    end
    if (chance(50)) begin
      candidates.delete();
      foreach (HOT[index]) if (added[HOT[index]]) candidates.push_back(HOT[index]);
    end
    if (candidates.size() == 0) return NUM_FLOWS;
    return candidates[$urandom%candidates.size()];
  endfunction

  // The flush removes every added flow of the tenant at E. Its walk then
  // reports each one, pending when in service or waiting, and a waiting
  // flow is reported free again at its release, after the walk.
  function automatic void flush(input int unsigned flushed_tenant);
    for (int unsigned flow = 0; flow < NUM_FLOWS; flow ++) begin
      if (added[flow] && tenant[flow] == flushed_tenant) begin
        flushed[flow] = 1'b1;
        remove_flow(flow);
        if (serving[flow] || (unresolved[flow] && waiting[flow])) begin
          walk_notes.push_back('{flow : flow, free: 1'b0});
          if (!serving[flow]) queue_note(flow, 1'b1);
        end else begin
          walk_notes.push_back('{flow : flow, free: 1'b1});
          notes_queued[flow]++;
        end
      end
    end
    flush_open   = 1'b1;
    flush_tenant = flushed_tenant;
    flush_tail   = 1 + $urandom % 3;
    flushes++;
  endfunction

  function automatic void do_add(input int unsigned flow, input int unsigned to,
                                 input bit with_pace);
    command_valid  = 1'b1;
    command_op     = CMD_ADD_FLOW;
    command_flow   = flow_id_t'(flow);
    command_tenant = tenant_id_t'(to);
    command_paced  = with_pace;
    if (ever_added[flow]) readds++;
    ever_added[flow] = 1'b1;
    flushed[flow]    = 1'b0;
    added[flow]      = 1'b1;
    backlog[flow]    = 1'b0;
    serving[flow]    = 1'b0;
    unresolved[flow] = 1'b0;
    paced[flow]      = with_pace;
    tenant[flow]     = to;
  endfunction

  function automatic void do_remove(input int unsigned flow);
    command_valid = 1'b1;
    command_op    = CMD_REMOVE_FLOW;
    command_flow  = flow_id_t'(flow);
    remove_flow(flow);
    if (unresolved[flow]) queue_note(flow, 1'b1);
  endfunction

  function automatic void do_flush(input int unsigned flushed_tenant);
    command_valid  = 1'b1;
    command_op     = CMD_FLUSH_TENANT;
    command_tenant = tenant_id_t'(flushed_tenant);
    flush(flushed_tenant);
  endfunction

  // --------------------------------------------------------------------------
  // Directed cases
  // --------------------------------------------------------------------------
  typedef struct {
    cmd_op_e                op;
    int unsigned flow;
    int unsigned            tenant;
    bit                     paced;
    bit                     grant;
    bit                     event_valid;
    logic [EVT_FLAGS_W-1:0] flags;
  } action_t;

  action_t script[$];

  function automatic void act(input cmd_op_e op, input int unsigned flow, input int unsigned to,
                              input bit with_pace);
    script.push_back('{op: op, flow : flow, tenant: to, paced: with_pace, grant: 1'b0,
                     event_valid: 1'b0, flags: '0});
  endfunction

  function automatic void send(input int unsigned flow, input logic [EVT_FLAGS_W-1:0] flags);
    script.push_back('{op: CMD_NOP, flow : flow, tenant: 0, paced: 1'b0, grant: 1'b0,
                     event_valid: 1'b1, flags: flags});
  endfunction

  function automatic void give(input int unsigned flow);
    script.push_back('{op: CMD_NOP, flow : flow, tenant: 0, paced: 1'b0, grant: 1'b1,
                     event_valid: 1'b0, flags: '0});
  endfunction

  function automatic void wait_cycles(input int unsigned cycles);
    repeat (cycles) act(CMD_NOP, 0, 0, 1'b0);
  endfunction

  // A listed flow removed and added twice, then its next event, and the
  // same through two flushes. Events of idle flows seen from the effect
  // cycle of their tenant's flush on. Events of a paced flow whose removal
  // is pending.
  function automatic void write_script();
    act(CMD_ADD_FLOW, 51, 1, 1'b0);
    act(CMD_ADD_FLOW, 50, 1, 1'b0);
    send(51, 2'b00);
    send(50, 2'b00);
    wait_cycles(N_VIS + 4);
    act(CMD_REMOVE_FLOW, 50, 0, 1'b0);
    act(CMD_ADD_FLOW, 50, 1, 1'b0);
    act(CMD_REMOVE_FLOW, 50, 0, 1'b0);
    act(CMD_ADD_FLOW, 50, 1, 1'b0);
    send(50, 2'b00);
    wait_cycles(N_VIS + 4);
    give(51);
    send(51, 2'b11);

    for (int unsigned flow = 52; flow < 56; flow ++) begin
      act(CMD_ADD_FLOW, flow, 1, 1'b0);
      send(flow, 2'b00);
    end
    wait_cycles(N_VIS + 4);
    act(CMD_FLUSH_TENANT, 0, 1, 1'b0);
    for (int unsigned flow = 52; flow < 56; flow ++) act(CMD_ADD_FLOW, flow, 2, 1'b0);
    act(CMD_FLUSH_TENANT, 0, 2, 1'b0);
    for (int unsigned flow = 52; flow < 56; flow ++) begin
      act(CMD_ADD_FLOW, flow, 1, 1'b0);
      send(flow, 2'b00);
    end
    wait_cycles(N_VIS + 4);

    for (int unsigned flow = 60; flow < 63; flow ++) act(CMD_ADD_FLOW, flow, 3, 1'b0);
    send(60, 2'b00);
    wait_cycles(N_VIS + 4);
    give(60);
    send(60, 2'b11);
    wait_cycles(N_VIS + 4);
    for (int unsigned offset = 0; offset < 2 * N_VIS; offset++) begin
      if (offset == N_VIS) begin
        script.push_back('{op: CMD_FLUSH_TENANT, flow : 61, tenant: 3, paced: 1'b0, grant: 1'b0,
                         event_valid: 1'b1, flags: 2'b00});
      end else begin
        send(61 + offset % 2, 2'b00);
      end
    end
    wait_cycles(N_VIS + 4);

    act(CMD_ADD_FLOW, 70, 0, 1'b1);
    send(70, 2'b00);
    wait_cycles(N_VIS + 4);
    act(CMD_REMOVE_FLOW, 70, 0, 1'b0);
    send(70, 2'b00);
    send(70, 2'b01);
    wait_cycles(N_VIS + 4);
  endfunction

  function automatic void run_action(input action_t action);
    unique case (action.op)
      CMD_ADD_FLOW:     do_add(action.flow, action.tenant, action.paced);
      CMD_REMOVE_FLOW:  do_remove(action.flow);
      CMD_FLUSH_TENANT: do_flush(action.tenant);
      default:          ;
    endcase
    if (action.grant) begin
      grant_valid          = 1'b1;
      grant_flow           = flow_id_t'(action.flow);
      serving[action.flow] = 1'b1;
      waiting[action.flow] = 1'b0;
    end
    if (action.event_valid) begin
      accept             = 1'b1;
      accept_event.flow  = flow_id_t'(action.flow);
      accept_event.len   = len_t'(1000);
      accept_event.flags = action.flags;
    end
  endfunction

  // One cycle: stimulus after the edge, the model in the logical order of
  // the cycle (command, grant, event), then the check before the next edge.
  task automatic step(input bit traffic);
    logic        [ERR_W-1:0] expected_errors;
    bit                      expected_push;
    event_kind_e             expected_kind;
    bit                      expected_due;
    event_t                  expected_event;
    int unsigned             candidates      [$];
    int unsigned             flow;

    #1;
    drive_idle();
    if (flush_open) begin
      // Walk notes, then the walk's last cycles
      if (walk_notes.size() != 0) begin
        if (chance(NOTE_RATE)) begin
          note_valid = 1'b1;
          note_flow  = flow_id_t'(walk_notes[0].flow);
          note_free  = walk_notes[0].free;
          notes_queued[walk_notes[0].flow]--;
          apply_note(walk_notes.pop_front());
        end
      end else if (flush_tail != 0) begin
        flush_tail--;
      end else begin
        flush_open = 1'b0;
      end
    end

    if (script.size() != 0) begin
      if (!flush_open || script[0].op == CMD_NOP) run_action(script.pop_front());
    end else if (!flush_open && traffic) begin
      if (chance(ADD_RATE)) begin
        // Half of the adds go to the flows that carry most events
        for (int unsigned flow = 0; flow < NUM_FLOWS; flow ++) begin
          if (free_now(flow) && notes_queued[flow] == 0) candidates.push_back(flow);
        end
        if (chance(50)) begin
          candidates.delete();
          foreach (HOT[index]) begin
            if (free_now(HOT[index]) && notes_queued[HOT[index]] == 0) begin
              candidates.push_back(HOT[index]);
            end
          end
        end
        if (candidates.size() != 0) begin
          do_add(candidates[$urandom%candidates.size()], $urandom % TENANTS, chance(50));
        end
      end else if (chance(REMOVE_RATE)) begin
        flow = pick_live();
        if (flow < NUM_FLOWS) do_remove(flow);
      end else if (chance(MOVE_RATE)) begin
        flow = pick_live();
        if (flow < NUM_FLOWS) begin
          command_valid  = 1'b1;
          command_op     = CMD_MOVE_FLOW;
          command_flow   = flow_id_t'(flow);
          command_tenant = tenant_id_t'($urandom % TENANTS);
          tenant[flow]   = int'(command_tenant);
        end
      end else if (chance(RATE_RATE)) begin
        // A rate change never makes a flow unpaced before its next grant
        flow = pick_live();
        if (flow < NUM_FLOWS) begin
          command_valid = 1'b1;
          command_op    = CMD_SET_FLOW_RATE;
          command_flow  = flow_id_t'(flow);
          command_paced = chance(50);
          if (command_paced) paced[flow] = 1'b1;
        end
      end else if (($urandom % 1000) < FLUSH_RATE) begin
        do_flush($urandom % TENANTS);
      end else if (chance(1)) begin
        // Tenant effects leave the event view alone
        command_valid  = 1'b1;
        command_op     = CMD_CFG_TENANT;
        command_flow   = flow_id_t'(HOT[$urandom%HOT_FLOWS]);
        command_tenant = tenant_id_t'($urandom % TENANTS);
      end else if (notes.size() != 0 && chance(NOTE_RATE)) begin
        note_valid = 1'b1;
        note_flow  = flow_id_t'(notes[0].flow);
        note_free  = notes[0].free;
        notes_queued[notes[0].flow]--;
        apply_note(notes.pop_front());
      end
    end

    flush_busy = flush_open;

    if (traffic) begin
      candidates.delete();
      // A grant follows the post-grant event of the one before, which here
      // may be in the same cycle
      if (chance(GRANT_RATE)) begin
        for (int unsigned flow = 0; flow < NUM_FLOWS; flow ++) begin
          if (live(flow) && backlog[flow] && !serving[flow]) candidates.push_back(flow);
        end
        if (candidates.size() != 0) begin
          grant_valid               = 1'b1;
          grant_flow                = flow_id_t'(candidates[$urandom%candidates.size()]);
          serving[int'(grant_flow)] = 1'b1;
          waiting[int'(grant_flow)] = 1'b0;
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
    flush_busy = 1'b0;
    rst_n      = 1'b0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
    model_reset();
    while (!walk_done) @(posedge clk);
  endtask

  initial begin
    errors = 0;
    model_reset();
    drive_idle();
    flush_busy = 1'b0;
    rst_n      = 1'b0;
    @(posedge clk);
    reset_and_walk(RESET_CYCLES);
    write_script();
    while (script.size() != 0) step(1'b0);
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle == RESET_AT) begin
        reset_and_walk(RESET_CYCLES);
      end
      step(cycle % 4000 < 3800);
    end
    $display("checked %0d cycles: %0d jobs, %0d dropped, %0d coalesced, %0d warnings without a job",
             checked, jobs, dropped, coalesced, warned_idle);
    $display("%0d adds of a flow added before, %0d flushes, %0d events of flushed flows dropped,",
             readds, flushes, flushed_dropped);
    $display("%0d events coalesced for flows whose removal is pending", pending_coalesced);
    if (jobs == 0 || dropped == 0 || coalesced == 0 || readds == 0 || flushes == 0 ||
        flushed_dropped == 0 || pending_coalesced == 0) begin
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
