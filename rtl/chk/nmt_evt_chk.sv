// ============================================================================
// nmt_evt_chk.sv : event queue and grant channel assertions
// ============================================================================
module nmt_evt_chk
  import nmt_pkg::*;
#(
    parameter int unsigned EVENT_DEPTH = 32,
    parameter int unsigned GRANT_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic                               evt_valid,
    input logic                               evt_ready,
    input logic   [$clog2(EVENT_DEPTH+1)-1:0] event_level,
    input logic                               event_full,
    input logic                               event_empty,
    input logic                               grant_push,
    input logic                               grant_in_ready,
    input logic   [$clog2(GRANT_DEPTH+1)-1:0] grant_level,
    input logic                               grant_full,
    input logic                               grant_empty,
    input logic                               gnt_valid,
    input logic                               gnt_ready,
    input grant_t                             grant_head,
    input logic                               cpl_ready
);

  // --------------------------------------------------------------------------
  // Ports closed until the walk ends
  // --------------------------------------------------------------------------
  a_closed_in_walk :
  assert property (@(posedge clk) !init_done |-> !evt_ready && !cpl_ready)
  else $error("event or completion port open during reset or the walk");

  a_ready_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> evt_ready == !event_full)
  else $error("evt_ready low with room in the event queue");

  a_event_level :
  assert property (@(posedge clk) disable iff (!rst_n) event_empty == (event_level == '0))
  else $error("event queue level and empty flag disagree");

  // --------------------------------------------------------------------------
  // Grant FIFO and channel
  // --------------------------------------------------------------------------
  a_grant_room :
  assert property (@(posedge clk) disable iff (!rst_n) grant_push |-> grant_in_ready)
  else $error("grant FIFO overflow");

  a_grant_level :
  assert property (@(posedge clk) disable iff (!rst_n) (grant_full == (grant_level == ($clog2(
      GRANT_DEPTH + 1
  ))'(GRANT_DEPTH))) && (gnt_valid == !grant_empty))
  else $error("grant FIFO level and flags disagree");

  a_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid && !gnt_ready |=> gnt_valid &&
      $stable(
      grant_head
  ))
  else $error("grant dropped or changed before its transfer");

  // Grants leave in decision order, one decision per cycle at most, so their
  // times strictly increase.
  time_ns_t last_time_q;
  logic     last_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_time_q  <= '0;
    end else if (gnt_valid && gnt_ready) begin
      last_valid_q <= 1'b1;
      last_time_q  <= grant_head.time_ns;
    end
  end

  a_grant_order :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid && last_valid_q |->
      grant_head.time_ns > last_time_q)
  else $error("grant time %0d not after the previous grant %0d", grant_head.time_ns, last_time_q);

  c_event_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) evt_valid && !evt_ready && init_done);

endmodule

`ifndef SYNTHESIS
bind nmt_evt nmt_evt_chk #(
    .EVENT_DEPTH(EVENT_DEPTH),
    .GRANT_DEPTH(GRANT_DEPTH)
) u_evt_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (init_done),
    .evt_valid     (evt_valid),
    .evt_ready     (evt_ready),
    .event_level   (event_level),
    .event_full    (event_full),
    .event_empty   (event_empty),
    .grant_push    (sched.grant_push),
    .grant_in_ready(grant_in_ready),
    .grant_level   (grant_level),
    .grant_full    (grant_full),
    .grant_empty   (grant_empty),
    .gnt_valid     (gnt_valid),
    .gnt_ready     (gnt_ready),
    .grant_head    (grant_head),
    .cpl_ready     (cpl_ready)
);
`endif
