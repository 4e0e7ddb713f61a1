// ============================================================================
// nmt_sched_pending.sv : class pending set of listed tenants
// ============================================================================
module nmt_sched_pending
  import nmt_pkg::*;
#(
    parameter int unsigned PENDING = 16
) (
    input logic clk,
    input logic rst_n,

    // Refill outcome listing
    input logic       outcome_valid,
    input tenant_id_t outcome_tenant,
    input class_id_t  outcome_class,
    input key_t       outcome_start,
    input key_t       outcome_finish,

    // Release listing
    input logic       release_valid,
    input tenant_id_t release_tenant,
    input class_id_t  release_class,
    input key_t       release_start,
    input key_t       release_finish,

    // Event listing
    input logic       event_valid,
    input tenant_id_t event_tenant,
    input class_id_t  event_class,
    input key_t       event_start,
    input key_t       event_finish,

    // Decision keys, two cycles ahead of their decision
    input key_t class_key[CLASSES],

    // Registered best entry of each class
    output logic       [CLASSES-1:0] best_valid,
    output tenant_id_t               best_tenant[CLASSES],
    output key_t                     best_start [CLASSES],
    output key_t                     best_finish[CLASSES],
    output logic       [CLASSES-1:0] best_tied,

    // Decision take
    input logic      take_valid,
    input class_id_t take_class,

    // Plain push drain
    input  logic       drain_valid,
    input  logic       drain_any,
    input  class_id_t  drain_skip_class,
    input  logic       drain_tie,
    input  class_id_t  drain_tie_class,
    output logic       drain_found,
    output tenant_id_t drain_tenant,
    output class_id_t  drain_class,
    output key_t       drain_start,
    output key_t       drain_finish,

    // Occupancy
    output logic                         full,
    output logic [$clog2(PENDING+1)-1:0] level
);

  // --------------------------------------------------------------------------
  // Listing ports in specification order
  // --------------------------------------------------------------------------
  localparam int unsigned LISTINGS = 3;
  localparam int unsigned LIST_OUTCOME = 0;
  localparam int unsigned LIST_RELEASE = 1;
  localparam int unsigned LIST_EVENT = 2;
  localparam int unsigned PORT_W = $clog2(LISTINGS);
  localparam int unsigned LEVEL_W = $clog2(PENDING + 1);

  logic       [LISTINGS-1:0] list_valid;
  tenant_id_t                list_tenant[LISTINGS];
  class_id_t                 list_class [LISTINGS];
  key_t                      list_start [LISTINGS];
  key_t                      list_finish[LISTINGS];

  always_comb begin
    list_valid[LIST_OUTCOME]  = outcome_valid;
    list_tenant[LIST_OUTCOME] = outcome_tenant;
    list_class[LIST_OUTCOME]  = outcome_class;
    list_start[LIST_OUTCOME]  = outcome_start;
    list_finish[LIST_OUTCOME] = outcome_finish;

    list_valid[LIST_RELEASE]  = release_valid;
    list_tenant[LIST_RELEASE] = release_tenant;
    list_class[LIST_RELEASE]  = release_class;
    list_start[LIST_RELEASE]  = release_start;
    list_finish[LIST_RELEASE] = release_finish;

    list_valid[LIST_EVENT]    = event_valid;
    list_tenant[LIST_EVENT]   = event_tenant;
    list_class[LIST_EVENT]    = event_class;
    list_start[LIST_EVENT]    = event_start;
    list_finish[LIST_EVENT]   = event_finish;
  end

  // --------------------------------------------------------------------------
  // Entry state
  // --------------------------------------------------------------------------
  // finish_first[i][j] and start_first[i][j] order two entries by key and then
  // by listing. Both are fixed while the pair is held, so they are written
  // once, when the later entry is listed, and so is finish_equal[i][j].
  logic       [PENDING-1:0] entry_valid;
  tenant_id_t               entry_tenant   [ PENDING];
  class_id_t                entry_class    [ PENDING];
  key_t                     entry_start    [ PENDING];
  key_t                     entry_finish   [ PENDING];
  logic       [PENDING-1:0] entry_eligible;
  logic       [PENDING-1:0] finish_first   [ PENDING];
  logic       [PENDING-1:0] start_first    [ PENDING];
  logic       [PENDING-1:0] older          [ PENDING];
  logic       [PENDING-1:0] finish_equal   [ PENDING];

  logic       [PENDING-1:0] best_onehot    [ CLASSES];
  logic       [PENDING-1:0] tie_onehot     [ CLASSES];
  logic       [PENDING-1:0] oldest_any;
  logic       [PENDING-1:0] oldest_other   [ CLASSES];
  logic       [PENDING-1:0] remove;

  // --------------------------------------------------------------------------
  // Slot allocation
  // --------------------------------------------------------------------------
  // Port n takes the free slot whose count of free slots below it equals the
  // number of valid listings on the ports before n.
  logic       [PENDING-1:0] slot_free;
  logic       [LEVEL_W-1:0] free_below     [ PENDING];
  logic       [LEVEL_W-1:0] listings_before[LISTINGS];
  logic       [PENDING-1:0] allocate       [LISTINGS];
  logic       [PENDING-1:0] slot_written;
  logic       [ PORT_W-1:0] slot_port      [ PENDING];

  always_comb begin
    slot_free     = ~entry_valid;

    free_below[0] = '0;
    for (int k = 1; k < PENDING; k++) begin
      free_below[k] = free_below[k-1] + LEVEL_W'(slot_free[k-1]);
    end

    listings_before[0] = '0;
    for (int n = 1; n < LISTINGS; n++) begin
      listings_before[n] = listings_before[n-1] + LEVEL_W'(list_valid[n-1]);
    end

    for (int n = 0; n < LISTINGS; n++) begin
      for (int k = 0; k < PENDING; k++) begin
        allocate[n][k] = list_valid[n] && slot_free[k] && (free_below[k] == listings_before[n]);
      end
    end

    slot_written = '0;
    for (int k = 0; k < PENDING; k++) begin
      slot_port[k] = '0;
      for (int n = 0; n < LISTINGS; n++) begin
        if (allocate[n][k]) begin
          slot_written[k] = 1'b1;
          slot_port[k]    = PORT_W'(n);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Compare stage
  // --------------------------------------------------------------------------
  // A new listing is placed after every held entry and after the listings on
  // the ports before it, so only a strictly smaller key puts it first. Equal
  // S are ordered by F, because the engine clamps its key up to the carried
  // S, and every pending entry of that S becomes eligible with it.
  logic [ PENDING-1:0] new_finish_first [LISTINGS];
  logic [ PENDING-1:0] new_start_first  [LISTINGS];
  logic [LISTINGS-1:0] pair_finish_first[LISTINGS];
  logic [LISTINGS-1:0] pair_start_first [LISTINGS];
  logic [ PENDING-1:0] new_finish_equal [LISTINGS];
  logic [LISTINGS-1:0] pair_finish_equal[LISTINGS];
  logic [LISTINGS-1:0] new_eligible;
  logic [ PENDING-1:0] held_eligible;

  always_comb begin
    for (int n = 0; n < LISTINGS; n++) begin
      new_eligible[n] = key_le(list_start[n], class_key[list_class[n]]);
      for (int j = 0; j < PENDING; j++) begin
        new_finish_first[n][j] = key_lt(list_finish[n], entry_finish[j]);
        new_start_first[n][j] = key_lt(list_start[n], entry_start[j]) ||
            ((list_start[n] == entry_start[j]) && key_lt(list_finish[n], entry_finish[j]));
        new_finish_equal[n][j] = list_finish[n] == entry_finish[j];
      end
      for (int m = 0; m < LISTINGS; m++) begin
        pair_finish_equal[n][m] = list_finish[n] == list_finish[m];
        if (n < m) begin
          pair_finish_first[n][m] = key_le(list_finish[n], list_finish[m]);
          pair_start_first[n][m] = key_lt(list_start[n], list_start[m]) ||
              ((list_start[n] == list_start[m]) && key_le(list_finish[n], list_finish[m]));
        end else begin
          pair_finish_first[n][m] = key_lt(list_finish[n], list_finish[m]);
          pair_start_first[n][m] = key_lt(list_start[n], list_start[m]) ||
              ((list_start[n] == list_start[m]) && key_lt(list_finish[n], list_finish[m]));
        end
      end
    end

    for (int j = 0; j < PENDING; j++) begin
      held_eligible[j] = key_le(entry_start[j], class_key[entry_class[j]]);
    end
  end

  // Entry fields
  always_ff @(posedge clk) begin
    for (int k = 0; k < PENDING; k++) begin
      if (slot_written[k]) begin
        entry_tenant[k] <= list_tenant[slot_port[k]];
        entry_class[k]  <= list_class[slot_port[k]];
        entry_start[k]  <= list_start[slot_port[k]];
        entry_finish[k] <= list_finish[slot_port[k]];
      end
    end
  end

  // Eligibility under the keys of the decision two cycles on
  always_ff @(posedge clk) begin
    for (int k = 0; k < PENDING; k++) begin
      entry_eligible[k] <= slot_written[k] ? new_eligible[slot_port[k]] : held_eligible[k];
    end
  end

  // Pair order
  always_ff @(posedge clk) begin
    for (int i = 0; i < PENDING; i++) begin
      for (int j = 0; j < PENDING; j++) begin
        if (slot_written[i] && slot_written[j]) begin
          finish_first[i][j] <= pair_finish_first[slot_port[i]][slot_port[j]];
          start_first[i][j]  <= pair_start_first[slot_port[i]][slot_port[j]];
          older[i][j]        <= slot_port[i] < slot_port[j];
          finish_equal[i][j] <= pair_finish_equal[slot_port[i]][slot_port[j]];
        end else if (slot_written[i]) begin
          finish_first[i][j] <= new_finish_first[slot_port[i]][j];
          start_first[i][j]  <= new_start_first[slot_port[i]][j];
          older[i][j]        <= 1'b0;
          finish_equal[i][j] <= new_finish_equal[slot_port[i]][j];
        end else if (slot_written[j]) begin
          finish_first[i][j] <= !new_finish_first[slot_port[j]][i];
          start_first[i][j]  <= !new_start_first[slot_port[j]][i];
          older[i][j]        <= 1'b1;
          finish_equal[i][j] <= new_finish_equal[slot_port[j]][i];
        end
      end
    end
  end

  // Valid bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else begin
      entry_valid <= (entry_valid & ~remove) | slot_written;
    end
  end

  // --------------------------------------------------------------------------
  // Select stage
  // --------------------------------------------------------------------------
  // The entries taken or drained in this cycle are left out, so the
  // registered result never names an entry that has left.
  logic [PENDING-1:0] live;
  logic [PENDING-1:0] same_class       [PENDING];
  logic [PENDING-1:0] beats            [PENDING];
  logic [PENDING-1:0] wins;
  logic [PENDING-1:0] first_any;
  logic [PENDING-1:0] rank_lead;
  logic [PENDING-1:0] tie_lead;
  logic [PENDING-1:0] best_onehot_next [CLASSES];
  logic [PENDING-1:0] tie_onehot_next  [CLASSES];
  logic [PENDING-1:0] oldest_other_next[CLASSES];

  always_comb begin
    live = entry_valid & ~remove;

    for (int i = 0; i < PENDING; i++) begin
      for (int j = 0; j < PENDING; j++) begin
        same_class[i][j] = entry_class[i] == entry_class[j];
        if (entry_eligible[i]) begin
          beats[i][j] = !entry_eligible[j] || finish_first[i][j];
        end else begin
          beats[i][j] = !entry_eligible[j] && start_first[i][j];
        end
      end
    end

    // rank_lead marks the oldest live entry of each rank within a class
    for (int i = 0; i < PENDING; i++) begin
      wins[i]      = live[i];
      first_any[i] = live[i];
      rank_lead[i] = live[i];
      for (int j = 0; j < PENDING; j++) begin
        if (j != i) begin
          wins[i] = wins[i] && (!live[j] || !same_class[i][j] || beats[i][j]);
          first_any[i] = first_any[i] && (!live[j] || !older[j][i]);
          rank_lead[i] = rank_lead[i] &&
              (!live[j] || !same_class[i][j] || !finish_equal[j][i] || !older[j][i]);
        end
      end
    end

    // Rank tie guard
    // A carried entry that loses is pushed after every listed entry of its
    // rank, so it must not pass an older pending entry of the same rank. The
    // oldest entry of the best entry's rank is offered for a plain PUSH.
    for (int i = 0; i < PENDING; i++) begin
      tie_lead[i] = 1'b0;
      for (int j = 0; j < PENDING; j++) begin
        if (j != i) begin
          tie_lead[i] = tie_lead[i] || (wins[j] && same_class[i][j] && finish_equal[i][j]);
        end
      end
      tie_lead[i] = tie_lead[i] && rank_lead[i];
    end

    for (int c = 0; c < CLASSES; c++) begin
      for (int i = 0; i < PENDING; i++) begin
        best_onehot_next[c][i]  = wins[i] && (entry_class[i] == class_id_t'(c));
        tie_onehot_next[c][i]   = tie_lead[i] && (entry_class[i] == class_id_t'(c));
        oldest_other_next[c][i] = live[i] && (entry_class[i] != class_id_t'(c));
        for (int j = 0; j < PENDING; j++) begin
          if (j != i) begin
            oldest_other_next[c][i] = oldest_other_next[c][i] &&
                (!live[j] || (entry_class[j] == class_id_t'(c)) || !older[j][i]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CLASSES; c++) begin
        best_onehot[c]  <= '0;
        tie_onehot[c]   <= '0;
        oldest_other[c] <= '0;
      end
      oldest_any <= '0;
    end else begin
      for (int c = 0; c < CLASSES; c++) begin
        best_onehot[c]  <= best_onehot_next[c];
        tie_onehot[c]   <= tie_onehot_next[c];
        oldest_other[c] <= oldest_other_next[c];
      end
      oldest_any <= first_any;
    end
  end

  // Best entry fields
  always_ff @(posedge clk) begin
    for (int c = 0; c < CLASSES; c++) begin
      best_tenant[c] <= '0;
      best_start[c]  <= '0;
      best_finish[c] <= '0;
      for (int i = 0; i < PENDING; i++) begin
        if (best_onehot_next[c][i]) begin
          best_tenant[c] <= entry_tenant[i];
          best_start[c]  <= entry_start[i];
          best_finish[c] <= entry_finish[i];
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      best_valid[c] = best_onehot[c] != '0;
      best_tied[c]  = tie_onehot[c] != '0;
    end
  end

  // --------------------------------------------------------------------------
  // Take and drain
  // --------------------------------------------------------------------------
  logic [PENDING-1:0] drain_onehot;

  always_comb begin
    if (drain_tie) begin
      drain_onehot = tie_onehot[drain_tie_class];
    end else if (drain_any) begin
      drain_onehot = oldest_any;
    end else begin
      drain_onehot = oldest_other[drain_skip_class];
    end
    if (!drain_valid) begin
      drain_onehot = '0;
    end
    drain_found  = drain_onehot != '0;

    drain_tenant = '0;
    drain_class  = '0;
    drain_start  = '0;
    drain_finish = '0;
    for (int i = 0; i < PENDING; i++) begin
      if (drain_onehot[i]) begin
        drain_tenant = entry_tenant[i];
        drain_class  = entry_class[i];
        drain_start  = entry_start[i];
        drain_finish = entry_finish[i];
      end
    end

    remove = drain_onehot;
    if (take_valid) begin
      remove = remove | best_onehot[take_class];
    end
  end

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------
  always_comb begin
    level = '0;
    for (int k = 0; k < PENDING; k++) begin
      level = level + LEVEL_W'(entry_valid[k]);
    end
    full = level == LEVEL_W'(PENDING);
  end

endmodule
