// ============================================================================
// nmt_ctl_alarm_tb.sv : starvation alarm against the specification count
// ============================================================================
module nmt_ctl_alarm_tb;
  import nmt_pkg::*;

  localparam int unsigned AGE_W = 32;
  localparam int unsigned MAX_LAG = 90;
  localparam int unsigned MAX_HOLD = 60;
  localparam int unsigned LIMIT_MAX = 120;
  localparam int unsigned SEGMENT = 5000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  logic      [CLASSES-1:0] class_open;
  logic      [CLASSES-1:0] class_listed;
  logic                    dec_valid;
  class_id_t               dec_class;
  logic                    listing_valid;
  class_id_t               listing_class;
  logic      [       31:0] listing_lag;
  logic      [CLASSES-1:0] leave_pending;
  logic      [  AGE_W-1:0] age_limit     [CLASSES];
  logic      [CLASSES-1:0] alarm;

  nmt_ctl_alarm #(
      .AGE_W(AGE_W)
  ) u_alarm (
      .clk          (clk),
      .rst_n        (rst_n),
      .class_open   (class_open),
      .class_listed (class_listed),
      .dec_valid    (dec_valid),
      .dec_class    (dec_class),
      .listing_valid(listing_valid),
      .listing_class(listing_class),
      .listing_lag  (listing_lag),
      .leave_pending(leave_pending),
      .age_limit    (age_limit),
      .alarm        (alarm)
  );

  // --------------------------------------------------------------------------
  // Scheduler as the alarm sees it
  // --------------------------------------------------------------------------
  // The specification state of each class is its count of listed tenants.
  // The scheduler learns a class's first listing some cycles after its
  // listing cycle and a command's removal of a tenant some cycles after E,
  // and issues no decision of any class in between.
  int unsigned spec_count    [CLASSES];
  logic        seen_listed   [CLASSES];
  longint      listing_from;
  longint      listing_apply;
  int          listing_owner;
  longint      hold_from;
  longint      hold_apply;
  longint      hold_end;
  int          hold_owner;
  logic        hold_leaves;

  // Reference count of the specification, section 9.2
  longint      spec_age      [CLASSES];
  logic        spec_raised   [CLASSES];
  longint      due_cycle     [CLASSES];

  int unsigned errors;
  int unsigned pulses;
  int unsigned exact_pulses;
  int unsigned late_pulses;
  longint      worst_late;
  int unsigned late_listings;
  int unsigned held_pulses;
  int unsigned cleared_waits;

  function automatic logic chance(input int unsigned per_thousand);
    return $urandom_range(999) < per_thousand;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR: %s", what);
  endtask

  task automatic new_limits();
    for (int c = 0; c < CLASSES; c++) begin
      age_limit[c] = chance(150) ? '0 : AGE_W'($urandom_range(LIMIT_MAX, 1));
    end
  endtask

  // Inputs of cycle n
  task automatic drive(input longint n);
    logic busy;
    int   pick;

    dec_valid     = 1'b0;
    dec_class     = '0;
    listing_valid = 1'b0;
    listing_class = '0;
    listing_lag   = '0;
    leave_pending = '0;

    if (n % SEGMENT == 0) new_limits();
    for (int c = 0; c < CLASSES; c++) begin
      if (chance(4)) class_open[c] = !class_open[c];
    end

    // A first listing of a class, applied after its lag
    if (listing_owner < 0 && hold_owner < 0 && chance(8)) begin
      pick = $urandom_range(CLASSES - 1);
      if (spec_count[pick] == 0) begin
        listing_owner    = pick;
        listing_from     = n;
        listing_apply    = n + longint'($urandom_range(chance(300) ? MAX_LAG : 8));
        spec_count[pick] = 1;
      end
    end

    // Further listings of a listed class are seen at once
    pick = $urandom_range(CLASSES - 1);
    if (pick != listing_owner && pick != hold_owner && spec_count[pick] != 0 &&
        spec_count[pick] < 3 && chance(
            10
        )) begin
      spec_count[pick]++;
    end

    // A command that may take a tenant out of its class
    if (hold_owner < 0 && listing_owner < 0 && chance(3)) begin
      hold_owner  = $urandom_range(CLASSES - 1);
      hold_from   = n;
      hold_apply  = n + longint'($urandom_range(MAX_HOLD));
      hold_end    = hold_apply + 1 + longint'($urandom_range(3));
      hold_leaves = (spec_count[hold_owner] != 0) && chance(500);
      if (hold_leaves) spec_count[hold_owner]--;
    end

    if (listing_owner >= 0 && n == listing_apply) begin
      listing_valid = 1'b1;
      listing_class = class_id_t'(listing_owner);
      listing_lag   = 32'(listing_apply - listing_from + 1);
      if (listing_apply != listing_from) late_listings++;
    end
    if (hold_owner >= 0) leave_pending[hold_owner] = 1'b1;

    // Decisions only while every input of the cycle is applied
    busy = (listing_owner >= 0) || (hold_owner >= 0 && n <= hold_apply);
    if (!busy && chance(40)) begin
      for (int c = CLASSES - 1; c >= 0; c--) begin
        if (class_open[c] && seen_listed[c]) begin
          dec_valid = 1'b1;
          dec_class = class_id_t'(c);
        end
      end
    end

    for (int c = 0; c < CLASSES; c++) class_listed[c] = seen_listed[c];
  endtask

  // State changes at the end of cycle n
  task automatic advance(input longint n);
    if (dec_valid && chance(600)) spec_count[dec_class]--;
    if (listing_owner >= 0 && n == listing_apply) listing_owner = -1;
    if (hold_owner >= 0 && n == hold_end) hold_owner = -1;
    for (int c = 0; c < CLASSES; c++) begin
      if (c == hold_owner && hold_leaves && n < hold_apply) continue;
      seen_listed[c] = (spec_count[c] != 0) && (c != listing_owner);
    end
  endtask

  // Expected alarm of cycle n. The count is exact, but a pulse that falls
  // while the scheduler has not applied a listing or a command of the class
  // comes in the first cycle after that in which the wait still lasts.
  task automatic check(input longint n);
    logic waiting;
    logic hidden;
    logic expected;
    for (int c = 0; c < CLASSES; c++) begin
      waiting = class_open[c] && (spec_count[c] != 0) &&
          !(dec_valid && (dec_class == class_id_t'(c)));
      spec_age[c] = waiting ? spec_age[c] + 1 : 0;
      if (spec_age[c] == 0) begin
        if (due_cycle[c] >= 0 && !spec_raised[c]) cleared_waits++;
        spec_raised[c] = 1'b0;
        due_cycle[c]   = -1;
      end
      if (age_limit[c] != '0 && spec_age[c] >= longint'(age_limit[c]) && due_cycle[c] < 0) begin
        due_cycle[c] = n;
      end
      hidden   = (c == listing_owner && n < listing_apply) || (c == hold_owner);
      expected = (due_cycle[c] >= 0) && !spec_raised[c] && !hidden;
      if (alarm[c] != expected) begin
        fail($sformatf(
             "cycle %0d class %0d: alarm %0d, expected %0d (count %0d, limit %0d)",
             n,
             c,
             alarm[c],
             expected,
             spec_age[c],
             age_limit[c]
             ));
      end
      if (expected) begin
        spec_raised[c] = 1'b1;
        pulses++;
        if (due_cycle[c] == n) exact_pulses++;
        else begin
          late_pulses++;
          if (n - due_cycle[c] > worst_late) worst_late = n - due_cycle[c];
        end
      end
      if (c == hold_owner && due_cycle[c] >= 0 && !spec_raised[c]) held_pulses++;
    end
  endtask

  initial begin
    longint cycles;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200_000;
    errors        = 0;
    pulses        = 0;
    exact_pulses  = 0;
    late_pulses   = 0;
    worst_late    = 0;
    late_listings = 0;
    held_pulses   = 0;
    cleared_waits = 0;
    listing_owner = -1;
    hold_owner    = -1;
    for (int c = 0; c < CLASSES; c++) begin
      spec_count[c]  = 0;
      seen_listed[c] = 1'b0;
      spec_age[c]    = 0;
      spec_raised[c] = 1'b0;
      due_cycle[c]   = -1;
      class_open[c]  = 1'b1;
    end
    new_limits();
    class_listed  = '0;
    dec_valid     = 1'b0;
    dec_class     = '0;
    listing_valid = 1'b0;
    listing_class = '0;
    listing_lag   = '0;
    leave_pending = '0;
    rst_n         = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (longint n = 0; n < cycles; n++) begin
      drive(n);
      #1;
      check(n);
      @(posedge clk);
      advance(n);
      @(negedge clk);
    end

    $display("%0d pulses, %0d in their cycle, %0d late (at most %0d cycles)", pulses, exact_pulses,
             late_pulses, worst_late);
    $display("%0d late listings, %0d held cycles, %0d waits ended before their pulse",
             late_listings, held_pulses, cleared_waits);
    if (exact_pulses < 100 || late_pulses == 0 || held_pulses == 0 || late_listings < 100) begin
      fail("too few cases reached");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
