// ============================================================================
// nmt_olist_chk.sv : ordered-list engine port and list invariant checks
// ============================================================================
module nmt_olist_chk
  import nmt_pkg::*;
#(
    parameter int unsigned PARENTS    = 64,
    parameter int unsigned POOL_SIZE  = 192,
    parameter int unsigned BANKS      = 4,
    parameter int unsigned ENTRIES    = 64,
    parameter int unsigned SLOTS      = 32,
    parameter bit          LOC_EN     = 1'b1,
    parameter int unsigned LOC_DEPTH  = 4096,
    parameter int unsigned PARENT_W   = 10,
    parameter int unsigned STAGES     = 24,
    parameter int unsigned DESC_W     = 64,
    parameter int unsigned ROW_ADDR_W = 6,
    parameter int unsigned LANES      = 6
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                         dec_valid,
    input logic                         dec_ready,
    input olist_op_e                    dec_op,
    input logic          [PARENT_W-1:0] dec_parent,
    input olist_entry_t                 dec_entry,
    input key_t                         dec_key,
    input logic                         dec_bound_valid,
    input logic                         mnt_valid,
    input logic                         mnt_ready,
    input olist_op_e                    mnt_op,
    input logic          [PARENT_W-1:0] mnt_parent,
    input olist_entry_t                 mnt_entry,
    input key_t                         mnt_key,
    input logic                         rsp_valid,
    input olist_op_e                    rsp_op,
    input logic          [PARENT_W-1:0] rsp_parent,
    input olist_status_e                rsp_status,
    input logic                         rsp_bound,
    input olist_status_e                rsp_ext_status,
    input entry_id_t                    rsp_entry_id,
    input entry_id_t                    rsp_ext_id,
    input logic                         head_valid,
    input logic          [PARENT_W-1:0] head_parent,
    input logic                         init_done,

    // Pipeline
    input logic                                                   advance,
    input logic                                                   finish_en,
    input logic         [                           PARENT_W-1:0] finish_parent,
    input logic         [    $clog2(ENTRIES * SLOTS / 2 + 1)-1:0] finish_total,
    input logic                                                   repair_pending,
    input logic                                                   walk_active,
    input logic                                                   desc_valid,
    input logic         [$clog2((PARENTS < 2) ? 2 : PARENTS)-1:0] desc_parent,
    input logic         [                             DESC_W-1:0] desc_data,
    input logic         [                              BANKS-1:0] bank_wr_en,
    input logic         [                         ROW_ADDR_W-1:0] bank_wr_addr  [BANKS],
    input olist_entry_t [                            ENTRIES-1:0] bank_wr_data  [BANKS],

    // Sublists taken from the pool and returned to it
    input logic                                                 alloc_take,
    input logic [((POOL_SIZE > 1) ? $clog2(POOL_SIZE) : 1)-1:0] alloc_ptr,
    input logic                                                 free_valid,
    input logic [((POOL_SIZE > 1) ? $clog2(POOL_SIZE) : 1)-1:0] free_ptr,

    // Lanes compared in the pick stage
    input logic                                                         lane_stage_valid,
    input logic         [                                    LANES-1:0] lane_valid,
    input logic         [((POOL_SIZE > 1) ? $clog2(POOL_SIZE) : 1)-1:0] lane_ptr        [LANES],
    input logic         [                        $clog2(ENTRIES+1)-1:0] lane_count      [LANES],
    input olist_entry_t [                                  ENTRIES-1:0] lane_rows       [LANES]
);

  localparam int unsigned LIST_MAX = ENTRIES * SLOTS / 2;
  localparam int unsigned PTR_W = (POOL_SIZE > 1) ? $clog2(POOL_SIZE) : 1;
  localparam int unsigned CNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned USED_W = $clog2(SLOTS + 1);
  localparam int unsigned TOTAL_W = $clog2(LIST_MAX + 1);
  localparam int unsigned BANK_W = $clog2(BANKS);
  // Requests waiting to pass the plan stage come on top of the stages.
  localparam int unsigned OUT_LIMIT = STAGES + 14;
  localparam int unsigned OUT_W = $clog2(OUT_LIMIT + 2);
  localparam int unsigned STALL_LIMIT = 16;
  localparam int unsigned SHADOW_ROWS = (1 << ROW_ADDR_W) * BANKS;

  typedef struct packed {
    logic [PTR_W-1:0] ptr;
    logic [CNT_W-1:0] count;
    key_t             min_rank;
    key_t             min_key;
  } slot_t;

  typedef struct packed {
    logic [TOTAL_W-1:0] total;
    logic [USED_W-1:0]  used;
    slot_t [SLOTS-1:0]  slot;
  } desc_t;

  typedef olist_entry_t [ENTRIES-1:0] row_t;

  if ($bits(desc_t) != DESC_W) begin : g_layout_check
    $error("nmt_olist_chk: descriptor layout differs from the engine");
  end

  // --------------------------------------------------------------------------
  // Shadow rows and counts
  // --------------------------------------------------------------------------
  desc_t               desc;
  row_t                rows_q  [SHADOW_ROWS];
  logic  [TOTAL_W-1:0] totals_q[    PARENTS];

  assign desc = desc_t'(desc_data);

  always_ff @(posedge clk) begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (bank_wr_en[bank]) begin
        rows_q[(int'(bank_wr_addr[bank])<<BANK_W)+bank] <= bank_wr_data[bank];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned parent = 0; parent < PARENTS; parent++) begin
        totals_q[parent] <= '0;
      end
    end else if (finish_en && 32'(finish_parent) < PARENTS) begin
      totals_q[$clog2(PARENTS>1?PARENTS : 2)'(finish_parent)] <= finish_total;
    end
  end

  // --------------------------------------------------------------------------
  // Descriptor after each operation
  // --------------------------------------------------------------------------
  logic chain_sorted;
  logic summaries_exact;
  logic no_adjacent_partial;
  logic total_matches;
  logic pointers_distinct;

  always_comb begin
    int unsigned sum;
    int unsigned count;
    row_t        row;
    row_t        previous;
    key_t        smallest;
    chain_sorted        = 1'b1;
    summaries_exact     = 1'b1;
    no_adjacent_partial = 1'b1;
    pointers_distinct   = 1'b1;
    sum                 = 0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      row      = rows_q[desc.slot[slot].ptr];
      previous = rows_q[desc.slot[(slot>0)?slot-1 : 0].ptr];
      count    = int'(desc.slot[slot].count);
      smallest = row[0].key;
      if (USED_W'(slot) < desc.used) begin
        sum = sum + count;
        if (count == 0 || count > ENTRIES) begin
          summaries_exact = 1'b0;
          count           = 1;
        end
        for (int unsigned entry = 1; entry < ENTRIES; entry++) begin
          if (entry < count) begin
            if (!key_le(row[entry-1].rank, row[entry].rank)) begin
              chain_sorted = 1'b0;
            end
            if (key_lt(row[entry].key, smallest)) begin
              smallest = row[entry].key;
            end
          end
        end
        if (desc.slot[slot].min_rank != row[0].rank || desc.slot[slot].min_key != smallest) begin
          summaries_exact = 1'b0;
        end
        if (slot > 0) begin
          if (!key_le(previous[desc.slot[slot-1].count-CNT_W'(1)].rank, row[0].rank)) begin
            chain_sorted = 1'b0;
          end
          if (desc.slot[slot-1].count != CNT_W'(ENTRIES) &&
              desc.slot[slot].count != CNT_W'(ENTRIES)) begin
            no_adjacent_partial = 1'b0;
          end
        end
        for (int unsigned other = 0; other < slot; other++) begin
          if (desc.slot[other].ptr == desc.slot[slot].ptr) begin
            pointers_distinct = 1'b0;
          end
        end
      end
    end
    total_matches = (int'(desc.total) == sum) && (sum <= LIST_MAX);
  end

  logic finished;

  assign finished = desc_valid && !walk_active;

  a_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) finished |-> chain_sorted)
  else $error("parent %0d out of rank order", desc_parent);

  a_summaries :
  assert property (@(posedge clk) disable iff (!rst_n) finished |-> summaries_exact)
  else $error("parent %0d with a stale summary", desc_parent);

  a_adjacent :
  assert property (@(posedge clk) disable iff (!rst_n)
      finished && !repair_pending |-> no_adjacent_partial)
  else $error("parent %0d has two adjacent partly full sublists", desc_parent);

  a_total :
  assert property (@(posedge clk) disable iff (!rst_n) finished |-> total_matches)
  else $error("parent %0d count %0d differs from its sublists", desc_parent, desc.total);

  a_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) finished |-> pointers_distinct)
  else $error("parent %0d holds one sublist twice", desc_parent);

  a_write_parent :
  assert property (@(posedge clk) disable iff (!rst_n) finished |-> 32'(desc_parent) < PARENTS)
  else $error("descriptor of parent %0d", desc_parent);

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------
  function automatic logic carries_id(input olist_op_e op);
    return op == OL_PUSH || op == OL_PUSH_DEQ || op == OL_EXTRACT;
  endfunction

  a_ready_walk :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !dec_ready && !mnt_ready)
  else $error("request accepted before init_done");

  a_one_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(dec_valid && mnt_valid && dec_ready && mnt_ready))
  else $error("both request ports accepted in one cycle");

  a_dec_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid && !dec_ready |=> dec_valid && $stable(
      dec_op
  ) && $stable(
      dec_parent
  ) && $stable(
      dec_entry
  ) && $stable(
      dec_key
  ))
  else $error("decision request changed before its transfer");

  a_mnt_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mnt_valid && !mnt_ready |=> mnt_valid && $stable(
      mnt_op
  ) && $stable(
      mnt_parent
  ) && $stable(
      mnt_entry
  ) && $stable(
      mnt_key
  ))
  else $error("maintenance request changed before its transfer");

  a_dec_parent :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> 32'(dec_parent) < PARENTS)
  else $error("decision request for parent %0d", dec_parent);

  a_mnt_parent :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_valid |-> 32'(mnt_parent) < PARENTS)
  else $error("maintenance request for parent %0d", mnt_parent);

  if (LOC_EN) begin : g_id_range
    a_dec_id :
    assert property (@(posedge clk) disable iff (!rst_n) dec_valid && carries_id(
        dec_op
    ) |-> 32'(dec_entry.id) < LOC_DEPTH)
    else $error("decision request for id %0d", dec_entry.id);

    a_mnt_id :
    assert property (@(posedge clk) disable iff (!rst_n) mnt_valid && carries_id(
        mnt_op
    ) |-> 32'(mnt_entry.id) < LOC_DEPTH)
    else $error("maintenance request for id %0d", mnt_entry.id);
  end

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------
  function automatic logic [TOTAL_W-1:0] total_of(input logic [PARENT_W-1:0] parent);
    logic [TOTAL_W-1:0] total;
    total = '0;
    for (int unsigned index = 0; index < PARENTS; index++) begin
      if (32'(parent) == index) begin
        total = totals_q[index];
      end
    end
    // An operation one slot behind answers in the cycle the one ahead ends.
    if (finish_en && finish_parent == parent) begin
      total = finish_total;
    end
    return total;
  endfunction

  logic [OUT_W-1:0] outstanding_q;
  logic             accept;

  assign accept = (dec_valid && dec_ready) || (mnt_valid && mnt_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OUT_W'(accept) - OUT_W'(rsp_valid);
    end
  end

  a_response_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> outstanding_q != '0 || accept)
  else $error("response without an accepted request");

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= OUT_W'(OUT_LIMIT))
  else $error("%0d requests outstanding", outstanding_q);

  // Options and what they answer. A bound that loses is answered without a
  // mark, so the count is of bound requests less bound wins, and it only
  // has to stay above zero.
  localparam int unsigned BOUND_W = 32;

  logic               option_take;
  logic               bound_take;
  logic [BOUND_W-1:0] bound_owed_q;

  assign option_take = dec_valid && dec_ready && (dec_op == OL_DEQ || dec_op == OL_PUSH_DEQ);
  assign bound_take  = option_take && dec_bound_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bound_owed_q <= '0;
    end else begin
      bound_owed_q <= bound_owed_q + BOUND_W'(bound_take) - BOUND_W'(rsp_valid && rsp_bound);
    end
  end

  a_bound_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp_bound |-> bound_owed_q != '0 || bound_take)
  else $error("bound reported as winner without a request that carried one");

  a_bound_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp_bound |-> (rsp_op == OL_DEQ || rsp_op == OL_PUSH_DEQ) && rsp_status == OLS_OK)
  else $error("bound won in a %s response with status %s", rsp_op.name(), rsp_status.name());

  // The engine answers BADOP where no extract option ran, so an OK here
  // belongs to an option.
  a_extract_option_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp_status == OLS_OK && rsp_ext_status == OLS_OK
      |-> (rsp_op == OL_DEQ || rsp_op == OL_PUSH_DEQ) && rsp_ext_id != rsp_entry_id)
  else $error("extract option removed id %0d, also returned by the %s", rsp_ext_id, rsp_op.name());

  // A head report comes with a response that changed the list, which an
  // extract option can do under an EMPTY decision.
  a_head_with_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid |-> rsp_valid && head_parent == rsp_parent &&
      (rsp_status == OLS_OK ||
       ((rsp_op == OL_DEQ || rsp_op == OL_PUSH_DEQ) && rsp_ext_status == OLS_OK)))
  else $error("head report without a matching response");

  // A bound makes every decision on an empty list return it, and a
  // PUSH_DEQ always holds its own pushed entry. The count is the one
  // before the request, so an extract option may have taken the last entry.
  a_deq_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp_op == OL_DEQ && rsp_status == OLS_EMPTY |-> total_of(
      rsp_parent
  ) == TOTAL_W'(rsp_ext_status == OLS_OK))
  else $error("DEQ on parent %0d with entries returned EMPTY", rsp_parent);

  a_push_deq_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp_op == OL_PUSH_DEQ |-> rsp_status != OLS_EMPTY)
  else $error("PUSH_DEQ returned EMPTY");

  // --------------------------------------------------------------------------
  // Compared rows and sublist ownership
  // --------------------------------------------------------------------------
  // Every lane holds the newest written contents of its sublist when it is
  // compared, and no lane holds a sublist that another lane holds.
  logic rows_current;
  logic lanes_distinct;

  always_comb begin
    row_t shadow;
    rows_current   = 1'b1;
    lanes_distinct = 1'b1;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      shadow = rows_q[lane_ptr[lane]];
      if (lane_valid[lane]) begin
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          if (entry < int'(lane_count[lane]) && shadow[entry] != lane_rows[lane][entry]) begin
            rows_current = 1'b0;
          end
        end
        for (int unsigned other = 0; other < lane; other++) begin
          if (lane_valid[other] && lane_ptr[other] == lane_ptr[lane]) begin
            lanes_distinct = 1'b0;
          end
        end
      end
    end
  end

  a_row_current :
  assert property (@(posedge clk) disable iff (!rst_n) lane_stage_valid |-> rows_current)
  else $error("a lane compares a row older than the newest write of its sublist");

  a_lanes_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) lane_stage_valid |-> lanes_distinct)
  else $error("two lanes hold one sublist");

  // A sublist is free, or taken and in at most one chain. A freed pointer
  // is never in a chain after its free.
  logic [POOL_SIZE-1:0] free_q;
  logic [POOL_SIZE-1:0] owned_q;
  logic [ PARENT_W-1:0] owner_q      [POOL_SIZE];
  logic                 chains_apart;

  always_comb begin
    chains_apart = 1'b1;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (USED_W'(slot) < desc.used) begin
        if (free_q[desc.slot[slot].ptr] ||
            (owned_q[desc.slot[slot].ptr] &&
             32'(owner_q[desc.slot[slot].ptr]) != 32'(desc_parent))) begin
          chains_apart = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_q  <= '1;
      owned_q <= '0;
    end else begin
      if (alloc_take) begin
        free_q[alloc_ptr] <= 1'b0;
      end
      if (free_valid) begin
        free_q[free_ptr]  <= 1'b1;
        owned_q[free_ptr] <= 1'b0;
      end
      if (finished) begin
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          if (USED_W'(slot) < desc.used) begin
            owned_q[desc.slot[slot].ptr] <= 1'b1;
            owner_q[desc.slot[slot].ptr] <= PARENT_W'(desc_parent);
          end
        end
      end
    end
  end

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> free_q[alloc_ptr])
  else $error("sublist %0d taken from the pool while in use", alloc_ptr);

  a_free_taken :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> !free_q[free_ptr])
  else $error("sublist %0d freed twice", free_ptr);

  a_chains_apart :
  assert property (@(posedge clk) disable iff (!rst_n) finished |-> chains_apart)
  else $error("parent %0d holds a sublist that is free or in another chain", desc_parent);

  // --------------------------------------------------------------------------
  // Progress
  // --------------------------------------------------------------------------
  logic [$clog2(STALL_LIMIT+1)-1:0] stalled_q;

  always_ff @(posedge clk) begin
    if (!rst_n || advance) begin
      stalled_q <= '0;
    end else if (32'(stalled_q) != STALL_LIMIT) begin
      stalled_q <= stalled_q + 1'b1;
    end
  end

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(stalled_q) < STALL_LIMIT)
  else $error("pipeline held for %0d cycles", STALL_LIMIT);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_full_parent :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_valid && rsp_status == OLS_FULL);

  c_extract_absent :
  cover property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp_op == OL_EXTRACT && rsp_status == OLS_ABSENT);

  c_both_ports :
  cover property (@(posedge clk) disable iff (!rst_n) dec_valid && mnt_valid && mnt_ready);

