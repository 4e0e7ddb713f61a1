// ============================================================================
// nmt_ready_weight.sv : tenant ready weight and charge sigma
// ============================================================================
module nmt_ready_weight
  import nmt_pkg::*;
#(
    parameter int unsigned NUM_FLOWS    = nmt_pkg::FLOWS,
    parameter int unsigned NUM_TENANTS  = nmt_pkg::TENANTS,
    parameter int unsigned CHANGE_PORTS = 4,
    parameter int unsigned WEIGHT_READS = 2,
    parameter int unsigned CHARGE_PORTS = 1
) (
    nmt_ready_weight_if.unit rw
);

  localparam int unsigned FLOW_ADDR_W = $clog2(NUM_FLOWS);
  localparam int unsigned TENANT_ADDR_W = $clog2(NUM_TENANTS);
  localparam int unsigned PAIRS = (CHANGE_PORTS + 1) / 2;
  localparam int unsigned SUM_W = READY_WEIGHT_W + 1;

  if (CHANGE_PORTS < 1 || CHANGE_PORTS > 8 || CHARGE_PORTS < 1 ||
      NUM_TENANTS > (1 << TENANT_ID_W) || NUM_FLOWS > (1 << FLOW_ID_W)) begin : g_size_check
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
  tenant_id_t charge_tenant     [CHARGE_PORTS];
  flow_id_t   weight_write_flow;
  flow_id_t   weight_read_flow  [WEIGHT_READS];
  /* verilator lint_on UNUSEDSIGNAL */

  assign change_tenant     = rw.change_tenant;
  assign charge_tenant     = rw.charge_tenant;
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
  // levels, so that same-tenant ports leave one value.
  logic         [CHANGE_PORTS-1:0] pair_valid;
  tenant_addr_t                    pair_tenant[CHANGE_PORTS];
  sum_t                            pair_sum   [CHANGE_PORTS] [PAIRS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_valid <= '0;
    end else begin
      pair_valid <= intake_valid;
    end
    for (int p = 0; p < CHANGE_PORTS; p++) begin
      pair_tenant[p] <= intake_tenant[p];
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
  tenant_addr_t                    merge_tenant[CHANGE_PORTS];
  sum_t                            merge_delta [CHANGE_PORTS];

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
      merge_delta[p]  <= total;
    end
  end

  // --------------------------------------------------------------------------
  // Ready weight update
  // --------------------------------------------------------------------------
  // The read, add and write of one tenant fit one cycle, so a change of the
  // next cycle reads the new value with no forwarding.
  ready_weight_t ready_weight_q[ NUM_TENANTS];
  sum_t          updated       [CHANGE_PORTS];

  always_comb begin
    for (int p = 0; p < CHANGE_PORTS; p++) begin
      updated[p] = sum_t'({1'b0, ready_weight_q[merge_tenant[p]]}) + merge_delta[p];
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
  // Sigma of each charge
  // --------------------------------------------------------------------------
  // A charge reads W_t from the flops in its own cycle, so it sees every
  // change presented READY_WEIGHT_LATENCY or more cycles earlier and none
  // later.
  logic          [CHARGE_PORTS-1:0] sigma_valid;
  ready_weight_t                    sigma_weight[CHARGE_PORTS];
  ready_sigma_t                     sigma_value [CHARGE_PORTS];

  for (genvar c = 0; c < CHARGE_PORTS; c++) begin : g_charge
    tenant_addr_t tenant;

    assign tenant = tenant_addr_t'(charge_tenant[c]);

    nmt_ready_weight_recip u_recip (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (rw.charge_valid[c]),
        .in_weight (ready_weight_q[tenant]),
        .out_valid (sigma_valid[c]),
        .out_weight(sigma_weight[c]),
        .out_sigma (sigma_value[c])
    );

    assign rw.sigma_valid[c]  = sigma_valid[c];
    assign rw.sigma_value[c]  = sigma_value[c];
    assign rw.sigma_weight[c] = sigma_weight[c];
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
