// ============================================================================
// nmt_release_chk.sv : release list handshake, order and timing checks
// ============================================================================
module nmt_release_chk
  import nmt_pkg::*;
  import nmt_release_pkg::*;
#(
    parameter int unsigned GROUPS  = 5,
    parameter int unsigned GROUP_W = 3,
    parameter int unsigned COUNT_W = 11,
    parameter int unsigned FILL_W  = 5
) (
    input logic clk,
    input logic rst_n,

    // Client port
    input logic          push_valid,
    input logic          push_ready,
    input release_kind_e push_kind,
    input entry_id_t     push_id,
    input release_time_t push_time,
    input key_t          push_stamp,
    /* verilator lint_off UNUSEDSIGNAL */
    input time_t         front_time,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          rel_valid,
    input logic          rel_ready,
    input cycle_t        rel_cycle,

    // Removals from the group buffers
    input logic                         pop_en,
    input logic           [GROUP_W-1:0] pop_group,
    input release_entry_t               best_entry,
    input logic                         best_due,

    // Group state
    input release_entry_t               entries[GROUPS][BUFFER_DEPTH],
    input logic           [ FILL_W-1:0] length [GROUPS],
    input logic           [COUNT_W-1:0] count  [GROUPS],
    input logic                         unknown[GROUPS],

    // Head report merge
    input logic               merge_en,
    input logic [ FILL_W-1:0] merge_count,
    input logic [GROUP_W-1:0] merge_group,

    // Engine requests and responses
    input logic                         req_valid,
    input logic                         req_ready,
    input olist_op_e                    req_op,
    input logic           [GROUP_W-1:0] req_parent,
    input release_entry_t               req_entry,
    input logic                         rsp_valid,
    input olist_op_e                    rsp_op,
    input logic           [GROUP_W-1:0] rsp_parent,
    input olist_status_e                rsp_status,
    input release_entry_t               rsp_entry,

    // Release queue
    input logic queue_push,
    input logic queue_room
);

  localparam int unsigned STUCK_LIMIT = 1024;

  // --------------------------------------------------------------------------
  // Client handshake
  // --------------------------------------------------------------------------
  logic                 push_fire;
  logic [TIME_NS_W-1:0] push_due_ns;

  assign push_fire = push_valid && push_ready;
  assign push_due_ns = push_time[RELEASE_TIME_W-1:RELEASE_FRAC_W] +
      TIME_NS_W'(push_time[RELEASE_FRAC_W-1:0] != '0);

  // A waiting push keeps its fields
  a_push_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && !push_ready |=> push_valid && $stable(
      {push_kind, push_id, push_time}
  ))
  else $error("nmt_release_chk: push changed or withdrawn while waiting");

  // Only entries whose release time is ahead of the client's time are listed
  a_push_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_fire |-> push_due_ns > front_time[TIME_W-1:TIME_FRAC_W])
  else $error("nmt_release_chk: push of an entry already due");

  // No transfer during reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !push_ready && !rel_valid)
  else $error("nmt_release_chk: port active in reset");

  // --------------------------------------------------------------------------
  // Releases
  // --------------------------------------------------------------------------
  // Visibility cycles of successive releases are at least a slot apart
  cycle_t last_cycle;
  logic   have_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      have_last <= 1'b0;
    end else if (rel_valid && rel_ready) begin
      have_last  <= 1'b1;
      last_cycle <= rel_cycle;
    end
  end

  a_release_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid && rel_ready && have_last |->
      cycle_le(
      last_cycle + CYCLE_W'(SLOT_CYCLES), rel_cycle
  ))
  else $error("nmt_release_chk: releases less than a slot apart");

  a_removal_due :
  assert property (@(posedge clk) disable iff (!rst_n) pop_en |-> best_due)
  else $error("nmt_release_chk: entry removed before it is due");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_room)
  else $error("nmt_release_chk: release queue overflow");

  // A waiting engine request keeps its fields
  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      {req_op, req_parent, req_entry}
  ))
  else $error("nmt_release_chk: engine request changed before its transfer");

  // --------------------------------------------------------------------------
  // Group buffers
  // --------------------------------------------------------------------------
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic sorted;
    int   stuck;

    always_comb begin
      sorted = 1'b1;
      for (int unsigned i = 0; i + 1 < BUFFER_DEPTH; i++) begin
        if ((FILL_W'(i + 1) < length[g]) && !entry_before(entries[g][i], entries[g][i+1])) begin
          sorted = 1'b0;
        end
      end
    end

    a_sorted :
    assert property (@(posedge clk) disable iff (!rst_n) sorted)
    else $error("nmt_release_chk: group %0d buffer out of order", g);

    a_length :
    assert property (@(posedge clk) disable iff (!rst_n)
        (32'(length[g]) <= BUFFER_DEPTH) && (COUNT_W'(length[g]) <= count[g]) &&
        (32'(count[g]) <= CHILDREN_PER_GROUP))
    else $error("nmt_release_chk: group %0d length or count out of range", g);

    // A group whose first entry is unknown holds back every release, so it
    // must learn it within a bounded time.
    always_ff @(posedge clk) begin
      if (!rst_n || !unknown[g]) begin
        stuck <= 0;
      end else begin
        stuck <= stuck + 1;
      end
    end

    a_not_stuck :
    assert property (@(posedge clk) disable iff (!rst_n) stuck < STUCK_LIMIT)
    else $error("nmt_release_chk: group %0d first entry unknown too long", g);
  end

  a_merge_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_en |-> COUNT_W'(merge_count) <= count[merge_group] - COUNT_W'(length[merge_group]) ||
      32'(length[merge_group]) == BUFFER_DEPTH || merge_count == '0)
  else $error("nmt_release_chk: head report adds entries the group does not hold");

  // --------------------------------------------------------------------------
  // Order of removals and engine answers
  // --------------------------------------------------------------------------
  // A removal is compared with the one before only when its entry was pushed
  // before that one left, because only entries listed together lie within
  // 2^23 ns of one time base. An entry pushed after a removal was ahead of
  // the time base at its push, and the removed entry was due before, so
  // a_push_ahead and a_removal_due order those two.
  release_entry_t expected        [GROUPS][$];
  release_entry_t last_taken;
  key_t           live_stamp;
  logic           have_taken;
  logic           listed_together;

  assign listed_together = have_taken && key_lt(best_entry.key, live_stamp);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      have_taken <= 1'b0;
      for (int g = 0; g < GROUPS; g++) expected[g].delete();
    end else begin
      if (pop_en) begin
        assert (!listed_together || entry_before(last_taken, best_entry))
        else $error("nmt_release_chk: removal out of list order");
        have_taken <= 1'b1;
        last_taken <= best_entry;
        live_stamp <= push_stamp + KEY_W'(push_fire);
        expected[pop_group].push_back(best_entry);
      end
      if (rsp_valid) begin
        assert (rsp_status == OLS_OK)
        else $error("nmt_release_chk: engine status %s", rsp_status.name());
        if (rsp_op == OL_DEQ_HEAD) begin
          if (expected[rsp_parent].size() == 0) begin
            $error("nmt_release_chk: DEQ_HEAD answered with no removal pending");
          end else begin
            assert (rsp_entry == expected[rsp_parent][0])
            else
              $error(
                  "nmt_release_chk: DEQ_HEAD removed %h, released %h",
                  rsp_entry,
                  expected[rsp_parent][0]
              );
            void'(expected[rsp_parent].pop_front());
          end
        end
      end
    end
  end

endmodule

`ifndef SYNTHESIS
bind nmt_release_core nmt_release_chk #(
    .GROUPS (GROUPS),
    .GROUP_W(GROUP_W),
    .COUNT_W(COUNT_W),
    .FILL_W (FILL_W)
) u_release_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .push_valid (bus.push_valid),
    .push_ready (bus.push_ready),
    .push_kind  (bus.push_kind),
    .push_id    (bus.push_id),
    .push_time  (bus.push_time),
    .push_stamp (stamp_q),
    .front_time (bus.front_time),
    .rel_valid  (bus.rel_valid),
    .rel_ready  (bus.rel_ready),
    .rel_cycle  (bus.rel_cycle),
    .pop_en     (pop_en),
    .pop_group  (pop_group),
    .best_entry (best_entry),
    .best_due   (best_due || take_now),
    .entries    (u_buffer.entry_q),
    .length     (group_length),
    .count      (group_count),
    .unknown    (unknown),
    .merge_en   (merge_en),
    .merge_count(merge_count),
    .merge_group(resp_group_q),
    .req_valid  (list_bus.dec_valid),
    .req_ready  (list_bus.dec_ready),
    .req_op     (list_bus.dec_op),
    .req_parent (list_bus.dec_parent),
    .req_entry  (list_bus.dec_entry),
    .rsp_valid  (list_bus.rsp_valid),
    .rsp_op     (list_bus.rsp_op),
    .rsp_parent (list_bus.rsp_parent),
    .rsp_status (list_bus.rsp_status),
    .rsp_entry  (list_bus.rsp_entry),
    .queue_push (u_timing.taken_valid_q),
    .queue_room (u_timing.queue_in_ready)
);
`endif
