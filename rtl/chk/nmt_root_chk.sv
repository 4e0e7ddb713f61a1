// ============================================================================
// nmt_root_chk.sv : class root offer, charge and register checks
// ============================================================================
module nmt_root_chk
  import nmt_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic      [        CLASSES-1:0] ready,
    input logic      [        CLASSES-1:0] class_ready,
    input logic                            take_valid,
    input class_id_t                       take_class,
    input logic                            dec_valid,
    input logic                            charge_valid,
    input len_t                            charge_len,
    input logic      [        CLASSES-1:0] xoff_sync,
    input logic      [        CLASSES-1:0] xoff_seen,
    input logic      [        CLASSES-1:0] shape,
    input logic      [        CLASSES-1:0] negative,
    input logic                            cpl_underflow,
    input logic      [      3*CLASSES-1:0] wide_change,
    input logic                            length_missing,
    input logic                            length_overflow,
    input logic      [$clog2(N_VIS+1)-1:0] length_level,
    input logic                            length_full,
    input logic                            length_empty
);

  localparam int unsigned OWED_W = $clog2(N_VIS + 1) + 1;

  // Decisions whose length has not arrived
  logic [OWED_W-1:0] owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      owed <= owed + OWED_W'(dec_valid) - OWED_W'(charge_valid);
    end
  end

  // --------------------------------------------------------------------------
  // Offer and decision
  // --------------------------------------------------------------------------
  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !take_valid && class_ready == '0)
  else $error("class offered during reset");

  a_decision_offered :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> take_valid)
  else $error("decision issued with no class offered");

  a_strict_priority :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_valid == (ready != '0) &&
      (!take_valid || (ready[take_class] && (ready & ((CLASSES'(1) << take_class) - 1'b1)) == '0)))
  else $error("class %0d offered, ready classes %b", take_class, ready);

  a_ready_reported :
  assert property (@(posedge clk) disable iff (!rst_n) class_ready == ready)
  else $error("class_ready %b differs from ready %b", class_ready, ready);

  a_shaped_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n) (ready & shape & negative) == '0)
  else $error("shaped class with negative tokens offered");

  // --------------------------------------------------------------------------
  // Charges
  // --------------------------------------------------------------------------
  a_length_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) !length_missing)
  else $error("decision length not delivered in time");

  a_length_room :
  assert property (@(posedge clk) disable iff (!rst_n) !length_overflow)
  else $error("length queue full");

  a_length_after_decision :
  assert property (@(posedge clk) disable iff (!rst_n) charge_valid |-> (owed != '0 || dec_valid))
  else $error("length delivered with no decision waiting for it");

  a_length_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      !length_full && length_empty == (length_level == '0) && 32'(length_level) <= N_VIS - 4)
  else $error("length queue holds %0d lengths", length_level);

  a_length_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      charge_valid |-> charge_len >= len_t'(LEN_MIN) && charge_len <= len_t'(LEN_MAX))
  else $error("charged length %0d out of range", charge_len);

  // --------------------------------------------------------------------------
  // Registers and pause
  // --------------------------------------------------------------------------
  a_one_wide_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wide_change))
  else $error("several class registers changed in one cycle: %b", wide_change);

  // verilog_format: off
  property p_xoff_seen;
    @(posedge clk) disable iff (!rst_n) $past(rst_n) |-> xoff_seen == $past(xoff_sync);
  endproperty
  // verilog_format: on

  a_xoff_seen :
  assert property (p_xoff_seen)
  else $error("pause seen %b does not follow the synchronizer", xoff_seen);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_shaped_negative :
  cover property (@(posedge clk) disable iff (!rst_n) (shape & negative) != '0);

  c_underflow :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_underflow);

  c_lower_class_taken :
  cover property (@(posedge clk) disable iff (!rst_n) dec_valid && take_class != '0);

  c_paused :
  cover property (@(posedge clk) disable iff (!rst_n) xoff_seen != '0);

endmodule

`ifndef SYNTHESIS
bind nmt_root nmt_root_chk u_root_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ready          (ready),
    .class_ready    (root.class_ready),
    .take_valid     (root.take_valid),
    .take_class     (root.take_class),
    .dec_valid      (root.dec_valid),
    .charge_valid   (root.charge_valid),
    .charge_len     (root.charge_len),
    .xoff_sync      (root.xoff_sync),
    .xoff_seen      (root.xoff_seen),
    .shape          (shape_q),
    .negative       (negative),
    .cpl_underflow  (root.cpl_underflow),
    .wide_change    (wide_change),
    .length_missing (length_missing),
    .length_overflow(length_overflow),
    .length_level   (length_level),
    .length_full    (length_full),
    .length_empty   (length_empty)
);
`endif
