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
    input  logic      [CLASSES-1:0] class_open,
    input  logic      [CLASSES-1:0] class_listed,
    input  logic                    dec_valid,
    input  class_id_t               dec_class,
    input  logic                    listing_valid,
    input  class_id_t               listing_class,
    input  logic      [       31:0] listing_lag,
    input  logic      [CLASSES-1:0] leave_pending,
    input  logic      [  AGE_W-1:0] age_limit    [CLASSES],
    output logic      [CLASSES-1:0] alarm
);

  for (genvar c = 0; c < CLASSES; c++) begin : g_class
    logic [AGE_W-1:0] age;
    logic [AGE_W-1:0] age_next;
    logic [AGE_W-1:0] age_now;
    logic [AGE_W-1:0] open_run;
    logic [AGE_W-1:0] open_now;
    logic [AGE_W-1:0] lag;
    logic [AGE_W-1:0] preload;
    logic             waiting;
    logic             late_listing;
    logic             raised;
    logic             reached;

    // A cycle counts when the class may take part and gets no decision.
    assign waiting = class_open[c] && class_listed[c] &&
        !(dec_valid && (dec_class == CLASS_ID_W'(c)));
    assign age_next = (age == '1) ? age : age + AGE_W'(1);

    // Open cycles in a row, up to and including this one
    assign open_now = !class_open[c] ? '0 : (open_run == '1) ? open_run : open_run + AGE_W'(1);

    // The sequencer lists a class's first tenant some cycles after its
    // logical listing cycle, and issues no decision in between. The count
    // then starts from the open cycles since that listing cycle.
    assign late_listing = listing_valid && (listing_class == CLASS_ID_W'(c));
    assign lag = AGE_W'(listing_lag);
    assign preload = (lag < open_now) ? lag : open_now;

    // Count including this cycle
    always_comb begin
      if (waiting) begin
        age_now = age_next;
      end else if (late_listing) begin
        age_now = preload;
      end else begin
        age_now = '0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        age      <= '0;
        open_run <= '0;
      end else begin
        open_run <= open_now;
        age      <= age_now;
      end
    end

    // The alarm pulses once per wait, in the first cycle in which the count
    // is at the limit or past it. While a command that may take the class's
    // last tenant out is in the scheduler's hands, the count may still hold
    // cycles that the command ends, so the pulse waits for the command.
    assign reached  = (age_limit[c] != '0) && (age_now >= age_limit[c]);
    assign alarm[c] = reached && !raised && !leave_pending[c];

    always_ff @(posedge clk) begin
      if (!rst_n || (age_now == '0)) begin
        raised <= 1'b0;
      end else if (alarm[c]) begin
        raised <= 1'b1;
      end
    end
  end

endmodule
