// ============================================================================
// nmt_root_charges.sv : decision charges and completions in flight
// ============================================================================
module nmt_root_charges
  import nmt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Decision issued in this cycle and the lengths that follow it
    input logic      dec_valid,
    input class_id_t dec_class,
    input logic      charge_valid,
    input len_t      charge_len,

    // Completion accepted in this cycle
    input logic                        cpl_valid,
    input class_id_t                   cpl_class,
    input logic      [CPL_BYTES_W-1:0] cpl_bytes,

    // Charge landing in the next cycle
    output logic      bucket_charge,
    output class_id_t bucket_class,
    output len_t      bucket_len,

    // Charge and completion landing two cycles from now
    output logic                        count_charge,
    output class_id_t                   count_class,
    output len_t                        count_len,
    output logic                        count_cpl,
    output class_id_t                   count_cpl_class,
    output logic      [CPL_BYTES_W-1:0] count_cpl_bytes,

    // Length queue state
    output logic                       length_missing,
    output logic                       length_overflow,
    output logic [$clog2(N_VIS+1)-1:0] length_level,
    output logic                       length_full,
    output logic                       length_empty
);

  // --------------------------------------------------------------------------
  // Stages
  // --------------------------------------------------------------------------
  // Stage k holds the decision or completion of k + 1 cycles ago. A charge
  // lands N_VIS cycles after its decision. The length of a decision is taken
  // in the cycle its decision reaches COUNT_STAGE, from the length queue or
  // straight from charge_len when the queue is empty, so it may arrive as late
  // as N_VIS - 2 cycles after the decision.
  localparam int unsigned BUCKET_STAGE = N_VIS - 2;
  localparam int unsigned COUNT_STAGE = N_VIS - 3;
  localparam int unsigned DEC_STAGES = BUCKET_STAGE + 1;
  localparam int unsigned CPL_STAGES = COUNT_STAGE + 1;
  localparam int unsigned LENGTH_DEPTH = N_VIS;

  typedef struct packed {
    logic      valid;
    class_id_t index;
    len_t      len;
  } charge_t;

  typedef struct packed {
    logic                   valid;
    class_id_t              index;
    logic [CPL_BYTES_W-1:0] bytes;
  } completion_t;

  // --------------------------------------------------------------------------
  // Length queue
  // --------------------------------------------------------------------------
  charge_t dec_line      [DEC_STAGES];
  logic    length_ready;
  logic    length_valid;
  len_t    length_head;
  logic    length_take;
  logic    length_bypass;
  len_t    length_taken;

  assign length_take   = dec_line[COUNT_STAGE].valid;
  assign length_bypass = length_take && !length_valid;
  assign length_taken  = length_valid ? length_head : charge_len;

  nmt_fifo_flop #(
      .WIDTH($bits(len_t)),
      .DEPTH(LENGTH_DEPTH)
  ) u_lengths (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (charge_valid && !length_bypass),
      .in_ready (length_ready),
      .in_data  (charge_len),
      .out_valid(length_valid),
      .out_ready(length_take),
      .out_data (length_head),
      .level    (length_level),
      .full     (length_full),
      .empty    (length_empty)
  );

  assign length_missing  = length_bypass && !charge_valid;
  assign length_overflow = charge_valid && !length_bypass && !length_ready;

  // --------------------------------------------------------------------------
  // Decision line
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < DEC_STAGES; stage++) begin
        dec_line[stage] <= '0;
      end
    end else begin
      dec_line[0] <= '{dec_valid, dec_class, len_t'(0)};
      for (int unsigned stage = 1; stage < DEC_STAGES; stage++) begin
        dec_line[stage] <= dec_line[stage-1];
      end
      dec_line[COUNT_STAGE+1].len <= length_taken;
    end
  end

  assign bucket_charge = dec_line[BUCKET_STAGE].valid;
  assign bucket_class  = dec_line[BUCKET_STAGE].index;
  assign bucket_len    = dec_line[BUCKET_STAGE].len;
  assign count_charge  = dec_line[COUNT_STAGE].valid;
  assign count_class   = dec_line[COUNT_STAGE].index;
  assign count_len     = length_taken;

  // --------------------------------------------------------------------------
  // Completion line
  // --------------------------------------------------------------------------
  completion_t cpl_line[CPL_STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < CPL_STAGES; stage++) begin
        cpl_line[stage] <= '0;
      end
    end else begin
      cpl_line[0] <= '{cpl_valid, cpl_class, cpl_bytes};
      for (int unsigned stage = 1; stage < CPL_STAGES; stage++) begin
        cpl_line[stage] <= cpl_line[stage-1];
      end
    end
  end

  assign count_cpl       = cpl_line[COUNT_STAGE].valid;
  assign count_cpl_class = cpl_line[COUNT_STAGE].index;
  assign count_cpl_bytes = cpl_line[COUNT_STAGE].bytes;

endmodule
