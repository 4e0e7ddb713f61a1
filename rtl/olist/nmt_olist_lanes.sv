// ============================================================================
// nmt_olist_lanes.sv : compare lanes, row reads and row compares
// ============================================================================
module nmt_olist_lanes
  import nmt_pkg::*;
#(
    parameter int unsigned PARENTS   = 64,
    parameter int unsigned POOL_SIZE = 192,
    parameter int unsigned BANKS     = 4,
    parameter int unsigned ENTRIES   = 64,
    parameter int unsigned SLOTS     = 32,
    parameter int unsigned LOC_DEPTH = 4096,
    parameter int unsigned HELD      = 16,
    parameter int unsigned PARENT_W  = 10,
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned TAG_W     = 8,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned HEAD_N    = 1
) (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_req,
    in_sum,
    held_rows,
    reserve_room,
    reserve_take,
    bank_wait,
    pool_wait,
    bank_rd_en,
    bank_rd_addr,
    bank_rd_data,
    bank_wr_en,
    bank_wr_addr,
    bank_wr_data,
    fwd_valid,
    fwd_ptr,
    fwd_row,
    fwd_count,
    row_buffer,
    enter,
    enter_parent,
    out_valid,
    out_ready,
    out_req,
    out_lanes,
    out_buffer,
    out_filled,
    out_rank_after,
    out_eligible,
    out_id_match,
    out_bound_before,
    out_lane_min,
    out_lane_min_valid,
    out_total,
    out_used,
    out_push_slot
);

  // Ports are declared here because their types come from the shared record
  // definitions, which depend on the parameters.
  `include "nmt_olist_types.svh"

  input logic clk;
  input logic rst_n;

  // Stage E
  input logic in_valid;
  output logic in_ready;
  input request_t in_req;
  input summary_t in_sum;
  input desc_t held_rows[HELD];

  // Sublist reservation and waits
  input logic reserve_room;
  output logic reserve_take;
  output logic bank_wait;
  output logic pool_wait;

  // Row reads
  output logic [BANKS-1:0] bank_rd_en;
  output logic [ROW_ADDR_W-1:0] bank_rd_addr[BANKS];
  input row_t bank_rd_data[BANKS];
  output row_t row_buffer[BUFFERS][LANES];

  // Row writes of stage W
  input logic [BANKS-1:0] bank_wr_en;
  input logic [ROW_ADDR_W-1:0] bank_wr_addr[BANKS];
  input row_t bank_wr_data[BANKS];
  input logic [ITEMS-1:0] fwd_valid;
  input ptr_t fwd_ptr[ITEMS];
  input row_t fwd_row[ITEMS];
  input count_t fwd_count[ITEMS];

  // Stage R to X
  output logic enter;
  output logic [PARENT_W-1:0] enter_parent;
  output logic out_valid;
  input logic out_ready;
  output request_t out_req;
  output lane_t [LANES-1:0] out_lanes;
  output logic [BUFFER_W-1:0] out_buffer;
  output logic [LANES-1:0][ENTRIES-1:0] out_filled;
  output logic [LANES-1:0][ENTRIES-1:0] out_rank_after;
  output logic [LANES-1:0][ENTRIES-1:0] out_eligible;
  output logic [LANES-1:0][ENTRIES-1:0] out_id_match;
  output logic [LANES-1:0][ENTRIES-1:0] out_bound_before;
  output key_t [LANES-1:0] out_lane_min;
  output logic [LANES-1:0] out_lane_min_valid;
  output logic [TOTAL_W-1:0] out_total;
  output logic [USED_W-1:0] out_used;
  output slot_index_t out_push_slot;

  // --------------------------------------------------------------------------
  // Stage P: lanes in chain order
  // --------------------------------------------------------------------------
  logic                    p_valid_q;
  request_t                p_req_q;
  summary_t                p_sum_q;
  logic     [BUFFER_W-1:0] p_buffer_q;
  logic     [   LANES-1:0] p_issued_q;
  logic                    p_reserved_q;
  logic     [BUFFER_W-1:0] next_buffer_q;
  logic                    p_ready;
  logic                    p_leave;
  logic                    r_ready;
  desc_t                   p_desc;
  role_t    [   SLOTS-1:0] roles;
  logic     [   SLOTS-1:0] wanted;
  lane_t    [   LANES-1:0] lanes;
  logic                    may_split;

  assign p_ready  = !p_valid_q || p_leave;
  assign in_ready = p_ready;
  assign p_desc   = held_rows[p_req_q.held];

  always_comb begin
    logic        pushes;
    logic        decides;
    logic        extracts;
    logic        clamp;
    logic        near_head;
    slot_index_t push_slot;
    slot_index_t next_slot;
    roles     = '0;
    clamp     = 1'b0;
    pushes    = p_req_q.kind == KIND_PUSH || p_req_q.kind == KIND_PUSH_DEQ;
    decides   = p_req_q.kind == KIND_DEQ || p_req_q.kind == KIND_PUSH_DEQ;
    extracts  = p_req_q.kind == KIND_EXTRACT || (decides && p_req_q.ext_valid);
    push_slot = p_sum_q.push_slot;
    next_slot = push_slot + SLOT_W'(1);
    may_split = 1'b0;

    // Pushed entry and the sublist that takes a spilled tail
    if (pushes && p_desc.used != '0) begin
      roles[push_slot].push = 1'b1;
      if (p_desc.slot[push_slot].count == FULL && USED_W'(next_slot) < p_desc.used &&
          push_slot != SLOT_W'(SLOTS - 1)) begin
        roles[next_slot].spill = 1'b1;
      end
    end
    if (pushes && (p_desc.total != TOTAL_W'(LIST_MAX) || extracts)) begin
      if (p_desc.used == '0) begin
        may_split = 1'b1;
      end else if (p_desc.slot[push_slot].count == FULL &&
                   (USED_W'(next_slot) >= p_desc.used || push_slot == SLOT_W'(SLOTS - 1) ||
                    p_desc.slot[next_slot].count == FULL)) begin
        may_split = 1'b1;
      end
      // A decision that takes an entry from the pushed entry's sublist or
      // the next one makes room for the spilled tail.
      if (decides && !p_req_q.bound_valid && !extracts && p_sum_q.any_eligible &&
          (p_sum_q.eligible_first == push_slot || p_sum_q.eligible_first == next_slot)) begin
        may_split = 1'b0;
      end
    end

    // Extracted id
    if (extracts && p_sum_q.located_valid) begin
      roles[p_sum_q.located].extract = 1'b1;
    end

    // Decision candidates
    if (decides) begin
      clamp = !p_sum_q.any_eligible;
      if (p_sum_q.any_eligible) begin
        roles[p_sum_q.eligible_first].deq = 1'b1;
        if (extracts && p_sum_q.located_valid && p_sum_q.located == p_sum_q.eligible_first) begin
          if (p_sum_q.second_valid) begin
            roles[p_sum_q.eligible_second].deq = 1'b1;
          end else begin
            clamp = 1'b1;
          end
        end
      end
      if (clamp && p_sum_q.min_valid) begin
        roles[p_sum_q.min_first].deq = 1'b1;
        if (extracts && p_sum_q.located_valid && p_sum_q.located == p_sum_q.min_first &&
            p_sum_q.min_second_valid) begin
          roles[p_sum_q.min_second].deq = 1'b1;
        end
      end
    end
    if (p_req_q.kind == KIND_DEQ_HEAD && p_desc.used != '0) begin
      roles[0].deq = 1'b1;
    end

    // Repair pair
    if (p_req_q.kind == KIND_REPAIR && p_sum_q.repair_valid) begin
      roles[p_sum_q.repair].repair_left             = 1'b1;
      roles[p_sum_q.repair+SLOT_W'(1)].repair_right = 1'b1;
    end

    // The first two sublists give the head report.
    near_head = (roles[0] != '0) || (roles[1] != '0);
    if (near_head && p_req_q.kind != KIND_REPAIR) begin
      roles[0].head_first = 1'b1;
      if (p_desc.used > USED_W'(1)) begin
        roles[1].head_second = 1'b1;
      end
    end

    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      wanted[slot] = roles[slot] != '0;
    end
  end

  // First LANES wanted slots
  always_comb begin
    logic [SLOTS-1:0] left;
    left  = wanted;
    lanes = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned slot = SLOTS; slot > 0; slot--) begin
        if (left[slot-1]) begin
          lanes[lane].valid = 1'b1;
          lanes[lane].slot  = SLOT_W'(slot - 1);
        end
      end
      if (lanes[lane].valid) begin
        left[lanes[lane].slot] = 1'b0;
        lanes[lane].ptr        = p_desc.slot[lanes[lane].slot].ptr;
        lanes[lane].count      = p_desc.slot[lanes[lane].slot].count;
        lanes[lane].role       = roles[lanes[lane].slot];
      end
    end
  end

  // Sublist reservation for a split or a first sublist
  logic reserve_need;

  assign reserve_need = p_valid_q && may_split && !p_reserved_q;
  assign reserve_take = reserve_need && reserve_room;
  assign pool_wait    = reserve_need && !reserve_room;

  // Row reads, one per bank in each cycle
  logic [LANES-1:0] issue;
  logic [LANES-1:0] issue_bank_lane[BANKS];

  always_comb begin
    issue      = '0;
    bank_rd_en = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      bank_rd_addr[bank]    = '0;
      issue_bank_lane[bank] = '0;
    end
    if (p_valid_q) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (lanes[lane].valid && !p_issued_q[lane] &&
            !bank_rd_en[lanes[lane].ptr[BANK_W-1:0]]) begin
          issue[lane] = 1'b1;
          bank_rd_en[lanes[lane].ptr[BANK_W-1:0]] = 1'b1;
          bank_rd_addr[lanes[lane].ptr[BANK_W-1:0]] = ROW_ADDR_W'(lanes[lane].ptr >> BANK_W);
          issue_bank_lane[lanes[lane].ptr[BANK_W-1:0]][lane] = 1'b1;
        end
      end
    end
  end

  logic reads_left;

  always_comb begin
    reads_left = 1'b0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (lanes[lane].valid && !p_issued_q[lane] && !issue[lane]) begin
        reads_left = 1'b1;
      end
    end
  end

  assign bank_wait = p_valid_q && reads_left;
  assign p_leave   = p_valid_q && !reads_left && !pool_wait && r_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_valid_q     <= 1'b0;
      p_issued_q    <= '0;
      p_reserved_q  <= 1'b0;
      next_buffer_q <= '0;
    end else begin
      if (p_ready) begin
        p_valid_q <= in_valid;
      end
      if (p_ready) begin
        p_issued_q   <= '0;
        p_reserved_q <= 1'b0;
      end else begin
        p_issued_q   <= p_issued_q | issue;
        p_reserved_q <= p_reserved_q || reserve_take;
      end
      if (p_ready && in_valid) begin
        next_buffer_q <= next_buffer_q + BUFFER_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p_ready && in_valid) begin
      p_req_q    <= in_req;
      p_sum_q    <= in_sum;
      p_buffer_q <= next_buffer_q;
    end
  end

  // --------------------------------------------------------------------------
  // Stage R: rows land in the operation's buffer entry
  // --------------------------------------------------------------------------
  // A row read in the cycle of a write to it returns the old contents, and
  // the operation in W may not have written every row yet. Landing rows
  // therefore take the last cycle's writes and the rows of the operation in
  // W, and rows already buffered take the rows of W in every cycle.
  logic        [     BANKS-1:0] land_valid_q;
  logic        [  BUFFER_W-1:0] land_buffer_q [  BANKS];
  lane_index_t                  land_lane_q   [  BANKS];
  ptr_t                         land_ptr_q    [  BANKS];
  logic        [     BANKS-1:0] written_q;
  logic        [ROW_ADDR_W-1:0] written_addr_q[  BANKS];
  row_t                         written_row_q [  BANKS];
  row_t                         land_rows     [  BANKS];
  ptr_t                         buffer_ptr    [BUFFERS] [LANES];

  function automatic logic fwd_hit(input ptr_t ptr, output row_t row, output count_t count);
    logic hit;
    hit   = 1'b0;
    row   = '0;
    count = '0;
    for (int unsigned item = 0; item < ITEMS; item++) begin
      if (fwd_valid[item] && fwd_ptr[item] == ptr) begin
        hit   = 1'b1;
        row   = fwd_row[item];
        count = fwd_count[item];
      end
    end
    return hit;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      land_valid_q <= '0;
      written_q    <= '0;
    end else begin
      land_valid_q <= bank_rd_en;
      written_q    <= bank_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      land_buffer_q[bank]  <= p_buffer_q;
      land_lane_q[bank]    <= '0;
      land_ptr_q[bank]     <= '0;
      written_addr_q[bank] <= bank_wr_addr[bank];
      written_row_q[bank]  <= bank_wr_data[bank];
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (issue_bank_lane[bank][lane]) begin
          land_lane_q[bank] <= LANE_W'(lane);
          land_ptr_q[bank]  <= lanes[lane].ptr;
        end
      end
    end
  end

  // A landing row takes its count in R, so the forwarded count is dropped.
  always_comb begin
    row_t   row;
    /* verilator lint_off UNUSEDSIGNAL */
    count_t count;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      land_rows[bank] = bank_rd_data[bank];
      if (written_q[bank] && written_addr_q[bank] == ROW_ADDR_W'(land_ptr_q[bank] >> BANK_W)) begin
        land_rows[bank] = written_row_q[bank];
      end
      if (fwd_hit(land_ptr_q[bank], row, count)) begin
        land_rows[bank] = row;
      end
    end
  end

  // Rows of W first, landing rows after them
  always_ff @(posedge clk) begin
    row_t   row;
    /* verilator lint_off UNUSEDSIGNAL */
    count_t count;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int unsigned buffer = 0; buffer < BUFFERS; buffer++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (fwd_hit(buffer_ptr[buffer][lane], row, count)) begin
          row_buffer[buffer][lane] <= row;
        end
      end
    end
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (land_valid_q[bank]) begin
        row_buffer[land_buffer_q[bank]][land_lane_q[bank]] <= land_rows[bank];
        buffer_ptr[land_buffer_q[bank]][land_lane_q[bank]] <= land_ptr_q[bank];
      end
    end
  end

  logic                       r_valid_q;
  request_t                   r_req_q;
  lane_t       [   LANES-1:0] r_lanes_q;
  logic        [BUFFER_W-1:0] r_buffer_q;
  logic        [ TOTAL_W-1:0] r_total_q;
  logic        [  USED_W-1:0] r_used_q;
  slot_index_t                r_push_slot_q;
  logic                       x_valid_q;

  // An operation compares only once the one ahead of it on its parent has
  // left X, so that its edited rows are in the W registers.
  logic                       r_block;
  logic                       x_take;

  assign r_block = x_valid_q && out_req.held == r_req_q.held;
  assign x_take  = r_valid_q && !r_block && (out_ready || !x_valid_q);
  assign r_ready = !r_valid_q || x_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else if (r_ready) begin
      r_valid_q <= p_leave;
    end
  end

  always_ff @(posedge clk) begin
    if (p_leave) begin
      r_req_q          <= p_req_q;
      r_req_q.reserved <= p_reserved_q || reserve_take;
      r_lanes_q        <= lanes;
      r_buffer_q       <= p_buffer_q;
      r_total_q        <= p_desc.total;
      r_used_q         <= p_desc.used;
      r_push_slot_q    <= p_sum_q.push_slot;
    end
  end

  // --------------------------------------------------------------------------
  // Row compares per lane
  // --------------------------------------------------------------------------
  // A row read in the last P cycle is compared straight from the RAM, and
  // the rows read before it from the buffer entry.
  row_t                            lane_rows      [LANES];
  logic   [LANES-1:0][ENTRIES-1:0] filled;
  logic   [LANES-1:0][ENTRIES-1:0] rank_after;
  logic   [LANES-1:0][ENTRIES-1:0] eligible;
  logic   [LANES-1:0][ENTRIES-1:0] id_match;
  logic   [LANES-1:0][ENTRIES-1:0] bound_before;
  key_t   [LANES-1:0]              lane_min;
  logic   [LANES-1:0]              lane_min_valid;

  // Counts come from the held entry, or from W with its rows.
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t                           r_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  count_t [LANES-1:0]              lane_count;
  lane_t  [LANES-1:0]              exact_lanes;

  assign r_desc = held_rows[r_req_q.held];

  always_comb begin
    row_t   row;
    count_t count;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_rows[lane]  = row_buffer[r_buffer_q][lane];
      lane_count[lane] = r_lanes_q[lane].valid ? r_desc.slot[r_lanes_q[lane].slot].count : '0;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (land_valid_q[bank] && land_buffer_q[bank] == r_buffer_q &&
            land_lane_q[bank] == LANE_W'(lane)) begin
          lane_rows[lane] = land_rows[bank];
        end
      end
      if (r_lanes_q[lane].valid && fwd_hit(r_lanes_q[lane].ptr, row, count)) begin
        lane_rows[lane]  = row;
        lane_count[lane] = count;
      end
      exact_lanes[lane]       = r_lanes_q[lane];
      exact_lanes[lane].count = lane_count[lane];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_compare
    nmt_olist_lane_compare #(
        .ENTRIES(ENTRIES)
    ) u_compare (
        .row         (lane_rows[lane]),
        .count       (lane_count[lane]),
        .rank        (r_req_q.entry.rank),
        .key         (r_req_q.key),
        .ext_id      (r_req_q.ext_id),
        .bound_rank  (r_req_q.bound.rank),
        .filled      (filled[lane]),
        .rank_after  (rank_after[lane]),
        .eligible    (eligible[lane]),
        .id_match    (id_match[lane]),
        .bound_before(bound_before[lane])
    );

    // Smallest key left once the extracted entry is gone
    always_comb begin
      lane_min_valid[lane] = 1'b0;
      lane_min[lane]       = '0;
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        if (filled[lane][i] && !(r_lanes_q[lane].role.extract && id_match[lane][i]) &&
            (!lane_min_valid[lane] || key_lt(
                lane_rows[lane][i].key, lane_min[lane]
            ))) begin
          lane_min_valid[lane] = 1'b1;
          lane_min[lane]       = lane_rows[lane][i].key;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage X inputs
  // --------------------------------------------------------------------------
  assign out_valid    = x_valid_q;
  assign enter        = x_take && r_req_q.kind != KIND_REPAIR;
  assign enter_parent = r_req_q.parent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_valid_q <= 1'b0;
    end else if (out_ready || !x_valid_q) begin
      x_valid_q <= x_take;
    end
  end

  always_ff @(posedge clk) begin
    if (x_take) begin
      out_req            <= r_req_q;
      out_lanes          <= exact_lanes;
      out_buffer         <= r_buffer_q;
      out_filled         <= filled;
      out_rank_after     <= rank_after;
      out_eligible       <= eligible;
      out_id_match       <= id_match;
      out_bound_before   <= bound_before;
      out_lane_min       <= lane_min;
      out_lane_min_valid <= lane_min_valid;
      out_total          <= r_total_q;
      out_used           <= r_used_q;
      out_push_slot      <= r_push_slot_q;
    end
  end

endmodule
