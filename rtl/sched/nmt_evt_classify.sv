// ============================================================================
// nmt_evt_classify.sv : event checks at the visibility cycle
// ============================================================================
module nmt_evt_classify
  import nmt_pkg::*;
  import nmt_sched_pkg::*;
#(
    parameter int unsigned NUM_FLOWS = FLOWS
) (
    input  logic clk,
    input  logic rst_n,
    output logic walk_done,

    // Accepted events
    input logic   accept,
    input event_t accept_event,

    // Command effects and grants, in the cycle they take effect
    input logic     command_valid,
    input cmd_op_e  command_op,
    input flow_id_t command_flow,
    input logic     grant_valid,
    input flow_id_t grant_flow,

    // Cycle count and time base
    input cycle_t now,
    input time_t  time_now,

    // Outcome in the visibility cycle
    output logic                   due_valid,
    output logic                   job_arriving,
    output logic                   job_push,
    output event_job_t             job,
    output logic       [ERR_W-1:0] error_event
);

  localparam int unsigned ADDR_W = $clog2(NUM_FLOWS);
  localparam int unsigned SLOT_W = $clog2(N_VIS);
  localparam int unsigned READ_AHEAD = 2;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [SLOT_W-1:0] slot_t;

  localparam slot_t LAST_SLOT = slot_t'(N_VIS - 1);
  localparam slot_t WRAP_SLOT = slot_t'(N_VIS - READ_AHEAD);

  // Backlog, and the parity of post-grant events that ended a service
  typedef struct packed {
    logic backlog;
    logic served;
  } backlog_t;

  localparam int unsigned BACKLOG_W = $bits(backlog_t);

  typedef struct packed {
    logic           valid;
    flow_id_t flow;
    logic           added;
  } added_write_t;

  typedef struct packed {
    logic           valid;
    flow_id_t flow;
    backlog_t       state;
  } backlog_write_t;

  typedef struct packed {
    logic           valid;
    flow_id_t flow;
  } grant_write_t;

  function automatic logic len_ok(input len_t len);
    return (len >= len_t'(LEN_MIN)) && (len <= len_t'(LEN_MAX));
  endfunction

  function automatic logic in_range(input flow_id_t flow);
    return 32'(flow) < NUM_FLOWS;
  endfunction

  // The event checks that need no flow state
  function automatic logic format_error(input logic [EVT_FLAGS_W-1:0] flags, input len_t len);
    logic post_grant;
    logic empty;
    post_grant = flags[EVT_FLAG_POST_GRANT];
    empty      = flags[EVT_FLAG_EMPTY];
    return (empty && !post_grant) || (!empty && !len_ok(len));
  endfunction

  // --------------------------------------------------------------------------
  // Initialization walk
  // --------------------------------------------------------------------------
  logic  walking_q;
  addr_t walk_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking_q   <= 1'b1;
      walk_addr_q <= '0;
    end else if (walking_q) begin
      walk_addr_q <= walk_addr_q + addr_t'(1);
      if (walk_addr_q == addr_t'(NUM_FLOWS - 1)) begin
        walking_q <= 1'b0;
      end
    end
  end

  assign walk_done = rst_n && !walking_q;

  // --------------------------------------------------------------------------
  // Visibility ring
  // --------------------------------------------------------------------------
  // Slot s is written every cycle and read back N_VIS cycles later, so each
  // event leaves in exactly its visibility cycle whatever the sequencer does.
  slot_t              slot_q;
  slot_t              read_slot;
  logic   [N_VIS-1:0] ring_valid_q;
  event_t             ring_event_q [N_VIS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_q       <= '0;
      ring_valid_q <= '0;
    end else begin
      slot_q               <= (slot_q == LAST_SLOT) ? '0 : slot_q + slot_t'(1);
      ring_valid_q[slot_q] <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      ring_event_q[slot_q] <= accept_event;
    end
  end

  // Read ahead of the visibility cycle
  event_t read_event;
  logic   read_valid;
  logic   read_in_range;
  addr_t  read_addr;

  assign read_slot     = (slot_q >= WRAP_SLOT) ? slot_q - WRAP_SLOT : slot_q + slot_t'(READ_AHEAD);
  assign read_valid    = ring_valid_q[read_slot];
  assign read_event    = ring_event_q[read_slot];
  assign read_in_range = in_range(read_event.flow);
  assign read_addr     = addr_t'(read_event.flow);

  // --------------------------------------------------------------------------
  // Writers
  // --------------------------------------------------------------------------
  // Each table has one writer. The service state is the parity of grants
  // against the parity of post-grant events, so grants and events never
  // share a write port.
  added_write_t   command_now;
  added_write_t   command_last_q;
  backlog_write_t event_now;
  backlog_write_t event_last_q;
  grant_write_t   grant_now;
  grant_write_t   grant_last_q;
  grant_write_t   grant_older_q;

  assign command_now.valid = command_valid && (command_op == CMD_ADD_FLOW);
  assign command_now.flow  = command_flow;
  assign command_now.added = 1'b1;
  assign grant_now.valid   = grant_valid;
  assign grant_now.flow    = grant_flow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_last_q.valid <= 1'b0;
      event_last_q.valid   <= 1'b0;
      grant_last_q.valid   <= 1'b0;
      grant_older_q.valid  <= 1'b0;
    end else begin
      command_last_q.valid <= command_now.valid;
      event_last_q.valid   <= event_now.valid;
      grant_last_q.valid   <= grant_now.valid;
      grant_older_q.valid  <= grant_last_q.valid;
    end
  end

  always_ff @(posedge clk) begin
    command_last_q.flow  <= command_now.flow;
    command_last_q.added <= command_now.added;
    event_last_q.flow    <= event_now.flow;
    event_last_q.state   <= event_now.state;
    grant_last_q.flow    <= grant_now.flow;
    grant_older_q.flow   <= grant_last_q.flow;
  end

  // --------------------------------------------------------------------------
  // Flow tables
  // --------------------------------------------------------------------------
  logic     added_rd_data;
  backlog_t backlog_rd_data;
  logic     granted_rd_data;
  logic     granted_copy_data;
  logic     table_rd_en;
  logic     granted_wr_data;

  assign table_rd_en     = read_valid && read_in_range && walk_done;
  assign granted_wr_data = walking_q ? 1'b0 : !granted_copy_data;

  nmt_ram_1r1w #(
      .WIDTH(1),
      .DEPTH(NUM_FLOWS)
  ) u_added (
      .clk    (clk),
      .rd_en  (table_rd_en),
      .rd_addr(read_addr),
      .rd_data(added_rd_data),
      .wr_en  (walking_q || command_now.valid),
      .wr_addr(walking_q ? walk_addr_q : addr_t'(command_now.flow)),
      .wr_data(!walking_q && command_now.added)
  );

  nmt_ram_1r1w #(
      .WIDTH(BACKLOG_W),
      .DEPTH(NUM_FLOWS)
  ) u_backlog (
      .clk    (clk),
      .rd_en  (table_rd_en),
      .rd_addr(read_addr),
      .rd_data(backlog_rd_data),
      .wr_en  (walking_q || event_now.valid),
      .wr_addr(walking_q ? walk_addr_q : addr_t'(event_now.flow)),
      .wr_data(walking_q ? '0 : event_now.state)
  );

  // A grant toggles its bit one cycle after its push, from a copy of the
  // table that only the grant side reads.
  nmt_ram_1r1w #(
      .WIDTH(1),
      .DEPTH(NUM_FLOWS)
  ) u_granted (
      .clk    (clk),
      .rd_en  (table_rd_en),
      .rd_addr(read_addr),
      .rd_data(granted_rd_data),
      .wr_en  (walking_q || grant_last_q.valid),
      .wr_addr(walking_q ? walk_addr_q : addr_t'(grant_last_q.flow)),
      .wr_data(granted_wr_data)
  );

  nmt_ram_1r1w #(
      .WIDTH(1),
      .DEPTH(NUM_FLOWS)
  ) u_granted_copy (
      .clk    (clk),
      .rd_en  (grant_now.valid),
      .rd_addr(addr_t'(grant_now.flow)),
      .rd_data(granted_copy_data),
      .wr_en  (walking_q || grant_last_q.valid),
      .wr_addr(walking_q ? walk_addr_q : addr_t'(grant_last_q.flow)),
      .wr_data(granted_wr_data)
  );

  // --------------------------------------------------------------------------
  // Fetch stage, one cycle before visibility
  // --------------------------------------------------------------------------
  // A read misses the writes of its own cycle, and a grant toggles its bit
  // one cycle after the push, so the last two pushes are forwarded here.
  logic     fetch_valid_q;
  logic     fetch_in_range_q;
  event_t   fetch_event_q;
  flow_id_t fetch_flow;
  logic     fetch_added;
  backlog_t fetch_state;
  logic     fetch_granted;
  logic     fetch_coalesced;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
    end else begin
      fetch_valid_q <= read_valid && walk_done;
    end
  end

  always_ff @(posedge clk) begin
    fetch_event_q    <= read_event;
    fetch_in_range_q <= read_in_range;
  end

  assign fetch_flow = fetch_event_q.flow;

  always_comb begin
    fetch_added = added_rd_data;
    if (command_last_q.valid && command_last_q.flow == fetch_flow) begin
      fetch_added = command_last_q.added;
    end

    fetch_state = backlog_rd_data;
    if (event_last_q.valid && event_last_q.flow == fetch_flow) begin
      fetch_state = event_last_q.state;
    end

    fetch_granted = granted_rd_data ^ (grant_last_q.valid && grant_last_q.flow == fetch_flow) ^
        (grant_older_q.valid && grant_older_q.flow == fetch_flow);
  end

  // --------------------------------------------------------------------------
  // Check stage, in the visibility cycle
  // --------------------------------------------------------------------------
  logic     check_valid_q;
  logic     check_in_range_q;
  event_t   check_event_q;
  logic     check_added_q;
  backlog_t check_state_q;
  logic     check_granted_q;
  flow_id_t check_flow;
  logic     check_added;
  backlog_t check_state;
  logic     check_granted;
  logic     check_post_grant;
  logic     check_empty;
  logic     check_serving;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= fetch_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    check_event_q    <= fetch_event_q;
    check_in_range_q <= fetch_in_range_q;
    check_added_q    <= fetch_added;
    check_state_q    <= fetch_state;
    check_granted_q  <= fetch_granted;
  end

  assign check_flow = check_event_q.flow;

  // Writes of the cycle before and of this cycle, commands and grants first
  always_comb begin
    check_added = check_added_q;
    if (command_last_q.valid && command_last_q.flow == check_flow) begin
      check_added = command_last_q.added;
    end
    if (command_now.valid && command_now.flow == check_flow) begin
      check_added = command_now.added;
    end

    check_state = check_state_q;
    if (event_last_q.valid && event_last_q.flow == check_flow) begin
      check_state = event_last_q.state;
    end

    check_granted = check_granted_q ^ (grant_last_q.valid && grant_last_q.flow == check_flow) ^
        (grant_now.valid && grant_now.flow == check_flow);
  end

  assign check_post_grant = check_event_q.flags[EVT_FLAG_POST_GRANT];
  assign check_empty      = check_event_q.flags[EVT_FLAG_EMPTY];
  assign check_serving    = check_state.backlog && (check_granted != check_state.served);

  // Checks in the order of the specification
  event_kind_e             kind;
  backlog_t                state_d;
  logic        [ERR_W-1:0] error_d;

  always_comb begin
    error_d  = '0;
    job_push = 1'b0;
    kind     = EVENT_NEW;
    state_d  = check_state;
    if (check_valid_q) begin
      if (!check_in_range_q || !check_added) begin
        error_d[ERR_EVT_FLOW] = 1'b1;
      end else if (check_empty && !check_post_grant) begin
        error_d[ERR_EVT_UNEXPECTED] = 1'b1;
      end else if (!check_empty && !len_ok(check_event_q.len)) begin
        error_d[ERR_EVT_LEN] = 1'b1;
      end else if (!check_post_grant) begin
        if (!check_state.backlog) begin
          job_push        = 1'b1;
          state_d.backlog = 1'b1;
        end
      end else if (check_serving) begin
        job_push        = 1'b1;
        kind            = check_empty ? EVENT_EMPTY : EVENT_CONTINUED;
        state_d.backlog = !check_empty;
        state_d.served  = check_granted;
      end else begin
        error_d[ERR_EVT_UNEXPECTED] = 1'b1;
      end
    end
  end

  assign event_now.valid = job_push;
  assign event_now.state = state_d;
  assign event_now.flow  = check_flow;
  assign due_valid       = check_valid_q;
  assign error_event     = error_d;

  always_comb begin
    job.kind = kind;
    job.evt  = check_event_q;
    job.due  = now;
    job.now  = time_now;
  end

  // --------------------------------------------------------------------------
  // Job warning for the sequencer
  // --------------------------------------------------------------------------
  // Raised one cycle ahead for every event that may push a job, so that no
  // decision is issued in a cycle whose event the sequencer has not seen. An
  // unflagged event for a backlogged flow is left out unless the event just
  // ahead of it names the same flow, because only that event can change it.
  logic job_arriving_q;

  assign fetch_coalesced = !fetch_event_q.flags[EVT_FLAG_POST_GRANT] && fetch_added &&
      fetch_state.backlog && !(check_valid_q && check_flow == fetch_flow);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_arriving_q <= 1'b0;
    end else begin
      job_arriving_q <= fetch_valid_q && fetch_in_range_q &&
          !format_error(fetch_event_q.flags, fetch_event_q.len) && !fetch_coalesced;
    end
  end

  assign job_arriving = job_arriving_q;

endmodule
