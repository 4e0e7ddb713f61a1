// ============================================================================
// nmt_olist_arbiter.sv : request arbitration and per-parent interlock
// ============================================================================
module nmt_olist_arbiter #(
    parameter int unsigned PARENTS   = 64,
    parameter int unsigned PARENT_W  = 10,
    parameter int unsigned MNT_SHARE = 4
) (
    input logic clk,
    input logic rst_n,

    // Requests
    input  logic                dec_valid,
    input  logic [PARENT_W-1:0] dec_parent,
    input  logic                mnt_valid,
    input  logic [PARENT_W-1:0] mnt_parent,
    input  logic                enable,
    output logic                take_dec,
    output logic                take_mnt,
    output logic                hazard_stall,

    // Parent released by the operation leaving the pipeline
    input logic                release_valid,
    input logic [PARENT_W-1:0] release_parent
);

  localparam int unsigned WAIT_W = $clog2(MNT_SHARE + 1);

  logic [ PARENTS-1:0] busy_q;
  logic [  WAIT_W-1:0] mnt_wait_q;
  logic                mnt_urgent;
  logic                dec_clear;
  logic                mnt_clear;
  logic [PARENT_W-1:0] take_parent;

  function automatic logic parent_busy(input logic [PARENT_W-1:0] parent,
                                       input logic [PARENTS-1:0] busy);
    logic result;
    result = 1'b0;
    for (int unsigned index = 0; index < PARENTS; index++) begin
      if (parent == PARENT_W'(index)) begin
        result = busy[index];
      end
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Port choice
  // --------------------------------------------------------------------------
  assign dec_clear    = dec_valid && !parent_busy(dec_parent, busy_q);
  assign mnt_clear    = mnt_valid && !parent_busy(mnt_parent, busy_q);
  assign mnt_urgent   = mnt_valid && (mnt_wait_q >= WAIT_W'(MNT_SHARE));

  // A valid decision holds back maintenance even while it waits on a hazard,
  // and a maintenance request past its share holds back decisions.
  assign take_mnt     = enable && mnt_clear && (mnt_urgent || !dec_valid);
  assign take_dec     = enable && dec_clear && !mnt_urgent;

  assign hazard_stall = (dec_valid && !dec_clear) || (mnt_valid && !mnt_clear);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mnt_wait_q <= '0;
    end else if (!mnt_valid || take_mnt) begin
      mnt_wait_q <= '0;
    end else if (!mnt_urgent) begin
      mnt_wait_q <= mnt_wait_q + WAIT_W'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Parents in flight
  // --------------------------------------------------------------------------
  assign take_parent = take_mnt ? mnt_parent : dec_parent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      for (int unsigned index = 0; index < PARENTS; index++) begin
        if (release_valid && release_parent == PARENT_W'(index)) begin
          busy_q[index] <= 1'b0;
        end
        if ((take_dec || take_mnt) && take_parent == PARENT_W'(index)) begin
          busy_q[index] <= 1'b1;
        end
      end
    end
  end

endmodule
