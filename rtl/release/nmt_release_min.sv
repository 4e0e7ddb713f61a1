// ============================================================================
// nmt_release_min.sv : earliest of a few entries by all-pairs compare
// ============================================================================
module nmt_release_min
  import nmt_pkg::*;
  import nmt_release_pkg::*;
#(
    parameter int unsigned WIDTH   = 8,
    parameter int unsigned INDEX_W = 3
) (
    input  logic                         valid     [WIDTH],
    input  release_entry_t               entry     [WIDTH],
    output logic                         best_valid,
    output logic           [INDEX_W-1:0] best_index,
    output release_entry_t               best_entry
);

  logic [WIDTH-1:0] wins;

  // Each pair is compared once, and equal entries go to the lower index
  always_comb begin
    for (int unsigned i = 0; i < WIDTH; i++) begin
      wins[i] = valid[i];
      for (int unsigned j = 0; j < WIDTH; j++) begin
        if (j < i) begin
          if (valid[j] && !entry_before(entry[i], entry[j])) begin
            wins[i] = 1'b0;
          end
        end else if (j > i) begin
          if (valid[j] && entry_before(entry[j], entry[i])) begin
            wins[i] = 1'b0;
          end
        end
      end
    end
  end

  // At most one entry wins, so the outputs are a plain AND-OR of the winners
  always_comb begin
    best_valid = 1'b0;
    best_index = '0;
    best_entry = '0;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      if (wins[i]) begin
        best_valid = 1'b1;
        best_index = best_index | INDEX_W'(i);
        best_entry = best_entry | entry[i];
      end
    end
  end

endmodule
