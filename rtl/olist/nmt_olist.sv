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
  localparam int unsigned FLIGHT_W = $clog2(2 * STAGES + 2);

  logic                       h_ready;
  logic        [    HELD-1:0] held_used_q;
  logic        [PARENT_W-1:0] held_parent_q   [HELD];
  logic        [FLIGHT_W-1:0] held_count_q    [HELD];
  logic                       held_any_free;
  held_index_t                held_free;
  logic        [ PARENTS-1:0] busy_q;
  logic                       pick_mnt;
  logic                       port_enable;
  logic                       take_dec;
  logic                       take_mnt;
  logic                       accept;
  olist_op_e                  pick_op;
  logic        [PARENT_W-1:0] pick_parent;
  logic                       pick_busy;
  logic                       pick_join;
  held_index_t                pick_held;
  request_t                   port_req;
  logic                       side_valid_q;
  request_t                   side_req_q;
  logic                       side_busy;
  logic                       side_join;
  held_index_t                side_held;
  logic                       side_issue;
  logic                       direct_ok;
  logic                       park_ok;
  logic                       direct;
  logic                       park;
  request_t                   a_req;
  logic                       a_valid;
  logic                       a_join;
  logic                       loc_known;
  logic                       loc_snoop;
  logic                       x_valid;
  logic                       x_ready;
  request_t                   x_req;
  logic                       x_enter;
  logic        [PARENT_W-1:0] x_enter_parent;
  w_record_t                  w_rec;
  logic                       pick_overlap;
  logic                       side_overlap;
  logic                       pick_recent;
  logic                       side_recent;
  logic                       issued_q;
  logic        [PARENT_W-1:0] issued_parent_q;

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

  // Held entry of the parent, if any
  always_comb begin
    pick_join = 1'b0;
    pick_held = '0;
    side_join = 1'b0;
    side_held = '0;
    for (int unsigned index = 0; index < HELD; index++) begin
      if (held_used_q[index] && held_parent_q[index] == pick_parent) begin
        pick_join = 1'b1;
        pick_held = HELD_W'(index);
      end
      if (held_used_q[index] && held_parent_q[index] == side_req_q.parent) begin
        side_join = 1'b1;
        side_held = HELD_W'(index);
      end
    end
  end

  // A request on a busy parent starts at once when it may overlap the
  // operations ahead of it, one cycle after the last start on the parent at
  // the earliest.
  assign pick_recent = issued_q && issued_parent_q == pick_parent;
  assign side_recent = issued_q && issued_parent_q == side_req_q.parent;

  // The parked request goes first. A request that cannot start is parked in
  // one register, so that requests on other parents behind it are accepted.
  // A later request on the parked request's parent waits at the port, which
  // keeps the order of requests on every parent.
  assign side_issue = init_done_q && side_valid_q && (!side_busy || (side_overlap && !side_recent)) &&
      h_ready && (held_any_free || side_join);
  assign direct_ok = h_ready && (held_any_free || pick_join) && !side_issue &&
      (!pick_busy || (pick_overlap && !pick_recent)) &&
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
  assign a_valid = direct || side_issue;
  assign a_join  = side_issue ? side_join : pick_join;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_q <= 1'b0;
    end else begin
      issued_q <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    issued_parent_q <= a_req.parent;
  end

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
  end

  always_comb begin
    a_req = side_issue ? side_req_q : port_req;
    if (side_issue) begin
      a_req.held = side_join ? side_held : held_free;
    end else begin
      a_req.held = pick_join ? pick_held : held_free;
    end
    a_req.fresh     = !a_join;
    a_req.loc_known = loc_known || loc_snoop;
    a_req.overlap   = side_issue ? side_overlap : pick_overlap;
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

  assign loc_id    = side_issue ? side_req_q.ext_id : port_req.ext_id;
  assign loc_snoop = LOC_EN && loc_wr_en && loc_wr_addr == LOC_ADDR_W'(loc_id);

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
  held_index_t                   wb_held;
  desc_t                         wb_desc;
  logic                          wb_repair;
  logic                          release_held;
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
      desc_wr_en   = release_held;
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
      .rd_en  (a_valid && !a_join && rst_n),
      .rd_addr(DESC_ADDR_W'(a_req.parent)),
      .rd_data(desc_rd_data),
      .wr_en  (desc_wr_en && rst_n),
      .wr_addr(desc_wr_addr),
      .wr_data(desc_wr_data)
  );

  // --------------------------------------------------------------------------
  // Stage H: descriptor lands in its held entry
  // --------------------------------------------------------------------------
  logic                       h_valid_q;
  logic                       h_fresh_q;
  request_t                   h_req_q;
  ptr_t                       h_loc_q;
  ptr_t                       h_loc;
  logic                       h_snoop_q;
  ptr_t                       h_snoop_ptr_q;
  logic                       h_hit;
  logic                       h_go;
  logic                       h_leave;
  logic                       d_ready;
  logic                       d_take;
  request_t                   d_req;
  desc_t                      held_rows_q   [HELD];
  logic        [FLIGHT_W-1:0] held_active_q [HELD];
  logic                       repair_valid;
  logic                       repair_take;
  request_t                   repair_req;
  logic        [PARENT_W-1:0] repair_parent;
  held_index_t                repair_held;

  // The location read of A misses a write in its own cycle and the writes
  // while the request waits in H, so those are taken from the write port.
  assign h_hit = LOC_EN && h_valid_q && loc_wr_en && loc_wr_addr == LOC_ADDR_W'(h_req_q.ext_id);
  assign h_loc = !h_fresh_q ? h_loc_q : h_snoop_q ? h_snoop_ptr_q : loc_rd_data;

  // An operation enters D once every older operation on its parent has left
  // W and any repair that the last one called for has gone ahead of it. It
  // may enter in the last W cycle of the operation ahead, which updates the
  // held entry in that cycle, but A does not see that case so that ready
  // does not wait on the W update.
  logic h_go_early;
  logic h_go_last;
  logic h_go_overlap;

  assign h_go_early = held_active_q[h_req_q.held] == '0 &&
      !(wb_valid && wb_repair && wb_held == h_req_q.held) && !repair_valid;
  assign h_go_last = held_active_q[h_req_q.held] == FLIGHT_W'(1) && last_valid &&
      last_held == h_req_q.held && !last_repair &&
      !(wb_valid && wb_repair && wb_held == h_req_q.held) && !repair_valid;
  assign h_go_overlap = h_req_q.overlap && !repair_valid;
  assign h_go = h_go_early || h_go_last || h_go_overlap;
  assign h_leave = h_valid_q && h_go && d_ready;
  assign h_ready = !h_valid_q || ((h_go_early || h_go_overlap) && d_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      h_valid_q <= 1'b0;
      h_fresh_q <= 1'b0;
    end else begin
      if (h_ready) begin
        h_valid_q <= a_valid;
      end else if (h_leave) begin
        h_valid_q <= 1'b0;
      end
      h_fresh_q <= h_ready && a_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (h_ready && a_valid) begin
      h_req_q       <= a_req;
      h_snoop_q     <= loc_snoop;
      h_snoop_ptr_q <= loc_wr_data;
    end else if (h_hit) begin
      h_req_q.loc_known <= 1'b1;
    end
    if (h_valid_q) begin
      h_loc_q <= h_hit ? loc_wr_data : h_loc;
    end
  end

  // Stage D takes a repair ahead of the request in H.
  always_comb begin
    repair_req        = '0;
    repair_req.kind   = KIND_REPAIR;
    repair_req.parent = repair_parent;
    repair_req.held   = repair_held;
  end

  assign repair_take = repair_valid && d_ready;
  assign d_take      = repair_take || h_leave;
  // A location write in the cycle the request leaves H is taken as well.
  always_comb begin
    d_req = h_req_q;
    if (h_hit) begin
      d_req.loc_known = 1'b1;
    end
    if (repair_valid) begin
      d_req = repair_req;
    end
  end


  // --------------------------------------------------------------------------
  // Held entries
  // --------------------------------------------------------------------------
  // An entry is written back and freed when its last operation has left W,
  // unless a request on its parent joins it in that cycle.
  assign release_held = wb_valid && !wb_repair && held_count_q[wb_held] == '0 &&
      !(a_valid && a_join && a_req.held == wb_held);

  always_ff @(posedge clk) begin
    if (h_fresh_q && h_req_q.fresh) begin
      held_rows_q[h_req_q.held] <= desc_rd_data;
    end
    if (last_valid) begin
      held_rows_q[last_held] <= last_desc;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid && !a_join) begin
      held_parent_q[a_req.held] <= a_req.parent;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_used_q <= '0;
      for (int unsigned index = 0; index < HELD; index++) begin
        held_count_q[index]  <= '0;
        held_active_q[index] <= '0;
      end
    end else begin
      for (int unsigned index = 0; index < HELD; index++) begin
        if (a_valid && !a_join && a_req.held == HELD_W'(index)) begin
          held_used_q[index] <= 1'b1;
        end else if (release_held && wb_held == HELD_W'(index)) begin
          held_used_q[index] <= 1'b0;
        end
        held_count_q[index] <= held_count_q[index] +
            FLIGHT_W'(a_valid && a_req.held == HELD_W'(index)) +
            FLIGHT_W'(wb_valid && wb_repair && wb_held == HELD_W'(index)) -
            FLIGHT_W'(last_valid && last_held == HELD_W'(index));
        held_active_q[index] <= held_active_q[index] +
            FLIGHT_W'(d_take && d_req.held == HELD_W'(index)) -
            FLIGHT_W'(last_valid && last_held == HELD_W'(index));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Overlap of operations on one parent
  // --------------------------------------------------------------------------
  // An operation overlaps those ahead of it on its parent when the parent
  // holds one sublist that none of them can fill or empty. Their summaries
  // then change only in that sublist's count and minimums, and each of them
  // takes that sublist as its only lane. Each held entry counts the entries
  // that its operations from A to W push and may remove, and records whether
  // all of them can neither fill nor empty the sublist. An operation that
  // waited in H sets that mark from the exact count when it leaves.
  localparam int unsigned MOVES_W = FLIGHT_W + 2;

  logic                held_safe_q   [HELD];
  logic  [MOVES_W-1:0] held_pushes_q [HELD];
  logic  [MOVES_W-1:0] held_removes_q[HELD];
  desc_t               h_desc;
  logic                h_safe;

  // Only the kind and the option of a request count here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [MOVES_W-1:0] pushes_of(input request_t req);
    return MOVES_W'(req.kind == KIND_PUSH || req.kind == KIND_PUSH_DEQ);
  endfunction

  function automatic logic [MOVES_W-1:0] removes_of(input request_t req);
    logic decision;
    logic removal;
    decision = req.kind == KIND_DEQ || req.kind == KIND_PUSH_DEQ;
    removal  = decision || req.kind == KIND_EXTRACT || req.kind == KIND_DEQ_HEAD;
    return MOVES_W'(removal) + MOVES_W'(decision && req.ext_valid);
  endfunction

  // A push of an operation so admitted always lands, because the list is
  // far from full. A removal may not happen. Pushes are not counted against
  // removals, because the removals can all come first and empty the sublist.
  function automatic logic fits(input desc_t desc, input logic [MOVES_W-1:0] pushes,
                                input logic [MOVES_W-1:0] removes);
    logic [MOVES_W-1:0] count;
    count = MOVES_W'(desc.slot[0].count);
    return desc.used == USED_W'(1) && count + pushes <= MOVES_W'(ENTRIES) &&
        count >= removes + MOVES_W'(1);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic overlap_ok(input held_index_t held, input request_t req);
    logic safe;
    safe = held_count_q[held] == '0 || held_safe_q[held];
    return safe && fits(
        held_rows_q[held],
        held_pushes_q[held] + pushes_of(
            req
        ),
        held_removes_q[held] + removes_of(
            req)
    );
  endfunction

  assign pick_overlap = pick_join && overlap_ok(pick_held, port_req);
  assign side_overlap = side_join && overlap_ok(side_held, side_req_q);

  always_comb begin
    if (h_fresh_q && h_req_q.fresh) begin
      h_desc = desc_rd_data;
    end else if (!h_go_early) begin
      h_desc = last_desc;
    end else begin
      h_desc = held_rows_q[h_req_q.held];
    end
  end

  assign h_safe = fits(h_desc, pushes_of(h_req_q), removes_of(h_req_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned index = 0; index < HELD; index++) begin
        held_safe_q[index]    <= 1'b0;
        held_pushes_q[index]  <= '0;
        held_removes_q[index] <= '0;
      end
    end else begin
      if (h_leave && !h_req_q.overlap) begin
        held_safe_q[h_req_q.held] <= h_safe;
      end
      if (a_valid) begin
        held_safe_q[a_req.held] <= a_req.overlap;
      end
      for (int unsigned index = 0; index < HELD; index++) begin
        held_pushes_q[index] <= held_pushes_q[index] +
            ((a_valid && a_req.held == HELD_W'(index)) ? pushes_of(
            a_req
        ) : '0) - ((last_valid && last_held == HELD_W'(index)) ? pushes_of(
            w_rec.req
        ) : '0);
        held_removes_q[index] <= held_removes_q[index] +
            ((a_valid && a_req.held == HELD_W'(index)) ? removes_of(
            a_req
        ) : '0) - ((last_valid && last_held == HELD_W'(index)) ? removes_of(
            w_rec.req
        ) : '0);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Busy parents and repairs
  // --------------------------------------------------------------------------
  // A request marks its parent busy until it enters X, so the next request
  // on the parent reaches H as this one finishes W.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      for (int unsigned parent = 0; parent < PARENTS; parent++) begin
        if (a_valid && 32'(a_req.parent) == parent) begin
          busy_q[parent] <= 1'b1;
        end else if (x_enter && 32'(x_enter_parent) == parent) begin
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
      .WIDTH(PARENT_W + HELD_W),
      .DEPTH(HELD)
  ) u_repairs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wb_valid && wb_repair),
      .in_ready (repair_in_ready),
      .in_data  ({wb_parent, wb_held}),
      .out_valid(repair_valid),
      .out_ready(repair_take),
      .out_data ({repair_parent, repair_held}),
      .level    (repair_level),
      .full     (repair_full),
      .empty    (repair_empty)
  );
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
      .in_valid (repair_valid || (h_valid_q && h_go)),
      .in_ready (d_ready),
      .in_req   (d_req),
      .in_loc   (h_hit ? loc_wr_data : h_loc),
      .held_rows(held_rows_q),
      .out_valid(e_valid),
      .out_ready(p_ready),
      .out_req  (e_req),
      .out_sum  (e_sum)
  );

  // --------------------------------------------------------------------------
  // Stages P and R: lanes, row reads and row compares
  // --------------------------------------------------------------------------
  logic        [     BANKS-1:0]              bank_rd_en;
  logic        [ROW_ADDR_W-1:0]              bank_rd_addr     [  BANKS];
  row_t                                      bank_rd_data     [  BANKS];
  logic        [     BANKS-1:0]              bank_wr_en;
  logic        [ROW_ADDR_W-1:0]              bank_wr_addr     [  BANKS];
  row_t                                      bank_wr_data     [  BANKS];
  logic        [     ITEMS-1:0]              fwd_valid;
  ptr_t                                      fwd_ptr          [  ITEMS];
  row_t                                      fwd_row          [  ITEMS];
  count_t                                    fwd_count        [  ITEMS];
  logic                                      reserve_take;
  logic                                      reserve_release;
  logic        [     COUNT_W:0]              reserved_q;
  logic                                      reserve_room;
  logic                                      plan_bank_wait;
  logic                                      plan_pool_wait;
  row_t                                      row_buffer       [BUFFERS] [LANES];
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
      .bank_wr_en        (bank_wr_en),
      .bank_wr_addr      (bank_wr_addr),
      .bank_wr_data      (bank_wr_data),
      .fwd_valid         (fwd_valid),
      .fwd_ptr           (fwd_ptr),
      .fwd_row           (fwd_row),
      .fwd_count         (fwd_count),
      .row_buffer        (row_buffer),
      .enter             (x_enter),
      .enter_parent      (x_enter_parent),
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
  logic w_ready;
  logic w_valid;
  row_t w_rows    [LANES];
  row_t w_new_row;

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
      .fwd_valid     (fwd_valid),
      .fwd_ptr       (fwd_ptr),
      .fwd_row       (fwd_row),
      .fwd_count     (fwd_count),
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

  // The held entry is updated at the end of W. A release writes the
  // descriptor back one cycle later, after the last row write.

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
  logic                     check_desc_valid;
  logic   [DESC_ADDR_W-1:0] check_desc_parent;
  desc_t                    check_desc_data;
  logic                     progress;
  logic   [      LANES-1:0] x_lane_valid;
  ptr_t                     x_lane_ptr        [LANES];
  count_t                   x_lane_count      [LANES];
  row_t                     x_lane_rows       [LANES];
  /* verilator lint_on UNUSEDSIGNAL */

  // The descriptor of every finished operation, and the walk's writes
  assign check_desc_valid = walk_active_q || wb_valid;
  assign check_desc_parent = walk_active_q ? walk_parent_q : DESC_ADDR_W'(wb_parent);
  assign check_desc_data = walk_active_q ? '0 : wb_desc;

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
  assign bus.perf_hazard_stall = ((offered && !accept) || (side_valid_q && !side_issue) ||
      (h_valid_q && !h_leave)) &&
      !bus.perf_bank_stall;

endmodule
