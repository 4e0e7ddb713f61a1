// ============================================================================
// nmt_release_core.sv : release list logic around the list engine
// ============================================================================
module nmt_release_core
  import nmt_pkg::*;
  import nmt_release_pkg::*;
#(
    parameter int unsigned NUM_FLOWS   = nmt_pkg::FLOWS,
    parameter int unsigned NUM_TENANTS = nmt_pkg::TENANTS
) (
    nmt_release_if.unit bus,
    nmt_olist_if.client list_bus
);

  localparam int unsigned FLOW_GROUPS = NUM_FLOWS / CHILDREN_PER_GROUP;
  localparam int unsigned GROUPS = FLOW_GROUPS + 1;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned FLOW_GROUP_W = $clog2(FLOW_GROUPS);
  localparam int unsigned COUNT_W = $clog2(CHILDREN_PER_GROUP + 1);
  localparam int unsigned FILL_W = $clog2(BUFFER_DEPTH + 1);
  localparam int unsigned HEAD_CNT_W = $clog2(RELEASE_HEAD_N + 1);
  localparam int unsigned PUSH_REQ_W = GROUP_W + ENTRY_ID_W + KEY_W;
  localparam int unsigned DEQ_REQ_W = GROUP_W + SEQ_W;
  localparam logic [GROUP_W-1:0] TENANT_GROUP = GROUP_W'(FLOW_GROUPS);

  if (FLOW_GROUPS < 2 || (1 << FLOW_GROUP_W) != FLOW_GROUPS) begin : g_size_check
    $error("nmt_release_core: NUM_FLOWS must be a power of two of at least 2,048");
  end
  if (NUM_TENANTS > CHILDREN_PER_GROUP) begin : g_tenant_check
    $error("nmt_release_core: NUM_TENANTS must not exceed one group");
  end
  if (RELEASE_HEAD_N > BUFFER_DEPTH) begin : g_head_check
    $error("nmt_release_core: the head report must not exceed the group buffer");
  end

  logic clk;
  logic rst_n;

  assign clk = bus.clk;
  assign rst_n = bus.rst_n;

  assign bus.init_done = list_bus.init_done;
  assign bus.perf_engine_stall = list_bus.perf_replay || list_bus.perf_bank_stall ||
      list_bus.perf_hazard_stall;
  assign bus.perf_replay = list_bus.perf_replay;
  assign bus.perf_bank_stall = list_bus.perf_bank_stall;

  // Requests carry no tag and no key, and the op pulse repeats perf_push.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RELEASE_TAG_W-1:0] engine_tag;
  key_t                     engine_key;
  logic                     engine_op;
  /* verilator lint_on UNUSEDSIGNAL */

  assign engine_tag = list_bus.rsp_tag;
  assign engine_key = list_bus.rsp_key;
  assign engine_op  = list_bus.perf_op;

  // --------------------------------------------------------------------------
  // Push intake
  // --------------------------------------------------------------------------
  // An accepted push is registered with its key and stamp and inserted from
  // the register, so the port only drives the key add. An entry waiting here
  // is not yet in the selector, so the list time checks it separately.
  logic                                         push_fire;
  logic           [                GROUP_W-1:0] accept_group;
  key_t                                         stamp_q;
  logic                                         push_queue_ready;
  logic           [                GROUP_W-1:0] resp_group_q;
  logic                                         stage_valid_q;
  logic           [                GROUP_W-1:0] stage_group_q;
  release_entry_t                               stage_entry_q;
  logic                                         insert_en;
  logic                                         push_room;
  logic           [$clog2(REQUEST_DEPTH+1)-1:0] push_queue_level;
  logic           [                GROUP_W-1:0] push_group;
  release_entry_t                               push_entry;

  logic                                         resp_valid_q;
  olist_op_e                                    resp_op_q;
  // Only the stamp of an answered push is needed.
  /* verilator lint_off UNUSEDSIGNAL */
  release_entry_t                               resp_entry_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         resp_head_valid_q;
  logic           [             HEAD_CNT_W-1:0] resp_head_count_q;
  release_entry_t                               resp_head_q       [RELEASE_HEAD_N];

  assign accept_group = (bus.push_kind == REL_TENANT) ? TENANT_GROUP :
      GROUP_W'(bus.push_id[FLOW_GROUP_W-1:0]);

  // The insert waits one cycle when a head report of its group is being
  // merged, because both write the same buffer. The clash is registered
  // from the next response and the next held push, because both group
  // registers drive wide selects and reach this compare late.
  logic               merge_clash_q;
  logic [GROUP_W-1:0] push_next_group;

  assign insert_en       = stage_valid_q && push_queue_ready && !merge_clash_q;
  assign push_group      = stage_group_q;
  assign push_entry      = stage_entry_q;

  // A push is taken only while the request queue has room for it and for
  // the one held here, so that a held push waits at most for a merge.
  assign push_room       = 32'(push_queue_level) + 2 <= REQUEST_DEPTH;
  assign bus.push_ready  = rst_n && bus.init_done && push_room && (!stage_valid_q || insert_en);
  assign push_fire       = bus.push_valid && bus.push_ready;
  assign push_next_group = push_fire ? accept_group : stage_group_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_clash_q <= 1'b0;
    end else begin
      merge_clash_q <= list_bus.rsp_valid && list_bus.head_valid &&
          (list_bus.rsp_parent == push_next_group);
    end
  end

  // The push count leaves from a flop, one cycle after the push, because
  // push_ready is too late in the cycle to drive an output.
  logic perf_push_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      perf_push_q <= 1'b0;
    end else begin
      perf_push_q <= push_fire;
    end
  end

  assign bus.perf_push = perf_push_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stamp_q       <= '0;
      stage_valid_q <= 1'b0;
    end else begin
      if (push_fire) begin
        stamp_q       <= stamp_q + KEY_W'(1);
        stage_valid_q <= 1'b1;
      end else if (insert_en) begin
        stage_valid_q <= 1'b0;
      end
    end
    if (push_fire) begin
      stage_group_q      <= accept_group;
      stage_entry_q.id   <= bus.push_id;
      stage_entry_q.rank <= release_key(bus.push_time);
      stage_entry_q.key  <= stamp_q;
    end
  end

  // --------------------------------------------------------------------------
  // Group buffers
  // --------------------------------------------------------------------------
  logic                         pop_en;
  logic           [GROUP_W-1:0] pop_group;
  logic                         push_head;
  logic                         merge_en;
  release_entry_t               merge_entry    [ RELEASE_HEAD_N];
  logic           [ FILL_W-1:0] merge_count;
  logic                         merge_any;
  logic                         retire_en;
  logic                         kept_valid     [OUTSIDE_SLOTS+1];
  release_order_t               kept_entry     [OUTSIDE_SLOTS+1];
  logic                         head_valid     [         GROUPS];
  release_entry_t               head_entry     [         GROUPS];
  logic                         unknown        [         GROUPS];
  // Only the bound checker reads the group fill.
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [ FILL_W-1:0] group_length   [         GROUPS];
  logic           [COUNT_W-1:0] group_count    [         GROUPS];
  /* verilator lint_on UNUSEDSIGNAL */
  release_order_t               fence;
  logic                         answer_partial;

  nmt_release_buffer #(
      .GROUPS (GROUPS),
      .DEPTH  (BUFFER_DEPTH),
      .HEAD_N (RELEASE_HEAD_N),
      .GROUP_W(GROUP_W),
      .COUNT_W(COUNT_W),
      .FILL_W (FILL_W)
  ) u_buffer (
      .clk            (clk),
      .rst_n          (rst_n),
      .pop_en         (pop_en),
      .pop_group      (pop_group),
      .push_en        (insert_en),
      .push_group     (push_group),
      .push_next_group(push_next_group),
      .push_entry     (push_entry),
      .push_head      (push_head),
      .merge_en       (merge_en),
      .merge_group    (resp_group_q),
      .merge_entry    (merge_entry),
      .merge_count    (merge_count),
      .merge_any      (merge_any),
      .retire_en      (retire_en),
      .retire_group   (resp_group_q),
      .retire_stamp   (resp_entry_q.key),
      .next_group     (list_bus.rsp_parent),
      .head_valid     (head_valid),
      .head_entry     (head_entry),
      .unknown        (unknown),
      .length         (group_length),
      .count          (group_count),
      .answer_fence   (fence),
      .answer_partial (answer_partial),
      .kept_valid     (kept_valid),
      .kept_entry     (kept_entry)
  );

  // --------------------------------------------------------------------------
  // Engine requests
  // --------------------------------------------------------------------------
  // Every push goes to the engine in stamp order, so its list is exact. A
  // DEQ_HEAD removes the entry just released, and must not pass the pushes
  // accepted up to its release. Stamps are consecutive, so the push queue
  // leaves them out and the count of issued pushes restores them.
  logic           [                  SEQ_W-1:0] accepted_seq_q;
  key_t                                         issued_stamp_q;
  logic           [                  SEQ_W-1:0] issued_seq;
  logic           [                  SEQ_W-1:0] seq_after_push;
  logic           [                  SEQ_W-1:0] seq_gap;
  logic                                         push_req_valid;
  logic                                         push_req_ready;
  logic           [             PUSH_REQ_W-1:0] push_req_data;

  // The queues are sized for the worst case, so their flags are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                         push_queue_full;
  logic                                         push_queue_empty;
  logic           [$clog2(REQUEST_DEPTH+1)-1:0] deq_queue_level;
  logic                                         deq_queue_full;
  logic                                         deq_queue_empty;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         deq_in_ready;
  logic                                         deq_req_valid;
  logic                                         deq_req_ready;
  logic           [              DEQ_REQ_W-1:0] deq_req_data;
  logic           [                GROUP_W-1:0] deq_req_group;
  logic           [                  SEQ_W-1:0] deq_req_seq;
  logic                                         deq_eligible;
  logic           [                GROUP_W-1:0] push_req_group;
  release_entry_t                               push_req_entry;

  assign seq_after_push = accepted_seq_q + SEQ_W'(insert_en);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_seq_q <= '0;
      issued_stamp_q <= '0;
    end else begin
      accepted_seq_q <= seq_after_push;
      if (push_req_valid && push_req_ready) begin
        issued_stamp_q <= issued_stamp_q + KEY_W'(1);
      end
    end
  end

  nmt_fifo_flop #(
      .WIDTH(PUSH_REQ_W),
      .DEPTH(REQUEST_DEPTH)
  ) u_push_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (insert_en),
      .in_ready (push_queue_ready),
      .in_data  ({push_group, push_entry.id, push_entry.rank}),
      .out_valid(push_req_valid),
      .out_ready(push_req_ready),
      .out_data (push_req_data),
      .level    (push_queue_level),
      .full     (push_queue_full),
      .empty    (push_queue_empty)
  );

  nmt_fifo_flop #(
      .WIDTH(DEQ_REQ_W),
      .DEPTH(REQUEST_DEPTH)
  ) u_deq_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pop_en),
      .in_ready (deq_in_ready),
      .in_data  ({pop_group, seq_after_push}),
      .out_valid(deq_req_valid),
      .out_ready(deq_req_ready),
      .out_data (deq_req_data),
      .level    (deq_queue_level),
      .full     (deq_queue_full),
      .empty    (deq_queue_empty)
  );

  assign {push_req_group, push_req_entry.id, push_req_entry.rank} = push_req_data;
  assign push_req_entry.key = issued_stamp_q;
  assign issued_seq = issued_stamp_q[SEQ_W-1:0];
  assign {deq_req_group, deq_req_seq} = deq_req_data;

  assign seq_gap = issued_seq - deq_req_seq;
  assign deq_eligible = deq_req_valid && !seq_gap[SEQ_W-1];

  assign list_bus.dec_valid = deq_eligible || push_req_valid;
  assign list_bus.dec_op = deq_eligible ? OL_DEQ_HEAD : OL_PUSH;
  assign list_bus.dec_parent = deq_eligible ? deq_req_group : push_req_group;
  assign list_bus.dec_entry = deq_eligible ? '0 : push_req_entry;
  assign list_bus.dec_key = '0;
  assign list_bus.dec_tag = '0;
  assign list_bus.dec_bound_valid = 1'b0;
  assign list_bus.dec_bound = '0;
  assign list_bus.dec_ext_valid = 1'b0;
  assign list_bus.dec_ext_id = '0;
  assign deq_req_ready = deq_eligible && list_bus.dec_ready;
  assign push_req_ready = !deq_eligible && push_req_valid && list_bus.dec_ready;

  assign list_bus.mnt_valid = 1'b0;
  assign list_bus.mnt_op = OL_PUSH;
  assign list_bus.mnt_parent = '0;
  assign list_bus.mnt_entry = '0;
  assign list_bus.mnt_key = '0;
  assign list_bus.mnt_tag = '0;

  // --------------------------------------------------------------------------
  // Engine responses and head reports
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_valid_q      <= 1'b0;
      resp_head_valid_q <= 1'b0;
    end else begin
      resp_valid_q      <= list_bus.rsp_valid;
      resp_head_valid_q <= list_bus.rsp_valid && list_bus.head_valid;
    end
    resp_op_q         <= list_bus.rsp_op;
    resp_group_q      <= list_bus.rsp_parent;
    resp_entry_q      <= list_bus.rsp_entry;
    resp_head_count_q <= list_bus.head_count;
    resp_head_q       <= list_bus.head_entry;
  end

  // An answered push brings every outside entry kept until it into the
  // engine, and so into this and later head reports.
  assign retire_en = resp_valid_q && (resp_op_q == OL_PUSH);

  // Reported entries after the fence and not after any entry still in
  // flight follow the buffer without a gap. Every reported entry is compared
  // with every kept entry at once, which avoids a search for the earliest.
  logic [RELEASE_HEAD_N-1:0] known;
  logic [RELEASE_HEAD_N-1:0] after_fence;
  logic [RELEASE_HEAD_N-1:0] hidden;
  logic [RELEASE_HEAD_N-1:0] follows;
  logic [RELEASE_HEAD_N-1:0] merge_start;
  logic [    HEAD_CNT_W-1:0] merge_total;

  always_comb begin
    for (int unsigned i = 0; i < RELEASE_HEAD_N; i++) begin
      known[i]       = HEAD_CNT_W'(i) < resp_head_count_q;
      after_fence[i] = known[i] && order_before(fence, order_of(resp_head_q[i]));
      hidden[i]      = 1'b0;
      for (int unsigned k = 0; k <= OUTSIDE_SLOTS; k++) begin
        if (kept_valid[k] && order_before(kept_entry[k], order_of(resp_head_q[i]))) begin
          hidden[i] = 1'b1;
        end
      end
      follows[i] = after_fence[i] && !hidden[i];
    end

    // The report is sorted, so the entries after the fence are a suffix
    merge_total = '0;
    for (int unsigned i = 0; i < RELEASE_HEAD_N; i++) begin
      merge_start[i] = after_fence[i] && ((i == 0) || !after_fence[(i+RELEASE_HEAD_N-1)%RELEASE_HEAD_N]);
      if (follows[i]) begin
        merge_total = merge_total + HEAD_CNT_W'(1);
      end
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < RELEASE_HEAD_N; j++) begin
      merge_entry[j] = '0;
      for (int unsigned i = 0; i + j < RELEASE_HEAD_N; i++) begin
        if (merge_start[i]) begin
          merge_entry[j] = merge_entry[j] | resp_head_q[i+j];
        end
      end
    end
  end

  assign merge_en    = resp_head_valid_q && answer_partial;
  assign merge_count = FILL_W'(merge_total);
  assign merge_any   = follows != '0;

  // --------------------------------------------------------------------------
  // Group-head selector
  // --------------------------------------------------------------------------
  logic           [      GROUP_W-1:0] best_group;
  // The stamp of the winner has done its work in the selector.
  /* verilator lint_off UNUSEDSIGNAL */
  release_entry_t                     best_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               blocked;
  logic                               best_due;
  logic                               pop_room;
  logic                               popped_q;
  logic                               timing_busy;
  key_t                               time_key;
  cycle_t                             list_cycle;
  logic                               take_now;
  key_t                               target_key  [FRONT_HISTORY];
  front_time_t                        stride_base;
  logic           [   TIME_INC_W-1:0] stride_inc;
  logic           [FRONT_TARGETS-1:0] head_due;
  logic                               head_first;
  cycle_t                             take_cycle;
  logic                               slot_valid;
  cycle_t                             slot_floor;

  nmt_release_select #(
      .GROUPS (GROUPS),
      .GROUP_W(GROUP_W)
  ) u_select (
      .clk        (clk),
      .rst_n      (rst_n),
      .head_valid (head_valid),
      .head_entry (head_entry),
      .unknown    (unknown),
      .late_valid (insert_en && push_head),
      .late_group (push_group),
      .late_entry (push_entry),
      .time_key   (time_key),
      .target_key (target_key),
      .stride_base(stride_base),
      .stride_inc (stride_inc),
      .head_due   (head_due),
      .held_valid (stage_valid_q),
      .held_entry (stage_entry_q),
      .head_first (head_first),
      .best_group (best_group),
      .best_entry (best_entry),
      .best_due   (best_due),
      .blocked    (blocked)
  );

  // The selector sees a removal two cycles later, so removals are a slot
  // apart. Every removal takes a visibility slot of its own anyway. A push
  // held at the intake that is due now may come first, so the head then
  // waits until the selector sees the push.
  logic stage_due;

  assign stage_due = stage_valid_q && key_le(stage_entry_q.rank, time_key);
  assign pop_en = ((best_due && (!stage_due || head_first)) || take_now) && !blocked &&
      !popped_q && pop_room && deq_in_ready;
  assign pop_group = best_group;
  assign bus.perf_blocked = best_due && blocked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      popped_q <= 1'b0;
    end else begin
      popped_q <= pop_en;
    end
  end

  // --------------------------------------------------------------------------
  // List time
  // --------------------------------------------------------------------------
  // The list time stays put while a due entry waits, a group head is unknown
  // or a removal is on its way to the queue. The selector shows a removed
  // entry until it sees the removal, and that entry is due, so a stale
  // selector never moves the list. The push at the intake is checked beside
  // the selector's head.
  logic front_hold;

  assign front_hold = best_due || stage_due || blocked || timing_busy;

  nmt_release_front u_front (
      .clk        (clk),
      .rst_n      (rst_n),
      .front_cycle(bus.front_cycle),
      .front_time (bus.front_time[FRONT_TIME_W-1:0]),
      .time_inc   (bus.time_inc),
      .target_key (target_key),
      .stride_base(stride_base),
      .stride_inc (stride_inc),
      .head_due   (head_due),
      .push_valid (stage_valid_q),
      .push_key   (stage_entry_q.rank),
      .head_first (head_first),
      .hold       (front_hold),
      .pending    (front_hold || pop_en),
      .slot_valid (slot_valid),
      .slot_floor (slot_floor),
      .take_now   (take_now),
      .take_cycle (take_cycle),
      .list_cycle (list_cycle),
      .list_key   (time_key),
      .horizon    (bus.horizon)
  );

  // --------------------------------------------------------------------------
  // Visibility cycles
  // --------------------------------------------------------------------------
  nmt_release_timing u_timing (
      .clk       (clk),
      .rst_n     (rst_n),
      .pop_room  (pop_room),
      .pop_en    (pop_en),
      .pop_cycle (best_due ? list_cycle : take_cycle),
      .pop_kind  ((pop_group == TENANT_GROUP) ? REL_TENANT : REL_FLOW),
      .pop_id    (best_entry.id),
      .busy      (timing_busy),
      .slot_valid(slot_valid),
      .slot_floor(slot_floor),
      .rel_valid (bus.rel_valid),
      .rel_ready (bus.rel_ready),
      .rel_kind  (bus.rel_kind),
      .rel_id    (bus.rel_id),
      .rel_cycle (bus.rel_cycle)
  );

  assign bus.perf_release = bus.rel_valid && bus.rel_ready;

endmodule
