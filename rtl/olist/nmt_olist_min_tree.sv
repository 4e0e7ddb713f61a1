// ============================================================================
// nmt_olist_min_tree.sv : pipelined wrap-safe minimum with index
// ============================================================================
module nmt_olist_min_tree
  import nmt_pkg::*;
#(
    parameter int unsigned N = 32
) (
    input  logic                 clk,
    input  logic                 en,
    input  logic [        N-1:0] in_valid,
    input  key_t                 in_key   [N],
    output logic                 out_valid,
    output key_t                 out_key,
    output logic [$clog2(N)-1:0] out_index
);

  localparam int unsigned LEVELS = $clog2(N);
  localparam int unsigned IDX_W = $clog2(N);

  if (N < 2 || (1 << LEVELS) != N) begin : g_size_check
    $error("nmt_olist_min_tree: N must be a power of two and at least 2");
  end

  logic             node_valid[LEVELS+1][N];
  key_t             node_key  [LEVELS+1][N];
  logic [IDX_W-1:0] node_index[LEVELS+1][N];

  // Leaves
  for (genvar leaf = 0; leaf < N; leaf++) begin : g_leaf
    assign node_valid[0][leaf] = in_valid[leaf];
    assign node_key[0][leaf]   = in_key[leaf];
    assign node_index[0][leaf] = IDX_W'(leaf);
  end

  // One compare level per stage, ties to the lower index
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned NODES = N >> (level + 1);

    for (genvar node = 0; node < NODES; node++) begin : g_node
      logic take_left;

      assign take_left = node_valid[level][2*node] && (!node_valid[level][2*node+1] || key_le(
          node_key[level][2*node], node_key[level][2*node+1]
      ));

      always_ff @(posedge clk) begin
        if (en) begin
          node_valid[level+1][node] <= node_valid[level][2*node] || node_valid[level][2*node+1];
          node_key[level+1][node]   <= take_left ? node_key[level][2*node]
                                                 : node_key[level][2*node+1];
          node_index[level+1][node] <= take_left ? node_index[level][2*node]
                                                 : node_index[level][2*node+1];
        end
      end
    end

    for (genvar node = NODES; node < N; node++) begin : g_unused
      assign node_valid[level+1][node] = 1'b0;
      assign node_key[level+1][node]   = '0;
      assign node_index[level+1][node] = '0;
    end
  end

  assign out_valid = node_valid[LEVELS][0];
  assign out_key   = node_key[LEVELS][0];
  assign out_index = node_index[LEVELS][0];

endmodule
