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
    input  logic      [CLASSES-1:0] class_ready,
    input  logic                    dec_valid,
    input  logic                    listing_valid,
    input  class_id_t               listing_class,
    input  logic      [       31:0] listing_lag,
    input  class_id_t               dec_class,
    input  logic      [  AGE_W-1:0] age_limit    [CLASSES],
    output logic      [CLASSES-1:0] alarm
);

  for (genvar c = 0; c < CLASSES; c++) begin : g_class
    logic [AGE_W-1:0] age;
    logic [AGE_W-1:0] age_next;
    logic [AGE_W-1:0] open_run;
    logic [AGE_W-1:0] open_now;
    logic [AGE_W-1:0] lag;
    logic [AGE_W-1:0] preload;
    logic             waiting;
    logic             late_listing;
    logic             preloaded;

    // A cycle counts when the class may take part and gets no decision.
    assign waiting      = class_ready[c] && !(dec_valid && (dec_class == CLASS_ID_W'(c)));
    assign age_next     = (age == '1) ? age : age + AGE_W'(1);

    // Open cycles in a row, up to and including this one
    assign open_now     = !class_open[c] ? '0 : (open_run == '1) ? open_run : open_run + AGE_W'(1);

    // The sequencer may list the class's first tenant some cycles after its
    // logical listing cycle, in which no decision can be issued. The count
    // then starts from the open cycles since that listing cycle.
    assign late_listing = listing_valid && (listing_class == CLASS_ID_W'(c));
    assign lag          = AGE_W'(listing_lag);
    assign preload      = (lag < open_now) ? lag : open_now;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        age       <= '0;
        open_run  <= '0;
        preloaded <= 1'b0;
      end else begin
        open_run <= open_now;
        if (waiting) begin
          age <= age_next;
        end else if (late_listing) begin
          age <= preload;
        end else begin
          age <= '0;
        end
        preloaded <= !waiting && late_listing;
      end
    end

    // The alarm pulses once per wait, in the cycle the count reaches the
    // limit, or in the first counted cycle when a late listing starts the
    // count beyond it.
    assign alarm[c] = waiting && (age_limit[c] != '0) && (age < age_limit[c] || preloaded) &&
        (age_next >= age_limit[c]);
  end

endmodule
