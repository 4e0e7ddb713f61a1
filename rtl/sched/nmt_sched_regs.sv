// ============================================================================
// nmt_sched_regs.sv : class sigma at its visibility cycle
// ============================================================================
module nmt_sched_regs
  import nmt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  sigma_t class_sigma     [CLASSES],
    output sigma_t class_sigma_seen[CLASSES]
);

  // Register reset value of CLASS_SIGMA, 1.0 in UQ8.24
  localparam sigma_t SIGMA_RESET = sigma_t'(1) << SIGMA_FRAC_W;

  typedef struct packed {
    logic      valid;
    class_id_t index;
    sigma_t    value;
  } change_t;

  // --------------------------------------------------------------------------
  // Change detection
  // --------------------------------------------------------------------------
  // A register write changes at most one class sigma per cycle, so only the
  // change travels down the visibility line.
  sigma_t  written_q[CLASSES];
  change_t change;

  always_comb begin
    change = '0;
    for (int unsigned index = 0; index < CLASSES; index++) begin
      if (class_sigma[index] != written_q[index]) begin
        change.valid = 1'b1;
        change.index = class_id_t'(index);
        change.value = class_sigma[index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned index = 0; index < CLASSES; index++) begin
        written_q[index] <= SIGMA_RESET;
      end
    end else begin
      written_q <= class_sigma;
    end
  end

  // --------------------------------------------------------------------------
  // Visibility line
  // --------------------------------------------------------------------------
  // A write that takes effect in cycle c is detected in c, and the line and
  // the seen register together delay it to c + N_VIS.
  localparam int unsigned LINE_STAGES = N_VIS - 1;

  change_t line_q[LINE_STAGES];
  sigma_t  seen_q[    CLASSES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < LINE_STAGES; stage++) begin
        line_q[stage] <= '0;
      end
      for (int unsigned index = 0; index < CLASSES; index++) begin
        seen_q[index] <= SIGMA_RESET;
      end
    end else begin
      line_q[0] <= change;
      for (int unsigned stage = 1; stage < LINE_STAGES; stage++) begin
        line_q[stage] <= line_q[stage-1];
      end
      if (line_q[LINE_STAGES-1].valid) begin
        seen_q[line_q[LINE_STAGES-1].index] <= line_q[LINE_STAGES-1].value;
      end
    end
  end

  assign class_sigma_seen = seen_q;

endmodule
