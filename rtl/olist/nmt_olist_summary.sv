// ============================================================================
// nmt_olist_summary.sv : summary compares and slot encodes
// ============================================================================
module nmt_olist_summary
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
    in_loc,
    held_rows,
    out_valid,
    out_ready,
    out_req,
    out_sum
);

  // Ports are declared here because their types come from the shared record
  // definitions, which depend on the parameters.
  `include "nmt_olist_types.svh"

  input logic clk;
  input logic rst_n;

  // Stage H
  input logic in_valid;
  output logic in_ready;
  input request_t in_req;
  input ptr_t in_loc;
  input desc_t held_rows[HELD];

  // Stage E to P
  output logic out_valid;
  input logic out_ready;
  output request_t out_req;
  output summary_t out_sum;

  // --------------------------------------------------------------------------
  // Stage D: compares on every slot
  // --------------------------------------------------------------------------
  logic                    d_valid_q;
  request_t                d_req_q;
  ptr_t                    d_loc_q;
  logic                    d_ready;
  logic                    e_ready;
  // The list count is not needed for the summaries.
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t                   d_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [SLOTS-1:0] slot_valid;
  logic        [SLOTS-1:0] rank_le;
  logic        [SLOTS-1:0] eligible;
  logic        [SLOTS-1:0] located;
  logic        [SLOTS-1:0] repair_pair;
  logic                    min_valid;
  slot_index_t             min_first;
  logic                    min_second_valid;
  slot_index_t             min_second;

  assign d_ready  = !d_valid_q || e_ready;
  assign in_ready = d_ready;
  assign d_desc   = held_rows[d_req_q.held];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
    end else if (d_ready) begin
      d_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (d_ready && in_valid) begin
      d_req_q <= in_req;
      d_loc_q <= in_loc;
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      slot_valid[slot] = USED_W'(slot) < d_desc.used;
      rank_le[slot]    = slot_valid[slot] && key_le(d_desc.slot[slot].min_rank, d_req_q.entry.rank);
      eligible[slot]   = slot_valid[slot] && key_le(d_desc.slot[slot].min_key, d_req_q.key);
      located[slot]    = slot_valid[slot] && d_req_q.loc_known && d_desc.slot[slot].ptr == d_loc_q;
      // An overlapped operation may extract an id that the one ahead has
      // just pushed, before its location write. Its parent has one sublist.
      if (d_req_q.overlap) begin
        located[slot] = slot == 0 && slot_valid[slot];
      end
    end
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (slot + 1 < SLOTS) begin
        repair_pair[slot] = slot_valid[slot+1] && d_desc.slot[slot].count != FULL &&
            d_desc.slot[slot+1].count != FULL;
      end else begin
        repair_pair[slot] = 1'b0;
      end
    end
  end

  // Two smallest minimum keys, ties to the earlier slot
  always_comb begin
    min_valid        = 1'b0;
    min_first        = '0;
    min_second_valid = 1'b0;
    min_second       = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (slot_valid[slot] && (!min_valid || key_lt(
              d_desc.slot[slot].min_key, d_desc.slot[min_first].min_key
          ))) begin
        min_valid = 1'b1;
        min_first = SLOT_W'(slot);
      end
    end
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (slot_valid[slot] && SLOT_W'(slot) != min_first && (!min_second_valid || key_lt(
              d_desc.slot[slot].min_key, d_desc.slot[min_second].min_key
          ))) begin
        min_second_valid = 1'b1;
        min_second       = SLOT_W'(slot);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage E: encodes
  // --------------------------------------------------------------------------
  logic                    e_valid_q;
  request_t                e_req_q;
  logic        [SLOTS-1:0] e_rank_le_q;
  logic        [SLOTS-1:0] e_eligible_q;
  logic        [SLOTS-1:0] e_located_q;
  logic        [SLOTS-1:0] e_repair_q;
  logic                    e_min_valid_q;
  slot_index_t             e_min_first_q;
  logic                    e_min_second_valid_q;
  slot_index_t             e_min_second_q;
  summary_t                e_sum;

  assign e_ready   = !e_valid_q || out_ready;
  assign out_valid = e_valid_q;
  assign out_req   = e_req_q;
  assign out_sum   = e_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e_valid_q <= 1'b0;
    end else if (e_ready) begin
      e_valid_q <= d_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (e_ready && d_valid_q) begin
      e_req_q              <= d_req_q;
      e_rank_le_q          <= rank_le;
      e_eligible_q         <= eligible;
      e_located_q          <= located;
      e_repair_q           <= repair_pair;
      e_min_valid_q        <= min_valid;
      e_min_first_q        <= min_first;
      e_min_second_valid_q <= min_second_valid;
      e_min_second_q       <= min_second;
    end
  end

  always_comb begin
    logic seen_eligible;
    e_sum                  = '0;
    e_sum.min_valid        = e_min_valid_q;
    e_sum.min_first        = e_min_first_q;
    e_sum.min_second_valid = e_min_second_valid_q;
    e_sum.min_second       = e_min_second_q;
    seen_eligible          = 1'b0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (e_rank_le_q[slot]) begin
        e_sum.push_slot = SLOT_W'(slot);
      end
      if (e_eligible_q[slot]) begin
        if (!seen_eligible) begin
          e_sum.any_eligible   = 1'b1;
          e_sum.eligible_first = SLOT_W'(slot);
        end else if (!e_sum.second_valid) begin
          e_sum.second_valid    = 1'b1;
          e_sum.eligible_second = SLOT_W'(slot);
        end
        seen_eligible = 1'b1;
      end
    end
    for (int unsigned slot = SLOTS; slot > 0; slot--) begin
      if (e_located_q[slot-1]) begin
        e_sum.located_valid = 1'b1;
        e_sum.located       = SLOT_W'(slot - 1);
      end
      if (e_repair_q[slot-1]) begin
        e_sum.repair_valid = 1'b1;
        e_sum.repair       = SLOT_W'(slot - 1);
      end
    end
  end

endmodule
