// ============================================================================
// nmt_olist.sv : ordered-list engine
// ============================================================================
module nmt_olist
  import nmt_pkg::*;
#(
    parameter int unsigned PARENTS    = 64,
    parameter int unsigned POOL_SIZE  = 192,
    parameter int unsigned BANKS      = 4,
    parameter int unsigned ENTRIES    = 64,
    parameter int unsigned SLOTS      = 32,
    parameter bit          LOC_EN     = 1'b1,
    parameter int unsigned LOC_DEPTH  = 4096,
    parameter bit          DESC_FLOPS = 1'b0,
    parameter int unsigned MNT_SHARE  = 4,
    parameter int unsigned HELD       = 16,
    parameter int unsigned PARENT_W   = 10,
    // The tag width shares its name with the package's tag width.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned TAG_W      = 8,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned HEAD_N     = 1
) (
    input logic               clk,
    input logic               rst_n,
          nmt_olist_if.engine bus
);

  `include "nmt_olist_types.svh"

  // --------------------------------------------------------------------------
  // Parameter checks
  // --------------------------------------------------------------------------
  if (bus.PARENT_W != PARENT_W || bus.TAG_W != TAG_W || bus.HEAD_N != HEAD_N) begin : g_if_check
    $error("nmt_olist: PARENT_W, TAG_W and HEAD_N differ from the interface");
  end
  if (ENTRIES < 4 || (1 << IDX_W) != ENTRIES) begin : g_entries_check
    $error("nmt_olist: ENTRIES must be a power of two and at least 4");
  end
  if (SLOTS < 4 || (1 << SLOT_W) != SLOTS) begin : g_slots_check
    $error("nmt_olist: SLOTS must be a power of two and at least 4");
  end
  if (BANKS < 2 || (1 << BANK_W) != BANKS) begin : g_banks_check
    $error("nmt_olist: BANKS must be a power of two and at least 2");
  end
  if (HEAD_N < 1 || HEAD_N >= ENTRIES) begin : g_head_check
    $error("nmt_olist: HEAD_N must be at least 1 and below ENTRIES");
  end
  if (PARENTS > (1 << PARENT_W)) begin : g_parents_check
    $error("nmt_olist: PARENTS does not fit PARENT_W");
  end
  if (HELD < 2 || (1 << HELD_W) != HELD) begin : g_held_check
    $error("nmt_olist: HELD must be a power of two and at least 2");
  end

  // --------------------------------------------------------------------------
  // Initialization walk
  // --------------------------------------------------------------------------
  nmt_pool_if #(
      .PTR_W  (PTR_W),
      .BANKS  (BANKS),
      .COUNT_W(COUNT_W)
  ) pool_bus ();

  logic                   walk_active_q;
  logic [DESC_ADDR_W-1:0] walk_parent_q;
  logic                   init_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_active_q <= 1'b1;
      walk_parent_q <= '0;
      init_done_q   <= 1'b0;
    end else begin
      if (walk_active_q) begin
        walk_parent_q <= walk_parent_q + DESC_ADDR_W'(1);
        if (walk_parent_q == DESC_ADDR_W'(DESC_DEPTH - 1)) begin
          walk_active_q <= 1'b0;
        end
      end
      if (!walk_active_q && pool_bus.init_done) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign bus.init_done = rst_n && init_done_q;

  // --------------------------------------------------------------------------
  // Stage A: port choice
  // --------------------------------------------------------------------------
  logic                       h_ready;
  logic        [    HELD-1:0] held_used_q;
  logic                       held_any_free;
  held_index_t                held_free;
  logic        [ PARENTS-1:0] busy_q;
  logic                       repair_valid;
  logic        [PARENT_W-1:0] repair_parent;
  logic                       repair_take;
  logic                       pick_mnt;
  logic                       port_enable;
  logic                       take_dec;
  logic                       take_mnt;
  logic                       accept;
  olist_op_e                  pick_op;
  logic        [PARENT_W-1:0] pick_parent;
  logic                       pick_busy;
  request_t                   port_req;
  logic                       side_valid_q;
  request_t                   side_req_q;
  logic                       side_busy;
  logic                       side_issue;
  logic                       direct_ok;
  logic                       park_ok;
  logic                       direct;
  logic                       park;
  request_t                   a_req;
  logic                       a_valid;
  logic                       loc_known;

  always_comb begin
    held_any_free = 1'b0;
    held_free     = '0;
    for (int unsigned index = HELD; index > 0; index--) begin
      if (!held_used_q[index-1]) begin
        held_any_free = 1'b1;
        held_free     = HELD_W'(index - 1);
      end
    end
  end

  assign pick_op     = pick_mnt ? bus.mnt_op : bus.dec_op;
  assign pick_parent = pick_mnt ? bus.mnt_parent : bus.dec_parent;

  always_comb begin
    pick_busy = 1'b0;
    side_busy = 1'b0;
    for (int unsigned parent = 0; parent < PARENTS; parent++) begin
      if (32'(pick_parent) == parent) begin
        pick_busy = busy_q[parent];
      end
      if (32'(side_req_q.parent) == parent) begin
        side_busy = busy_q[parent];
      end
    end
  end

  // A repair takes the slot ahead of every request, and the parked request
  // goes next. A request that cannot start is parked in one register, so
  // that requests on other parents behind it are accepted. A later request
  // on the parked request's parent waits at the port, which keeps the
  // order of requests on every parent.
  assign repair_take = init_done_q && repair_valid && h_ready && held_any_free;
  assign side_issue  = init_done_q && side_valid_q && !side_busy && h_ready && held_any_free &&
      !repair_valid;
  assign direct_ok   = h_ready && held_any_free && !repair_valid && !side_issue && !pick_busy &&
      !(side_valid_q && side_req_q.parent == pick_parent);
  assign park_ok = !side_valid_q;
  assign port_enable = init_done_q && rst_n && (direct_ok || park_ok);

  nmt_olist_arbiter #(
      .MNT_SHARE(MNT_SHARE)
  ) u_arbiter (
      .clk      (clk),
      .rst_n    (rst_n),
      .dec_valid(bus.dec_valid),
      .mnt_valid(bus.mnt_valid),
      .pick_mnt (pick_mnt),
      .enable   (port_enable),
      .take_dec (take_dec),
      .take_mnt (take_mnt)
  );

  assign accept  = take_dec || take_mnt;
  assign direct  = accept && direct_ok;
  assign park    = accept && !direct_ok;
  assign a_valid = direct || repair_take || side_issue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_valid_q <= 1'b0;
    end else if (park) begin
      side_valid_q <= 1'b1;
    end else if (side_issue) begin
      side_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (park) begin
      side_req_q <= port_req;
    end
  end
  assign bus.dec_ready = take_dec;
  assign bus.mnt_ready = take_mnt;
  assign bus.perf_op   = accept;

  // Request record
  always_comb begin
    logic decision;
    logic options;
    port_req             = '0;
    decision             = !pick_mnt;
    port_req.op          = pick_op;
    port_req.parent      = pick_parent;
    port_req.tag         = pick_mnt ? bus.mnt_tag : bus.dec_tag;
    port_req.held        = held_free;
    port_req.entry       = pick_mnt ? bus.mnt_entry : bus.dec_entry;
    port_req.key         = pick_mnt ? bus.mnt_key : bus.dec_key;
    options              = decision && (pick_op == OL_DEQ || pick_op == OL_PUSH_DEQ);
    port_req.bound_valid = options && bus.dec_bound_valid;
    port_req.bound       = bus.dec_bound;
    port_req.ext_valid   = options && bus.dec_ext_valid && LOC_EN;
    port_req.ext_bad     = options && bus.dec_ext_valid && !LOC_EN;
    port_req.ext_id      = (pick_op == OL_EXTRACT) ? port_req.entry.id : bus.dec_ext_id;
    case (pick_op)
      OL_PUSH:     port_req.kind = KIND_PUSH;
      OL_DEQ:      port_req.kind = KIND_DEQ;
      OL_PUSH_DEQ: port_req.kind = KIND_PUSH_DEQ;
      OL_EXTRACT:  port_req.kind = LOC_EN ? KIND_EXTRACT : KIND_BAD;
      OL_DEQ_HEAD: port_req.kind = KIND_DEQ_HEAD;
      default:     port_req.kind = KIND_BAD;
    endcase
    if (repair_take) begin
      a_req        = '0;
      a_req.kind   = KIND_REPAIR;
      a_req.parent = repair_parent;
    end else if (side_issue) begin
      a_req = side_req_q;
    end else begin
      a_req = port_req;
    end
    a_req.held      = held_free;
    a_req.loc_known = loc_known;
  end

  // --------------------------------------------------------------------------
  // Location table and pushed-id bits
  // --------------------------------------------------------------------------
  logic                       loc_wr_en;
  logic      [LOC_ADDR_W-1:0] loc_wr_addr;
  ptr_t                       loc_wr_data;
  ptr_t                       loc_rd_data;
  // Ids past the location table depth do not occur.
  /* verilator lint_off UNUSEDSIGNAL */
  entry_id_t                  loc_id;
  /* verilator lint_on UNUSEDSIGNAL */

  assign loc_id = a_req.ext_id;

  if (LOC_EN) begin : g_loc
    // Bits are kept in words so that the reset is a short loop.
    localparam int unsigned BIT_W = (LOC_ADDR_W < 6) ? LOC_ADDR_W : 6;
    localparam int unsigned WORDS = 1 << (LOC_ADDR_W - BIT_W);
    localparam int unsigned WORD_IDX_W = (WORDS > 1) ? $clog2(WORDS) : 1;

    logic [(1<<BIT_W)-1:0] pushed_q   [WORDS];
    logic [WORD_IDX_W-1:0] set_word;
    logic [WORD_IDX_W-1:0] read_word;
    logic [LOC_ADDR_W-1:0] read_index;

    assign set_word   = WORD_IDX_W'(32'(loc_wr_addr) >> BIT_W);
    assign read_index = LOC_ADDR_W'(loc_id);
    assign read_word  = WORD_IDX_W'(32'(read_index) >> BIT_W);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int unsigned word = 0; word < WORDS; word++) begin
          pushed_q[word] <= '0;
        end
      end else if (loc_wr_en) begin
        pushed_q[set_word][loc_wr_addr[BIT_W-1:0]] <= 1'b1;
      end
    end

    assign loc_known = pushed_q[read_word][read_index[BIT_W-1:0]];

    nmt_ram_1r1w #(
        .WIDTH(PTR_W),
        .DEPTH(LOC_RAM_DEPTH)
    ) u_loc (
        .clk    (clk),
        .rd_en  (a_valid && rst_n),
        .rd_addr(LOC_ADDR_W'(loc_id)),
        .rd_data(loc_rd_data),
        .wr_en  (loc_wr_en && rst_n),
        .wr_addr(loc_wr_addr),
        .wr_data(loc_wr_data)
    );
  end else begin : g_no_loc
    // Without a location table the writes go nowhere.
    /* verilator lint_off UNUSEDSIGNAL */
    logic loc_unused;
    /* verilator lint_on UNUSEDSIGNAL */
    assign loc_unused  = loc_wr_en ^ (^loc_wr_addr) ^ (^loc_wr_data) ^ (^loc_id);
    assign loc_known   = 1'b0;
    assign loc_rd_data = '0;
  end

  // --------------------------------------------------------------------------
  // Descriptor store
  // --------------------------------------------------------------------------
  logic                          desc_wr_en;
  logic        [DESC_ADDR_W-1:0] desc_wr_addr;
  desc_t                         desc_wr_data;
  desc_t                         desc_rd_data;
  logic                          wb_valid;
  logic        [   PARENT_W-1:0] wb_parent;
  desc_t                         wb_desc;
  logic                          last_valid;
  logic        [   PARENT_W-1:0] last_parent;
  held_index_t                   last_held;
  desc_t                         last_desc;
  logic                          last_repair;

  always_comb begin
    if (walk_active_q) begin
      desc_wr_en   = 1'b1;
      desc_wr_addr = walk_parent_q;
      desc_wr_data = '0;
    end else begin
      desc_wr_en   = wb_valid;
      desc_wr_addr = DESC_ADDR_W'(wb_parent);
      desc_wr_data = wb_desc;
    end
  end

  nmt_olist_desc_store #(
      .WIDTH($bits(desc_t)),
      .DEPTH(DESC_DEPTH),
      .FLOPS(DESC_FLOPS)
  ) u_desc (
      .clk    (clk),
      .rd_en  (a_valid && rst_n),
      .rd_addr(DESC_ADDR_W'(a_req.parent)),
      .rd_data(desc_rd_data),
      .wr_en  (desc_wr_en && rst_n),
      .wr_addr(desc_wr_addr),
      .wr_data(desc_wr_data)
  );

  // --------------------------------------------------------------------------
  // Stage H: descriptor lands in its held entry
  // --------------------------------------------------------------------------
  logic        h_valid_q;
  logic        h_fresh_q;
  request_t    h_req_q;
  ptr_t        h_loc_q;
  ptr_t        h_loc;
  logic        d_ready;
  desc_t       held_rows_q  [HELD];
  logic        wb_held_free;
  held_index_t wb_held;

  assign h_ready = !h_valid_q || d_ready;
  assign h_loc   = h_fresh_q ? loc_rd_data : h_loc_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      h_valid_q <= 1'b0;
      h_fresh_q <= 1'b0;
    end else begin
      if (h_ready) begin
        h_valid_q <= a_valid;
      end
      h_fresh_q <= h_ready && a_valid;
    end
  end

  // A request may be accepted in the cycle in which its parent's
  // descriptor is written back, and then the RAM read returns the old row,
  // so the written-back row is taken instead.
  logic  h_bypass_q;
  desc_t h_bypass_desc_q;

  always_ff @(posedge clk) begin
    if (h_ready && a_valid) begin
      h_req_q         <= a_req;
      h_bypass_q      <= wb_valid && wb_parent == a_req.parent;
      h_bypass_desc_q <= wb_desc;
    end
    if (h_fresh_q) begin
      h_loc_q <= loc_rd_data;
    end
  end

  always_ff @(posedge clk) begin
    if (h_fresh_q) begin
      held_rows_q[h_req_q.held] <= h_bypass_q ? h_bypass_desc_q : desc_rd_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_used_q <= '0;
    end else begin
      for (int unsigned index = 0; index < HELD; index++) begin
        if (a_valid && held_free == HELD_W'(index)) begin
          held_used_q[index] <= 1'b1;
        end else if (wb_held_free && wb_held == HELD_W'(index)) begin
          held_used_q[index] <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Busy parents and repairs
  // --------------------------------------------------------------------------
  // A parent stays busy from its acceptance until its last write, and
  // through the repairs that follow, so each operation reads a current
  // descriptor and current rows. A repair is known in the last W cycle, so
  // the busy mark then stays until the repair's own last cycle.
  logic                wb_repair;
  logic [PARENT_W-1:0] repair_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      for (int unsigned parent = 0; parent < PARENTS; parent++) begin
        if (a_valid && a_req.kind != KIND_REPAIR && 32'(a_req.parent) == parent) begin
          busy_q[parent] <= 1'b1;
        end else if (last_valid && !last_repair && 32'(last_parent) == parent) begin
          busy_q[parent] <= 1'b0;
        end
      end
    end
  end

  // Each held entry adds at most one repair, so the queue never fills.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      repair_in_ready;
  logic [$clog2(HELD+1)-1:0] repair_level;
  logic                      repair_full;
  logic                      repair_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  nmt_fifo_flop #(
      .WIDTH(PARENT_W),
      .DEPTH(HELD)
  ) u_repairs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wb_valid && wb_repair),
      .in_ready (repair_in_ready),
      .in_data  (wb_parent),
      .out_valid(repair_valid),
      .out_ready(repair_take),
      .out_data (repair_out),
      .level    (repair_level),
      .full     (repair_full),
      .empty    (repair_empty)
  );

  assign repair_parent = repair_out;

  // --------------------------------------------------------------------------
  // Stages D and E: summaries
  // --------------------------------------------------------------------------
  logic     e_valid;
  request_t e_req;
  summary_t e_sum;
  logic     p_ready;

  nmt_olist_summary #(
      .PARENTS  (PARENTS),
      .POOL_SIZE(POOL_SIZE),
      .BANKS    (BANKS),
      .ENTRIES  (ENTRIES),
      .SLOTS    (SLOTS),
      .LOC_DEPTH(LOC_DEPTH),
      .HELD     (HELD),
      .PARENT_W (PARENT_W),
      .TAG_W    (TAG_W),
      .HEAD_N   (HEAD_N)
  ) u_summary (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (h_valid_q),
      .in_ready (d_ready),
      .in_req   (h_req_q),
      .in_loc   (h_loc),
      .held_rows(held_rows_q),
      .out_valid(e_valid),
      .out_ready(p_ready),
      .out_req  (e_req),
      .out_sum  (e_sum)
  );

  // --------------------------------------------------------------------------
  // Stages P, R and L: lanes, row reads and row compares
  // --------------------------------------------------------------------------
  logic        [     BANKS-1:0]              bank_rd_en;
  logic        [ROW_ADDR_W-1:0]              bank_rd_addr     [  BANKS];
  row_t                                      bank_rd_data     [  BANKS];
  logic        [     BANKS-1:0]              bank_wr_en;
  logic        [ROW_ADDR_W-1:0]              bank_wr_addr     [  BANKS];
  row_t                                      bank_wr_data     [  BANKS];
  logic                                      reserve_take;
  logic                                      reserve_release;
  logic        [     COUNT_W:0]              reserved_q;
  logic                                      reserve_room;
  logic                                      plan_bank_wait;
  logic                                      plan_pool_wait;
  row_t                                      row_buffer       [BUFFERS] [LANES];
  logic                                      x_valid;
  logic                                      x_ready;
  request_t                                  x_req;
  lane_t       [     LANES-1:0]              x_lanes;
  logic        [  BUFFER_W-1:0]              x_buffer;
  logic        [     LANES-1:0][ENTRIES-1:0] x_filled;
  logic        [     LANES-1:0][ENTRIES-1:0] x_rank_after;
  logic        [     LANES-1:0][ENTRIES-1:0] x_eligible;
  logic        [     LANES-1:0][ENTRIES-1:0] x_id_match;
  logic        [     LANES-1:0][ENTRIES-1:0] x_bound_before;
  key_t        [     LANES-1:0]              x_lane_min;
  logic        [     LANES-1:0]              x_lane_min_valid;
  logic        [   TOTAL_W-1:0]              x_total;
  logic        [    USED_W-1:0]              x_used;
  slot_index_t                               x_push_slot;

  assign reserve_room = COUNT_W'(reserved_q) < pool_bus.free_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + (COUNT_W + 1)'(reserve_take) - (COUNT_W + 1)'(reserve_release);
    end
  end

  nmt_olist_lanes #(
      .PARENTS  (PARENTS),
      .POOL_SIZE(POOL_SIZE),
      .BANKS    (BANKS),
      .ENTRIES  (ENTRIES),
      .SLOTS    (SLOTS),
      .LOC_DEPTH(LOC_DEPTH),
      .HELD     (HELD),
      .PARENT_W (PARENT_W),
      .TAG_W    (TAG_W),
      .HEAD_N   (HEAD_N)
  ) u_lanes (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_valid          (e_valid),
      .in_ready          (p_ready),
      .in_req            (e_req),
      .in_sum            (e_sum),
      .held_rows         (held_rows_q),
      .reserve_room      (reserve_room),
      .reserve_take      (reserve_take),
      .bank_wait         (plan_bank_wait),
      .pool_wait         (plan_pool_wait),
      .bank_rd_en        (bank_rd_en),
      .bank_rd_addr      (bank_rd_addr),
      .bank_rd_data      (bank_rd_data),
      .row_buffer        (row_buffer),
      .out_valid         (x_valid),
      .out_ready         (x_ready),
      .out_req           (x_req),
      .out_lanes         (x_lanes),
      .out_buffer        (x_buffer),
      .out_filled        (x_filled),
      .out_rank_after    (x_rank_after),
      .out_eligible      (x_eligible),
      .out_id_match      (x_id_match),
      .out_bound_before  (x_bound_before),
      .out_lane_min      (x_lane_min),
      .out_lane_min_valid(x_lane_min_valid),
      .out_total         (x_total),
      .out_used          (x_used),
      .out_push_slot     (x_push_slot)
  );

  // --------------------------------------------------------------------------
  // Stage X: pick, structure and row edits
  // --------------------------------------------------------------------------
  logic      w_ready;
  logic      w_valid;
  w_record_t w_rec;
  row_t      w_rows    [LANES];
  row_t      w_new_row;

  nmt_olist_pick #(
      .PARENTS  (PARENTS),
      .POOL_SIZE(POOL_SIZE),
      .BANKS    (BANKS),
      .ENTRIES  (ENTRIES),
      .SLOTS    (SLOTS),
      .LOC_DEPTH(LOC_DEPTH),
      .HELD     (HELD),
      .PARENT_W (PARENT_W),
      .TAG_W    (TAG_W),
      .HEAD_N   (HEAD_N)
  ) u_pick (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (x_valid),
      .in_ready         (x_ready),
      .in_req           (x_req),
      .in_lanes         (x_lanes),
      .in_buffer        (x_buffer),
      .in_filled        (x_filled),
      .in_rank_after    (x_rank_after),
      .in_eligible      (x_eligible),
      .in_id_match      (x_id_match),
      .in_bound_before  (x_bound_before),
      .in_lane_min      (x_lane_min),
      .in_lane_min_valid(x_lane_min_valid),
      .in_total         (x_total),
      .in_used          (x_used),
      .in_push_slot     (x_push_slot),
      .row_buffer       (row_buffer),
      .alloc_ready      (pool_bus.alloc_ready),
      .alloc_ptr        (pool_bus.alloc_ptr),
      .alloc_take       (pool_bus.alloc_take),
      .alloc_avoid      (pool_bus.alloc_avoid),
      .reserve_release  (reserve_release),
      .out_valid        (w_valid),
      .out_ready        (w_ready),
      .out_rec          (w_rec),
      .out_rows         (w_rows),
      .out_new_row      (w_new_row)
  );

  // --------------------------------------------------------------------------
  // Stage W: writes, descriptor, response
  // --------------------------------------------------------------------------
  logic write_bank_wait;

  nmt_olist_write #(
      .PARENTS  (PARENTS),
      .POOL_SIZE(POOL_SIZE),
      .BANKS    (BANKS),
      .ENTRIES  (ENTRIES),
      .SLOTS    (SLOTS),
      .LOC_DEPTH(LOC_DEPTH),
      .HELD     (HELD),
      .PARENT_W (PARENT_W),
      .TAG_W    (TAG_W),
      .HEAD_N   (HEAD_N)
  ) u_write (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (w_valid),
      .in_ready      (w_ready),
      .in_rec        (w_rec),
      .in_rows       (w_rows),
      .in_new_row    (w_new_row),
      .held_rows     (held_rows_q),
      .bank_wr_en    (bank_wr_en),
      .bank_wr_addr  (bank_wr_addr),
      .bank_wr_data  (bank_wr_data),
      .bank_wait     (write_bank_wait),
      .loc_wr_en     (loc_wr_en),
      .loc_wr_addr   (loc_wr_addr),
      .loc_wr_data   (loc_wr_data),
      .free_valid    (pool_bus.free_valid),
      .free_ptr      (pool_bus.free_ptr),
      .wb_valid      (last_valid),
      .wb_parent     (last_parent),
      .wb_held       (last_held),
      .wb_desc       (last_desc),
      .wb_repair     (last_repair),
      .rsp_valid     (bus.rsp_valid),
      .rsp_op        (bus.rsp_op),
      .rsp_parent    (bus.rsp_parent),
      .rsp_tag       (bus.rsp_tag),
      .rsp_status    (bus.rsp_status),
      .rsp_entry     (bus.rsp_entry),
      .rsp_key       (bus.rsp_key),
      .rsp_bound     (bus.rsp_bound),
      .rsp_ext_status(bus.rsp_ext_status),
      .rsp_ext_entry (bus.rsp_ext_entry),
      .head_valid    (bus.head_valid),
      .head_parent   (bus.head_parent),
      .head_count    (bus.head_count),
      .head_entry    (bus.head_entry)
  );

  // The descriptor is written back one cycle after the last row write, so
  // that a write-back never precedes the rows it describes.

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_valid <= 1'b0;
    end else begin
      wb_valid <= last_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (last_valid) begin
      wb_parent <= last_parent;
      wb_held   <= last_held;
      wb_desc   <= last_desc;
      wb_repair <= last_repair;
    end
  end

  assign wb_held_free = wb_valid;

  // --------------------------------------------------------------------------
  // Sublist RAM banks and pool
  // --------------------------------------------------------------------------
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    nmt_ram_1r1w #(
        .WIDTH($bits(row_t)),
        .DEPTH(ROW_DEPTH)
    ) u_rows (
        .clk    (clk),
        .rd_en  (bank_rd_en[bank] && rst_n),
        .rd_addr(bank_rd_addr[bank]),
        .rd_data(bank_rd_data[bank]),
        .wr_en  (bank_wr_en[bank] && rst_n),
        .wr_addr(bank_wr_addr[bank]),
        .wr_data(bank_wr_data[bank])
    );
  end

  nmt_pool #(
      .POOL_SIZE(POOL_SIZE),
      .BANKS    (BANKS)
  ) u_pool (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (pool_bus)
  );

  // --------------------------------------------------------------------------
  // Checker views
  // --------------------------------------------------------------------------
  // These feed only the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic               progress;
  logic   [LANES-1:0] x_lane_valid;
  ptr_t               x_lane_ptr   [LANES];
  count_t             x_lane_count [LANES];
  row_t               x_lane_rows  [LANES];
  /* verilator lint_on UNUSEDSIGNAL */

  assign progress = a_valid || wb_valid || (bank_rd_en != '0) || (x_valid && x_ready) ||
      !(h_valid_q || e_valid || x_valid || w_valid);

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      x_lane_valid[lane] = x_lanes[lane].valid;
      x_lane_ptr[lane]   = x_lanes[lane].ptr;
      x_lane_count[lane] = x_lanes[lane].count;
      x_lane_rows[lane]  = row_buffer[x_buffer][lane];
    end
  end

  // --------------------------------------------------------------------------
  // Performance events
  // --------------------------------------------------------------------------
  // Every cycle in which an offered request is not accepted raises one of
  // the two wait counters.
  logic offered;

  assign offered = init_done_q && (bus.dec_valid || bus.mnt_valid);
  assign bus.perf_replay = 1'b0;
  assign bus.perf_bank_stall = plan_bank_wait || plan_pool_wait || write_bank_wait;
  assign bus.perf_hazard_stall = ((offered && !accept) || (side_valid_q && !side_issue)) &&
      !bus.perf_bank_stall;

endmodule
