// ============================================================================
// nmt_ctl_age_limits.sv : class age limit visibility delay
// ============================================================================
module nmt_ctl_age_limits
  import nmt_pkg::*;
#(
    parameter int unsigned AGE_W = 32
) (
    input logic clk,
    input logic rst_n,

    // Limits as written, and as the alarm sees them
    input  logic [AGE_W-1:0] limit_written[CLASSES],
    output logic [AGE_W-1:0] limit_seen   [CLASSES],

    // Limits that changed in this cycle
    output logic [CLASSES-1:0] limit_change
);

  // A write that takes effect in cycle c is seen from c + N_VIS. The register
  // file commits one write per cycle, so at most one limit changes in a
  // cycle, and only that change runs through the delay line.
  localparam int unsigned STAGES = N_VIS - 1;

  typedef struct packed {
    logic             valid;
    class_id_t        index;
    logic [AGE_W-1:0] value;
  } limit_write_t;

  // --------------------------------------------------------------------------
  // Changes
  // --------------------------------------------------------------------------
  logic         [AGE_W-1:0] limit_last  [CLASSES];
  limit_write_t             limit_write;
  limit_write_t             limit_line  [ STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CLASSES; c++) begin
        limit_last[c] <= '0;
      end
    end else begin
      limit_last <= limit_written;
    end
  end

  for (genvar c = 0; c < CLASSES; c++) begin : g_change
    assign limit_change[c] = limit_written[c] != limit_last[c];
  end

  always_comb begin
    limit_write = '0;
    for (int c = 0; c < CLASSES; c++) begin
      if (limit_change[c]) begin
        limit_write = '{1'b1, class_id_t'(c), limit_written[c]};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Delay line and visible copy
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        limit_line[stage] <= '0;
      end
    end else begin
      limit_line[0] <= limit_write;
      for (int stage = 1; stage < STAGES; stage++) begin
        limit_line[stage] <= limit_line[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CLASSES; c++) begin
        limit_seen[c] <= '0;
      end
    end else if (limit_line[STAGES-1].valid) begin
      limit_seen[limit_line[STAGES-1].index] <= limit_line[STAGES-1].value;
    end
  end

endmodule
