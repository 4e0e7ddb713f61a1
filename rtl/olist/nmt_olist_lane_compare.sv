// ============================================================================
// nmt_olist_lane_compare.sv : row compare vectors of one lane
// ============================================================================
module nmt_olist_lane_compare
  import nmt_pkg::*;
#(
    parameter int unsigned ENTRIES = 64
) (
    // Lane row with its exact count
    input olist_entry_t [          ENTRIES-1:0] row,
    input logic         [$clog2(ENTRIES+1)-1:0] count,

    // Operation
    input key_t      rank,
    input key_t      key,
    input entry_id_t ext_id,
    input key_t      bound_rank,

    // Compare vectors, low for positions at and above the count
    output logic [ENTRIES-1:0] filled,
    output logic [ENTRIES-1:0] rank_after,
    output logic [ENTRIES-1:0] eligible,
    output logic [ENTRIES-1:0] id_match,
    output logic [ENTRIES-1:0] bound_before
);

  localparam int unsigned CNT_W = $clog2(ENTRIES + 1);

  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      filled[i]       = CNT_W'(i) < count;
      rank_after[i]   = filled[i] && !key_le(row[i].rank, rank);
      eligible[i]     = filled[i] && key_le(row[i].key, key);
      id_match[i]     = filled[i] && row[i].id == ext_id;
      bound_before[i] = filled[i] && key_lt(bound_rank, row[i].rank);
    end
  end

endmodule
