// ============================================================================
// nmt_olist_arbiter.sv : request port choice with a maintenance share
// ============================================================================
module nmt_olist_arbiter #(
    parameter int unsigned MNT_SHARE = 4
) (
    input logic clk,
    input logic rst_n,

    // Requests
    input  logic dec_valid,
    input  logic mnt_valid,
    output logic pick_mnt,
    input  logic enable,
    output logic take_dec,
    output logic take_mnt
);

  localparam int unsigned WAIT_W = $clog2(MNT_SHARE + 1);

  logic [WAIT_W-1:0] mnt_wait_q;
  logic              mnt_urgent;

  // Neither port looks at the parents in flight, so ready never depends on
  // that lookup.
  assign mnt_urgent = mnt_valid && (mnt_wait_q >= WAIT_W'(MNT_SHARE));
  assign pick_mnt   = mnt_valid && (mnt_urgent || !dec_valid);
  assign take_mnt   = enable && pick_mnt;
  assign take_dec   = enable && dec_valid && !pick_mnt;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mnt_wait_q <= '0;
    end else if (!mnt_valid || take_mnt) begin
      mnt_wait_q <= '0;
    end else if (!mnt_urgent) begin
      mnt_wait_q <= mnt_wait_q + WAIT_W'(1);
    end
  end

endmodule
