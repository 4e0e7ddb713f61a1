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
  // Request acceptance
  // --------------------------------------------------------------------------
  logic [       HIST-1:0] order_used;
  logic [$bits(op_t)-1:0] order_records  [HIST];
  logic                   take_dec;
  logic                   take_mnt;
  logic                   req_queued;
  op_t                    req_head;
  logic                   req_split;
  logic                   req_joined;
  logic                   replay_valid_q;
  op_t                    replay_q;
  logic                   issue_new;

  nmt_olist_accept #(
      .PARENTS  (PARENTS),
      .POOL_SIZE(POOL_SIZE),
      .BANKS    (BANKS),
      .ENTRIES  (ENTRIES),
      .SLOTS    (SLOTS),
      .LOC_EN   (LOC_EN),
      .LOC_DEPTH(LOC_DEPTH),
      .MNT_SHARE(MNT_SHARE),
      .HELD     (HELD),
      .PARENT_W (PARENT_W),
      .TAG_W    (TAG_W),
      .HEAD_N   (HEAD_N)
  ) u_accept (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done_q),
      .dec_valid      (bus.dec_valid),
      .dec_op         (bus.dec_op),
      .dec_parent     (bus.dec_parent),
      .dec_tag        (bus.dec_tag),
      .dec_entry      (bus.dec_entry),
      .dec_key        (bus.dec_key),
      .dec_bound_valid(bus.dec_bound_valid),
      .dec_bound      (bus.dec_bound),
      .dec_ext_valid  (bus.dec_ext_valid),
      .dec_ext_id     (bus.dec_ext_id),
      .mnt_valid      (bus.mnt_valid),
      .mnt_op         (bus.mnt_op),
      .mnt_parent     (bus.mnt_parent),
      .mnt_tag        (bus.mnt_tag),
      .mnt_entry      (bus.mnt_entry),
      .mnt_key        (bus.mnt_key),
      .take_dec       (take_dec),
      .take_mnt       (take_mnt),
      .order_used     (order_used),
      .order_records  (order_records),
      .issue          (issue_new),
      .queued         (req_queued),
      .queue_head     (req_head),
      .queue_split    (req_split),
      .queue_joined   (req_joined)
  );

  assign bus.dec_ready = take_dec;
  assign bus.mnt_ready = take_mnt;
  assign bus.perf_op   = take_dec || take_mnt;

  // --------------------------------------------------------------------------
  // Held descriptors
  // --------------------------------------------------------------------------
  localparam int unsigned REFS_W = $clog2(STAGES + HIST + 4);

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
      .find_parent (req_head.parent),
      .find_hit    (held_hit),
      .find_index  (held_hit_index),
      .free_valid  (held_free),
      .free_index  (held_free_index),
      .take        (issue_new && !req_joined),
      .take_new    (issue_new && !held_hit),
      .take_index  (take_index),
      .take_parent (req_head.parent),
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
  assign desc_rd_addr = DESC_ADDR_W'(req_head.parent);

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------
  logic issue_wait;

  nmt_olist_issue #(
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
  ) u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .advance       (advance),
      .plan_hazard   (plan_hazard),
      .pipe          (pipe),
      .replay_valid_q(replay_valid_q),
      .replay_q      (replay_q),
      .req_queued    (req_queued),
      .req_head      (req_head),
      .held_hit      (held_hit),
      .held_free     (held_free),
      .take_index    (take_index),
      .squash        (squash),
      .issue_new     (issue_new),
      .issue_op      (issue_op),
      .issue_wait    (issue_wait),
      .order_used    (order_used),
      .order_records (order_records)
  );

  // A request waits while earlier operations are issued again, while its
  // parent has no entry, or while the plan stage drops the front stages.
  assign bus.perf_hazard_stall = rst_n && init_done_q && (squash ||
      ((bus.dec_valid || bus.mnt_valid) && !take_dec && !take_mnt) ||
      issue_wait);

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
    assign loc_land = '0;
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
  // Exact count of a forwarded target, from the operation it comes from
  count_t land_count;
  row_t   edit_target;
  row_t   write_rows  [2];

  always_comb begin
    case (pipe[ST_ROW_LAND].fwd_source)
      FWD_WRITE:  land_count = pipe[ST_WRITE].target_count_new;
      FWD_BUFFER: land_count = pipe[ST_WRITE+1].target_count_new;
      FWD_RAM:    land_count = pipe[ST_WRITE+2].target_count_new;
      default:    land_count = pipe[ST_ROW_LAND].count_target;
    endcase
  end

  op_t  summary_next;
  op_t  encode_next;
  op_t  choose_next;
  op_t  plan_next;
  op_t  compare_next;
  op_t  encode_row_next;
  row_t compare_row;
  row_t compare_push_row;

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
      .clk             (clk),
      .advance         (advance),
      .summary_in      (pipe[ST_SUMMARY]),
      .summary_desc    (desc_q[0]),
      .located_ptr     (loc_q),
      .summary_out     (summary_next),
      .encode_in       (pipe[ST_ENCODE]),
      .encode_out      (encode_next),
      .choose_in       (pipe[ST_CHOOSE]),
      .choose_desc     (desc_q[ST_CHOOSE-ST_SUMMARY]),
      .choose_out      (choose_next),
      .plan_in         (pipe[ST_PLAN]),
      .plan_desc       (desc_q[ST_PLAN-ST_SUMMARY]),
      .plan_out        (plan_next),
      .compare_in      (pipe[ST_ROW_CMP]),
      .compare_count   (land_count),
      .compare_row     (compare_row),
      .compare_push_row(compare_push_row),
      .compare_out     (compare_next),
      .encode_row_in   (pipe[ST_ROW_ENC]),
      .encode_row_out  (encode_row_next)
  );

  // Same-parent hazards
  logic [SLOTS-1:0] dirty_early;
  logic [SLOTS-1:0] grow_early;
  logic             older_early;
  logic             push_early;
  logic             push_any_early;
  logic             loc_risk;
  logic [      1:0] plan_forward;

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
      .grow_early  (grow_early),
      .older_early (older_early),
      .push_early  (push_early),
      .push_any    (push_any_early),
      .land_row    (compare_row),
      .land_count  (land_count),
      .edit_row    (edit_target),
      .write_row   (write_rows[0]),
      .plan_hazard (plan_hazard),
      .plan_forward(plan_forward),
      .loc_risk    (loc_risk)
  );

  op_t  edit_next;
  row_t edit_target_row;
  row_t edit_other_row;
  row_t edit_spill_row;

  always_comb begin
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      next_op[stage] = pipe[stage];
    end
    next_op[ST_DESC_READ].loc_known    = loc_known;
    next_op[ST_DESC_READ].loc_risk     = loc_risk;
    next_op[ST_SUMMARY]                = summary_next;
    next_op[ST_SUMMARY].dirty_early    = dirty_early;
    next_op[ST_SUMMARY].grow_early     = grow_early;
    next_op[ST_SUMMARY].older_early    = older_early;
    next_op[ST_SUMMARY].push_early     = push_early;
    next_op[ST_SUMMARY].push_any_early = push_any_early;
    next_op[ST_ENCODE]                 = encode_next;
    next_op[ST_CHOOSE]                 = choose_next;
    next_op[ST_PLAN]                   = plan_next;
    next_op[ST_PLAN].fwd_source        = plan_forward;
    next_op[ST_ROW_CMP]                = compare_next;
    next_op[ST_EDIT]                   = edit_next;
  end

  // --------------------------------------------------------------------------
  // Sublist rows
  // --------------------------------------------------------------------------
  logic [     BANKS-1:0] bank_wr_en;
  logic [ROW_ADDR_W-1:0] bank_wr_addr    [BANKS];
  row_t                  bank_wr_data    [BANKS];
  row_t                  edit_left;
  row_t                  edit_right;
  logic                  stall_row_write;
  logic                  stall_loc_write;

  nmt_olist_row_path #(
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
  ) u_row_path (
      .clk             (clk),
      .rst_n           (rst_n),
      .advance         (advance),
      .advance_q       (advance_q),
      .read_op         (pipe[ST_ROW_READ]),
      .land_op         (pipe[ST_ROW_LAND]),
      .write_op        (pipe[ST_WRITE]),
      .edited_target   (edit_target_row),
      .edited_other    (edit_other_row),
      .edited_spill    (edit_spill_row),
      .compare_row     (compare_row),
      .compare_push_row(compare_push_row),
      .edit_left       (edit_left),
      .edit_target     (edit_target),
      .edit_right      (edit_right),
      .write_rows      (write_rows),
      .read_stall      (stall_row_read),
      .write_stall     (stall_row_write),
      .bank_wr_en      (bank_wr_en),
      .bank_wr_addr    (bank_wr_addr),
      .bank_wr_data    (bank_wr_data)
  );

  // --------------------------------------------------------------------------
  // Edit
  // --------------------------------------------------------------------------
  nmt_olist_edit_stage #(
      .PARENTS  (PARENTS),
      .POOL_SIZE(POOL_SIZE),
      .BANKS    (BANKS),
      .ENTRIES  (ENTRIES),
      .SLOTS    (SLOTS),
      .LOC_EN   (LOC_EN),
      .LOC_DEPTH(LOC_DEPTH),
      .HELD     (HELD),
      .PARENT_W (PARENT_W),
      .TAG_W    (TAG_W),
      .HEAD_N   (HEAD_N)
  ) u_edit_stage (
      .advance    (advance),
      .edit_in    (encode_row_next),
      .row_left   (edit_left),
      .row_target (edit_target),
      .row_right  (edit_right),
      .alloc_ready(pool_bus.alloc_ready),
      .alloc_ptr  (pool_bus.alloc_ptr),
      .alloc_take (pool_bus.alloc_take),
      .alloc_avoid(pool_bus.alloc_avoid),
      .alloc_stall(stall_alloc),
      .edit_out   (edit_next),
      .target_row (edit_target_row),
      .other_row  (edit_other_row),
      .spill_row  (edit_spill_row)
  );

  // --------------------------------------------------------------------------
  // Location writes and frees
  // --------------------------------------------------------------------------
  nmt_olist_writes #(
      .PARENTS  (PARENTS),
      .POOL_SIZE(POOL_SIZE),
      .BANKS    (BANKS),
      .ENTRIES  (ENTRIES),
      .SLOTS    (SLOTS),
      .LOC_EN   (LOC_EN),
      .LOC_DEPTH(LOC_DEPTH),
      .HELD     (HELD),
      .PARENT_W (PARENT_W),
      .TAG_W    (TAG_W),
      .HEAD_N   (HEAD_N)
  ) u_writes (
      .clk        (clk),
      .rst_n      (rst_n),
      .advance    (advance),
      .write_op   (pipe[ST_WRITE]),
      .read_id    (pipe[ST_DESC_READ].entry.id),
      .loc_wr_en  (loc_wr_en),
      .loc_wr_addr(loc_wr_addr),
      .loc_wr_data(loc_wr_data),
      .loc_known  (loc_known),
      .loc_stall  (stall_loc_write),
      .free_valid (pool_bus.free_valid),
      .free_ptr   (pool_bus.free_ptr)
  );

  assign stall_write = stall_row_write || stall_loc_write;

  // --------------------------------------------------------------------------
  // Descriptor update and response
  // --------------------------------------------------------------------------
  logic               finish_valid;
  logic [TOTAL_W-1:0] total_after;

  nmt_olist_finish #(
      .PARENTS  (PARENTS),
      .POOL_SIZE(POOL_SIZE),
      .BANKS    (BANKS),
      .ENTRIES  (ENTRIES),
      .SLOTS    (SLOTS),
      .LOC_EN   (LOC_EN),
      .LOC_DEPTH(LOC_DEPTH),
      .HELD     (HELD),
      .PARENT_W (PARENT_W),
      .TAG_W    (TAG_W),
      .HEAD_N   (HEAD_N)
  ) u_finish (
      .clk           (clk),
      .rst_n         (rst_n),
      .advance       (advance),
      .write_op      (pipe[ST_WRITE]),
      .write_rows    (write_rows),
      .finish        (pipe[ST_FINISH]),
      .finish_desc   (finish_desc),
      .desc_new      (desc_new),
      .held_done     (held_done),
      .held_update   (held_update),
      .finish_valid  (finish_valid),
      .total_after   (total_after),
      .replay_valid  (replay_valid_q),
      .replay        (replay_q),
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

  // --------------------------------------------------------------------------
  // Performance events
  // --------------------------------------------------------------------------
  assign bus.perf_replay     = (replay_valid_q && advance) || (issue_new && req_split);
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
