// ============================================================================
// nmt_olist_min_tree.sv : pipelined wrap-safe minimum with index
// ============================================================================
module nmt_olist_min_tree
  import nmt_pkg::*;
#(
    parameter int unsigned N      = 32,
    parameter int unsigned RADIX  = 8,
    parameter int unsigned STAGES = 2
) (
    input  logic                 clk,
    input  logic                 en,
    input  logic [        N-1:0] in_valid,
    input  key_t                 in_key   [N],
    output logic                 out_valid,
    output key_t                 out_key,
    output logic [$clog2(N)-1:0] out_index
);

  localparam int unsigned IDX_W = $clog2(N);
  localparam int unsigned RADIX_W = $clog2(RADIX);
  localparam int unsigned LEVELS = (IDX_W + RADIX_W - 1) / RADIX_W;
  localparam int unsigned DELAY = STAGES - LEVELS;

  if (N < 2 || (1 << IDX_W) != N) begin : g_size_check
    $error("nmt_olist_min_tree: N must be a power of two and at least 2");
  end
  if (RADIX < 2 || (1 << RADIX_W) != RADIX) begin : g_radix_check
    $error("nmt_olist_min_tree: RADIX must be a power of two and at least 2");
  end
  if (STAGES < LEVELS) begin : g_stages_check
    $error("nmt_olist_min_tree: STAGES is below the number of levels");
  end

  // --------------------------------------------------------------------------
  // Group sizes
  // --------------------------------------------------------------------------
  // A level of groups of g members costs inputs x (g - 1) / 2 compares, so
  // with two levels a small first group and a large last one is cheaper
  // (76 compares instead of 118 at N = 32, 216 instead of 252 at N = 64).
  // The last group is kept to at most twice RADIX for its select depth.
  // Deeper trees keep RADIX on every level but the last.
  function automatic int unsigned first_bits();
    int unsigned     best;
    longint unsigned best_cost;
    best      = RADIX_W;
    best_cost = '1;
    for (int unsigned bits = 1; bits < IDX_W; bits++) begin
      longint unsigned cost;
      cost = 64'(N) * 64'((1 << bits) - 1) + 64'(N >> bits) * 64'((1 << (IDX_W - bits)) - 1);
      if (bits <= RADIX_W && IDX_W - bits <= RADIX_W + 1 && cost < best_cost) begin
        best      = bits;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  function automatic int unsigned level_bits(int unsigned level);
    int unsigned used;
    if (LEVELS == 1) begin
      return IDX_W;
    end
    if (LEVELS == 2) begin
      return (level == 0) ? first_bits() : IDX_W - first_bits();
    end
    used = level * RADIX_W;
    return (IDX_W - used < RADIX_W) ? IDX_W - used : RADIX_W;
  endfunction

  function automatic int unsigned bits_before(int unsigned level);
    int unsigned total;
    total = 0;
    for (int unsigned earlier = 0; earlier < level; earlier++) begin
      total += level_bits(earlier);
    end
    return total;
  endfunction

  logic             node_valid[LEVELS+1][N];
  key_t             node_key  [LEVELS+1][N];
  logic [IDX_W-1:0] node_index[LEVELS+1][N];

  // Leaves
  for (genvar leaf = 0; leaf < N; leaf++) begin : g_leaf
    assign node_valid[0][leaf] = in_valid[leaf];
    assign node_key[0][leaf]   = in_key[leaf];
    assign node_index[0][leaf] = IDX_W'(leaf);
  end

  // --------------------------------------------------------------------------
  // Levels
  // --------------------------------------------------------------------------
  // One level of compares per stage. Every pair of members is compared once
  // in parallel, and the member that no other beats wins, so a level costs
  // one compare and a one-hot select. Ties go to the lower index.
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned INPUTS = N >> bits_before(level);
    localparam int unsigned GROUP = 1 << level_bits(level);
    localparam int unsigned NODES = INPUTS / GROUP;

    for (genvar node = 0; node < NODES; node++) begin : g_node
      logic             member_valid[GROUP];
      key_t             member_key  [GROUP];
      logic [GROUP-1:0] wins;
      logic             group_valid;
      key_t             win_key;
      logic [IDX_W-1:0] win_index;

      always_comb begin
        for (int unsigned member = 0; member < GROUP; member++) begin
          member_valid[member] = node_valid[level][node*GROUP+member];
          member_key[member]   = node_key[level][node*GROUP+member];
          wins[member]         = member_valid[member];
        end

        // Pairs
        for (int unsigned first = 0; first < GROUP; first++) begin
          for (int unsigned second = first + 1; second < GROUP; second++) begin
            logic second_ahead;
            second_ahead = key_lt(member_key[second], member_key[first]);
            if (member_valid[second] && second_ahead) begin
              wins[first] = 1'b0;
            end
            if (member_valid[first] && !second_ahead) begin
              wins[second] = 1'b0;
            end
          end
        end

        // Winner
        group_valid = 1'b0;
        win_key     = '0;
        win_index   = '0;
        for (int unsigned member = 0; member < GROUP; member++) begin
          group_valid = group_valid || member_valid[member];
          if (wins[member]) begin
            win_key   = win_key | member_key[member];
            win_index = win_index | node_index[level][node*GROUP+member];
          end
        end
      end

      always_ff @(posedge clk) begin
        if (en) begin
          node_valid[level+1][node] <= group_valid;
          node_key[level+1][node]   <= win_key;
          node_index[level+1][node] <= win_index;
        end
      end
    end

    for (genvar node = NODES; node < N; node++) begin : g_unused
      assign node_valid[level+1][node] = 1'b0;
      assign node_key[level+1][node]   = '0;
      assign node_index[level+1][node] = '0;
    end
  end

  // Result, delayed to the stage that reads it
  logic             delay_valid[DELAY+1];
  key_t             delay_key  [DELAY+1];
  logic [IDX_W-1:0] delay_index[DELAY+1];

  assign delay_valid[0] = node_valid[LEVELS][0];
  assign delay_key[0]   = node_key[LEVELS][0];
  assign delay_index[0] = node_index[LEVELS][0];

  for (genvar stage = 0; stage < DELAY; stage++) begin : g_delay
    always_ff @(posedge clk) begin
      if (en) begin
        delay_valid[stage+1] <= delay_valid[stage];
        delay_key[stage+1]   <= delay_key[stage];
        delay_index[stage+1] <= delay_index[stage];
      end
    end
  end

  assign out_valid = delay_valid[DELAY];
  assign out_key   = delay_key[DELAY];
  assign out_index = delay_index[DELAY];

endmodule
