// ============================================================================
// nmt_olist_order.sv : operations not yet past the plan stage, by age
// ============================================================================
module nmt_olist_order #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 64
) (
    input logic clk,
    input logic rst_n,

    // New operation, placed in a free entry
    input  logic                     add,
    input  logic [        WIDTH-1:0] add_record,
    output logic                     room,
    output logic [$clog2(DEPTH)-1:0] add_slot,

    // Oldest operation waiting to issue again
    output logic                     pending,
    output logic [$clog2(DEPTH)-1:0] pending_slot,
    output logic [        WIDTH-1:0] pending_record,
    input  logic                     reissue,

    // Operation past the plan stage, and operations sent back to issue
    input logic                     pass,
    input logic [$clog2(DEPTH)-1:0] pass_slot,
    input logic [        DEPTH-1:0] retry,

    // Entries in use and entries waiting to issue again
    output logic [DEPTH-1:0] used,
    output logic [DEPTH-1:0] waiting,
    output logic [WIDTH-1:0] records[DEPTH]
);

  localparam int unsigned SLOT_W = $clog2(DEPTH);

  logic [DEPTH-1:0] valid_q;
  logic [DEPTH-1:0] wait_q;
  logic [DEPTH-1:0] older_q [DEPTH];
  logic [WIDTH-1:0] record_q[DEPTH];

  // --------------------------------------------------------------------------
  // Free entry and oldest waiting entry
  // --------------------------------------------------------------------------
  always_comb begin
    room     = 1'b0;
    add_slot = '0;
    for (int slot = DEPTH - 1; slot >= 0; slot--) begin
      if (!valid_q[slot]) begin
        room     = 1'b1;
        add_slot = SLOT_W'(slot);
      end
    end
  end

  always_comb begin
    pending      = wait_q != '0;
    pending_slot = '0;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      logic elder_waits;
      elder_waits = 1'b0;
      for (int unsigned other = 0; other < DEPTH; other++) begin
        if (wait_q[other] && older_q[other][slot]) begin
          elder_waits = 1'b1;
        end
      end
      if (wait_q[slot] && !elder_waits) begin
        pending_slot = SLOT_W'(slot);
      end
    end
  end

  assign pending_record = record_q[pending_slot];

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      wait_q  <= '0;
    end else begin
      if (pass) begin
        valid_q[pass_slot] <= 1'b0;
      end
      if (add) begin
        valid_q[add_slot] <= 1'b1;
      end
      wait_q <= (wait_q | retry) & ~(reissue ? (DEPTH'(1) << pending_slot) : '0);
    end
  end

  // A new entry is younger than every entry in use.
  always_ff @(posedge clk) begin
    if (add) begin
      record_q[add_slot] <= add_record;
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        older_q[slot][add_slot] <= valid_q[slot] && !(pass && pass_slot == SLOT_W'(slot));
        older_q[add_slot][slot] <= 1'b0;
      end
    end
  end

  assign used    = valid_q;
  assign waiting = wait_q;

  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_records
    assign records[slot] = record_q[slot];
  end

endmodule
