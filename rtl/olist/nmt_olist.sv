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
  if (HEAD_N < 1 || HEAD_N > ENTRIES) begin : g_head_check
    $error("nmt_olist: HEAD_N must be between 1 and ENTRIES");
  end
  if (PARENTS > (1 << PARENT_W)) begin : g_parents_check
    $error("nmt_olist: PARENTS does not fit PARENT_W");
  end
  if (HELD < 2 || (1 << HELD_W) != HELD) begin : g_held_check
    $error("nmt_olist: HELD must be a power of two and at least 2");
  end

  // --------------------------------------------------------------------------
  // Pipeline control
  // --------------------------------------------------------------------------
  localparam int unsigned DESC_STAGES = ST_PLAN - ST_SUMMARY + 1;

  op_t   pipe           [     STAGES];
  op_t   next_op        [     STAGES];
  desc_t desc_q         [DESC_STAGES];
  op_t   issue_op;
  logic  advance;
  logic  advance_q;
  logic  stall_row_read;
  logic  stall_write;
  logic  stall_alloc;
  logic  plan_hazard;
  logic  squash;

  assign advance = !(stall_row_read || stall_write || stall_alloc);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advance_q <= 1'b0;
    end else begin
      advance_q <= advance;
    end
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
  // Request arbitration
  // --------------------------------------------------------------------------
  localparam int unsigned REQ_DEPTH = 2;

  logic                       replay_valid_q;
  op_t                        replay_q;
  logic                       take_dec;
  logic                       take_mnt;
  op_t                        request;
  op_t                        req_q          [REQ_DEPTH];
  logic [$clog2(REQ_DEPTH):0] req_count_q;
  logic                       issue_new;
  logic                       issue_hist;
  logic                       issue_replay;

  function automatic kind_e kind_of(input olist_op_e op);
    case (op)
      OL_PUSH:     return KIND_PUSH;
      OL_DEQ:      return KIND_DEQ;
      OL_PUSH_DEQ: return KIND_PUSH_DEQ;
      OL_EXTRACT:  return LOC_EN ? KIND_EXTRACT : KIND_BAD;
      OL_DEQ_HEAD: return KIND_DEQ_HEAD;
      default:     return KIND_BAD;
    endcase
  endfunction

  // A request is accepted while few operations wait to pass the plan stage
  // and few of them fall in the bucket of its parent (low parent bits),
  // because each operation of a parent may wait for the one before it and
  // the response must leave within its time limit. The counts are registered
  // and corrected by the request accepted in the cycle before, so ready
  // depends only on a small mux of the parent's low bits.
  localparam int unsigned ACCEPT_LIMIT = 12;
  localparam int unsigned PARENT_LIMIT = 3;
  localparam int unsigned BUCKET_W = (PARENT_W < 4) ? PARENT_W : 4;
  localparam int unsigned BUCKETS = 1 << BUCKET_W;

  logic [       HIST-1:0] order_used;
  logic [$bits(op_t)-1:0] order_records [   HIST];
  logic [       HIST_W:0] waiting;
  logic [       HIST_W:0] waiting_q;
  logic [       HIST_W:0] bucket_count  [BUCKETS];
  logic [    BUCKETS-1:0] bucket_full_q;
  logic [    BUCKETS-1:0] bucket_near_q;
  logic                   last_valid_q;
  logic [   BUCKET_W-1:0] last_bucket_q;
  logic                   base_room;
  logic                   dec_enable;
  logic                   mnt_enable;
  logic                   pick_mnt;

  assign base_room = rst_n && init_done_q && req_count_q < ($clog2(REQ_DEPTH) + 1)'(REQ_DEPTH);

  // Only the parent of each record is counted.
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    op_t record;
    waiting = (HIST_W + 1)'(req_count_q);
    for (int unsigned bucket = 0; bucket < BUCKETS; bucket++) begin
      bucket_count[bucket] = '0;
    end
    for (int unsigned index = 0; index < REQ_DEPTH; index++) begin
      if (($clog2(REQ_DEPTH) + 1)'(index) < req_count_q) begin
        bucket_count[req_q[index].parent[BUCKET_W-1:0]] =
            bucket_count[req_q[index].parent[BUCKET_W-1:0]] + (HIST_W + 1)'(1);
      end
    end
    for (int unsigned index = 0; index < HIST; index++) begin
      record = op_t'(order_records[index]);
      if (order_used[index]) begin
        waiting = waiting + (HIST_W + 1)'(1);
        bucket_count[record.parent[BUCKET_W-1:0]] =
            bucket_count[record.parent[BUCKET_W-1:0]] + (HIST_W + 1)'(1);
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid_q  <= 1'b0;
      waiting_q     <= '0;
      bucket_full_q <= '0;
      bucket_near_q <= '0;
    end else begin
      last_valid_q <= take_dec || take_mnt;
      waiting_q    <= waiting;
      for (int unsigned bucket = 0; bucket < BUCKETS; bucket++) begin
        bucket_full_q[bucket] <= bucket_count[bucket] >= (HIST_W + 1)'(PARENT_LIMIT);
        bucket_near_q[bucket] <= bucket_count[bucket] >= (HIST_W + 1)'(PARENT_LIMIT - 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    last_bucket_q <= request.parent[BUCKET_W-1:0];
  end

  function automatic logic bucket_room(input logic [BUCKET_W-1:0] bucket);
    return !bucket_full_q[bucket] && !(last_valid_q && last_bucket_q == bucket &&
                                       bucket_near_q[bucket]);
  endfunction

  always_comb begin
    logic open;
    open       = waiting_q + (HIST_W + 1)'(last_valid_q) < (HIST_W + 1)'(ACCEPT_LIMIT);
    dec_enable = base_room && open && bucket_room(bus.dec_parent[BUCKET_W-1:0]);
    mnt_enable = base_room && open && bucket_room(bus.mnt_parent[BUCKET_W-1:0]);
  end

  nmt_olist_arbiter #(
      .MNT_SHARE(MNT_SHARE)
  ) u_arbiter (
      .clk      (clk),
      .rst_n    (rst_n),
      .dec_valid(bus.dec_valid),
      .mnt_valid(bus.mnt_valid),
      .pick_mnt (pick_mnt),
      .enable   (pick_mnt ? mnt_enable : dec_enable),
      .take_dec (take_dec),
      .take_mnt (take_mnt)
  );

  assign bus.dec_ready = take_dec;
  assign bus.mnt_ready = take_mnt;
  assign bus.perf_op   = take_dec || take_mnt;

  always_comb begin
    request = '0;
    if (take_mnt) begin
      request.kind   = kind_of(bus.mnt_op);
      request.op     = bus.mnt_op;
      request.parent = bus.mnt_parent;
      request.tag    = bus.mnt_tag;
      request.entry  = bus.mnt_entry;
      request.key    = bus.mnt_key;
    end else begin
      request.kind          = kind_of(bus.dec_op);
      request.op            = bus.dec_op;
      request.parent        = bus.dec_parent;
      request.tag           = bus.dec_tag;
      request.entry         = bus.dec_entry;
      request.key           = bus.dec_key;
      request.pend_valid    = bus.dec_pend_valid;
      request.pend_eligible = bus.dec_pend_eligible;
      request.pend_key      = bus.dec_pend_key;
    end
  end

  // Accepted requests in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_count_q <= '0;
    end else begin
      req_count_q <= req_count_q + ($clog2(REQ_DEPTH) + 1)'(take_dec || take_mnt) -
          ($clog2(REQ_DEPTH) + 1)'(issue_new);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_new) begin
      req_q[0] <= req_q[1];
    end
    if (take_dec || take_mnt) begin
      if (req_count_q == '0 || (req_count_q == ($clog2(REQ_DEPTH) + 1)'(1) && issue_new)) begin
        req_q[0] <= request;
      end else begin
        req_q[1] <= request;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Held descriptors
  // --------------------------------------------------------------------------
  localparam int unsigned REFS_W = $clog2(STAGES + HIST + REQ_DEPTH + 2);

  logic                          held_hit;
  held_index_t                   held_hit_index;
  logic                          held_free;
  held_index_t                   held_free_index;
  held_index_t                   take_index;
  logic                          held_done;
  logic                          held_update;
  desc_t                         held_rows       [HELD];
  desc_t                         desc_land;
  logic                          held_wb;
  // Parent numbers past the descriptor depth do not occur.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [   PARENT_W-1:0] held_wb_parent;
  /* verilator lint_on UNUSEDSIGNAL */
  desc_t                         held_wb_data;
  desc_t                         desc_new;
  logic                          desc_rd_en;
  logic        [DESC_ADDR_W-1:0] desc_rd_addr;
  desc_t                         desc_rd_data;

  assign take_index = held_hit ? held_hit_index : held_free_index;

  nmt_olist_held #(
      .HELD    (HELD),
      .WIDTH   ($bits(desc_t)),
      .PARENT_W(PARENT_W),
      .REFS_W  (REFS_W)
  ) u_held (
      .clk         (clk),
      .rst_n       (rst_n),
      .find_parent (req_q[0].parent),
      .find_hit    (held_hit),
      .find_index  (held_hit_index),
      .free_valid  (held_free),
      .free_index  (held_free_index),
      .take        (issue_new),
      .take_new    (issue_new && !held_hit),
      .take_index  (take_index),
      .take_parent (req_q[0].parent),
      .load_data   (desc_rd_data),
      .done        (held_done),
      .done_index  (pipe[ST_FINISH].held),
      .update      (held_update),
      .update_index(pipe[ST_FINISH].held),
      .update_data (desc_new),
      .rows        (held_rows),
      .next_index  (pipe[ST_DESC_LAND].held),
      .next_row    (desc_land),
      .wb_en       (held_wb),
      .wb_parent   (held_wb_parent),
      .wb_data     (held_wb_data)
  );

  // A parent that is not held is read from the RAM when its first
  // operation issues, and lands in its entry in the next cycle.
  assign desc_rd_en   = issue_new && !held_hit;
  assign desc_rd_addr = DESC_ADDR_W'(req_q[0].parent);

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------
  // Operations that have not passed the plan stage are kept by age. A hazard
  // in the plan stage sends the operation and the younger ones of its parent
  // in the front stages back to issue, oldest first, while the others go on.
  // Second passes are not kept, because they never wait.
  logic                   order_room;
  logic [     HIST_W-1:0] order_add_slot;
  logic                   order_pending;
  logic [     HIST_W-1:0] order_pending_slot;
  logic [$bits(op_t)-1:0] order_pending_record;
  logic                   plan_pass;
  logic [       HIST-1:0] retry;

  assign squash = advance && plan_hazard;
  assign plan_pass = advance && !plan_hazard && pipe[ST_PLAN].valid &&
      pipe[ST_PLAN].kind != KIND_INSERT;

  always_comb begin
    retry = '0;
    if (squash) begin
      retry[pipe[ST_PLAN].order_slot] = 1'b1;
      for (int unsigned stage = 0; stage < ST_PLAN; stage++) begin
        if (pipe[stage].valid && pipe[stage].kind != KIND_INSERT &&
            pipe[stage].held == pipe[ST_PLAN].held) begin
          retry[pipe[stage].order_slot] = 1'b1;
        end
      end
    end
  end

  // An EXTRACT that has not passed the plan stage may still read the
  // location of its id, so a later push of that id onto another parent
  // waits for it.
  logic id_wait;

  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    op_t record;
    id_wait = 1'b0;
    for (int unsigned index = 0; index < HIST; index++) begin
      record = op_t'(order_records[index]);
      if (order_used[index] && record.kind == KIND_EXTRACT &&
          record.entry.id == req_q[0].entry.id &&
          (req_q[0].kind == KIND_PUSH || req_q[0].kind == KIND_PUSH_DEQ)) begin
        id_wait = 1'b1;
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  assign issue_replay = advance && replay_valid_q;
  assign issue_hist = advance && !squash && !replay_valid_q && order_pending;
  assign issue_new    = advance && !squash && !replay_valid_q && !order_pending &&
      req_count_q != '0 && order_room && (held_hit || held_free) && !id_wait;

  nmt_olist_order #(
      .DEPTH(HIST),
      .WIDTH($bits(op_t))
  ) u_order (
      .clk           (clk),
      .rst_n         (rst_n),
      .add           (issue_new),
      .add_record    (issue_op),
      .room          (order_room),
      .add_slot      (order_add_slot),
      .pending       (order_pending),
      .pending_slot  (order_pending_slot),
      .pending_record(order_pending_record),
      .reissue       (issue_hist),
      .pass          (plan_pass),
      .pass_slot     (pipe[ST_PLAN].order_slot),
      .retry         (retry),
      .used          (order_used),
      .records       (order_records)
  );

  always_comb begin
    if (replay_valid_q) begin
      issue_op = replay_q;
    end else if (order_pending) begin
      issue_op            = op_t'(order_pending_record);
      issue_op.order_slot = order_pending_slot;
    end else begin
      issue_op            = req_q[0];
      issue_op.held       = take_index;
      issue_op.order_slot = order_add_slot;
    end
    issue_op.valid = issue_replay || issue_hist || issue_new;
  end

  // A request waits while earlier operations are issued again, while its
  // parent has no entry, or while the plan stage drops the front stages.
  assign bus.perf_hazard_stall = rst_n && init_done_q && (squash ||
      ((bus.dec_valid || bus.mnt_valid) && !take_dec && !take_mnt) ||
      (advance && !issue_op.valid && (order_pending || req_count_q != '0)));

  // --------------------------------------------------------------------------
  // Pipeline registers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < STAGES; stage++) begin
        pipe[stage].valid <= 1'b0;
      end
    end else if (advance) begin
      pipe[0] <= issue_op;
      for (int unsigned stage = 1; stage < STAGES; stage++) begin
        pipe[stage] <= next_op[stage-1];
      end
      // Operations sent back to issue leave the front stages.
      if (squash) begin
        pipe[ST_PLAN+1].valid <= 1'b0;
        for (int unsigned stage = 1; stage <= ST_PLAN; stage++) begin
          if (next_op[stage-1].kind != KIND_INSERT &&
              next_op[stage-1].held == pipe[ST_PLAN].held) begin
            pipe[stage].valid <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      desc_q[0] <= desc_land;
      for (int unsigned stage = 1; stage < DESC_STAGES; stage++) begin
        desc_q[stage] <= desc_q[stage-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Descriptor and location reads
  // --------------------------------------------------------------------------
  logic                    desc_wr_en;
  logic  [DESC_ADDR_W-1:0] desc_wr_addr;
  desc_t                   desc_wr_data;
  ptr_t                    loc_land;
  desc_t                   finish_desc;

  assign finish_desc = held_rows[pipe[ST_FINISH].held];

  nmt_olist_desc_store #(
      .WIDTH($bits(desc_t)),
      .DEPTH(DESC_DEPTH),
      .FLOPS(DESC_FLOPS)
  ) u_desc (
      .clk    (clk),
      .rd_en  (desc_rd_en && rst_n),
      .rd_addr(desc_rd_addr),
      .rd_data(desc_rd_data),
      .wr_en  (desc_wr_en && rst_n),
      .wr_addr(desc_wr_addr),
      .wr_data(desc_wr_data)
  );

  // The location writes go nowhere in a list without a location table.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  loc_wr_en;
  logic [LOC_ADDR_W-1:0] loc_wr_addr;
  ptr_t                  loc_wr_data;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                  loc_known;

  if (LOC_EN) begin : g_loc
    ptr_t loc_rd_data;
    ptr_t loc_hold_q;

    nmt_ram_1r1w #(
        .WIDTH(PTR_W),
        .DEPTH(LOC_RAM_DEPTH)
    ) u_loc (
        .clk    (clk),
        .rd_en  (pipe[ST_DESC_READ].valid && loc_known && rst_n),
        .rd_addr(LOC_ADDR_W'(pipe[ST_DESC_READ].entry.id)),
        .rd_data(loc_rd_data),
        .wr_en  (loc_wr_en && rst_n),
        .wr_addr(loc_wr_addr),
        .wr_data(loc_wr_data)
    );
    assign loc_land = advance_q ? loc_rd_data : loc_hold_q;

    always_ff @(posedge clk) begin
      loc_hold_q <= loc_land;
    end
  end else begin : g_no_loc
    assign loc_land  = '0;
    assign loc_known = 1'b0;
  end

  ptr_t loc_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      loc_q <= loc_land;
    end
  end

  // --------------------------------------------------------------------------
  // Summary and row compare stages
  // --------------------------------------------------------------------------
  // An operation needs at most one neighbour row unless the head report
  // spans the left sublist, so lists with one head entry read two rows.
  localparam int unsigned ROW_READS = (HEAD_N > 1) ? 3 : 2;
  localparam int unsigned ROW_LEFT = 0;
  localparam int unsigned ROW_TARGET = 1;
  localparam int unsigned ROW_RIGHT = (ROW_READS == 3) ? 2 : ROW_LEFT;

  op_t  summary_next;
  op_t  encode_next;
  op_t  choose_next;
  op_t  plan_next;
  op_t  compare_next;
  op_t  encode_row_next;
  row_t land_rows       [ROW_READS];
  row_t enc_rows_q      [ROW_READS];
  row_t edit_rows_q     [ROW_READS];

  nmt_olist_stages #(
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
  ) u_stages (
      .clk           (clk),
      .advance       (advance),
      .summary_in    (pipe[ST_SUMMARY]),
      .summary_desc  (desc_q[0]),
      .located_ptr   (loc_q),
      .summary_out   (summary_next),
      .encode_in     (pipe[ST_ENCODE]),
      .encode_out    (encode_next),
      .choose_in     (pipe[ST_CHOOSE]),
      .choose_desc   (desc_q[ST_CHOOSE-ST_SUMMARY]),
      .choose_out    (choose_next),
      .plan_in       (pipe[ST_PLAN]),
      .plan_desc     (desc_q[ST_PLAN-ST_SUMMARY]),
      .plan_out      (plan_next),
      .compare_in    (pipe[ST_ROW_CMP]),
      .compare_row   (land_rows[ROW_TARGET]),
      .compare_out   (compare_next),
      .encode_row_in (pipe[ST_ROW_ENC]),
      .encode_row_out(encode_row_next)
  );

  // Same-parent hazards
  logic [SLOTS-1:0] dirty_early;
  logic             older_early;
  logic             loc_risk;

  nmt_olist_hazard #(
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
  ) u_hazard (
      .pipe        (pipe),
      .replay_valid(replay_valid_q),
      .replay      (replay_q),
      .summary_desc(desc_q[0]),
      .plan_desc   (desc_q[ST_PLAN-ST_SUMMARY]),
      .dirty_early (dirty_early),
      .older_early (older_early),
      .plan_hazard (plan_hazard),
      .loc_risk    (loc_risk)
  );

  // Edit outputs
  olist_entry_t       edit_removed;
  row_t               edit_target_row;
  count_t             edit_target_count;
  logic               edit_target_write;
  logic               edit_target_freed;
  logic         [1:0] edit_other_kind;
  row_t               edit_other_row;
  count_t             edit_other_count;
  logic               edit_other_write;
  logic               edit_other_freed;
  logic               edit_entry_moved;
  logic               edit_entry_to_other;
  logic               edit_shifted_valid;
  entry_id_t          edit_shifted_id;
  logic               edit_shifted_to_other;
  logic               edit_head_changed;
  olist_entry_t       edit_head             [HEAD_N];
  logic               edit_insert;
  logic               edit_remove;
  logic               edit_swap;
  logic               edit_entry_wins;
  logic               edit_need_alloc;

  always_comb begin
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      next_op[stage] = pipe[stage];
    end
    next_op[ST_DESC_READ].loc_known = loc_known;
    next_op[ST_DESC_READ].loc_risk  = loc_risk;
    next_op[ST_SUMMARY]             = summary_next;
    next_op[ST_SUMMARY].dirty_early = dirty_early;
    next_op[ST_SUMMARY].older_early = older_early;
    next_op[ST_ENCODE]              = encode_next;
    next_op[ST_CHOOSE]              = choose_next;
    next_op[ST_PLAN]                = plan_next;
    next_op[ST_ROW_CMP]             = compare_next;
    next_op[ST_ROW_ENC]             = encode_row_next;

    // Edit
    begin
      op_t op;
      op = pipe[ST_EDIT];
      if (op.kind != KIND_INSERT) begin
        op.result = (edit_entry_wins || op.status != OLS_OK) ? op.entry : edit_removed;
      end
      op.again = op.kind == KIND_PUSH_DEQ && op.status == OLS_OK && !edit_entry_wins && !op.swap;
      if (op.kind == KIND_INSERT) begin
        op.head_changed = op.head_changed || edit_head_changed;
      end else begin
        op.head_changed = edit_head_changed;
      end
      op.remove           = edit_remove;
      op.swap             = edit_swap;
      op.insert           = edit_insert;
      op.target_count_new = edit_target_count;
      op.target_write     = edit_target_write;
      op.target_freed     = edit_target_freed;
      op.target_min_rank  = edit_target_row[0].rank;
      op.other_kind       = edit_other_kind;
      op.other_count      = edit_other_count;
      op.other_write      = edit_other_write;
      op.other_freed      = edit_other_freed;
      op.other_min_rank   = edit_other_row[0].rank;
      case (edit_other_kind)
        OTHER_LEFT:  op.other_ptr = op.ptr_left;
        OTHER_RIGHT: op.other_ptr = op.ptr_right;
        default:     op.other_ptr = pool_bus.alloc_ptr;
      endcase
      op.loc_entry_valid = LOC_EN && edit_entry_moved;
      op.loc_entry_ptr   = edit_entry_to_other ? op.other_ptr : op.ptr_target;
      op.loc_shift_valid = LOC_EN && edit_shifted_valid;
      op.loc_shift_id    = edit_shifted_id;
      op.loc_shift_ptr   = edit_shifted_to_other ? op.other_ptr : op.ptr_target;
      // A second pass that inserts beyond the first entries keeps the head
      // found by the first pass.
      if (op.kind != KIND_INSERT || edit_head_changed) begin
        for (int unsigned head = 0; head < HEAD_N; head++) begin
          op.head[head] = edit_head[head];
        end
      end
      next_op[ST_EDIT] = op;
    end
  end

  // --------------------------------------------------------------------------
  // Sublist rows
  // --------------------------------------------------------------------------
  logic [     BANKS-1:0] bank_rd_en;
  logic [ROW_ADDR_W-1:0] bank_rd_addr[BANKS];
  row_t                  bank_rd_data[BANKS];
  logic [     BANKS-1:0] bank_wr_en;
  logic [ROW_ADDR_W-1:0] bank_wr_addr[BANKS];
  row_t                  bank_wr_data[BANKS];

  // Every RAM port is gated by reset, because the pipeline flops that drive
  // them hold no value until the first reset edge has cleared them.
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

  // --------------------------------------------------------------------------
  // Row scheduling
  // --------------------------------------------------------------------------
  ptr_t                 read_ptr        [ROW_READS];
  ptr_t                 land_ptr        [ROW_READS];
  logic [ROW_READS-1:0] read_need;
  row_t                 write_row_q     [        2];
  ptr_t                 write_ptr       [        2];
  logic [          1:0] write_need;
  logic                 stall_row_write;
  logic                 stall_loc_write;

  always_comb begin
    read_ptr[ROW_TARGET]  = pipe[ST_ROW_READ].ptr_target;
    land_ptr[ROW_TARGET]  = pipe[ST_ROW_LAND].ptr_target;
    read_need[ROW_TARGET] = pipe[ST_ROW_READ].valid && pipe[ST_ROW_READ].read_target;
    if (ROW_READS == 3) begin
      read_ptr[ROW_LEFT]   = pipe[ST_ROW_READ].ptr_left;
      read_ptr[ROW_RIGHT]  = pipe[ST_ROW_READ].ptr_right;
      land_ptr[ROW_LEFT]   = pipe[ST_ROW_LAND].ptr_left;
      land_ptr[ROW_RIGHT]  = pipe[ST_ROW_LAND].ptr_right;
      read_need[ROW_LEFT]  = pipe[ST_ROW_READ].valid && pipe[ST_ROW_READ].read_left;
      read_need[ROW_RIGHT] = pipe[ST_ROW_READ].valid && pipe[ST_ROW_READ].read_right;
    end else begin
      // One neighbour row serves as the left or the right one.
      read_ptr[ROW_LEFT]  = pipe[ST_ROW_READ].read_left ? pipe[ST_ROW_READ].ptr_left : pipe[ST_ROW_READ].ptr_right;
      land_ptr[ROW_LEFT]  = pipe[ST_ROW_LAND].read_left ? pipe[ST_ROW_LAND].ptr_left : pipe[ST_ROW_LAND].ptr_right;
      read_need[ROW_LEFT] = pipe[ST_ROW_READ].valid && (pipe[ST_ROW_READ].read_left || pipe[ST_ROW_READ].read_right);
    end
  end

  assign write_ptr[0] = pipe[ST_WRITE].ptr_target;
  assign write_ptr[1] = pipe[ST_WRITE].other_ptr;
  assign write_need   = {pipe[ST_WRITE].other_write, pipe[ST_WRITE].target_write} &
      {2{pipe[ST_WRITE].valid}};

  nmt_olist_rows #(
      .ENTRIES   (ENTRIES),
      .BANKS     (BANKS),
      .PTR_W     (PTR_W),
      .ROW_ADDR_W(ROW_ADDR_W),
      .READS     (ROW_READS)
  ) u_rows (
      .clk         (clk),
      .rst_n       (rst_n),
      .advance     (advance),
      .advance_q   (advance_q),
      .read_need   (read_need),
      .read_ptr    (read_ptr),
      .land_ptr    (land_ptr),
      .land_rows   (land_rows),
      .read_stall  (stall_row_read),
      .write_need  (write_need),
      .write_ptr   (write_ptr),
      .write_rows  (write_row_q),
      .write_stall (stall_row_write),
      .bank_rd_en  (bank_rd_en),
      .bank_rd_addr(bank_rd_addr),
      .bank_rd_data(bank_rd_data),
      .bank_wr_en  (bank_wr_en),
      .bank_wr_addr(bank_wr_addr),
      .bank_wr_data(bank_wr_data)
  );

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int unsigned row = 0; row < ROW_READS; row++) begin
        enc_rows_q[row]  <= land_rows[row];
        edit_rows_q[row] <= enc_rows_q[row];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Edit
  // --------------------------------------------------------------------------
  row_t             edit_left;
  row_t             edit_target;
  row_t             edit_right;
  logic [CNT_W-1:0] edit_index;

  assign edit_left   = edit_rows_q[ROW_LEFT];
  assign edit_target = edit_rows_q[ROW_TARGET];
  assign edit_right  = edit_rows_q[ROW_RIGHT];
  assign edit_index  = pipe[ST_EDIT].position;

  always_comb begin
    logic winner_first;
    winner_first = !pipe[ST_EDIT].rank_gt[IDX_W'(pipe[ST_EDIT].position)];
    edit_entry_wins = pipe[ST_EDIT].kind == KIND_PUSH_DEQ && pipe[ST_EDIT].status == OLS_OK &&
        (!pipe[ST_EDIT].has_winner || (!winner_first && pipe[ST_EDIT].entry_eligible));
    edit_swap = pipe[ST_EDIT].valid && pipe[ST_EDIT].swap && !edit_entry_wins;
    edit_remove = pipe[ST_EDIT].valid && pipe[ST_EDIT].remove && !edit_entry_wins &&
        !pipe[ST_EDIT].swap;
    edit_insert = pipe[ST_EDIT].valid && pipe[ST_EDIT].insert;
    edit_need_alloc = edit_insert &&
        (pipe[ST_EDIT].list_empty || (pipe[ST_EDIT].count_target == FULL && !pipe[ST_EDIT].split_right));
  end

  nmt_olist_edit #(
      .ENTRIES(ENTRIES),
      .HEAD_N (HEAD_N)
  ) u_edit (
      .insert          (edit_insert),
      .remove          (edit_remove),
      .swap            (edit_swap),
      .list_empty      (pipe[ST_EDIT].list_empty),
      .entry           (pipe[ST_EDIT].entry),
      .index           (edit_index),
      .insert_index    (pipe[ST_EDIT].insert_position),
      .split_right     (pipe[ST_EDIT].split_right),
      .borrow_left     (pipe[ST_EDIT].borrow_left),
      .borrow_right    (pipe[ST_EDIT].borrow_right),
      .slot_first      (pipe[ST_EDIT].slot_first),
      .slot_second     (pipe[ST_EDIT].slot_second),
      .first_count     (pipe[ST_EDIT].first_count),
      .left_read       (pipe[ST_EDIT].read_left),
      .right_read      (pipe[ST_EDIT].read_right),
      .row_left        (edit_left),
      .row_target      (edit_target),
      .row_right       (edit_right),
      .count_left      (pipe[ST_EDIT].count_left),
      .count_target    (pipe[ST_EDIT].count_target),
      .count_right     (pipe[ST_EDIT].count_right),
      .removed         (edit_removed),
      .target_row      (edit_target_row),
      .target_count    (edit_target_count),
      .target_write    (edit_target_write),
      .target_freed    (edit_target_freed),
      .other_kind      (edit_other_kind),
      .other_row       (edit_other_row),
      .other_count     (edit_other_count),
      .other_write     (edit_other_write),
      .other_freed     (edit_other_freed),
      .entry_moved     (edit_entry_moved),
      .entry_to_other  (edit_entry_to_other),
      .shifted_valid   (edit_shifted_valid),
      .shifted         (edit_shifted_id),
      .shifted_to_other(edit_shifted_to_other),
      .head_changed    (edit_head_changed),
      .head_entry      (edit_head)
  );

  // Sublist allocation, away from the banks of the new row's neighbours
  logic [BANKS-1:0] avoid_banks;

  always_comb begin
    avoid_banks = '0;
    if (!pipe[ST_EDIT].list_empty) begin
      avoid_banks[pipe[ST_EDIT].ptr_target[BANK_W-1:0]] = 1'b1;
      if (pipe[ST_EDIT].has_right) begin
        avoid_banks[pipe[ST_EDIT].ptr_right[BANK_W-1:0]] = 1'b1;
      end
    end
  end

  assign stall_alloc          = edit_need_alloc && !pool_bus.alloc_ready;
  assign pool_bus.alloc_avoid = avoid_banks;
  assign pool_bus.alloc_take  = edit_need_alloc && advance;

  // --------------------------------------------------------------------------
  // Location writes
  // --------------------------------------------------------------------------
  logic [1:0] loc_need;
  logic [1:0] loc_pick;
  logic [1:0] loc_done_q;
  logic       free_done_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      write_row_q[0] <= edit_target_row;
      write_row_q[1] <= edit_other_row;
    end
  end

  // One location write per cycle, the pushed entry first
  always_comb begin
    loc_need    = {pipe[ST_WRITE].loc_shift_valid, pipe[ST_WRITE].loc_entry_valid} & {2{pipe[ST_WRITE].valid}};
    loc_pick = '0;
    loc_wr_en = 1'b0;
    loc_wr_addr = LOC_ADDR_W'(pipe[ST_WRITE].entry.id);
    loc_wr_data = pipe[ST_WRITE].loc_entry_ptr;
    if (loc_need[0] && !loc_done_q[0]) begin
      loc_pick[0] = 1'b1;
      loc_wr_en   = 1'b1;
    end else if (loc_need[1] && !loc_done_q[1]) begin
      loc_pick[1] = 1'b1;
      loc_wr_en   = 1'b1;
      loc_wr_addr = LOC_ADDR_W'(pipe[ST_WRITE].loc_shift_id);
      loc_wr_data = pipe[ST_WRITE].loc_shift_ptr;
    end
    stall_loc_write = (loc_need & ~loc_done_q & ~loc_pick) != '0;
  end

  assign stall_write = stall_row_write || stall_loc_write;

  // Ids pushed since reset. The location entry of any other id is unknown
  // and is never read, so EXTRACT of such an id finds no sublist.
  if (LOC_EN) begin : g_pushed
    // Bits are kept in words so that the reset is a short loop.
    localparam int unsigned BIT_W = (LOC_ADDR_W < 6) ? LOC_ADDR_W : 6;
    localparam int unsigned WORDS = 1 << (LOC_ADDR_W - BIT_W);
    localparam int unsigned WORD_IDX_W = (WORDS > 1) ? $clog2(WORDS) : 1;

    logic [(1<<BIT_W)-1:0] pushed_q  [WORDS];
    logic [WORD_IDX_W-1:0] set_word;
    logic [WORD_IDX_W-1:0] read_word;
    logic [LOC_ADDR_W-1:0] read_id;

    assign set_word  = WORD_IDX_W'(loc_wr_addr >> BIT_W);
    assign read_id   = LOC_ADDR_W'(pipe[ST_DESC_READ].entry.id);
    assign read_word = WORD_IDX_W'(read_id >> BIT_W);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int unsigned word = 0; word < WORDS; word++) begin
          pushed_q[word] <= '0;
        end
      end else if (loc_wr_en && loc_pick[0]) begin
        pushed_q[set_word][loc_wr_addr[BIT_W-1:0]] <= 1'b1;
      end
    end

    assign loc_known = pushed_q[read_word][read_id[BIT_W-1:0]];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || advance) begin
      loc_done_q  <= '0;
      free_done_q <= 1'b0;
    end else begin
      loc_done_q  <= loc_done_q | loc_pick;
      free_done_q <= free_done_q | pool_bus.free_valid;
    end
  end

  // One sublist is freed at most per operation
  always_comb begin
    pool_bus.free_valid = pipe[ST_WRITE].valid && !free_done_q && (pipe[ST_WRITE].target_freed || pipe[ST_WRITE].other_freed);
    pool_bus.free_ptr   = pipe[ST_WRITE].target_freed ? pipe[ST_WRITE].ptr_target : pipe[ST_WRITE].other_ptr;
  end

  // --------------------------------------------------------------------------
  // Sublist minimum keys
  // --------------------------------------------------------------------------
  logic [ENTRIES-1:0] target_live;
  logic [ENTRIES-1:0] other_live;
  key_t               target_keys    [ENTRIES];
  key_t               other_keys     [ENTRIES];
  key_t               target_min_key;
  key_t               other_min_key;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      target_live[entry] = CNT_W'(entry) < pipe[ST_WRITE].target_count_new;
      other_live[entry]  = CNT_W'(entry) < pipe[ST_WRITE].other_count;
      target_keys[entry] = write_row_q[0][entry].key;
      other_keys[entry]  = write_row_q[1][entry].key;
    end
  end

  // Only the key of a row minimum is needed.
  /* verilator lint_off PINCONNECTEMPTY */
  nmt_olist_min_tree #(
      .N(ENTRIES)
  ) u_target_tree (
      .clk      (clk),
      .en       (advance),
      .in_valid (target_live),
      .in_key   (target_keys),
      .out_valid(),
      .out_key  (target_min_key),
      .out_index()
  );

  nmt_olist_min_tree #(
      .N(ENTRIES)
  ) u_other_tree (
      .clk      (clk),
      .en       (advance),
      .in_valid (other_live),
      .in_key   (other_keys),
      .out_valid(),
      .out_key  (other_min_key),
      .out_index()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // --------------------------------------------------------------------------
  // Descriptor update and response
  // --------------------------------------------------------------------------
  // The last stage reads only the result fields of the record.
  /* verilator lint_off UNUSEDSIGNAL */
  op_t         finish;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_index_t finish_slot;

  assign finish = pipe[ST_FINISH];

  // Earlier operations on the parent may have moved the slots, so the
  // change is placed by the pointer of its sublist.
  always_comb begin
    finish_slot = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (USED_W'(slot) < finish_desc.used && finish_desc.slot[slot].ptr == finish.ptr_target) begin
        finish_slot = SLOT_W'(slot);
      end
    end
  end

  nmt_olist_desc_update #(
      .POOL_SIZE(POOL_SIZE),
      .ENTRIES  (ENTRIES),
      .SLOTS    (SLOTS),
      .DESC_W   ($bits(desc_t))
  ) u_desc_update (
      .desc_in        (finish_desc),
      .slot           (finish_slot),
      .insert         (finish.insert),
      .remove         (finish.remove),
      .list_empty     (finish.list_empty),
      .target_count   (finish.target_count_new),
      .target_freed   (finish.target_freed),
      .target_min_rank(finish.target_min_rank),
      .target_min_key (target_min_key),
      .other_kind     (finish.other_kind),
      .other_ptr      (finish.other_ptr),
      .other_count    (finish.other_count),
      .other_freed    (finish.other_freed),
      .other_min_rank (finish.other_min_rank),
      .other_min_key  (other_min_key),
      .desc_out       (desc_new)
  );

  logic finish_valid;
  logic finish_respond;
  logic finish_change;

  // A PUSH_DEQ whose pushed entry goes in by a second pass answers at once,
  // unless the second pass may change the first entries or the sublists of
  // the removal; then it answers at the end of the second pass.
  assign finish_valid = rst_n && finish.valid && advance;
  assign finish_respond = finish_valid &&
      ((finish.kind == KIND_INSERT) ? finish.barrier : (!finish.again || !finish.barrier));
  assign finish_change = finish.insert || finish.remove || finish.swap;
  assign held_done = finish_valid && !finish.again;
  assign held_update = finish_valid && finish_change;

  always_comb begin
    desc_wr_en   = held_wb;
    desc_wr_addr = DESC_ADDR_W'(held_wb_parent);
    desc_wr_data = held_wb_data;
    if (walk_active_q) begin
      desc_wr_en   = 1'b1;
      desc_wr_addr = walk_parent_q;
      desc_wr_data = '0;
    end
  end

  // Second pass of a PUSH_DEQ whose pushed entry lost: insert it now
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay_valid_q <= 1'b0;
    end else if (advance) begin
      replay_valid_q <= finish.valid && finish.again;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      replay_q                 <= '0;
      replay_q.valid           <= 1'b1;
      replay_q.kind            <= KIND_INSERT;
      replay_q.op              <= finish.op;
      replay_q.parent          <= finish.parent;
      replay_q.tag             <= finish.tag;
      replay_q.entry           <= finish.entry;
      replay_q.key             <= finish.key_eff;
      replay_q.key_eff         <= finish.key_eff;
      replay_q.result          <= finish.result;
      replay_q.head_changed    <= finish.head_changed;
      replay_q.head            <= finish.head;
      replay_q.held            <= finish.held;
      replay_q.barrier         <= finish.barrier;
      replay_q.mark_push       <= finish.mark_push;
      replay_q.mark_push_right <= finish.mark_push_right;
      replay_q.ptr_push        <= finish.ptr_push;
      replay_q.ptr_push_right  <= finish.ptr_push_right;
    end
  end

  // Response and head report
  logic [TOTAL_W-1:0] total_after;

  assign total_after = finish_change ? desc_new.total : finish_desc.total;

  assign bus.rsp_valid = finish_respond;
  assign bus.rsp_op = finish.op;
  assign bus.rsp_parent = finish.parent;
  assign bus.rsp_tag = finish.tag;
  assign bus.rsp_status = finish.pend_empty ? OLS_EMPTY : finish.status;
  assign bus.rsp_entry = (finish.kind == KIND_PUSH) ? finish.entry : finish.result;
  assign bus.rsp_key = finish.key_eff;

  assign bus.head_valid = finish_respond && finish.status == OLS_OK && finish.head_changed;
  assign bus.head_parent = finish.parent;
  assign bus.head_count  = (total_after < TOTAL_W'(HEAD_N)) ? HEAD_CNT_W'(total_after)
                                                              : HEAD_CNT_W'(HEAD_N);
  for (genvar head = 0; head < HEAD_N; head++) begin : g_head
    assign bus.head_entry[head] = finish.head[head];
  end

  // --------------------------------------------------------------------------
  // Performance events
  // --------------------------------------------------------------------------
  assign bus.perf_replay     = replay_valid_q && advance;
  assign bus.perf_bank_stall = stall_row_read || stall_write;

  // --------------------------------------------------------------------------
  // Sublist pool
  // --------------------------------------------------------------------------
  nmt_pool #(
      .POOL_SIZE(POOL_SIZE),
      .BANKS    (BANKS)
  ) u_pool (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (pool_bus)
  );

endmodule
