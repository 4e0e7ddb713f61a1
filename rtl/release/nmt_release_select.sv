// ============================================================================
// nmt_release_select.sv : two-stage selector of the earliest group head
// ============================================================================
module nmt_release_select
  import nmt_pkg::*;
  import nmt_release_pkg::*;
#(
    parameter int unsigned GROUPS  = 5,
    parameter int unsigned GROUP_W = 3
) (
    input logic clk,
    input logic rst_n,

    // Group heads as registered at the end of the previous cycle
    input logic           head_valid[GROUPS],
    input release_entry_t head_entry[GROUPS],
    input logic           unknown   [GROUPS],

    // A push of this cycle that became the head of its group
    input logic                         late_valid,
    input logic           [GROUP_W-1:0] late_group,
    input release_entry_t               late_entry,

    // Whole ns of the current cycle and of every stop the list time may
    // take, modulo 2^24
    input  key_t                            time_key,
    input  key_t                            target_key [FRONT_HISTORY],
    input  front_time_t                     stride_base,
    input  logic        [   TIME_INC_W-1:0] stride_inc,
    output logic        [FRONT_TARGETS-1:0] head_due,

    // Push held at the intake, and whether the earliest head precedes it
    input  logic           held_valid,
    input  release_entry_t held_entry,
    output logic           head_first,

    // Earliest entry, one cycle later
    output logic           [GROUP_W-1:0] best_group,
    output release_entry_t               best_entry,
    output logic                         best_due,
    output logic                         blocked
);

  localparam int unsigned BLOCKS = (GROUPS + SELECT_BLOCK - 1) / SELECT_BLOCK;
  localparam int unsigned LANE_W = $clog2(SELECT_BLOCK);
  localparam int unsigned FINAL = BLOCKS + 1;
  localparam int unsigned FINAL_W = (FINAL > 1) ? $clog2(FINAL) : 1;

  // --------------------------------------------------------------------------
  // Stage 1: earliest head of each block of groups
  // --------------------------------------------------------------------------
  logic                         block_valid_q[FINAL];
  release_entry_t               block_entry_q[FINAL];
  logic           [GROUP_W-1:0] block_group_q[FINAL];
  logic                         blocked_q;

  for (genvar b = 0; b < BLOCKS; b++) begin : g_block
    logic                        lane_valid[SELECT_BLOCK];
    release_entry_t              lane_entry[SELECT_BLOCK];
    logic                        min_valid;
    logic           [LANE_W-1:0] min_index;
    release_entry_t              min_entry;

    for (genvar lane = 0; lane < SELECT_BLOCK; lane++) begin : g_lane
      if (b * SELECT_BLOCK + lane < GROUPS) begin : g_used
        assign lane_valid[lane] = head_valid[b*SELECT_BLOCK+lane];
        assign lane_entry[lane] = head_entry[b*SELECT_BLOCK+lane];
      end else begin : g_unused
        assign lane_valid[lane] = 1'b0;
        assign lane_entry[lane] = '0;
      end
    end

    nmt_release_min #(
        .WIDTH  (SELECT_BLOCK),
        .INDEX_W(LANE_W)
    ) u_min (
        .valid     (lane_valid),
        .entry     (lane_entry),
        .best_valid(min_valid),
        .best_index(min_index),
        .best_entry(min_entry)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        block_valid_q[b] <= 1'b0;
      end else begin
        block_valid_q[b] <= min_valid;
      end
      block_entry_q[b] <= min_entry;
      block_group_q[b] <= GROUP_W'(b * SELECT_BLOCK) + GROUP_W'(min_index);
    end
  end

  // Late push and unknown heads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_valid_q[BLOCKS] <= 1'b0;
      blocked_q             <= 1'b0;
    end else begin
      block_valid_q[BLOCKS] <= late_valid;
      blocked_q             <= 1'b0;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        if (unknown[g]) begin
          blocked_q <= 1'b1;
        end
      end
    end
    block_entry_q[BLOCKS] <= late_entry;
    block_group_q[BLOCKS] <= late_group;
  end

  // --------------------------------------------------------------------------
  // Stage 2: earliest of the blocks and the late push
  // --------------------------------------------------------------------------
  logic               final_valid;
  logic [FINAL_W-1:0] final_index;

  nmt_release_min #(
      .WIDTH  (FINAL),
      .INDEX_W(FINAL_W)
  ) u_final (
      .valid     (block_valid_q),
      .entry     (block_entry_q),
      .best_valid(final_valid),
      .best_index(final_index),
      .best_entry(best_entry)
  );

  // Each candidate is checked against the time base and every stop beside
  // the final compare, so that no second compare follows it.
  logic [        FINAL-1:0] final_due;
  logic [        FINAL-1:0] final_first;
  logic [FRONT_TARGETS-1:0] target_due  [FINAL];

  for (genvar b = 0; b < FINAL; b++) begin : g_due
    assign final_due[b]   = block_valid_q[b] && key_le(block_entry_q[b].rank, time_key);
    assign final_first[b] = !held_valid || entry_before(block_entry_q[b], held_entry);
    for (genvar t = 0; t < FRONT_HISTORY; t++) begin : g_target
      assign target_due[b][t] = block_valid_q[b] && key_le(block_entry_q[b].rank, target_key[t]);
    end
    for (genvar j = 0; j < STRIDES; j++) begin : g_stride
      assign target_due[b][FRONT_HISTORY+j] = block_valid_q[b] && key_le_sum(
          block_entry_q[b].rank, stride_base, FRONT_TIME_W'(stride_inc) << j
      );
    end
  end

  assign best_due   = final_valid && final_due[final_index];
  assign head_due   = final_valid ? target_due[final_index] : '0;
  assign head_first = final_first[final_index];
  assign best_group = block_group_q[final_index];
  assign blocked    = blocked_q;

endmodule
