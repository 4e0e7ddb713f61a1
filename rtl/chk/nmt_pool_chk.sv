// ============================================================================
// nmt_pool_chk.sv : sublist pool ownership and count checks
// ============================================================================
module nmt_pool_chk #(
    parameter int unsigned POOL_SIZE = 192,
    parameter int unsigned BANKS     = 4
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           init_done,
    input logic                           alloc_ready,
    input logic                           alloc_take,
    input logic [              BANKS-1:0] alloc_avoid,
    input logic [  $clog2(POOL_SIZE)-1:0] alloc_ptr,
    input logic                           free_valid,
    input logic [  $clog2(POOL_SIZE)-1:0] free_ptr,
    input logic [$clog2(POOL_SIZE+1)-1:0] free_count,
    input logic [              BANKS-1:0] preferred
);

  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned COUNT_W = $clog2(POOL_SIZE + 1);

  // --------------------------------------------------------------------------
  // Ownership shadow
  // --------------------------------------------------------------------------
  logic [POOL_SIZE-1:0] taken_q;
  logic [  COUNT_W-1:0] in_use_q;
  logic                 alloc_twice;
  logic                 free_unowned;

  always_comb begin
    alloc_twice  = alloc_take && (32'(alloc_ptr) >= POOL_SIZE || taken_q[alloc_ptr]);
    free_unowned = free_valid && (32'(free_ptr) >= POOL_SIZE || !taken_q[free_ptr]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q  <= '0;
      in_use_q <= '0;
    end else begin
      if (alloc_take && 32'(alloc_ptr) < POOL_SIZE) begin
        taken_q[alloc_ptr] <= 1'b1;
      end
      if (free_valid && 32'(free_ptr) < POOL_SIZE) begin
        taken_q[free_ptr] <= 1'b0;
      end
      in_use_q <= in_use_q + COUNT_W'(alloc_take) - COUNT_W'(free_valid);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> alloc_ready)
  else $error("allocation taken while the pool had none ready");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_twice)
  else $error("sublist %0d allocated while in use", alloc_ptr);

  a_free_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !free_unowned)
  else $error("sublist %0d freed while not in use", free_ptr);

  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done |-> (COUNT_W'(free_count + in_use_q) == COUNT_W'(POOL_SIZE)))
  else $error("pool holds %0d free and %0d in use of %0d", free_count, in_use_q, POOL_SIZE);

  a_quiet_walk :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !alloc_take && !free_valid)
  else $error("pool used before its walk finished");

  a_bank_choice :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_take && (preferred != '0) |-> !alloc_avoid[alloc_ptr[BANK_W-1:0]])
  else $error("sublist %0d taken from an avoided bank", alloc_ptr);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_alloc_and_free :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_take && free_valid);

  c_avoid_unmet :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_take && (preferred == '0));

endmodule

`ifndef SYNTHESIS
bind nmt_pool nmt_pool_chk #(
    .POOL_SIZE(POOL_SIZE),
    .BANKS    (BANKS)
) u_pool_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .init_done  (bus.init_done),
    .alloc_ready(bus.alloc_ready),
    .alloc_take (bus.alloc_take),
    .alloc_avoid(bus.alloc_avoid),
    .alloc_ptr  (bus.alloc_ptr),
    .free_valid (bus.free_valid),
    .free_ptr   (bus.free_ptr),
    .free_count (bus.free_count),
    .preferred  (preferred)
);
`endif
