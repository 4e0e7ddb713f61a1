// ============================================================================
// nmt_olist_write.sv : row writes, descriptor update and response
// ============================================================================
module nmt_olist_write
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
    in_rec,
    in_rows,
    in_new_row,
    held_rows,
    bank_wr_en,
    bank_wr_addr,
    bank_wr_data,
    bank_wait,
    fwd_valid,
    fwd_ptr,
    fwd_row,
    fwd_count,
    loc_wr_en,
    loc_wr_addr,
    loc_wr_data,
    free_valid,
    free_ptr,
    wb_valid,
    wb_parent,
    wb_held,
    wb_desc,
    wb_repair,
    rsp_valid,
    rsp_op,
    rsp_parent,
    rsp_tag,
    rsp_status,
    rsp_entry,
    rsp_key,
    rsp_bound,
    rsp_ext_status,
    rsp_ext_entry,
    head_valid,
    head_parent,
    head_count,
    head_entry
);

  // Ports are declared here because their types come from the shared record
  // definitions, which depend on the parameters.
  `include "nmt_olist_types.svh"

  input logic clk;
  input logic rst_n;

  // Stage W
  input logic in_valid;
  output logic in_ready;
  input w_record_t in_rec;
  input row_t in_rows[LANES];
  input row_t in_new_row;
  input desc_t held_rows[HELD];

  // Row, location and pool writes
  output logic [BANKS-1:0] bank_wr_en;
  output logic [ROW_ADDR_W-1:0] bank_wr_addr[BANKS];
  output row_t bank_wr_data[BANKS];
  output logic bank_wait;

  // Rows of the operation, written or still to be written
  output logic [ITEMS-1:0] fwd_valid;
  output ptr_t fwd_ptr[ITEMS];
  output row_t fwd_row[ITEMS];
  output count_t fwd_count[ITEMS];

  output logic loc_wr_en;
  output logic [LOC_ADDR_W-1:0] loc_wr_addr;
  output ptr_t loc_wr_data;
  output logic free_valid;
  output ptr_t free_ptr;

  // Descriptor write-back
  output logic wb_valid;
  output logic [PARENT_W-1:0] wb_parent;
  output held_index_t wb_held;
  output desc_t wb_desc;
  output logic wb_repair;

  // Response and head report
  output logic rsp_valid;
  output olist_op_e rsp_op;
  output logic [PARENT_W-1:0] rsp_parent;
  output logic [TAG_W-1:0] rsp_tag;
  output olist_status_e rsp_status;
  output olist_entry_t rsp_entry;
  output key_t rsp_key;
  output logic rsp_bound;
  output olist_status_e rsp_ext_status;
  output olist_entry_t rsp_ext_entry;
  output logic head_valid;
  output logic [PARENT_W-1:0] head_parent;
  output logic [HEAD_CNT_W-1:0] head_count;
  output olist_entry_t head_entry[HEAD_N];

  w_record_t rec;

  assign rec = in_rec;

  // --------------------------------------------------------------------------
  // Row writes, one per bank in each cycle
  // --------------------------------------------------------------------------
  logic [ITEMS-1:0] row_need;
  logic [ITEMS-1:0] row_done_q;
  logic [ITEMS-1:0] row_pick;
  ptr_t             item_ptr   [ITEMS];
  row_t             item_row   [ITEMS];
  logic [ITEMS-1:0] bank_select[BANKS];

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      row_need[lane] = in_valid && rec.lanes[lane].valid && rec.lane_write[lane] &&
          !rec.lane_freed[lane];
      item_ptr[lane] = rec.lanes[lane].ptr;
      item_row[lane] = in_rows[lane];
    end
    row_need[LANES] = in_valid && rec.new_valid;
    item_ptr[LANES] = rec.new_ptr;
    item_row[LANES] = in_new_row;
  end

  always_comb begin
    fwd_valid = row_need;
    for (int unsigned item = 0; item < ITEMS; item++) begin
      fwd_ptr[item]   = item_ptr[item];
      fwd_row[item]   = item_row[item];
      fwd_count[item] = (item < LANES) ? rec.lane_count[item] : CNT_W'(1);
    end
  end

  always_comb begin
    row_pick   = '0;
    bank_wr_en = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      bank_wr_addr[bank] = '0;
      bank_select[bank]  = '0;
    end
    for (int unsigned item = 0; item < ITEMS; item++) begin
      if (row_need[item] && !row_done_q[item] && !bank_wr_en[item_ptr[item][BANK_W-1:0]]) begin
        row_pick[item]                                = 1'b1;
        bank_wr_en[item_ptr[item][BANK_W-1:0]]        = 1'b1;
        bank_wr_addr[item_ptr[item][BANK_W-1:0]]      = ROW_ADDR_W'(item_ptr[item] >> BANK_W);
        bank_select[item_ptr[item][BANK_W-1:0]][item] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      bank_wr_data[bank] = '0;
      for (int unsigned item = 0; item < ITEMS; item++) begin
        bank_wr_data[bank] = bank_wr_data[bank] |
            (item_row[item] & {$bits(row_t) {bank_select[bank][item]}});
      end
    end
  end

  // --------------------------------------------------------------------------
  // Location writes and freed sublists, one of each per cycle
  // --------------------------------------------------------------------------
  logic [      1:0] loc_done_q;
  logic [      1:0] loc_pick;
  logic [LANES-1:0] free_done_q;
  logic [LANES-1:0] free_pick;

  always_comb begin
    loc_pick    = '0;
    loc_wr_en   = 1'b0;
    loc_wr_addr = '0;
    loc_wr_data = '0;
    for (int unsigned index = 2; index > 0; index--) begin
      if (in_valid && rec.loc_valid[index-1] && !loc_done_q[index-1]) begin
        loc_pick          = '0;
        loc_pick[index-1] = 1'b1;
        loc_wr_en         = 1'b1;
        loc_wr_addr       = LOC_ADDR_W'(rec.loc_id[index-1]);
        loc_wr_data       = rec.loc_ptr[index-1];
      end
    end
  end

  always_comb begin
    free_pick  = '0;
    free_valid = 1'b0;
    free_ptr   = '0;
    for (int unsigned lane = LANES; lane > 0; lane--) begin
      if (in_valid && rec.lanes[lane-1].valid && rec.lane_freed[lane-1] &&
          !free_done_q[lane-1]) begin
        free_pick         = '0;
        free_pick[lane-1] = 1'b1;
        free_valid        = 1'b1;
        free_ptr          = rec.lanes[lane-1].ptr;
      end
    end
  end

  logic first_q;
  logic last;

  always_comb begin
    logic rows_left;
    logic locs_left;
    logic frees_left;
    rows_left  = (row_need & ~row_done_q & ~row_pick) != '0;
    locs_left  = (rec.loc_valid & ~loc_done_q & ~loc_pick) != '0;
    frees_left = 1'b0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (rec.lanes[lane].valid && rec.lane_freed[lane] && !free_done_q[lane] &&
          !free_pick[lane]) begin
        frees_left = 1'b1;
      end
    end
    last      = in_valid && !rows_left && !locs_left && !frees_left;
    bank_wait = in_valid && !last;
  end

  assign in_ready = last;

  always_ff @(posedge clk) begin
    if (!rst_n || last) begin
      row_done_q  <= '0;
      loc_done_q  <= '0;
      free_done_q <= '0;
      first_q     <= 1'b1;
    end else if (in_valid) begin
      row_done_q  <= row_done_q | row_pick;
      loc_done_q  <= loc_done_q | loc_pick;
      free_done_q <= free_done_q | free_pick;
      first_q     <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Descriptor update by slot
  // --------------------------------------------------------------------------
  // Counts come from the record, the list count from the entry.
  desc_t           old_desc;
  desc_t           new_desc;
  slot_t [SLOTS:0] spread;
  logic  [SLOTS:0] keep;

  assign old_desc = held_rows[rec.req.held];

  function automatic key_t row_min(input row_t row, input count_t count);
    key_t smallest;
    smallest = row[0].key;
    for (int unsigned i = 1; i < ENTRIES; i++) begin
      if (CNT_W'(i) < count && key_lt(row[i].key, smallest)) begin
        smallest = row[i].key;
      end
    end
    return smallest;
  endfunction

  always_comb begin
    slot_t       [SLOTS-1:0] updated;
    logic        [SLOTS-1:0] freed;
    slot_t                   fresh;
    int unsigned             place;
    int unsigned             used;
    updated = old_desc.slot;
    freed   = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (rec.lanes[lane].valid && rec.lane_write[lane]) begin
        updated[rec.lanes[lane].slot].count    = rec.lane_count[lane];
        updated[rec.lanes[lane].slot].min_rank = in_rows[lane][0].rank;
        updated[rec.lanes[lane].slot].min_key  = row_min(in_rows[lane], rec.lane_count[lane]);
        freed[rec.lanes[lane].slot]            = rec.lane_freed[lane];
      end
    end
    fresh.ptr      = rec.new_ptr;
    fresh.count    = CNT_W'(1);
    fresh.min_rank = in_new_row[0].rank;
    fresh.min_key  = in_new_row[0].key;
    place          = rec.new_first ? 0 : int'(rec.new_after) + 1;
    used           = int'(old_desc.used);

    for (int unsigned slot = 0; slot <= SLOTS; slot++) begin
      if (!rec.new_valid || slot < place) begin
        spread[slot] = (slot < SLOTS) ? updated[slot] : '0;
        keep[slot]   = slot < used && slot < SLOTS && !freed[slot];
      end else if (slot == place) begin
        spread[slot] = fresh;
        keep[slot]   = 1'b1;
      end else begin
        spread[slot] = updated[slot-1];
        keep[slot]   = slot - 1 < used && !freed[slot-1];
      end
    end

    new_desc       = '0;
    new_desc.total = old_desc.total + TOTAL_W'(rec.inserted) - TOTAL_W'(rec.removed);
    used           = 0;
    for (int unsigned slot = 0; slot <= SLOTS; slot++) begin
      if (keep[slot] && used < SLOTS) begin
        new_desc.slot[used] = spread[slot];
        used                = used + 1;
      end
    end
    new_desc.used = USED_W'(used);
  end

  // Two adjacent partly full sublists call for a repair.
  always_comb begin
    wb_repair = 1'b0;
    for (int unsigned slot = 0; slot + 1 < SLOTS; slot++) begin
      if (USED_W'(slot + 1) < new_desc.used && new_desc.slot[slot].count != FULL &&
          new_desc.slot[slot+1].count != FULL) begin
        wb_repair = 1'b1;
      end
    end
  end

  assign wb_valid  = last;
  assign wb_parent = rec.req.parent;
  assign wb_held   = rec.req.held;
  assign wb_desc   = new_desc;

  // --------------------------------------------------------------------------
  // Head report
  // --------------------------------------------------------------------------
  olist_entry_t [    HEAD_N-1:0] new_head;
  logic         [HEAD_CNT_W-1:0] new_head_count;
  logic         [HEAD_CNT_W-1:0] old_head_count;
  logic                          head_changed;

  function automatic row_t row_of(input ptr_t ptr);
    row_t row;
    row = in_new_row;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (rec.lanes[lane].valid && rec.lanes[lane].ptr == ptr &&
          !(rec.new_valid && rec.new_ptr == ptr)) begin
        row = in_rows[lane];
      end
    end
    return row;
  endfunction

  always_comb begin
    row_t   first_row;
    row_t   second_row;
    count_t first_count;
    first_row   = row_of(new_desc.slot[0].ptr);
    second_row  = row_of(new_desc.slot[1].ptr);
    first_count = new_desc.slot[0].count;
    for (int unsigned index = 0; index < HEAD_N; index++) begin
      if (CNT_W'(index) < first_count) begin
        new_head[index] = first_row[index];
      end else begin
        new_head[index] = second_row[IDX_W'(CNT_W'(index)-first_count)];
      end
    end
    if (new_desc.total < TOTAL_W'(HEAD_N)) begin
      new_head_count = HEAD_CNT_W'(new_desc.total);
    end else begin
      new_head_count = HEAD_CNT_W'(HEAD_N);
    end
    if (old_desc.total < TOTAL_W'(HEAD_N)) begin
      old_head_count = HEAD_CNT_W'(old_desc.total);
    end else begin
      old_head_count = HEAD_CNT_W'(HEAD_N);
    end
    head_changed = new_head_count != old_head_count;
    for (int unsigned index = 0; index < HEAD_N; index++) begin
      if (HEAD_CNT_W'(index) < new_head_count && new_head[index] != rec.old_head[index]) begin
        head_changed = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Response, in the first cycle of W
  // --------------------------------------------------------------------------
  assign rsp_valid      = in_valid && first_q && rec.respond;
  assign rsp_op         = rec.req.op;
  assign rsp_parent     = rec.req.parent;
  assign rsp_tag        = rec.req.tag;
  assign rsp_status     = rec.status;
  assign rsp_entry      = rec.entry;
  assign rsp_key        = rec.key;
  assign rsp_bound      = rsp_valid && rec.bound_won;
  assign rsp_ext_status = rec.ext_status;
  assign rsp_ext_entry  = rec.ext_entry;
  assign head_valid     = rsp_valid && rec.head_check && head_changed;
  assign head_parent    = rec.req.parent;
  assign head_count     = new_head_count;

  always_comb begin
    for (int unsigned index = 0; index < HEAD_N; index++) begin
      head_entry[index] = new_head[index];
    end
  end

endmodule
