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
    input logic       command_valid,
    input cmd_op_e    command_op,
    input flow_id_t   command_flow,
    input tenant_id_t command_tenant,
    input logic       command_paced,
    input logic       grant_valid,
    input flow_id_t   grant_flow,

    // Notes of flows made free or left pending, and the flush walk
    input logic     note_valid,
    input flow_id_t note_flow,
    input logic     note_free,
    input logic     flush_busy,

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

  localparam int unsigned SLOT_W = $clog2(N_VIS);
  localparam int unsigned READ_AHEAD = 2;

  typedef logic [SLOT_W-1:0] slot_t;

  localparam slot_t LAST_SLOT = slot_t'(N_VIS - 1);
  localparam slot_t WRAP_SLOT = slot_t'(N_VIS - READ_AHEAD);

  // Backlog, the parity of post-grant events that ended a service, and the
  // epoch of the flow's last add when the entry was written. Every add sets
  // the flow's epoch to the inverse of the stored one, so an entry written
  // before the flow's last add always reads as stale.
  typedef struct packed {
    logic spare;
    logic epoch;
    logic backlog;
    logic served;
  } backlog_t;

  localparam int unsigned BACKLOG_W = $bits(backlog_t);

  // Tables are kept in rows of one macro word
  localparam int unsigned WORD_W = 64;
  localparam int unsigned BIT_ROWS = NUM_FLOWS / WORD_W;
  localparam int unsigned BIT_ROW_W = $clog2(BIT_ROWS);
  localparam int unsigned BIT_COLUMN_W = $clog2(WORD_W);
  localparam int unsigned PAIR_COLUMNS = WORD_W / BACKLOG_W;
  localparam int unsigned PAIR_ROWS = NUM_FLOWS / PAIR_COLUMNS;
  localparam int unsigned PAIR_ROW_W = $clog2(PAIR_ROWS);
  localparam int unsigned PAIR_COLUMN_W = $clog2(PAIR_COLUMNS);
  localparam int unsigned FLOW_ADDR_W = $clog2(NUM_FLOWS);

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [PAIR_COLUMNS-1:0] epochs_t;
  typedef logic [BIT_ROW_W-1:0] bit_row_t;
  typedef logic [BIT_COLUMN_W-1:0] bit_column_t;
  typedef logic [PAIR_ROW_W-1:0] pair_row_t;
  typedef logic [PAIR_COLUMN_W-1:0] pair_column_t;

  if (NUM_FLOWS % WORD_W != 0 || NUM_FLOWS < 2 * WORD_W) begin : g_size_check
    $error(
        "nmt_evt_classify: NUM_FLOWS must be a multiple of %0d, at least %0d", WORD_W, 2 * WORD_W
    );
  end

  typedef struct packed {
    logic           valid;
    logic           value;
    flow_id_t flow;
  } update_t;

  typedef struct packed {
    logic           valid;
    tenant_id_t     tenant;
    flow_id_t flow;
  } tenant_write_t;

  typedef struct packed {
    logic      valid;
    pair_row_t row;
    word_t     word;
  } row_write_t;

  function automatic bit_row_t bit_row(input flow_id_t flow);
    return bit_row_t'(flow >> BIT_COLUMN_W);
  endfunction

  function automatic pair_row_t pair_row(input flow_id_t flow);
    return pair_row_t'(flow >> PAIR_COLUMN_W);
  endfunction

  function automatic logic bit_of(input word_t word, input bit_column_t column);
    return word[column];
  endfunction

  function automatic backlog_t pair_of(input word_t word, input pair_column_t column);
    return word[column*BACKLOG_W+:BACKLOG_W];
  endfunction

  function automatic epochs_t epochs_of(input word_t word);
    epochs_t epochs;
    for (int column = 0; column < PAIR_COLUMNS; column++) begin
      epochs[column] = pair_of(word, pair_column_t'(column)).epoch;
    end
    return epochs;
  endfunction

  // The callers read the value bit of an update themselves.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic hit(input update_t update, input flow_id_t flow);
    return update.valid && (update.flow == flow);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic grant_hit(input update_t update, input flow_id_t flow);
    return update.valid && update.value && (update.flow == flow);
  endfunction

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
  logic      walking_q;
  pair_row_t walk_row_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking_q  <= 1'b1;
      walk_row_q <= '0;
    end else if (walking_q) begin
      walk_row_q <= walk_row_q + pair_row_t'(1);
      if (walk_row_q == pair_row_t'(PAIR_ROWS - 1)) begin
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

  assign read_slot     = (slot_q >= WRAP_SLOT) ? slot_q - WRAP_SLOT : slot_q + slot_t'(READ_AHEAD);
  assign read_valid    = ring_valid_q[read_slot];
  assign read_event    = ring_event_q[read_slot];
  assign read_in_range = in_range(read_event.flow);

  // --------------------------------------------------------------------------
  // Writers
  // --------------------------------------------------------------------------
  // Each table has one writer. The service state is the parity of grants
  // against the parity of post-grant events, so grants and events never
  // share a write port. Command and note updates land in their tables one
  // cycle late, so the last two of each are forwarded at every stage. Notes
  // never meet a command effect, because the command unit holds them in
  // every effect cycle.
  logic          command_add;
  logic          command_remove;
  logic          command_flush;
  logic          window_note;
  update_t       added_now;
  update_t       added_last_q;
  update_t       added_older_q;
  update_t       paced_now;
  update_t       paced_last_q;
  update_t       paced_older_q;
  update_t       add_now;
  update_t       add_last_q;
  update_t       add_older_q;
  logic          add_epoch_last;
  logic          add_epoch_older_q;
  update_t       grant_now;
  update_t       grant_last_q;
  update_t       grant_older_q;
  tenant_write_t tenant_now;
  tenant_write_t tenant_last_q;
  tenant_write_t tenant_older_q;
  row_write_t    event_now;
  row_write_t    event_last_q;

  assign command_add    = command_valid && (command_op == CMD_ADD_FLOW);
  assign command_remove = command_valid && (command_op == CMD_REMOVE_FLOW);
  assign command_flush  = command_valid && (command_op == CMD_FLUSH_TENANT);

  // Flush window
  // A flush removes every flow of its tenant at E, and the walk reports
  // them one by one much later. From E until the walk has ended, a flow
  // whose tenant is the flushed one reads as removed, and every note of the
  // walk clears the added bit of its flow. Commands wait for the walk, so
  // the window holds one tenant and no add or move.
  logic       flush_open_q;
  tenant_id_t flush_tenant_q;
  logic       flushing;
  tenant_id_t flushed_tenant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_open_q <= 1'b0;
    end else if (command_flush) begin
      flush_open_q <= 1'b1;
    end else if (!flush_busy) begin
      flush_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (command_flush) begin
      flush_tenant_q <= command_tenant;
    end
  end

  assign flushing = command_flush || flush_open_q;
  assign flushed_tenant = command_flush ? command_tenant : flush_tenant_q;
  assign window_note = note_valid && flush_open_q;

  // Added: set by add, cleared by remove and by the notes of a flush walk
  assign added_now.valid = command_add || command_remove || window_note;
  assign added_now.value = command_add;
  assign added_now.flow = window_note ? note_flow : command_flow;

  // Paced: a removed flow that is neither paced nor in service cannot be
  // waiting, so it is free at E. A paced one stays pending until the note
  // that reports it free.
  assign paced_now.valid = command_add ||
      (command_valid && (command_op == CMD_SET_FLOW_RATE) && command_paced) ||
      (note_valid && note_free);
  assign paced_now.value = command_valid && command_paced;
  assign paced_now.flow = command_valid ? command_flow : note_flow;

  assign add_now.valid = command_add;
  assign add_now.value = 1'b1;
  assign add_now.flow = command_flow;
  assign grant_now.valid = grant_valid;
  assign grant_now.value = 1'b1;
  assign grant_now.flow = grant_flow;
  assign tenant_now.valid = command_add || (command_valid && (command_op == CMD_MOVE_FLOW));
  assign tenant_now.tenant = command_tenant;
  assign tenant_now.flow = command_flow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      added_last_q.valid   <= 1'b0;
      added_older_q.valid  <= 1'b0;
      paced_last_q.valid   <= 1'b0;
      paced_older_q.valid  <= 1'b0;
      add_last_q.valid     <= 1'b0;
      add_older_q.valid    <= 1'b0;
      grant_last_q.valid   <= 1'b0;
      grant_older_q.valid  <= 1'b0;
      tenant_last_q.valid  <= 1'b0;
      tenant_older_q.valid <= 1'b0;
      event_last_q.valid   <= 1'b0;
    end else begin
      added_last_q.valid   <= added_now.valid;
      added_older_q.valid  <= added_last_q.valid;
      paced_last_q.valid   <= paced_now.valid;
      paced_older_q.valid  <= paced_last_q.valid;
      add_last_q.valid     <= add_now.valid;
      add_older_q.valid    <= add_last_q.valid;
      grant_last_q.valid   <= grant_now.valid;
      grant_older_q.valid  <= grant_last_q.valid;
      tenant_last_q.valid  <= tenant_now.valid;
      tenant_older_q.valid <= tenant_last_q.valid;
      event_last_q.valid   <= event_now.valid;
    end
  end

  always_ff @(posedge clk) begin
    added_last_q.flow     <= added_now.flow;
    added_older_q.flow    <= added_last_q.flow;
    added_last_q.value    <= added_now.value;
    added_older_q.value   <= added_last_q.value;
    paced_last_q.flow     <= paced_now.flow;
    paced_older_q.flow    <= paced_last_q.flow;
    paced_last_q.value    <= paced_now.value;
    paced_older_q.value   <= paced_last_q.value;
    add_last_q.flow       <= add_now.flow;
    add_older_q.flow      <= add_last_q.flow;
    add_last_q.value      <= add_now.value;
    add_older_q.value     <= add_last_q.value;
    add_epoch_older_q     <= add_epoch_last;
    grant_last_q.flow     <= grant_now.flow;
    grant_older_q.flow    <= grant_last_q.flow;
    grant_last_q.value    <= grant_now.value;
    grant_older_q.value   <= grant_last_q.value;
    tenant_last_q.flow    <= tenant_now.flow;
    tenant_older_q.flow   <= tenant_last_q.flow;
    tenant_last_q.tenant  <= tenant_now.tenant;
    tenant_older_q.tenant <= tenant_last_q.tenant;
    event_last_q.row      <= event_now.row;
    event_last_q.word     <= event_now.word;
  end

  // --------------------------------------------------------------------------
  // Flow tables
  // --------------------------------------------------------------------------
  logic    table_rd_en;
  word_t   added_rd_data;
  word_t   granted_rd_data;
  word_t   epoch_rd_data;
  word_t   paced_rd_data;
  word_t   backlog_rd_data;
  epochs_t stored_epochs;

  assign table_rd_en = read_valid && read_in_range && walk_done;

  nmt_evt_bits #(
      .NUM_FLOWS(NUM_FLOWS),
      .TOGGLE   (1'b0),
      .ROW_W    (WORD_W)
  ) u_added (
      .clk              (clk),
      .rst_n            (rst_n),
      .walking          (walking_q),
      .walk_row         (bit_row_t'(walk_row_q)),
      .update_valid     (added_now.valid),
      .update_flow      (added_now.flow),
      .update_value     (added_now.value),
      .update_late_value(1'b0),
      .rd_en            (table_rd_en),
      .rd_row           (bit_row(read_event.flow)),
      .rd_data          (added_rd_data)
  );

  nmt_evt_bits #(
      .NUM_FLOWS(NUM_FLOWS),
      .TOGGLE   (1'b0),
      .ROW_W    (WORD_W)
  ) u_paced (
      .clk              (clk),
      .rst_n            (rst_n),
      .walking          (walking_q),
      .walk_row         (bit_row_t'(walk_row_q)),
      .update_valid     (paced_now.valid),
      .update_flow      (paced_now.flow),
      .update_value     (paced_now.value),
      .update_late_value(1'b0),
      .rd_en            (table_rd_en),
      .rd_row           (bit_row(read_event.flow)),
      .rd_data          (paced_rd_data)
  );

  nmt_evt_bits #(
      .NUM_FLOWS(NUM_FLOWS),
      .TOGGLE   (1'b1),
      .ROW_W    (WORD_W)
  ) u_granted (
      .clk              (clk),
      .rst_n            (rst_n),
      .walking          (walking_q),
      .walk_row         (bit_row_t'(walk_row_q)),
      .update_valid     (grant_now.valid),
      .update_flow      (grant_now.flow),
      .update_value     (1'b1),
      .update_late_value(1'b0),
      .rd_en            (table_rd_en),
      .rd_row           (bit_row(read_event.flow)),
      .rd_data          (granted_rd_data)
  );

  // The epoch of an add is the inverse of the one stored with the flow's
  // backlog, read from a copy of the stored epochs in the cycle of the add.
  // An event of the add's own cycle writes after that read, with the same
  // new epoch.
  nmt_ram_1r1w #(
      .WIDTH(PAIR_COLUMNS),
      .DEPTH(PAIR_ROWS)
  ) u_epoch_copy (
      .clk    (clk),
      .rd_en  (add_now.valid),
      .rd_addr(pair_row(add_now.flow)),
      .rd_data(stored_epochs),
      .wr_en  (walking_q || event_now.valid),
      .wr_addr(walking_q ? walk_row_q : event_now.row),
      .wr_data(walking_q ? '0 : epochs_of(event_now.word))
  );

  assign add_epoch_last = !stored_epochs[pair_column_t'(add_last_q.flow)];

  nmt_evt_bits #(
      .NUM_FLOWS (NUM_FLOWS),
      .TOGGLE    (1'b0),
      .LATE_VALUE(1'b1),
      .ROW_W     (WORD_W)
  ) u_epoch (
      .clk              (clk),
      .rst_n            (rst_n),
      .walking          (walking_q),
      .walk_row         (bit_row_t'(walk_row_q)),
      .update_valid     (add_now.valid),
      .update_flow      (add_now.flow),
      .update_value     (1'b0),
      .update_late_value(add_epoch_last),
      .rd_en            (table_rd_en),
      .rd_row           (bit_row(read_event.flow)),
      .rd_data          (epoch_rd_data)
  );

  // The tenant of each flow, written by add and move, for the flush window
  tenant_id_t tenant_rd_data;

  nmt_ram_1r1w #(
      .WIDTH(TENANT_ID_W),
      .DEPTH(NUM_FLOWS)
  ) u_tenant (
      .clk    (clk),
      .rd_en  (table_rd_en),
      .rd_addr(FLOW_ADDR_W'(read_event.flow)),
      .rd_data(tenant_rd_data),
      .wr_en  (tenant_now.valid),
      .wr_addr(FLOW_ADDR_W'(tenant_now.flow)),
      .wr_data(tenant_now.tenant)
  );

  // The event side writes back the row it read for its own event.
  nmt_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(PAIR_ROWS)
  ) u_backlog (
      .clk    (clk),
      .rd_en  (table_rd_en),
      .rd_addr(pair_row(read_event.flow)),
      .rd_data(backlog_rd_data),
      .wr_en  (walking_q || event_now.valid),
      .wr_addr(walking_q ? walk_row_q : event_now.row),
      .wr_data(walking_q ? '0 : event_now.word)
  );

  // --------------------------------------------------------------------------
  // Fetch stage, one cycle before visibility
  // --------------------------------------------------------------------------
  // A read misses the writes of its own cycle and the table updates of the
  // cycle before.
  logic       fetch_valid_q;
  logic       fetch_in_range_q;
  event_t     fetch_event_q;
  flow_id_t   fetch_flow;
  logic       fetch_added;
  logic       fetch_paced;
  logic       fetch_epoch;
  tenant_id_t fetch_tenant;
  word_t      fetch_word;
  // Only the backlog and epoch of the fetched entry serve the job warning.
  /* verilator lint_off UNUSEDSIGNAL */
  backlog_t   fetch_state;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       fetch_granted;
  logic       fetch_coalesced;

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
    fetch_added = bit_of(added_rd_data, bit_column_t'(fetch_flow));
    if (hit(added_older_q, fetch_flow)) begin
      fetch_added = added_older_q.value;
    end
    if (hit(added_last_q, fetch_flow)) begin
      fetch_added = added_last_q.value;
    end

    fetch_paced = bit_of(paced_rd_data, bit_column_t'(fetch_flow));
    if (hit(paced_older_q, fetch_flow)) begin
      fetch_paced = paced_older_q.value;
    end
    if (hit(paced_last_q, fetch_flow)) begin
      fetch_paced = paced_last_q.value;
    end

    fetch_epoch = bit_of(epoch_rd_data, bit_column_t'(fetch_flow));
    if (hit(add_older_q, fetch_flow)) begin
      fetch_epoch = add_epoch_older_q;
    end
    if (hit(add_last_q, fetch_flow)) begin
      fetch_epoch = add_epoch_last;
    end

    fetch_tenant = tenant_rd_data;
    if (tenant_older_q.valid && tenant_older_q.flow == fetch_flow) begin
      fetch_tenant = tenant_older_q.tenant;
    end
    if (tenant_last_q.valid && tenant_last_q.flow == fetch_flow) begin
      fetch_tenant = tenant_last_q.tenant;
    end

    fetch_word = backlog_rd_data;
    if (event_last_q.valid && event_last_q.row == pair_row(fetch_flow)) begin
      fetch_word = event_last_q.word;
    end
    fetch_state = pair_of(fetch_word, pair_column_t'(fetch_flow));

    fetch_granted = bit_of(granted_rd_data, bit_column_t'(fetch_flow)) ^
        grant_hit(grant_last_q, fetch_flow) ^ grant_hit(grant_older_q, fetch_flow);
  end

  // --------------------------------------------------------------------------
  // Check stage, in the visibility cycle
  // --------------------------------------------------------------------------
  logic       check_valid_q;
  logic       check_in_range_q;
  event_t     check_event_q;
  logic       check_added_q;
  logic       check_paced_q;
  logic       check_epoch_q;
  tenant_id_t check_tenant_q;
  word_t      check_word_q;
  logic       check_granted_q;
  flow_id_t   check_flow;
  logic       check_added;
  logic       check_paced;
  logic       check_epoch;
  tenant_id_t check_tenant;
  word_t      check_word;
  backlog_t   check_state;
  logic       check_granted;
  logic       check_live;
  logic       check_stored;
  logic       check_serving;
  logic       check_backlog;
  logic       check_post_grant;
  logic       check_empty;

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
    check_paced_q    <= fetch_paced;
    check_epoch_q    <= fetch_epoch;
    check_tenant_q   <= fetch_tenant;
    check_word_q     <= fetch_word;
    check_granted_q  <= fetch_granted;
  end

  assign check_flow = check_event_q.flow;

  // Updates of the cycle before and of this cycle, commands and grants first
  always_comb begin
    check_added = check_added_q;
    if (hit(added_last_q, check_flow)) begin
      check_added = added_last_q.value;
    end
    if (hit(added_now, check_flow)) begin
      check_added = added_now.value;
    end

    check_paced = check_paced_q;
    if (hit(paced_last_q, check_flow)) begin
      check_paced = paced_last_q.value;
    end
    if (hit(paced_now, check_flow)) begin
      check_paced = paced_now.value;
    end

    check_tenant = check_tenant_q;
    if (tenant_last_q.valid && tenant_last_q.flow == check_flow) begin
      check_tenant = tenant_last_q.tenant;
    end
    if (tenant_now.valid && tenant_now.flow == check_flow) begin
      check_tenant = tenant_now.tenant;
    end

    check_word = check_word_q;
    if (event_last_q.valid && event_last_q.row == pair_row(check_flow)) begin
      check_word = event_last_q.word;
    end
    check_state = pair_of(check_word, pair_column_t'(check_flow));

    // No event writes the entry of a free flow, so the entry read here is
    // the one the add of this cycle inverts.
    check_epoch = check_epoch_q;
    if (hit(add_last_q, check_flow)) begin
      check_epoch = add_epoch_last;
    end
    if (hit(add_now, check_flow)) begin
      check_epoch = !check_state.epoch;
    end

    check_granted = check_granted_q ^ grant_hit(grant_last_q, check_flow) ^
        grant_hit(grant_now, check_flow);
  end

  // A removed flow keeps its backlog while it is in service, or while it is
  // paced and may be waiting in the release list.
  assign check_live       = check_added && !(flushing && (check_tenant == flushed_tenant));
  assign check_stored     = check_state.backlog && (check_state.epoch == check_epoch);
  assign check_serving    = check_stored && (check_granted != check_state.served);
  assign check_backlog    = check_stored && (check_live || check_serving || check_paced);
  assign check_post_grant = check_event_q.flags[EVT_FLAG_POST_GRANT];
  assign check_empty      = check_event_q.flags[EVT_FLAG_EMPTY];

  // Checks in the order of the specification
  event_kind_e             kind;
  backlog_t                state_d;
  logic        [ERR_W-1:0] error_d;

  always_comb begin
    error_d        = '0;
    job_push       = 1'b0;
    kind           = EVENT_NEW;
    state_d        = check_state;
    state_d.epoch  = check_epoch;
    state_d.served = check_granted;
    if (check_valid_q) begin
      if (!check_in_range_q || (!check_live && !check_backlog)) begin
        error_d[ERR_EVT_FLOW] = 1'b1;
      end else if (check_empty && !check_post_grant) begin
        error_d[ERR_EVT_UNEXPECTED] = 1'b1;
      end else if (!check_empty && !len_ok(check_event_q.len)) begin
        error_d[ERR_EVT_LEN] = 1'b1;
      end else if (!check_post_grant) begin
        if (!check_backlog) begin
          job_push        = 1'b1;
          state_d.backlog = 1'b1;
        end
      end else if (check_serving) begin
        // A flow whose removal is pending is free after this event
        job_push        = 1'b1;
        kind            = check_empty ? EVENT_EMPTY : EVENT_CONTINUED;
        state_d.backlog = !check_empty && check_live;
      end else begin
        error_d[ERR_EVT_UNEXPECTED] = 1'b1;
      end
    end
  end

  always_comb begin
    event_now.valid                                                 = job_push;
    event_now.row                                                   = pair_row(check_flow);
    event_now.word                                                  = check_word;
    event_now.word[pair_column_t'(check_flow)*BACKLOG_W+:BACKLOG_W] = state_d;
  end

  assign due_valid   = check_valid_q;
  assign error_event = error_d;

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
  // ahead of it pushes a job for the same flow, because only that event can
  // change it. A coalesced event ahead must not raise it, or a stream of
  // events for one flow would hold every decision.
  logic job_arriving_q;

  assign fetch_coalesced = !fetch_event_q.flags[EVT_FLAG_POST_GRANT] && fetch_added &&
      fetch_state.backlog && (fetch_state.epoch == fetch_epoch) &&
      !(job_push && check_flow == fetch_flow);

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
