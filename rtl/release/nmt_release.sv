// ============================================================================
// nmt_release.sv : release list of flows and tenants waiting on real time
// ============================================================================
module nmt_release
  import nmt_pkg::*;
  import nmt_release_pkg::*;
#(
    parameter int unsigned NUM_FLOWS   = nmt_pkg::FLOWS,
    parameter int unsigned NUM_TENANTS = nmt_pkg::TENANTS
) (
    nmt_release_if.unit bus
);

  localparam int unsigned FLOW_GROUPS = NUM_FLOWS / CHILDREN_PER_GROUP;
  localparam int unsigned GROUPS = FLOW_GROUPS + 1;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned FLOW_GROUP_W = $clog2(FLOW_GROUPS);
  localparam int unsigned POOL_SIZE = 2 * (NUM_FLOWS + NUM_TENANTS) / SUBLIST_ENTRIES + GROUPS;

  if (FLOW_GROUPS < 2 || (1 << FLOW_GROUP_W) != FLOW_GROUPS) begin : g_size_check
    $error("nmt_release: NUM_FLOWS must be a power of two of at least 2,048");
  end
  if (NUM_TENANTS > CHILDREN_PER_GROUP) begin : g_tenant_check
    $error("nmt_release: NUM_TENANTS must not exceed one group");
  end

  logic clk;
  logic rst_n;

  assign clk   = bus.clk;
  assign rst_n = bus.rst_n;

  // --------------------------------------------------------------------------
  // Ordered-list engine
  // --------------------------------------------------------------------------
  nmt_olist_if #(
      .PARENT_W(GROUP_W),
      .TAG_W   (RELEASE_TAG_W),
      .HEAD_N  (RELEASE_HEAD_N)
  ) list_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  nmt_olist #(
      .PARENTS  (GROUPS),
      .POOL_SIZE(POOL_SIZE),
      .LOC_EN   (1'b0),
      .PARENT_W (GROUP_W),
      .TAG_W    (RELEASE_TAG_W),
      .HEAD_N   (RELEASE_HEAD_N)
  ) u_list (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (list_bus.engine)
  );

  // --------------------------------------------------------------------------
  // Release logic
  // --------------------------------------------------------------------------
  nmt_release_core #(
      .NUM_FLOWS  (NUM_FLOWS),
      .NUM_TENANTS(NUM_TENANTS)
  ) u_core (
      .bus     (bus),
      .list_bus(list_bus.client)
  );

endmodule
