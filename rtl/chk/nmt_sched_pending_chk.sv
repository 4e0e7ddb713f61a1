// ============================================================================
// nmt_sched_pending_chk.sv : class pending set checks
// ============================================================================
module nmt_sched_pending_chk
  import nmt_pkg::*;
#(
    parameter int unsigned PENDING = 16
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               outcome_valid,
    input tenant_id_t                         outcome_tenant,
    input logic                               release_valid,
    input tenant_id_t                         release_tenant,
    input logic                               event_valid,
    input tenant_id_t                         event_tenant,
    input logic       [          PENDING-1:0] entry_valid,
    input tenant_id_t                         entry_tenant  [PENDING],
    input logic       [          PENDING-1:0] slot_written,
    input logic       [          PENDING-1:0] remove,
    input logic       [          CLASSES-1:0] best_valid,
    input logic       [          CLASSES-1:0] best_tied,
    input logic                               take_valid,
    input class_id_t                          take_class,
    input logic                               drain_valid,
    input logic                               drain_tie,
    input logic                               drain_found,
    input logic                               full,
    input logic       [$clog2(PENDING+1)-1:0] level
);

  localparam int unsigned LEVEL_W = $clog2(PENDING + 1);

  // --------------------------------------------------------------------------
  // Tenants held
  // --------------------------------------------------------------------------
  logic               held_twice;
  logic               listed_held;
  logic               listed_twice;
  logic [LEVEL_W-1:0] listings;
  logic [LEVEL_W-1:0] free_slots;

  always_comb begin
    held_twice = 1'b0;
    for (int i = 0; i < PENDING; i++) begin
      for (int j = i + 1; j < PENDING; j++) begin
        if (entry_valid[i] && entry_valid[j] && entry_tenant[i] == entry_tenant[j]) begin
          held_twice = 1'b1;
        end
      end
    end

    // A tenant listed again in the cycle it is taken or drained is allowed
    listed_held = 1'b0;
    for (int i = 0; i < PENDING; i++) begin
      if (entry_valid[i] && !remove[i]) begin
        if ((outcome_valid && outcome_tenant == entry_tenant[i]) ||
            (release_valid && release_tenant == entry_tenant[i]) ||
            (event_valid && event_tenant == entry_tenant[i])) begin
          listed_held = 1'b1;
        end
      end
    end

    listed_twice = (outcome_valid && release_valid && outcome_tenant == release_tenant) ||
        (outcome_valid && event_valid && outcome_tenant == event_tenant) ||
        (release_valid && event_valid && release_tenant == event_tenant);

    listings = LEVEL_W'(outcome_valid) + LEVEL_W'(release_valid) + LEVEL_W'(event_valid);
    free_slots = '0;
    for (int k = 0; k < PENDING; k++) begin
      free_slots = free_slots + LEVEL_W'(!entry_valid[k]);
    end
  end

  a_tenant_once :
  assert property (@(posedge clk) disable iff (!rst_n) !held_twice)
  else $error("pending set holds a tenant twice");

  a_listing_new_tenant :
  assert property (@(posedge clk) disable iff (!rst_n) !listed_held && !listed_twice)
  else $error("listing of a tenant already in the pending set");

  // --------------------------------------------------------------------------
  // Capacity
  // --------------------------------------------------------------------------
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) listings <= free_slots)
  else $error("%0d listings with %0d free entries", listings, free_slots);

  a_listings_placed :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      slot_written
  ) == int'(listings) || listings > free_slots)
  else $error("listing not placed");

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full == (level == LEVEL_W'(PENDING)))
  else $error("full flag at level %0d", level);

  // --------------------------------------------------------------------------
  // Take and drain
  // --------------------------------------------------------------------------
  a_take_of_valid_best :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> best_valid[take_class])
  else $error("take of class %0d with no pending entry", take_class);

  // The decision slot of a class whose best entry is tied goes to the tie
  a_take_not_tied :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> !best_tied[take_class])
  else $error("take of class %0d past an older entry of equal rank", take_class);

  a_tie_under_best :
  assert property (@(posedge clk) disable iff (!rst_n) (best_tied & ~best_valid) == '0)
  else $error("tie flag without a best entry");

  a_one_removal :
  assert property (@(posedge clk) disable iff (!rst_n) !(take_valid && drain_valid))
  else $error("take and drain in one cycle");

  a_removal_single :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(remove) <= 1)
  else $error("more than one entry removed in a cycle");

  a_removal_held :
  assert property (@(posedge clk) disable iff (!rst_n) (remove & ~entry_valid) == '0)
  else $error("removal of an empty entry");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) full);

  c_three_listings :
  cover property (@(posedge clk) disable iff (!rst_n) listings == LEVEL_W'(3));

  c_drain_found :
  cover property (@(posedge clk) disable iff (!rst_n) drain_valid && drain_found);

  c_tie_drain :
  cover property (@(posedge clk) disable iff (!rst_n) drain_valid && drain_tie && drain_found);

endmodule

`ifndef SYNTHESIS
bind nmt_sched_pending nmt_sched_pending_chk #(
    .PENDING(PENDING)
) u_pending_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .outcome_valid (outcome_valid),
    .outcome_tenant(outcome_tenant),
    .release_valid (release_valid),
    .release_tenant(release_tenant),
    .event_valid   (event_valid),
    .event_tenant  (event_tenant),
    .entry_valid   (entry_valid),
    .entry_tenant  (entry_tenant),
    .slot_written  (slot_written),
    .remove        (remove),
    .best_valid    (best_valid),
    .best_tied     (best_tied),
    .take_valid    (take_valid),
    .take_class    (take_class),
    .drain_valid   (drain_valid),
    .drain_tie     (drain_tie),
    .drain_found   (drain_found),
    .full          (full),
    .level         (level)
);
`endif
