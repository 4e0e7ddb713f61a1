// ============================================================================
// nmt_pool_fv_harness.sv : sublist pool proof harness
// ============================================================================
module nmt_pool_fv_harness #(
    parameter int unsigned POOL_SIZE = 8,
    parameter int unsigned BANKS     = 2
) (
    input logic clk,
    input logic rst_n,

    // Caller choices
    input logic                         take_in,
    input logic [            BANKS-1:0] avoid_in,
    input logic                         free_in,
    input logic [$clog2(POOL_SIZE)-1:0] free_ptr_in
);

  localparam int unsigned PTR_W = $clog2(POOL_SIZE);
  localparam int unsigned COUNT_W = $clog2(POOL_SIZE + 1);

  // ==========================================================================
  // Pool
  // ==========================================================================
  nmt_pool_if #(
      .PTR_W  (PTR_W),
      .BANKS  (BANKS),
      .COUNT_W(COUNT_W)
  ) bus ();

  nmt_pool #(
      .POOL_SIZE(POOL_SIZE),
      .BANKS    (BANKS)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (bus)
  );

  // ==========================================================================
  // Caller
  // ==========================================================================
  // A caller takes only what is offered and frees only what it holds.
  logic [POOL_SIZE-1:0] used_q;
  logic [  COUNT_W-1:0] used_count;
  logic                 take;
  logic                 release_ptr;

  assign take = rst_n && take_in && bus.alloc_ready;
  assign release_ptr = rst_n && bus.init_done && free_in && 32'(free_ptr_in) < POOL_SIZE &&
      used_q[free_ptr_in];

  assign bus.alloc_take = take;
  assign bus.alloc_avoid = avoid_in;
  assign bus.free_valid = release_ptr;
  assign bus.free_ptr = free_ptr_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q <= '0;
    end else begin
      if (release_ptr) begin
        used_q[free_ptr_in] <= 1'b0;
      end
      if (take) begin
        used_q[bus.alloc_ptr] <= 1'b1;
      end
    end
  end

  always_comb begin
    used_count = '0;
    for (int unsigned ptr = 0; ptr < POOL_SIZE; ptr++) begin
      used_count = used_count + COUNT_W'(used_q[ptr]);
    end
  end

  // ==========================================================================
  // Checked conditions
  // ==========================================================================
  logic check_en;
  logic offered_in_range;
  logic offered_free;
  logic counts_conserved;
  logic ready_when_free;

  always_comb begin
    check_en         = rst_n && bus.init_done;
    offered_in_range = !bus.alloc_ready || 32'(bus.alloc_ptr) < POOL_SIZE;
    offered_free     = !bus.alloc_ready || !used_q[bus.alloc_ptr];
    counts_conserved = COUNT_W'(bus.free_count + used_count) == COUNT_W'(POOL_SIZE);
    ready_when_free  = !bus.alloc_ready || bus.free_count != '0;
  end

`ifdef FORMAL
  // ==========================================================================
  // Proof obligations
  // ==========================================================================
  // Reset in the first cycle only
  logic started_q;

  initial started_q = 1'b0;

  always_comb begin
    assume (started_q == rst_n);
  end

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    a_offered_in_range : assert (!check_en || offered_in_range);
    a_offered_free : assert (!check_en || offered_free);
    a_counts_conserved : assert (!check_en || counts_conserved);
    a_ready_when_free : assert (!check_en || ready_when_free);
  end
`endif

endmodule
