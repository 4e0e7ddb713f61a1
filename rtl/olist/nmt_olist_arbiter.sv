// ============================================================================
// nmt_olist_arbiter.sv : request port choice and per-parent interlock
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

    // Held request
    input  logic                held_valid,
    input  logic [PARENT_W-1:0] held_parent,
    output logic                held_busy,
    input  logic                issue,

    // Parent released by the operation leaving the pipeline
    input logic                release_valid,
    input logic [PARENT_W-1:0] release_parent
);

  localparam int unsigned WAIT_W = $clog2(MNT_SHARE + 1);

  logic [ PARENTS-1:0] busy_q;
  logic [ PARENTS-1:0] busy_next;
  logic [  WAIT_W-1:0] mnt_wait_q;
  logic                mnt_urgent;
  logic                held_busy_q;
  logic [PARENT_W-1:0] take_parent;

  // --------------------------------------------------------------------------
  // Port choice
  // --------------------------------------------------------------------------
  // Neither port looks at the parents in flight. A request waits for its
  // parent in the held register, so ready never depends on that lookup.
  assign mnt_urgent = mnt_valid && (mnt_wait_q >= WAIT_W'(MNT_SHARE));
  assign take_mnt   = enable && mnt_valid && (mnt_urgent || !dec_valid);
  assign take_dec   = enable && dec_valid && !mnt_urgent;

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
  always_comb begin
    busy_next = busy_q;
    for (int unsigned index = 0; index < PARENTS; index++) begin
      if (release_valid && release_parent == PARENT_W'(index)) begin
        busy_next[index] = 1'b0;
      end
      if (issue && held_parent == PARENT_W'(index)) begin
        busy_next[index] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_next;
    end
  end

  // --------------------------------------------------------------------------
  // Held request
  // --------------------------------------------------------------------------
  // The lookup of a new request's parent is registered with it.
  assign take_parent = take_mnt ? mnt_parent : dec_parent;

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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_busy_q <= 1'b0;
    end else if (take_dec || take_mnt) begin
      held_busy_q <= parent_busy(take_parent, busy_next);
    end else if (release_valid && release_parent == held_parent) begin
      held_busy_q <= 1'b0;
    end
  end

  assign held_busy = held_valid && held_busy_q;

endmodule
