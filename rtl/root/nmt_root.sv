// ============================================================================
// nmt_root.sv : eight classes in strict priority
// ============================================================================
module nmt_root
  import nmt_pkg::*;
#(
    parameter int unsigned TOKEN_W = 52
) (
    input logic clk,
    input logic rst_n,

    nmt_root_if.root root
);

  // --------------------------------------------------------------------------
  // Register visibility
  // --------------------------------------------------------------------------
  logic                   enable_next;
  logic  [   CLASSES-1:0] class_enable_next;
  logic  [   CLASSES-1:0] class_shape_next;
  rate_t                  rate_next         [CLASSES];
  logic  [    RATE_W+1:0] rate_triple_next  [CLASSES];
  logic  [INFLIGHT_W-1:0] limit_next        [CLASSES];
  logic  [   BURST_W-1:0] burst_now         [CLASSES];
  logic  [ 3*CLASSES-1:0] wide_change;

  nmt_root_regs u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .enable              (root.enable),
      .class_enable        (root.class_enable),
      .class_shape         (root.class_shape),
      .class_rate          (root.class_rate),
      .class_burst         (root.class_burst),
      .class_inflight_limit(root.class_inflight_limit),
      .enable_next         (enable_next),
      .class_enable_next   (class_enable_next),
      .class_shape_next    (class_shape_next),
      .rate_next           (rate_next),
      .rate_triple_next    (rate_triple_next),
      .limit_next          (limit_next),
      .burst_now           (burst_now),
      .wide_change         (wide_change)
  );

  // --------------------------------------------------------------------------
  // Charges and completions
  // --------------------------------------------------------------------------
  logic                            bucket_charge;
  class_id_t                       bucket_class;
  len_t                            bucket_len;
  logic                            count_charge;
  class_id_t                       count_class;
  len_t                            count_len;
  logic                            count_cpl;
  class_id_t                       count_cpl_class;
  logic      [    CPL_BYTES_W-1:0] count_cpl_bytes;
  logic                            length_missing;
  logic                            length_overflow;
  logic      [$clog2(N_VIS+1)-1:0] length_level;
  logic                            length_full;
  logic                            length_empty;

  nmt_root_charges u_charges (
      .clk            (clk),
      .rst_n          (rst_n),
      .dec_valid      (root.dec_valid),
      .dec_class      (root.take_class),
      .charge_valid   (root.charge_valid),
      .charge_len     (root.charge_len),
      .cpl_valid      (root.cpl_valid),
      .cpl_class      (root.cpl_class),
      .cpl_bytes      (root.cpl_bytes),
      .bucket_charge  (bucket_charge),
      .bucket_class   (bucket_class),
      .bucket_len     (bucket_len),
      .count_charge   (count_charge),
      .count_class    (count_class),
      .count_len      (count_len),
      .count_cpl      (count_cpl),
      .count_cpl_class(count_cpl_class),
      .count_cpl_bytes(count_cpl_bytes),
      .length_missing (length_missing),
      .length_overflow(length_overflow),
      .length_level   (length_level),
      .length_full    (length_full),
      .length_empty   (length_empty)
  );

  // --------------------------------------------------------------------------
  // Per-class state
  // --------------------------------------------------------------------------
  logic [CLASSES-1:0] negative;
  logic [CLASSES-1:0] below_limit;
  logic [CLASSES-1:0] underflow;

  for (genvar index = 0; index < CLASSES; index++) begin : g_class
    nmt_root_bucket #(
        .TOKEN_W(TOKEN_W)
    ) u_bucket (
        .clk             (clk),
        .rst_n           (rst_n),
        .rate_next       (rate_next[index]),
        .rate_triple_next(rate_triple_next[index]),
        .time_inc        (root.time_inc),
        .burst_now       (burst_now[index]),
        .charge_next     (bucket_charge && bucket_class == class_id_t'(index)),
        .charge_len_next (bucket_len),
        .negative        (negative[index])
    );

    nmt_root_inflight u_inflight (
        .clk        (clk),
        .rst_n      (rst_n),
        .charge     (count_charge && count_class == class_id_t'(index)),
        .charge_len (count_len),
        .cpl        (count_cpl && count_cpl_class == class_id_t'(index)),
        .cpl_bytes  (count_cpl_bytes),
        .limit_next (limit_next[index]),
        .below_limit(below_limit[index]),
        .underflow  (underflow[index])
    );
  end

  // --------------------------------------------------------------------------
  // Pause and gates
  // --------------------------------------------------------------------------
  // The two-stage synchronizer output is registered once more, so a pause
  // that is stable before the edge ending cycle c is seen from c + N_XOFF.
  logic [CLASSES-1:0] xoff_seen_q;
  logic [CLASSES-1:0] gate_q;
  logic [CLASSES-1:0] shape_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xoff_seen_q <= '0;
      gate_q      <= '0;
      shape_q     <= '0;
    end else begin
      xoff_seen_q <= root.xoff_sync;
      gate_q      <= {CLASSES{enable_next}} & class_enable_next;
      shape_q     <= class_shape_next;
    end
  end

  assign root.xoff_seen     = xoff_seen_q;
  assign root.cpl_underflow = |underflow;

  // --------------------------------------------------------------------------
  // Class choice
  // --------------------------------------------------------------------------
  logic [CLASSES-1:0] open;
  logic [CLASSES-1:0] ready;

  assign open  = gate_q & ~xoff_seen_q & (~shape_q | ~negative) & below_limit;
  assign ready = open & root.class_listed;

  always_comb begin
    root.take_class = '0;
    for (int index = CLASSES - 1; index >= 0; index--) begin
      if (ready[index]) begin
        root.take_class = class_id_t'(index);
      end
    end
  end

  assign root.take_valid  = rst_n && |ready;
  assign root.class_ready = rst_n ? ready : '0;
  assign root.class_open  = rst_n ? open : '0;

endmodule
