// ============================================================================
// nmt_ready_weight.sv : tenant ready weight and sigma tables
// ============================================================================
module nmt_ready_weight
  import nmt_pkg::*;
#(
    parameter int unsigned NUM_FLOWS    = nmt_pkg::FLOWS,
    parameter int unsigned NUM_TENANTS  = nmt_pkg::TENANTS,
    parameter int unsigned CHANGE_PORTS = 4,
    parameter int unsigned WEIGHT_READS = 2,
    parameter int unsigned SIGMA_READS  = 1
) (
    nmt_ready_weight_if.unit rw
);

  localparam int unsigned FLOW_ADDR_W = $clog2(NUM_FLOWS);
  localparam int unsigned TENANT_ADDR_W = $clog2(NUM_TENANTS);
  localparam int unsigned PAIRS = (CHANGE_PORTS + 1) / 2;
  localparam int unsigned SUM_W = READY_WEIGHT_W + 1;

  if (CHANGE_PORTS < 1 || CHANGE_PORTS > 8 || NUM_TENANTS > (1 << TENANT_ID_W) ||
      NUM_FLOWS > (1 << FLOW_ID_W)) begin : g_size_check
    $error("nmt_ready_weight: unsupported sizes");
  end

  typedef logic [TENANT_ADDR_W-1:0] tenant_addr_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  logic clk;
  logic rst_n;

  assign clk   = rw.clk;
  assign rst_n = rw.rst_n;

  // Ids are cut to the table sizes of the build.
  /* verilator lint_off UNUSEDSIGNAL */
  tenant_id_t change_tenant     [CHANGE_PORTS];
  tenant_id_t sigma_read_tenant [ SIGMA_READS];
  flow_id_t   weight_write_flow;
  flow_id_t   weight_read_flow  [WEIGHT_READS];
  /* verilator lint_on UNUSEDSIGNAL */

  assign change_tenant     = rw.change_tenant;
  assign sigma_read_tenant = rw.sigma_read_tenant;
  assign weight_write_flow = rw.weight_write_flow;
  assign weight_read_flow  = rw.weight_read_flow;

  // --------------------------------------------------------------------------
  // Change intake
  // --------------------------------------------------------------------------
  logic          [CHANGE_PORTS-1:0] intake_valid;
  tenant_addr_t                     intake_tenant[CHANGE_PORTS];
  weight_delta_t                    intake_delta [CHANGE_PORTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      intake_valid <= '0;
    end else begin
      intake_valid <= rw.change_valid;
    end
    for (int p = 0; p < CHANGE_PORTS; p++) begin
      intake_tenant[p] <= tenant_addr_t'(change_tenant[p]);
      intake_delta[p]  <= rw.change_delta[p];
    end
  end

  // --------------------------------------------------------------------------
  // Same-cycle merge
  // --------------------------------------------------------------------------
  // Every port sums the changes of all ports on its tenant, in two adder
  // levels, so that same-tenant ports leave one value. Only the lowest such
  // port carries it on to the reciprocal.
  logic         [CHANGE_PORTS-1:0] pair_valid;
  logic         [CHANGE_PORTS-1:0] pair_leader;
  tenant_addr_t                    pair_tenant [CHANGE_PORTS];
  sum_t                            pair_sum    [CHANGE_PORTS] [PAIRS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_valid <= '0;
    end else begin
      pair_valid <= intake_valid;
    end
    for (int p = 0; p < CHANGE_PORTS; p++) begin
      pair_tenant[p] <= intake_tenant[p];
      pair_leader[p] <= 1'b1;
      for (int q = 0; q < p; q++) begin
        if (intake_valid[q] && (intake_tenant[q] == intake_tenant[p])) begin
          pair_leader[p] <= 1'b0;
        end
      end
      for (int k = 0; k < PAIRS; k++) begin
        sum_t pair;
        pair = '0;
        for (int q = 2 * k; q < 2 * k + 2 && q < CHANGE_PORTS; q++) begin
          if (intake_valid[q] && (intake_tenant[q] == intake_tenant[p])) begin
            pair = pair + sum_t'(intake_delta[q]);
          end
        end
        pair_sum[p][k] <= pair;
      end
    end
  end

  logic         [CHANGE_PORTS-1:0] merge_valid;
  logic         [CHANGE_PORTS-1:0] merge_leader;
  tenant_addr_t                    merge_tenant [CHANGE_PORTS];
  sum_t                            merge_delta  [CHANGE_PORTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_valid <= '0;
    end else begin
      merge_valid <= pair_valid;
    end
    for (int p = 0; p < CHANGE_PORTS; p++) begin
      sum_t total;
      total = '0;
      for (int k = 0; k < PAIRS; k++) begin
        total = total + pair_sum[p][k];
      end
      merge_tenant[p] <= pair_tenant[p];
      merge_leader[p] <= pair_leader[p];
      merge_delta[p]  <= total;
    end
  end

  // --------------------------------------------------------------------------
  // Ready weight update
  // --------------------------------------------------------------------------
  // The read, add and write of one tenant fit one cycle, so a change of the
  // next cycle reads the new value with no forwarding.
  ready_weight_t                    ready_weight_q[ NUM_TENANTS];
  sum_t                             updated       [CHANGE_PORTS];
  logic          [CHANGE_PORTS-1:0] recip_start;

  always_comb begin
    for (int p = 0; p < CHANGE_PORTS; p++) begin
      updated[p]     = sum_t'({1'b0, ready_weight_q[merge_tenant[p]]}) + merge_delta[p];
      recip_start[p] = merge_valid[p] && merge_leader[p];
    end
  end

  // Ports on one tenant write the same value.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        ready_weight_q[t] <= '0;
      end
    end else begin
      for (int p = 0; p < CHANGE_PORTS; p++) begin
        if (merge_valid[p]) begin
          ready_weight_q[merge_tenant[p]] <= READY_WEIGHT_W'(updated[p]);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reciprocals
  // --------------------------------------------------------------------------
  logic          [CHANGE_PORTS-1:0] sigma_valid;
  ready_weight_t                    sigma_weight[CHANGE_PORTS];
  tenant_addr_t                     sigma_tenant[CHANGE_PORTS];
  ready_sigma_t                     sigma_value [CHANGE_PORTS];

  for (genvar p = 0; p < CHANGE_PORTS; p++) begin : g_recip
    nmt_ready_weight_recip #(
        .ID_W(TENANT_ADDR_W)
    ) u_recip (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (recip_start[p]),
        .in_weight (READY_WEIGHT_W'(updated[p])),
        .in_tag    (merge_tenant[p]),
        .out_valid (sigma_valid[p]),
        .out_weight(sigma_weight[p]),
        .out_tag   (sigma_tenant[p]),
        .out_sigma (sigma_value[p])
    );
  end

  // --------------------------------------------------------------------------
  // Sigma in force
  // --------------------------------------------------------------------------
  // Results leave the reciprocals in the order of their changes, and one
  // tenant has at most one result a cycle.
  ready_sigma_t sigma_q[NUM_TENANTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        sigma_q[t] <= '0;
      end
    end else begin
      for (int p = 0; p < CHANGE_PORTS; p++) begin
        if (sigma_valid[p]) begin
          sigma_q[sigma_tenant[p]] <= sigma_value[p];
        end
      end
    end
  end

  for (genvar r = 0; r < SIGMA_READS; r++) begin : g_sigma_read
    assign rw.sigma_read_value[r] = sigma_q[tenant_addr_t'(sigma_read_tenant[r])];
  end

  // --------------------------------------------------------------------------
  // Flow weights
  // --------------------------------------------------------------------------
  // One copy per read port, all written together. Only added flows are
  // read, and each is written at its add, so the table needs no walk.
  for (genvar r = 0; r < WEIGHT_READS; r++) begin : g_weight_copy
    nmt_ram_1r1w #(
        .WIDTH(FLOW_WEIGHT_W),
        .DEPTH(NUM_FLOWS)
    ) u_weight_ram (
        .clk    (clk),
        .rd_en  (rw.weight_read_valid[r]),
        .rd_addr(FLOW_ADDR_W'(weight_read_flow[r])),
        .rd_data(rw.weight_read_value[r]),
        .wr_en  (rw.weight_write_valid),
        .wr_addr(FLOW_ADDR_W'(weight_write_flow)),
        .wr_data(rw.weight_write_value)
    );
  end

endmodule