endmodule

`ifndef SYNTHESIS
bind nmt_olist nmt_olist_chk #(
    .PARENTS   (PARENTS),
    .POOL_SIZE (POOL_SIZE),
    .BANKS     (BANKS),
    .ENTRIES   (ENTRIES),
    .SLOTS     (SLOTS),
    .LOC_EN    (LOC_EN),
    .LOC_DEPTH (LOC_DEPTH),
    .PARENT_W  (PARENT_W),
    .STAGES    (STAGES),
    .DESC_W    ($bits(desc_t)),
    .ROW_ADDR_W(ROW_ADDR_W),
    .LANES     (LANES)
) u_olist_chk (
    .clk             (bus.clk),
    .rst_n           (bus.rst_n),
    .dec_valid       (bus.dec_valid),
    .dec_ready       (bus.dec_ready),
    .dec_op          (bus.dec_op),
    .dec_parent      (bus.dec_parent),
    .dec_entry       (bus.dec_entry),
    .dec_key         (bus.dec_key),
    .dec_bound_valid (bus.dec_bound_valid),
    .mnt_valid       (bus.mnt_valid),
    .mnt_ready       (bus.mnt_ready),
    .mnt_op          (bus.mnt_op),
    .mnt_parent      (bus.mnt_parent),
    .mnt_entry       (bus.mnt_entry),
    .mnt_key         (bus.mnt_key),
    .rsp_valid       (bus.rsp_valid),
    .rsp_op          (bus.rsp_op),
    .rsp_parent      (bus.rsp_parent),
    .rsp_status      (bus.rsp_status),
    .rsp_bound       (bus.rsp_bound),
    .rsp_ext_status  (bus.rsp_ext_status),
    .rsp_entry_id    (bus.rsp_entry.id),
    .rsp_ext_id      (bus.rsp_ext_entry.id),
    .head_valid      (bus.head_valid),
    .head_parent     (bus.head_parent),
    .init_done       (bus.init_done),
    .advance         (progress),
    .finish_en       (wb_valid),
    .finish_parent   (wb_parent),
    .finish_total    (wb_desc.total),
    .repair_pending  (wb_repair),
    .walk_active     (walk_active_q),
    .desc_valid      (check_desc_valid),
    .desc_parent     (check_desc_parent),
    .desc_data       (check_desc_data),
    .bank_wr_en      (bank_wr_en),
    .bank_wr_addr    (bank_wr_addr),
    .bank_wr_data    (bank_wr_data),
    .alloc_take      (pool_bus.alloc_take),
    .alloc_ptr       (pool_bus.alloc_ptr),
    .free_valid      (pool_bus.free_valid),
    .free_ptr        (pool_bus.free_ptr),
    .lane_stage_valid(x_valid),
    .lane_valid      (x_lane_valid),
    .lane_ptr        (x_lane_ptr),
    .lane_count      (x_lane_count),
    .lane_rows       (x_lane_rows)
);
`endif
