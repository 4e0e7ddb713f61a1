// ============================================================================
// nmt_root_regs.sv : class register visibility delay
// ============================================================================
module nmt_root_regs
  import nmt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register values as written
    input logic                   enable,
    input logic  [   CLASSES-1:0] class_enable,
    input logic  [   CLASSES-1:0] class_shape,
    input rate_t                  class_rate          [CLASSES],
    input logic  [   BURST_W-1:0] class_burst         [CLASSES],
    input logic  [INFLIGHT_W-1:0] class_inflight_limit[CLASSES],

    // Values that decisions see in the next cycle
    output logic                   enable_next,
    output logic  [   CLASSES-1:0] class_enable_next,
    output logic  [   CLASSES-1:0] class_shape_next,
    output rate_t                  rate_next        [CLASSES],
    output logic  [    RATE_W+1:0] rate_triple_next [CLASSES],
    output logic  [INFLIGHT_W-1:0] limit_next       [CLASSES],

    // Value that decisions see in this cycle
    output logic [BURST_W-1:0] burst_now[CLASSES],

    // Wide registers that changed in this cycle
    output logic [3*CLASSES-1:0] wide_change
);

  // --------------------------------------------------------------------------
  // Delays
  // --------------------------------------------------------------------------
  // A write that takes effect in cycle c is seen from c + N_VIS. The narrow
  // fields run through a plain delay line. The register file commits one
  // write per cycle, so at most one wide field changes in a cycle. Only that
  // change runs through the delay line, and it lands in a shadow copy two
  // cycles ahead of visibility, which saves about 12,000 flops.
  localparam int unsigned NARROW_W = 1 + 2 * CLASSES;
  localparam int unsigned NARROW_STAGES = N_VIS - 1;
  localparam int unsigned WIDE_STAGES = N_VIS - 3;
  localparam int unsigned WIDE_VALUE_W = RATE_W;

  localparam rate_t RATE_RESET = '0;
  localparam logic [BURST_W-1:0] BURST_RESET = '0;
  localparam logic [INFLIGHT_W-1:0] LIMIT_RESET = '1;
  localparam logic [NARROW_W-1:0] NARROW_RESET = {1'b0, {CLASSES{1'b0}}, {CLASSES{1'b1}}};

  typedef enum logic [1:0] {
    WIDE_RATE  = 2'd0,
    WIDE_BURST = 2'd1,
    WIDE_LIMIT = 2'd2
  } wide_field_e;

  typedef struct packed {
    logic                    valid;
    wide_field_e             field;
    class_id_t               index;
    logic [WIDE_VALUE_W-1:0] value;
  } wide_write_t;

  // --------------------------------------------------------------------------
  // Narrow fields
  // --------------------------------------------------------------------------
  logic [NARROW_W-1:0] narrow_now;
  logic [NARROW_W-1:0] narrow_line[NARROW_STAGES];

  assign narrow_now = {enable, class_shape, class_enable};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < NARROW_STAGES; stage++) begin
        narrow_line[stage] <= NARROW_RESET;
      end
    end else begin
      narrow_line[0] <= narrow_now;
      for (int unsigned stage = 1; stage < NARROW_STAGES; stage++) begin
        narrow_line[stage] <= narrow_line[stage-1];
      end
    end
  end

  assign enable_next       = narrow_line[NARROW_STAGES-1][NARROW_W-1];
  assign class_shape_next  = narrow_line[NARROW_STAGES-1][2*CLASSES-1:CLASSES];
  assign class_enable_next = narrow_line[NARROW_STAGES-1][CLASSES-1:0];

  // --------------------------------------------------------------------------
  // Wide field changes
  // --------------------------------------------------------------------------
  rate_t                        rate_last  [    CLASSES];
  logic        [   BURST_W-1:0] burst_last [    CLASSES];
  logic        [INFLIGHT_W-1:0] limit_last [    CLASSES];
  wide_write_t                  wide_write;
  wide_write_t                  wide_line  [WIDE_STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned index = 0; index < CLASSES; index++) begin
        rate_last[index]  <= RATE_RESET;
        burst_last[index] <= BURST_RESET;
        limit_last[index] <= LIMIT_RESET;
      end
    end else begin
      rate_last  <= class_rate;
      burst_last <= class_burst;
      limit_last <= class_inflight_limit;
    end
  end

  for (genvar index = 0; index < CLASSES; index++) begin : g_change
    assign wide_change[3*index]   = class_rate[index] != rate_last[index];
    assign wide_change[3*index+1] = class_burst[index] != burst_last[index];
    assign wide_change[3*index+2] = class_inflight_limit[index] != limit_last[index];
  end

  // A second change in the same cycle would be lost, so the checker asserts
  // that wide_change is one-hot or zero.
  always_comb begin
    wide_write = '0;
    for (int unsigned index = 0; index < CLASSES; index++) begin
      if (wide_change[3*index]) begin
        wide_write = '{1'b1, WIDE_RATE, class_id_t'(index), class_rate[index]};
      end
      if (wide_change[3*index+1]) begin
        wide_write = '{1'b1, WIDE_BURST, class_id_t'(index), WIDE_VALUE_W'(class_burst[index])};
      end
      if (wide_change[3*index+2]) begin
        wide_write = '{
            1'b1,
            WIDE_LIMIT,
            class_id_t'(index),
            WIDE_VALUE_W'(class_inflight_limit[index])
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < WIDE_STAGES; stage++) begin
        wide_line[stage] <= '0;
      end
    end else begin
      wide_line[0] <= wide_write;
      for (int unsigned stage = 1; stage < WIDE_STAGES; stage++) begin
        wide_line[stage] <= wide_line[stage-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Shadow copies
  // --------------------------------------------------------------------------
  // ahead holds the values seen two cycles from now, next one cycle from now
  wide_write_t                  landing;
  rate_t                        rate_ahead [CLASSES];
  logic        [   BURST_W-1:0] burst_ahead[CLASSES];
  logic        [INFLIGHT_W-1:0] limit_ahead[CLASSES];
  logic        [   BURST_W-1:0] burst_next [CLASSES];

  assign landing = wide_line[WIDE_STAGES-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned index = 0; index < CLASSES; index++) begin
        rate_ahead[index]       <= RATE_RESET;
        burst_ahead[index]      <= BURST_RESET;
        limit_ahead[index]      <= LIMIT_RESET;
        rate_next[index]        <= RATE_RESET;
        rate_triple_next[index] <= '0;
        limit_next[index]       <= LIMIT_RESET;
        burst_next[index]       <= BURST_RESET;
        burst_now[index]        <= BURST_RESET;
      end
    end else begin
      for (int unsigned index = 0; index < CLASSES; index++) begin
        if (landing.valid && landing.index == class_id_t'(index)) begin
          unique case (landing.field)
            WIDE_RATE:  rate_ahead[index] <= landing.value;
            WIDE_BURST: burst_ahead[index] <= BURST_W'(landing.value);
            WIDE_LIMIT: limit_ahead[index] <= INFLIGHT_W'(landing.value);
            default:    ;
          endcase
        end

        rate_next[index]        <= rate_ahead[index];
        rate_triple_next[index] <= {2'b00, rate_ahead[index]} + {1'b0, rate_ahead[index], 1'b0};
        limit_next[index]       <= limit_ahead[index];
        burst_next[index]       <= burst_ahead[index];
        burst_now[index]        <= burst_next[index];
      end
    end
  end

endmodule
