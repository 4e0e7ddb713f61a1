// ============================================================================
// nmt_ctl_alarm.sv : per-class starvation age counters
// ============================================================================
module nmt_ctl_alarm
  import nmt_pkg::*;
#(
    parameter int unsigned AGE_W = 32
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic      [CLASSES-1:0] class_ready,
    input  logic                    dec_valid,
    input  class_id_t               dec_class,
    input  logic      [  AGE_W-1:0] age_limit  [CLASSES],
    output logic      [CLASSES-1:0] alarm
);

  for (genvar c = 0; c < CLASSES; c++) begin : g_class
    logic [AGE_W-1:0] age;
    logic [AGE_W-1:0] age_next;
    logic             waiting;

    // A cycle counts when the class may take part and gets no decision.
    assign waiting  = class_ready[c] && !(dec_valid && (dec_class == CLASS_ID_W'(c)));
    assign age_next = (age == '1) ? age : age + AGE_W'(1);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        age <= '0;
      end else if (waiting) begin
        age <= age_next;
      end else begin
        age <= '0;
      end
    end

    // The alarm pulses once, in the cycle the count reaches the limit.
    assign alarm[c] = waiting && (age_limit[c] != '0) && (age < age_limit[c]) &&
        (age_next >= age_limit[c]);
  end

endmodule
