// ============================================================================
// nmt_pool.sv : sublist free lists, one per RAM bank
// ============================================================================
module nmt_pool #(
    parameter int unsigned POOL_SIZE = 192,
    parameter int unsigned BANKS     = 4
) (
    input logic            clk,
    input logic            rst_n,
          nmt_pool_if.pool bus
);

  localparam int unsigned PTR_W = (POOL_SIZE > 1) ? $clog2(POOL_SIZE) : 1;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned BANK_PTRS = (POOL_SIZE + BANKS - 1) / BANKS;
  localparam int unsigned LIST_DEPTH = (BANK_PTRS < 2) ? 2 : BANK_PTRS;
  localparam int unsigned LEVEL_W = $clog2(LIST_DEPTH + 1);
  localparam int unsigned COUNT_W = $clog2(POOL_SIZE + 1);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(POOL_SIZE - 1);

  if (BANKS < 2 || (1 << BANK_W) != BANKS) begin : g_banks_check
    $error("nmt_pool: BANKS must be a power of two and at least 2");
  end

  if (bus.PTR_W != PTR_W || bus.BANKS != BANKS || bus.COUNT_W != COUNT_W) begin : g_if_check
    $error("nmt_pool: interface parameters do not match POOL_SIZE and BANKS");
  end

  // --------------------------------------------------------------------------
  // Initialization walk
  // --------------------------------------------------------------------------
  logic             walk_active_q;
  logic [PTR_W-1:0] walk_ptr_q;
  logic             init_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_active_q <= 1'b1;
      walk_ptr_q    <= '0;
      init_done_q   <= 1'b0;
    end else if (walk_active_q) begin
      walk_ptr_q <= walk_ptr_q + PTR_W'(1);
      if (walk_ptr_q == LAST_PTR) begin
        walk_active_q <= 1'b0;
        init_done_q   <= 1'b1;
      end
    end
  end

  assign bus.init_done = init_done_q;

  // --------------------------------------------------------------------------
  // Bank choice
  // --------------------------------------------------------------------------
  logic [  BANKS-1:0] avail;
  logic [  BANKS-1:0] preferred;
  logic [  BANKS-1:0] candidates;
  logic [ BANK_W-1:0] start_q;
  logic [ BANK_W-1:0] chosen;
  logic [  PTR_W-1:0] head_ptr   [BANKS];
  logic [LEVEL_W-1:0] level      [BANKS];

  assign preferred  = avail & ~bus.alloc_avoid;
  assign candidates = (preferred != '0) ? preferred : avail;

  // Round-robin start, so that allocations spread over the banks
  always_comb begin
    chosen = start_q;
    for (int unsigned offset = BANKS; offset > 0; offset--) begin
      if (candidates[BANK_W'(start_q+BANK_W'(offset-1))]) begin
        chosen = BANK_W'(start_q + BANK_W'(offset - 1));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q <= '0;
    end else if (bus.alloc_take) begin
      start_q <= chosen + BANK_W'(1);
    end
  end

  assign bus.alloc_ready = init_done_q && (avail != '0);
  assign bus.alloc_ptr   = head_ptr[chosen];

  // --------------------------------------------------------------------------
  // Free lists
  // --------------------------------------------------------------------------
  logic [PTR_W-1:0] push_ptr;
  logic             push_valid;

  assign push_valid = walk_active_q || bus.free_valid;
  assign push_ptr   = walk_active_q ? walk_ptr_q : bus.free_ptr;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic push;
    logic pop;

    // Each list holds only its own bank's pointers, so it never fills.
    /* verilator lint_off UNUSEDSIGNAL */
    logic in_ready;
    logic full;
    logic empty;
    /* verilator lint_on UNUSEDSIGNAL */

    assign push = push_valid && (push_ptr[BANK_W-1:0] == BANK_W'(bank));
    assign pop  = bus.alloc_take && (chosen == BANK_W'(bank));

    nmt_fifo #(
        .WIDTH      (PTR_W),
        .DEPTH      (LIST_DEPTH),
        .RAM_STORAGE(1'b1)
    ) u_list (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (push),
        .in_ready (in_ready),
        .in_data  (push_ptr),
        .out_valid(avail[bank]),
        .out_ready(pop),
        .out_data (head_ptr[bank]),
        .level    (level[bank]),
        .full     (full),
        .empty    (empty)
    );
  end

  // --------------------------------------------------------------------------
  // Free count
  // --------------------------------------------------------------------------
  always_comb begin
    bus.free_count = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      bus.free_count = bus.free_count + COUNT_W'(level[bank]);
    end
  end

endmodule
