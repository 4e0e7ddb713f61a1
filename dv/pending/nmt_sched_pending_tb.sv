// ============================================================================
// nmt_sched_pending_tb.sv : class pending set unit test
// ============================================================================
`timescale 1ns / 1ps

module nmt_sched_pending_tb;
  import nmt_pkg::*;

  localparam int unsigned PENDING = 16;
  localparam int unsigned LISTINGS = 3;
  localparam int unsigned LEVEL_W = $clog2(PENDING + 1);
  localparam int unsigned KEY_MASK = (1 << KEY_W) - 1;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  logic       list_valid [LISTINGS];
  tenant_id_t list_tenant[LISTINGS];
  class_id_t  list_class [LISTINGS];
  key_t       list_start [LISTINGS];
  key_t       list_finish[LISTINGS];
  key_t       class_key  [ CLASSES];

  logic       [CLASSES-1:0] best_valid;
  tenant_id_t               best_tenant     [CLASSES];
  key_t                     best_start      [CLASSES];
  key_t                     best_finish     [CLASSES];
  logic       [CLASSES-1:0] best_tied;
  logic                     take_valid;
  class_id_t                take_class;
  logic                     drain_valid;
  logic                     drain_any;
  class_id_t                drain_skip_class;
  logic                     drain_tie;
  class_id_t                drain_tie_class;
  logic                     drain_found;
  tenant_id_t               drain_tenant;
  class_id_t                drain_class;
  key_t                     drain_start;
  key_t                     drain_finish;
  logic                     full;
  logic       [LEVEL_W-1:0] level;

  nmt_sched_pending #(
      .PENDING(PENDING)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .outcome_valid   (list_valid[0]),
      .outcome_tenant  (list_tenant[0]),
      .outcome_class   (list_class[0]),
      .outcome_start   (list_start[0]),
      .outcome_finish  (list_finish[0]),
      .release_valid   (list_valid[1]),
      .release_tenant  (list_tenant[1]),
      .release_class   (list_class[1]),
      .release_start   (list_start[1]),
      .release_finish  (list_finish[1]),
      .event_valid     (list_valid[2]),
      .event_tenant    (list_tenant[2]),
      .event_class     (list_class[2]),
      .event_start     (list_start[2]),
      .event_finish    (list_finish[2]),
      .class_key       (class_key),
      .best_valid      (best_valid),
      .best_tenant     (best_tenant),
      .best_start      (best_start),
      .best_finish     (best_finish),
      .best_tied       (best_tied),
      .take_valid      (take_valid),
      .take_class      (take_class),
      .drain_valid     (drain_valid),
      .drain_any       (drain_any),
      .drain_skip_class(drain_skip_class),
      .drain_tie       (drain_tie),
      .drain_tie_class (drain_tie_class),
      .drain_found     (drain_found),
      .drain_tenant    (drain_tenant),
      .drain_class     (drain_class),
      .drain_start     (drain_start),
      .drain_finish    (drain_finish),
      .full            (full),
      .level           (level)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // --------------------------------------------------------------------------
  // Random numbers
  // --------------------------------------------------------------------------
  longint unsigned rng_state;

  function automatic int unsigned rand_below(input int unsigned limit);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return (limit == 0) ? 0 : int'(rng_state[47:16] % limit);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  // Entries in listing order. An entry offered in cycle p counts for the
  // results seen in p + 2 and later, under the class keys offered two cycles
  // before the result.
  typedef struct {
    int unsigned tenant;
    int unsigned cls;
    int unsigned start;
    int unsigned finish;
    longint      offered;
  } entry_t;

  entry_t      model      [$];
  int unsigned key_history[4][CLASSES];
  longint      cycle;

  function automatic bit model_le(input int unsigned a, input int unsigned b);
    return ((b - a) & KEY_MASK) < (1 << (KEY_W - 1));
  endfunction

  function automatic bit model_lt(input int unsigned a, input int unsigned b);
    return model_le(a, b) && (a != b);
  endfunction

  function automatic bit model_visible(input int index);
    return model[index].offered <= cycle - 2;
  endfunction

  // Index into model of the best entry of a class, or -1
  function automatic int model_best(input int unsigned cls);
    int          best;
    bit          best_eligible;
    bit          eligible;
    int unsigned key;
    best = -1;
    best_eligible = 1'b0;
    key = key_history[(cycle+2)%4][cls];
    for (int i = 0; i < model.size(); i++) begin
      if (model[i].cls == cls && model_visible(i)) begin
        eligible = model_le(model[i].start, key);
        if (best < 0) begin
          best = i;
          best_eligible = eligible;
        end else if (eligible && !best_eligible) begin
          best = i;
          best_eligible = 1'b1;
        end else if (eligible && best_eligible && model_lt(model[i].finish, model[best].finish)) begin
          best = i;
        end else if (!eligible && !best_eligible && (model_lt(model[i].start, model[best].start) ||
                     (model[i].start == model[best].start &&
                      model_lt(model[i].finish, model[best].finish)))) begin
          best = i;
        end
      end
    end
    return best;
  endfunction

  function automatic bit model_any_eligible(input int unsigned cls);
    for (int i = 0; i < model.size(); i++) begin
      if (model[i].cls == cls && model_visible(i) &&
          model_le(model[i].start, key_history[(cycle+2)%4][cls])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Oldest visible entry of a class with the rank of its best entry, or -1
  // when that is the best entry itself
  function automatic int model_tie(input int unsigned cls);
    int best;
    best = model_best(cls);
    if (best < 0) return -1;
    for (int i = 0; i < best; i++) begin
      if (model[i].cls == cls && model_visible(i) && model[i].finish == model[best].finish) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Oldest visible entry outside a class, or of any class
  function automatic int model_oldest(input bit any, input int unsigned skip);
    for (int i = 0; i < model.size(); i++) begin
      if (model_visible(i) && (any || model[i].cls != skip)) return i;
    end
    return -1;
  endfunction

  function automatic bit model_holds(input int unsigned tenant);
    for (int i = 0; i < model.size(); i++) begin
      if (model[i].tenant == tenant) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit listed_before(input int unsigned tenant, input int port);
    for (int n = 0; n < port; n++) begin
      if (list_valid[n] && list_tenant[n] == tenant_id_t'(tenant)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus settings
  // --------------------------------------------------------------------------
  typedef enum int {
    KEYS_RANDOM,
    KEYS_NONE_ELIGIBLE,
    KEYS_ALL_ELIGIBLE
  } key_mode_e;

  int unsigned list_percent;
  int unsigned take_percent;
  int unsigned drain_percent;
  int unsigned class_count;
  int unsigned key_spread;
  int unsigned key_quantum;
  int unsigned base_step;
  key_mode_e   key_mode;
  bit          hold_removals;
  bit          take_every_slot;
  int unsigned base;

  task automatic settings_default();
    list_percent    = 40;
    take_percent    = 70;
    drain_percent   = 40;
    class_count     = CLASSES;
    key_spread      = 4096;
    key_quantum     = 1;
    base_step       = 16;
    key_mode        = KEYS_RANDOM;
    hold_removals   = 1'b0;
    take_every_slot = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Counts
  // --------------------------------------------------------------------------
  int unsigned errors;
  int unsigned takes;
  int unsigned drains;
  int unsigned full_slots;
  int unsigned tie_drains;
  int unsigned tie_eligible_mixed;
  int unsigned tie_takes;
  int unsigned none_eligible_takes;
  int unsigned back_to_back_takes;
  int unsigned wrap_crossings;
  int unsigned listings;
  longint      last_take_cycle      [CLASSES];

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  // --------------------------------------------------------------------------
  // One cycle
  // --------------------------------------------------------------------------
  task automatic check_outputs();
    int best;
    for (int c = 0; c < CLASSES; c++) begin
      best = model_best(c);
      if (best_valid[c] != (best >= 0)) begin
        fail($sformatf("class %0d best valid %0d, expected %0d", c, best_valid[c], best >= 0));
      end else if (best >= 0 && (best_tenant[c] != tenant_id_t'(model[best].tenant) ||
                                 best_start[c] != key_t'(model[best].start) ||
                                 best_finish[c] != key_t'(model[best].finish))) begin
        fail($sformatf("class %0d best tenant %0d S %06h F %06h, expected %0d S %06h F %06h", c,
                       best_tenant[c], best_start[c], best_finish[c], model[best].tenant,
                       model[best].start, model[best].finish));
      end
      if (best_tied[c] != (model_tie(c) >= 0)) begin
        fail($sformatf("class %0d tie flag %0d, expected %0d", c, best_tied[c], model_tie(c) >= 0));
      end
    end
    if (int'(level) != model.size()) begin
      fail($sformatf("level %0d, expected %0d", level, model.size()));
    end
    if (full != (model.size() == PENDING)) fail($sformatf("full %0d at %0d", full, model.size()));
  endtask

  function automatic int unsigned draw_key(input int unsigned around);
    int unsigned offset;
    offset = rand_below(2 * key_spread / key_quantum + 1) * key_quantum;
    return (around + offset - key_spread) & KEY_MASK;
  endfunction

  task automatic drive_cycle();
    int          free_slots;
    int          chosen;
    int unsigned tenant;
    int unsigned cls;
    int unsigned start;
    int unsigned old_base;

    // Class keys for the results of cycle + 2
    old_base = base;
    base = (base + rand_below(base_step + 1)) & KEY_MASK;
    if (base < old_base) wrap_crossings++;
    for (int c = 0; c < CLASSES; c++) begin
      case (key_mode)
        KEYS_NONE_ELIGIBLE: class_key[c] = key_t'((base - 4 * key_spread) & KEY_MASK);
        KEYS_ALL_ELIGIBLE:  class_key[c] = key_t'((base + 4 * key_spread) & KEY_MASK);
        default: begin
          if (chance(30)) class_key[c] = key_t'(draw_key(base));
        end
      endcase
      key_history[cycle%4][c] = class_key[c];
    end

    // Take in the decision cycle, or a plain push of the oldest when full
    take_valid  = 1'b0;
    take_class  = '0;
    drain_valid = 1'b0;
    drain_any   = 1'b0;
    drain_skip_class = class_id_t'(rand_below(CLASSES));
    drain_tie   = 1'b0;
    drain_tie_class = class_id_t'(rand_below(CLASSES));
    if (!hold_removals && cycle % 2 == 0) begin
      if (full) begin
        drain_valid = 1'b1;
        drain_any   = 1'b1;
        full_slots++;
      end else if (take_every_slot || chance(take_percent)) begin
        chosen = -1;
        for (int n = 0; n < CLASSES && chosen < 0; n++) begin
          cls = take_every_slot ? 0 : rand_below(class_count);
          if (best_valid[cls]) chosen = int'(cls);
        end
        // A tied best entry gives the slot to a plain push of the tie
        if (chosen >= 0 && best_tied[chosen]) begin
          drain_valid     = 1'b1;
          drain_tie       = 1'b1;
          drain_tie_class = class_id_t'(chosen);
        end else if (chosen >= 0) begin
          take_valid = 1'b1;
          take_class = class_id_t'(chosen);
        end
      end
    end else if (!hold_removals && chance(drain_percent)) begin
      drain_valid = 1'b1;
      drain_any   = chance(10);
      drain_tie   = chance(10);
    end

    // Listings, never more than the free entries
    free_slots = PENDING - model.size();
    for (int n = 0; n < LISTINGS; n++) begin
      list_valid[n]  = 1'b0;
      list_tenant[n] = tenant_id_t'(rand_below(1 << TENANT_ID_W));
      list_class[n]  = class_id_t'(rand_below(CLASSES));
      list_start[n]  = key_t'(rand_below(1 << KEY_W));
      list_finish[n] = key_t'(rand_below(1 << KEY_W));
      if (free_slots > 0 && chance(list_percent)) begin
        do begin
          tenant = rand_below(1 << TENANT_ID_W);
        end while (model_holds(tenant) || listed_before(tenant, n));
        cls   = rand_below(class_count);
        start = draw_key(base);
        list_valid[n]  = 1'b1;
        list_tenant[n] = tenant_id_t'(tenant);
        list_class[n]  = class_id_t'(cls);
        list_start[n]  = key_t'(start);
        list_finish[n] = key_t'((start + rand_below(key_spread / key_quantum + 1) * key_quantum) &
                                KEY_MASK);
        free_slots--;
      end
    end
    commit_cycle();
  endtask

  // Checks the take and drain of this cycle and applies the cycle to the model
  task automatic commit_cycle();
    int  best;
    int  oldest;
    int  skip;
    bit  equal_key;

    for (int n = 0; n < LISTINGS; n++) begin
      if (list_valid[n]) begin
        model.push_back('{list_tenant[n], list_class[n], list_start[n], list_finish[n], cycle});
        listings++;
      end
    end
    #0.5;

    // Take against the model
    if (take_valid) begin
      best = model_best(take_class);
      if (best < 0) begin
        fail($sformatf("take of class %0d with no expected entry", take_class));
      end else begin
        equal_key = 1'b0;
        for (int i = 0; i < model.size(); i++) begin
          if (i != best && model[i].cls == take_class && model_visible(i) &&
              (model[i].finish == model[best].finish || model[i].start == model[best].start)) begin
            equal_key = 1'b1;
          end
        end
        if (equal_key) tie_takes++;
        if (!model_any_eligible(take_class)) none_eligible_takes++;
        if (last_take_cycle[take_class] == cycle - 2) back_to_back_takes++;
        last_take_cycle[take_class] = cycle;
        model.delete(best);
        takes++;
      end
    end

    // Drain answer against the model
    if (drain_valid) begin
      if (drain_tie) begin
        oldest = model_tie(drain_tie_class);
        best   = model_best(drain_tie_class);
        if (oldest >= 0 && model_le(model[best].start, key_history[(cycle+2)%4][drain_tie_class]) !=
            model_le(model[oldest].start, key_history[(cycle+2)%4][drain_tie_class])) begin
          tie_eligible_mixed++;
        end
      end else begin
        oldest = model_oldest(drain_any, drain_skip_class);
      end
      skip = int'(drain_skip_class);
      if (drain_found != (oldest >= 0)) begin
        fail($sformatf("drain tie %0d any %0d skip %0d found %0d, expected %0d", drain_tie,
                       drain_any, skip, drain_found, oldest >= 0));
      end else if (oldest >= 0) begin
        if (drain_tenant != tenant_id_t'(model[oldest].tenant) ||
            drain_class != class_id_t'(model[oldest].cls) ||
            drain_start != key_t'(model[oldest].start) ||
            drain_finish != key_t'(model[oldest].finish)) begin
          fail($sformatf("drain tenant %0d class %0d, expected %0d class %0d", drain_tenant,
                         drain_class, model[oldest].tenant, model[oldest].cls));
        end
        model.delete(oldest);
        drains++;
        if (drain_tie) tie_drains++;
      end
    end
  endtask

  task automatic idle_inputs();
    for (int n = 0; n < LISTINGS; n++) begin
      list_valid[n]  = 1'b0;
      list_tenant[n] = '0;
      list_class[n]  = '0;
      list_start[n]  = '0;
      list_finish[n] = '0;
    end
    take_valid       = 1'b0;
    take_class       = '0;
    drain_valid      = 1'b0;
    drain_any        = 1'b0;
    drain_skip_class = '0;
    drain_tie        = 1'b0;
    drain_tie_class  = '0;
  endtask

  task automatic apply_reset(input int unsigned cycles);
    rst_n = 1'b0;
    idle_inputs();
    repeat (cycles) @(posedge clk);
    #0.5;
    rst_n = 1'b1;
    model.delete();
    for (int c = 0; c < CLASSES; c++) last_take_cycle[c] = -100;
  endtask

  task automatic run_cycles(input int unsigned count);
    repeat (count) begin
      @(posedge clk);
      #0.5;
      cycle++;
      check_outputs();
      drive_cycle();
    end
  endtask

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------
  task automatic scenario_random(input int unsigned cycles);
    for (int part = 0; part < 4; part++) begin
      settings_default();
      list_percent = 20 + rand_below(50);
      take_percent = 40 + rand_below(60);
      drain_percent = 10 + rand_below(60);
      class_count = 1 + rand_below(CLASSES);
      key_quantum = chance(50) ? 1 : 512;
      base_step = chance(50) ? 16 : 512;
      run_cycles(cycles / 4);
      // Reset in mid-traffic
      if (part == 1) begin
        apply_reset(3);
      end
    end
  endtask

  // Scripted steps: begin_step checks the cycle and clears the inputs, the
  // caller sets its inputs, and end_step applies them
  task automatic begin_step();
    @(posedge clk);
    #0.5;
    cycle++;
    check_outputs();
    idle_inputs();
  endtask

  task automatic end_step();
    for (int c = 0; c < CLASSES; c++) key_history[cycle%4][c] = class_key[c];
    commit_cycle();
  endtask

  task automatic idle_steps(input int unsigned count);
    repeat (count) begin
      begin_step();
      end_step();
    end
  endtask

  task automatic to_even_cycle();
    if (cycle % 2 != 0) idle_steps(1);
    begin_step();
  endtask

  task automatic list_on(input int port, input int unsigned tenant, input int unsigned cls,
                         input int unsigned start, input int unsigned finish);
    list_valid[port]  = 1'b1;
    list_tenant[port] = tenant_id_t'(tenant);
    list_class[port]  = class_id_t'(cls);
    list_start[port]  = key_t'(start & KEY_MASK);
    list_finish[port] = key_t'(finish & KEY_MASK);
  endtask

  task automatic expect_best(input int unsigned cls, input int tenant);
    if (tenant < 0 && best_valid[cls]) begin
      fail($sformatf("scripted: class %0d offers tenant %0d, expected none", cls,
                     best_tenant[cls]));
    end else if (tenant >= 0 && (!best_valid[cls] ||
                                 best_tenant[cls] != tenant_id_t'(tenant))) begin
      fail($sformatf("scripted: class %0d offers %0d (valid %0d), expected %0d", cls,
                     best_tenant[cls], best_valid[cls], tenant));
    end
  endtask

  task automatic take_of(input int unsigned cls);
    take_valid = 1'b1;
    take_class = class_id_t'(cls);
  endtask

  task automatic expect_tied(input int unsigned cls, input bit tied);
    if (best_tied[cls] != tied) begin
      fail($sformatf("scripted: class %0d tie flag %0d, expected %0d", cls, best_tied[cls], tied));
    end
  endtask

  // Plain push of the tie of a class in a decision slot
  task automatic tie_push_of(input int unsigned cls, input int unsigned tenant);
    drain_valid     = 1'b1;
    drain_tie       = 1'b1;
    drain_tie_class = class_id_t'(cls);
    #0.25;
    if (!drain_found || drain_tenant != tenant_id_t'(tenant)) begin
      fail($sformatf("scripted: tie push of class %0d gave %0d (found %0d), expected %0d", cls,
                     drain_tenant, drain_found, tenant));
    end
  endtask

  // Two entries of class 5, the second listed one cycle after the first with
  // its rank raised by second_offset, checked before and after the first
  // removal
  task automatic tie_case(input int unsigned first, input int unsigned first_start,
                          input int unsigned second, input int unsigned second_start,
                          input int unsigned finish, input int unsigned second_offset,
                          input int unsigned best, input bit tied);
    begin_step();
    list_on(0, first, 5, first_start, finish);
    end_step();
    begin_step();
    list_on(0, second, 5, second_start, finish + second_offset);
    end_step();
    idle_steps(1);
    to_even_cycle();
    expect_best(5, best);
    expect_tied(5, tied);
    if (tied) begin
      tie_push_of(5, first);
    end else begin
      take_of(5);
    end
    end_step();
    to_even_cycle();
    if (tied) begin
      expect_best(5, best);
    end else begin
      expect_best(5, (best == first) ? second : first);
    end
    expect_tied(5, 1'b0);
    take_of(5);
    end_step();
    begin_step();
    expect_best(5, -1);
    end_step();
  endtask

  // Rank tie guard, with class 5 under the key reference + 1000
  task automatic scenario_ties(input int unsigned reference);
    class_key[5] = key_t'((reference + 1000) & KEY_MASK);
    idle_steps(3);

    // Older not eligible, younger eligible, one rank: the older is pushed first
    tie_case(20, reference + 3000, 21, reference + 500, reference + 5000, 0, 21, 1'b1);

    // Older eligible, younger not: the older is the best and is carried
    tie_case(22, reference + 500, 23, reference + 3000, reference + 6000, 0, 22, 1'b0);

    // Neither eligible, the younger with the smaller S
    tie_case(24, reference + 4000, 25, reference + 3000, reference + 7000, 0, 25, 1'b1);

    // Neither eligible, the older with the smaller S
    tie_case(26, reference + 3000, 27, reference + 4000, reference + 7000, 0, 26, 1'b0);

    // Both eligible, so the older wins the tie
    tie_case(28, reference + 900, 29, reference + 100, reference + 7500, 0, 28, 1'b0);

    // Older not eligible with a smaller rank: no guard across ranks
    tie_case(30, reference + 3000, 31, reference + 500, reference + 8000, 1, 31, 1'b0);

    // Neither eligible with one S: the smaller rank goes first, because the
    // engine's clamp makes both eligible
    begin_step();
    list_on(0, 35, 5, reference + 3000, reference + 9600);
    end_step();
    begin_step();
    list_on(0, 36, 5, reference + 3000, reference + 9500);
    end_step();
    idle_steps(1);
    to_even_cycle();
    expect_best(5, 36);
    expect_tied(5, 1'b0);
    take_of(5);
    end_step();
    to_even_cycle();
    expect_best(5, 35);
    take_of(5);
    end_step();

    // Three of one rank on the ports of one cycle, the last one eligible:
    // both older entries are pushed, oldest first, before the best is carried
    begin_step();
    list_on(0, 32, 5, reference + 3000, reference + 9000);
    list_on(1, 33, 5, reference + 2500, reference + 9000);
    list_on(2, 34, 5, reference + 200, reference + 9000);
    end_step();
    idle_steps(1);
    to_even_cycle();
    expect_best(5, 34);
    expect_tied(5, 1'b1);
    tie_push_of(5, 32);
    end_step();
    to_even_cycle();
    expect_best(5, 34);
    expect_tied(5, 1'b1);
    tie_push_of(5, 33);
    end_step();
    to_even_cycle();
    expect_best(5, 34);
    expect_tied(5, 1'b0);
    take_of(5);
    end_step();
    idle_steps(2);
    if (level != 0) fail("scripted: set not empty after the tie cases");
  endtask

  task automatic scenario_scripted();
    int unsigned reference;
    reference = base;
    for (int c = 0; c < CLASSES; c++) class_key[c] = key_t'((reference + 1000) & KEY_MASK);
    idle_steps(3);

    // Equal keys on three ports and in the next cycle go in listing order
    begin_step();
    list_on(0, 1, 2, reference, reference + 500);
    list_on(1, 2, 2, reference, reference + 500);
    list_on(2, 3, 2, reference, reference + 500);
    end_step();
    begin_step();
    expect_best(2, -1);
    list_on(0, 4, 2, reference, reference + 500);
    end_step();
    begin_step();
    expect_best(2, 1);
    end_step();
    to_even_cycle();
    expect_best(2, 1);
    take_of(2);
    end_step();
    for (int tenant = 2; tenant <= 4; tenant++) begin
      // The next best is offered in the cycle after the take
      begin_step();
      expect_best(2, tenant);
      end_step();
      begin_step();
      expect_best(2, tenant);
      take_of(2);
      end_step();
    end
    begin_step();
    expect_best(2, -1);
    end_step();

    // No entry eligible gives the smallest S, and a key change is seen two
    // cycles later
    begin_step();
    list_on(0, 5, 3, reference + 2000, reference + 2100);
    list_on(1, 6, 3, reference + 1500, reference + 9000);
    end_step();
    idle_steps(1);
    begin_step();
    expect_best(3, 6);
    class_key[3] = key_t'((reference + 2000) & KEY_MASK);
    end_step();
    begin_step();
    expect_best(3, 6);
    end_step();
    begin_step();
    expect_best(3, 5);
    end_step();
    to_even_cycle();
    expect_best(3, 5);
    take_of(3);
    end_step();
    to_even_cycle();
    expect_best(3, 6);
    take_of(3);
    end_step();

    // Finish keys on both sides of the wrap
    class_key[4] = key_t'(24'h00_0005);
    begin_step();
    list_on(0, 7, 4, 24'hFF_FFF0, 24'h00_0010);
    list_on(2, 8, 4, 24'hFF_FFE0, 24'hFF_FFFF);
    end_step();
    idle_steps(1);
    to_even_cycle();
    expect_best(4, 8);
    take_of(4);
    end_step();
    begin_step();
    expect_best(4, 7);
    end_step();
    begin_step();
    take_of(4);
    end_step();

    // Full set, then the oldest entry leaves first
    for (int tenant = 10; tenant < 10 + PENDING; tenant += LISTINGS) begin
      begin_step();
      for (int n = 0; n < LISTINGS; n++) begin
        if (tenant + n < 10 + PENDING) begin
          list_on(n, tenant + n, (tenant + n) % CLASSES, reference, reference + 100);
        end
      end
      end_step();
    end
    idle_steps(2);
    begin_step();
    if (!full || level != LEVEL_W'(PENDING)) fail("scripted: set not full");
    drain_valid = 1'b1;
    drain_any   = 1'b1;
    #0.25;
    if (!drain_found || drain_tenant != tenant_id_t'(10)) fail("scripted: oldest not drained");
    end_step();
    for (int tenant = 11; tenant < 10 + PENDING; tenant++) begin
      begin_step();
      drain_valid      = 1'b1;
      drain_skip_class = class_id_t'((tenant + 1) % CLASSES);
      #0.25;
      if (!drain_found || drain_tenant != tenant_id_t'(tenant)) begin
        fail($sformatf("scripted: drained %0d, expected %0d", drain_tenant, tenant));
      end
      end_step();
    end
    idle_steps(2);
    if (level != 0) fail("scripted: set not empty after drains");

    scenario_ties(reference);
  endtask

  task automatic scenario_directed();
    scenario_scripted();

    // Ties by listing order
    settings_default();
    class_count  = 2;
    key_quantum  = 2048;
    key_mode     = KEYS_ALL_ELIGIBLE;
    base_step    = 0;
    list_percent = 60;
    run_cycles(3000);
    key_mode = KEYS_RANDOM;
    run_cycles(3000);
    if (tie_takes == 0) fail("no take among equal keys");
    if (tie_eligible_mixed == 0) fail("no tie push with one entry eligible and one not");

    // None eligible
    settings_default();
    key_mode = KEYS_NONE_ELIGIBLE;
    run_cycles(3000);
    if (none_eligible_takes == 0) fail("no take with none eligible");

    // Keys across the wrap
    settings_default();
    base      = KEY_MASK - 20000;
    base_step = 64;
    run_cycles(3000);
    if (wrap_crossings == 0) fail("base did not cross the wrap");

    // Full set, filled with no removal, then a plain push in each decision slot
    settings_default();
    hold_removals = 1'b1;
    list_percent  = 30;
    run_cycles(100);
    if (!full) fail("set not full after filling");
    hold_removals = 1'b0;
    take_percent  = 0;
    drain_percent = 0;
    list_percent  = 40;
    run_cycles(400);
    if (full_slots == 0) fail("no decision slot spent on a full set");

    // One class decided every slot, each next best one slot later
    settings_default();
    class_count     = 1;
    take_every_slot = 1'b1;
    list_percent    = 18;
    drain_percent   = 0;
    run_cycles(4000);
    if (back_to_back_takes < 500) fail($sformatf("%0d back-to-back takes", back_to_back_takes));
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  int unsigned seed;
  string       scenario;
  int unsigned cycles_arg;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("cycles=%d", cycles_arg)) cycles_arg = 40000;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    cycle = 0;
    base = rand_below(1 << KEY_W);
    for (int c = 0; c < CLASSES; c++) begin
      class_key[c] = key_t'(base);
      for (int h = 0; h < 4; h++) key_history[h][c] = base;
    end
    settings_default();
    apply_reset(5);

    if (scenario == "random") begin
      scenario_random(cycles_arg);
    end else if (scenario == "directed") begin
      scenario_directed();
    end else begin
      fail($sformatf("unknown scenario %s", scenario));
    end

    $display("seed %0d scenario %s: %0d cycles, %0d listings, %0d takes, %0d drains", seed,
             scenario, cycle, listings, takes, drains);
    $display("  %0d full slots, %0d takes among equal keys, %0d with none eligible", full_slots,
             tie_takes, none_eligible_takes);
    $display("  %0d takes one slot after the last of their class, %0d wrap crossings",
             back_to_back_takes, wrap_crossings);
    $display("  %0d tie pushes, %0d of them with one entry eligible and one not", tie_drains,
             tie_eligible_mixed);
    if (takes == 0 || drains == 0) fail("no take or no drain");
    if (errors != 0) $fatal(1, "TEST FAILED seed %0d scenario %s, %0d errors", seed, scenario,
                            errors);
    $display("TEST PASSED seed %0d scenario %s", seed, scenario);
    $finish;
  end

endmodule
