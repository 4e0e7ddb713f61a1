// ============================================================================
// nmt_sync.sv : multi-flop synchronizer for asynchronous single bits
// ============================================================================
module nmt_sync #(
    parameter int unsigned             WIDTH       = 1,
    parameter int unsigned             STAGES      = 2,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] async_in,
    output logic [WIDTH-1:0] sync_out
);

  // Each bit is synchronized on its own, so a bus that changes several bits
  // at once may be seen for one cycle with only some of them changed.
  logic [WIDTH-1:0] stage_q[STAGES];

  if (STAGES < 2) begin : g_stages_check
    $error("nmt_sync: STAGES must be at least 2");
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < STAGES; stage++) begin
        stage_q[stage] <= RESET_VALUE;
      end
    end else begin
      stage_q[0] <= async_in;
      for (int unsigned stage = 1; stage < STAGES; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  assign sync_out = stage_q[STAGES-1];

endmodule
