// ============================================================================
// nmt_olist_lane_edit.sv : sublist row edit driven by masks
// ============================================================================
module nmt_olist_lane_edit
  import nmt_pkg::*;
#(
    parameter int unsigned ENTRIES = 64
) (
    // Row as compared
    input olist_entry_t [          ENTRIES-1:0] row,
    input logic         [$clog2(ENTRIES+1)-1:0] count,
    input logic         [          ENTRIES-1:0] filled,

    // Removal of the first hit of each vector, which never name one entry
    input logic               remove_a_valid,
    input logic [ENTRIES-1:0] remove_a_hits,
    input logic               remove_b_valid,
    input logic [ENTRIES-1:0] remove_b_hits,

    // Insert before the first entry of later rank
    input logic                       insert_valid,
    input logic         [ENTRIES-1:0] rank_after,
    input olist_entry_t               entry,

    // Entry taken in front, or behind the last one
    input logic         prepend_valid,
    input olist_entry_t prepend_entry,
    input logic         append_valid,
    input olist_entry_t append_entry,

    // Edited row
    output olist_entry_t [          ENTRIES-1:0] row_out,
    output logic         [$clog2(ENTRIES+1)-1:0] count_out,
    output logic                                 removed_a_valid,
    output olist_entry_t                         removed_a,
    output logic                                 removed_b_valid,
    output olist_entry_t                         removed_b,
    output logic                                 spill_valid,
    output olist_entry_t                         spill
);

  localparam int unsigned CNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned WIDE_W = $clog2(ENTRIES + 2);

  typedef olist_entry_t [ENTRIES:0] wide_row_t;

  // --------------------------------------------------------------------------
  // Removal masks
  // --------------------------------------------------------------------------
  // The second removal and the insert place follow the first removal, so
  // their vectors move down one position at and above it.
  typedef struct packed {
    logic [ENTRIES-1:0] mask;
    logic [ENTRIES-1:0] first;
  } removal_t;

  function automatic removal_t removal_of(input logic [ENTRIES-1:0] hits);
    removal_t result;
    logic     seen;
    seen = 1'b0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      result.first[i] = hits[i] && !seen;
      seen            = seen || hits[i];
      result.mask[i]  = seen;
    end
    return result;
  endfunction

  function automatic logic [ENTRIES:0] shifted(input logic [ENTRIES:0] bits,
                                               input logic [ENTRIES-1:0] mask);
    logic [ENTRIES:0] result;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      result[i] = mask[i] ? bits[i+1] : bits[i];
    end
    result[ENTRIES] = bits[ENTRIES];
    return result;
  endfunction

  function automatic olist_entry_t select_of(input olist_entry_t [ENTRIES:0] source,
                                             input logic [ENTRIES-1:0] first);
    olist_entry_t result;
    result = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      result = result | (first[i] ? source[i] : '0);
    end
    return result;
  endfunction

  function automatic wide_row_t compacted(input wide_row_t source, input logic [ENTRIES-1:0] mask);
    wide_row_t result;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      result[i] = mask[i] ? source[i+1] : source[i];
    end
    result[ENTRIES] = '0;
    return result;
  endfunction

  removal_t              removal_a;
  removal_t              removal_b;
  // The top bit of the moved vector falls off the row.
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [ENTRIES:0] hits_b;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [ENTRIES:0] place_before;
  logic      [ENTRIES:0] place_after_a;
  logic      [ENTRIES:0] insert_mask;
  wide_row_t             row_wide;
  wide_row_t             after_remove_a;
  wide_row_t             after_remove;

  assign row_wide = {olist_entry_t'('0), row};

  assign removal_a = removal_of(remove_a_valid ? (remove_a_hits & filled) : '0);
  assign removed_a_valid = removal_a.mask[ENTRIES-1];
  assign removed_a = select_of(row_wide, removal_a.first);
  assign after_remove_a = compacted(row_wide, removal_a.mask);

  assign hits_b = shifted({1'b0, remove_b_valid ? (remove_b_hits & filled) : '0}, removal_a.mask);
  assign removal_b = removal_of(hits_b[ENTRIES-1:0]);
  assign removed_b_valid = removal_b.mask[ENTRIES-1];
  assign removed_b = select_of(after_remove_a, removal_b.first);
  assign after_remove = compacted(after_remove_a, removal_b.mask);

  // Insert place, moved onto the row after the removals
  assign place_before = {1'b1, rank_after | ~filled};
  assign place_after_a = shifted(place_before, removal_a.mask);
  assign insert_mask = shifted(place_after_a, removal_b.mask);

  // --------------------------------------------------------------------------
  // Insert, then an entry in front or behind
  // --------------------------------------------------------------------------
  wide_row_t              after_insert;
  wide_row_t              after_prepend;
  wide_row_t              after_append;
  logic      [WIDE_W-1:0] count_remove;
  logic      [WIDE_W-1:0] count_insert;
  logic      [WIDE_W-1:0] count_prepend;
  logic      [WIDE_W-1:0] count_append;

  always_comb begin
    for (int unsigned i = 0; i <= ENTRIES; i++) begin
      if (!insert_valid || !insert_mask[i]) begin
        after_insert[i] = after_remove[i];
      end else if (i > 0 && insert_mask[i-1]) begin
        after_insert[i] = after_remove[i-1];
      end else begin
        after_insert[i] = entry;
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i <= ENTRIES; i++) begin
      if (!prepend_valid) begin
        after_prepend[i] = after_insert[i];
      end else if (i == 0) begin
        after_prepend[i] = prepend_entry;
      end else begin
        after_prepend[i] = after_insert[i-1];
      end
    end
  end

  assign count_remove  = WIDE_W'(count) - WIDE_W'(removed_a_valid) - WIDE_W'(removed_b_valid);
  assign count_insert  = count_remove + WIDE_W'(insert_valid);
  assign count_prepend = count_insert + WIDE_W'(prepend_valid);
  assign count_append  = count_prepend + WIDE_W'(append_valid);

  always_comb begin
    for (int unsigned i = 0; i <= ENTRIES; i++) begin
      if (append_valid && count_prepend == WIDE_W'(i)) begin
        after_append[i] = append_entry;
      end else begin
        after_append[i] = after_prepend[i];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tail past a full row
  // --------------------------------------------------------------------------
  assign spill_valid = count_append == WIDE_W'(ENTRIES + 1);
  assign spill       = after_append[ENTRIES];
  assign count_out   = spill_valid ? CNT_W'(ENTRIES) : CNT_W'(count_append);

  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      row_out[i] = after_append[i];
    end
  end

endmodule
