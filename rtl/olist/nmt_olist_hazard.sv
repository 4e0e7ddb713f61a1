// ============================================================================
// nmt_olist_hazard.sv : dirty sublists and same-parent hazard checks
// ============================================================================
module nmt_olist_hazard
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
    // The tag width shares its name with the package's tag width.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned TAG_W     = 8,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned HEAD_N    = 1
) (
    pipe,
    replay_valid,
    replay,
    summary_desc,
    plan_desc,
    dirty_early,
    grow_early,
    older_early,
    push_early,
    push_any,
    land_row,
    land_count,
    edit_row,
    write_row,
    plan_hazard,
    plan_forward,
    loc_risk
);

  // Ports are declared here because their types come from the shared record
  // definitions, which depend on the parameters.
  `include "nmt_olist_types.svh"

  // Each check reads only its own fields of the records and descriptors.
  /* verilator lint_off UNUSEDSIGNAL */
  input op_t pipe[STAGES];
  input logic replay_valid;
  input op_t replay;
  input desc_t summary_desc;
  input desc_t plan_desc;
  output logic [SLOTS-1:0] dirty_early;
  output logic [SLOTS-1:0] grow_early;
  output logic older_early;
  output logic push_early;
  output logic push_any;
  input row_t land_row;
  input count_t land_count;
  input row_t edit_row;
  input row_t write_row;
  output logic plan_hazard;
  output logic [1:0] plan_forward;
  output logic loc_risk;

  // A parent near its limit takes no new operation while others are in
  // flight, because each of them may still add one entry.
  localparam int unsigned FULL_MARGIN = STAGES + 4;
  localparam int unsigned MARKS = 5;
  localparam int unsigned MARK_TARGET = 0;

  // Operations that may change a sublist between the summary and the plan
  // of a later operation, each by at most one entry
  localparam int unsigned FORWARD_MARGIN = STAGES - ST_SUMMARY;

  // --------------------------------------------------------------------------
  // Sublists an operation may change
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [MARKS-1:0] valid;
    ptr_t [MARKS-1:0] ptr;
  } marks_t;

  function automatic marks_t marks_of(input op_t op);
    marks_t marks;
    marks.valid = {
      op.mark_push_right,
      op.mark_push,
      op.borrow_right || op.split_right,
      op.borrow_left,
      op.read_target
    };
    marks.ptr = {op.ptr_push_right, op.ptr_push, op.ptr_right, op.ptr_left, op.ptr_target};
    return marks;
  endfunction

  // Marks of the sublists that an operation may add an entry to
  function automatic marks_t grow_marks_of(input op_t op);
    marks_t marks;
    marks = marks_of(op);
    if (op.kind != KIND_PUSH && op.kind != KIND_INSERT) begin
      marks.valid[MARK_TARGET] = 1'b0;
    end
    return marks;
  endfunction

  function automatic logic marked(input marks_t marks, input ptr_t ptr);
    logic hit;
    hit = 1'b0;
    for (int unsigned mark = 0; mark < MARKS; mark++) begin
      if (marks.valid[mark] && marks.ptr[mark] == ptr) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // A removal only raises the minimum key of a sublist, and entries move
  // only between neighbours, so a dirty sublist can gain an entry under a
  // key only from an entry pushed under that key.
  function automatic logic pushes(input op_t op);
    return op.kind == KIND_PUSH || op.kind == KIND_PUSH_DEQ || op.kind == KIND_INSERT;
  endfunction

  function automatic logic pushes_under(input op_t op, input key_t key);
    return pushes(op) && key_le(op.entry.key, key);
  endfunction

  // Older operations: every stage from row read on, the waiting second
  // pass, and a second pass that has not yet passed the plan stage.
  localparam int unsigned SOURCES = STAGES + 1;

  logic   [SOURCES-1:0] early_source;
  logic   [SOURCES-1:0] plan_source;
  marks_t               source_marks   [SOURCES];
  logic   [SOURCES-1:0] source_barrier;

  always_comb begin
    op_t summary_op;
    op_t plan_op;
    summary_op = pipe[ST_SUMMARY];
    plan_op    = pipe[ST_PLAN];
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      source_marks[stage] = marks_of(pipe[stage]);
      source_barrier[stage] = pipe[stage].barrier;
      early_source[stage] = stage > ST_PLAN && pipe[stage].valid;
      plan_source[stage]    = pipe[stage].valid &&
          (stage > ST_PLAN || (stage < ST_PLAN && pipe[stage].kind == KIND_INSERT));
      early_source[stage] = early_source[stage] && pipe[stage].held == summary_op.held;
      plan_source[stage] = plan_source[stage] && pipe[stage].held == plan_op.held;
    end
    source_marks[STAGES]   = marks_of(replay);
    source_barrier[STAGES] = replay.barrier;
    early_source[STAGES]   = 1'b0;
    plan_source[STAGES]    = replay_valid && replay.held == plan_op.held;
  end

  // --------------------------------------------------------------------------
  // Marks against the slots of both descriptors
  // --------------------------------------------------------------------------
  logic [SLOTS-1:0] early_hit[SOURCES];
  logic [SLOTS-1:0] plan_hit [SOURCES];

  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      assign early_hit[source][slot] = early_source[source] && marked(
          source_marks[source], summary_desc.slot[slot].ptr
      );
      assign plan_hit[source][slot] = plan_source[source] && marked(
          source_marks[source], plan_desc.slot[slot].ptr
      );
    end
  end

  // --------------------------------------------------------------------------
  // Dirty sublists seen by the summary stage
  // --------------------------------------------------------------------------
  always_comb begin
    older_early = early_source != '0;
    push_early  = 1'b0;
    push_any    = 1'b0;
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      if (early_source[stage] && pushes_under(pipe[stage], pipe[ST_SUMMARY].key)) begin
        push_early = 1'b1;
      end
      if (early_source[stage] && pushes(pipe[stage])) begin
        push_any = 1'b1;
      end
    end
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      dirty_early[slot] = 1'b0;
      for (int unsigned source = 0; source < SOURCES; source++) begin
        if (early_hit[source][slot]) begin
          dirty_early[slot] = 1'b1;
        end
      end
      if (USED_W'(slot) >= summary_desc.used) begin
        dirty_early[slot] = 1'b0;
      end
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      grow_early[slot] = 1'b0;
      for (int unsigned stage = 0; stage < STAGES; stage++) begin
        if (early_source[stage] && marked(
                grow_marks_of(pipe[stage]), summary_desc.slot[slot].ptr
            )) begin
          grow_early[slot] = 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Plan stage check, one candidate lane
  // --------------------------------------------------------------------------
  logic [SLOTS-1:0] dirty;
  logic             older;
  logic             barrier;
  logic             push_risk;

  always_comb begin
    op_t plan_op;
    plan_op   = pipe[ST_PLAN];
    older     = plan_op.older_early || plan_source != '0;
    barrier   = (plan_source & source_barrier) != '0;
    // The early check used the request key, which a clamp only moves later.
    push_risk = plan_op.push_early || (plan_op.push_any_early && plan_op.key_eff != plan_op.key);
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      if (plan_source[stage] && pushes_under(pipe[stage], plan_op.key_eff)) begin
        push_risk = 1'b1;
      end
    end
    if (plan_source[STAGES] && pushes_under(replay, plan_op.key_eff)) begin
      push_risk = 1'b1;
    end
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      dirty[slot] = plan_op.dirty_early[slot];
      for (int unsigned source = 0; source < SOURCES; source++) begin
        if (plan_hit[source][slot]) begin
          dirty[slot] = 1'b1;
        end
      end
      if (USED_W'(slot) >= plan_desc.used) begin
        dirty[slot] = 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Forwarded target row
  // --------------------------------------------------------------------------
  // An operation whose own sublist is dirty only through the targets of
  // older operations compares the newest of them's row. That operation
  // removes at most one entry, so for a decision its row must hold two
  // entries eligible under the key before its edit, or one after it. The
  // count stays clear of the full, empty and head cases for every operation
  // that can land in between, so the plan made from the stale count holds.
  function automatic logic [1:0] eligible_hits(input row_t row, input count_t count,
                                               input key_t key);
    logic [ENTRIES-1:0] hit;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      hit[entry] = CNT_W'(entry) < count && key_le(row[entry].key, key);
    end
    return {(hit & (hit - ENTRIES'(1))) != '0, hit != '0};
  endfunction

  logic [SLOTS-1:0] dirty_lane;
  logic             forward;

  always_comb begin
    op_t               op;
    slot_index_t       target;
    ptr_t              target_ptr;
    count_t            stale;
    logic              kind_ok;
    logic              other_hit;
    logic              found;
    int unsigned       newest;
    logic              in_band;
    logic              removal;
    logic              grows;
    logic              borrows;
    logic              left_dirty;
    logic              still_eligible;
    logic        [1:0] land_hits;
    logic        [1:0] edit_hits;
    logic        [1:0] write_hits;
    op = pipe[ST_PLAN];

    // Sublist of the operation. A push goes in front of a sublist whose
    // first entries may have left, so the sublist before it must be clean.
    case (op.kind)
      KIND_DEQ, KIND_PUSH_DEQ: begin
        target  = op.eligible_slot;
        kind_ok = op.any_eligible;
      end
      KIND_DEQ_HEAD: begin
        target  = '0;
        kind_ok = 1'b1;
      end
      KIND_PUSH: begin
        target  = op.slot;
        kind_ok = 1'b1;
      end
      default: begin
        target  = '0;
        kind_ok = 1'b0;
      end
    endcase
    target_ptr = plan_desc.slot[target].ptr;
    stale      = plan_desc.slot[target].count;
    left_dirty = target != '0 && dirty[target-SLOT_W'(1)];
    other_hit  = 1'b0;
    found      = 1'b0;
    newest     = 0;
    grows      = op.grow_early[target];

    // Marks of operations past the plan stage, newest first
    for (int unsigned source = 0; source < SOURCES; source++) begin
      if (plan_source[source]) begin
        for (int unsigned mark = 0; mark < MARKS; mark++) begin
          if (source_marks[source].valid[mark] && source_marks[source].ptr[mark] == target_ptr) begin
            if (mark != MARK_TARGET || source <= ST_PLAN || source >= STAGES ||
                pipe[source].kind == KIND_INSERT) begin
              other_hit = 1'b1;
            end else begin
              if (!found) begin
                found  = 1'b1;
                newest = source;
              end
              if (pipe[source].kind == KIND_PUSH) begin
                grows = 1'b1;
              end
            end
          end
        end
      end
    end

    // A sublist that only loses entries cannot become full, so a removal
    // may forward from a full one when its plan borrows nothing.
    removal = op.kind == KIND_DEQ || op.kind == KIND_PUSH_DEQ || op.kind == KIND_DEQ_HEAD;
    borrows = stale == FULL && ((target != '0 && plan_desc.slot[target-SLOT_W'(1)].count != FULL) ||
        (USED_W'(target) + USED_W'(1) < plan_desc.used &&
         plan_desc.slot[target+SLOT_W'(1)].count != FULL));
    in_band = 32'(stale) >= FORWARD_MARGIN + HEAD_N + 2 &&
        (32'(stale) + FORWARD_MARGIN < ENTRIES || (removal && !grows && !borrows));
    land_hits = eligible_hits(land_row, land_count, op.key);
    edit_hits = eligible_hits(edit_row, pipe[ST_EDIT].count_target, op.key);
    write_hits = eligible_hits(write_row, pipe[ST_WRITE].target_count_new, op.key);
    case (newest)
      ST_ROW_LAND: still_eligible = land_hits[1];
      ST_EDIT:     still_eligible = edit_hits[1];
      ST_WRITE:    still_eligible = write_hits[0];
      default:     still_eligible = 1'b0;
    endcase
    if (op.kind == KIND_DEQ_HEAD || op.kind == KIND_PUSH) begin
      still_eligible = newest == ST_ROW_LAND || newest == ST_EDIT || newest == ST_WRITE;
    end
    if (op.kind == KIND_PUSH && left_dirty) begin
      still_eligible = 1'b0;
    end

    forward = op.valid && op.status == OLS_OK && kind_ok && dirty[target] && found &&
        !other_hit && in_band && still_eligible;

    plan_forward = FWD_NONE;
    if (forward) begin
      case (newest)
        ST_ROW_LAND: plan_forward = FWD_WRITE;
        ST_EDIT:     plan_forward = FWD_BUFFER;
        default:     plan_forward = FWD_RAM;
      endcase
    end

    dirty_lane = dirty;
    if (forward) begin
      dirty_lane[target] = 1'b0;
    end
  end

  function automatic logic slot_dirty(input logic [SLOTS-1:0] mask, input int slot);
    return slot >= 0 && slot < int'(SLOTS) && mask[slot];
  endfunction

  // The sublist and the neighbours a removal may borrow from
  function automatic logic target_dirty(input logic [SLOTS-1:0] mask, input desc_t desc,
                                        input int slot);
    logic full;
    full = desc.slot[slot].count == FULL;
    return slot_dirty(
        mask, slot
    ) || (full && (slot_dirty(
        mask, slot - 1
    ) || slot_dirty(
        mask, slot + 1
    )));
  endfunction

  // The sublist a push lands in and the one after it, whose first rank
  // bounds the place and which takes a spilled tail
  function automatic logic push_dirty(input logic [SLOTS-1:0] mask, input int slot);
    return slot_dirty(mask, slot) || slot_dirty(mask, slot + 1);
  endfunction

  // Every sublist up to the first eligible one in chain order
  function automatic logic before_dirty(input logic [SLOTS-1:0] mask, input int slot);
    logic hit;
    hit = 1'b0;
    for (int index = 0; index < int'(SLOTS); index++) begin
      if (index <= slot && mask[index]) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  always_comb begin
    op_t  op;
    logic hazard;
    logic head_zone;
    logic head_push;
    op        = pipe[ST_PLAN];
    hazard    = 1'b0;
    head_zone = 1'b0;
    head_push = 1'b0;

    if (older && (plan_desc.used == '0 || 32'(plan_desc.total) + FULL_MARGIN >= LIST_MAX)) begin
      hazard = 1'b1;
    end
    if (barrier) begin
      hazard = 1'b1;
    end

    // A decision with no eligible sublist depends on every minimum. Dirty
    // sublists keep their stale minimum as a lower bound unless an older
    // operation pushes under the clamped key, so only the sublist holding
    // the smallest stale minimum must be clean.
    if ((op.kind == KIND_DEQ || op.kind == KIND_PUSH_DEQ || op.bound_win) &&
        !op.any_eligible && dirty != '0 &&
        (push_risk || slot_dirty(
            dirty, int'(op.clamp_slot)
        ))) begin
      hazard = 1'b1;
    end

    if (op.status == OLS_OK) begin
      case (op.kind)
        KIND_PUSH: begin
          hazard    = hazard || push_dirty(dirty_lane, int'(op.slot));
          head_zone = op.slot <= SLOT_W'(1);
        end
        KIND_DEQ, KIND_PUSH_DEQ: begin
          // Sublists before the first eligible one stay ineligible unless
          // an older operation pushes under the key.
          if (op.any_eligible) begin
            hazard = hazard || (push_risk && before_dirty(dirty_lane, int'(op.eligible_slot))) ||
                target_dirty(dirty_lane, plan_desc, int'(op.eligible_slot));
          end else if (op.has_winner) begin
            hazard = hazard || target_dirty(dirty, plan_desc, int'(op.slot));
          end
          head_zone = op.slot <= SLOT_W'(1);
          if (op.kind == KIND_PUSH_DEQ) begin
            hazard    = hazard || push_dirty(dirty, int'(op.push_slot));
            head_push = op.push_slot <= SLOT_W'(1);
          end
        end
        KIND_EXTRACT: begin
          hazard    = hazard || target_dirty(dirty, plan_desc, int'(op.slot));
          head_zone = op.slot <= SLOT_W'(1);
        end
        KIND_DEQ_HEAD: begin
          hazard    = hazard || target_dirty(dirty_lane, plan_desc, 0);
          head_zone = 1'b1;
        end
        default: ;
      endcase
    end
    if (op.kind == KIND_EXTRACT && op.loc_risk) begin
      hazard = 1'b1;
    end

    // Head reports read the first sublists of the chain. The first sublist
    // gives the head alone while it keeps more than HEAD_N + 1 entries, and
    // a change to the second one needs only the first one clean.
    if (head_push && (slot_dirty(dirty, 0) || slot_dirty(dirty, 1) || slot_dirty(dirty, 2))) begin
      hazard = 1'b1;
    end
    if (head_zone) begin
      if (op.slot != '0) begin
        hazard = hazard || slot_dirty(dirty_lane, 0);
      end else if (32'(plan_desc.slot[0].count) <= HEAD_N + 1) begin
        hazard = hazard || slot_dirty(dirty_lane, 0) || slot_dirty(dirty_lane, 1) ||
            slot_dirty(dirty_lane, 2);
      end
    end

    // A second pass is the oldest operation on its parent.
    plan_hazard = op.valid && op.kind != KIND_INSERT && hazard;
  end

  // --------------------------------------------------------------------------
  // Location read against older moves
  // --------------------------------------------------------------------------
  // An older operation on the parent may still move an id, or place it in a
  // sublist that the descriptor seen by the summary stage does not hold yet.
  always_comb begin
    loc_risk = replay_valid && replay.held == pipe[ST_DESC_READ].held;
    for (int unsigned stage = ST_DESC_READ + 1; stage < STAGES; stage++) begin
      if (pipe[stage].valid && pipe[stage].held == pipe[ST_DESC_READ].held) begin
        loc_risk = 1'b1;
      end
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
