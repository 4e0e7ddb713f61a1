// ============================================================================
// nmt_fifo_chk.sv : FIFO handshake, level and order checks
// ============================================================================
module nmt_fifo_chk #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic [          WIDTH-1:0] in_data,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] level,
    input logic                       full,
    input logic                       empty
);

  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  logic               push;
  logic               pop;
  logic               stalled;
  logic [  WIDTH-1:0] expected       [$];
  logic [LEVEL_W-1:0] expected_level;
  logic [  WIDTH-1:0] expected_data;

  assign push    = in_valid && in_ready;
  assign pop     = out_valid && out_ready;
  assign stalled = out_valid && !out_ready;

  // --------------------------------------------------------------------------
  // Reference queue
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (pop && expected.size() != 0) begin
        void'(expected.pop_front());
      end
      if (push) begin
        expected.push_back(in_data);
      end
    end
  end

  always_comb begin
    expected_level = LEVEL_W'(expected.size());
    expected_data  = (expected.size() != 0) ? expected[0] : '0;
  end

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready && !out_valid)
  else $error("FIFO handshake active in reset");

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) full |-> !in_ready)
  else $error("FIFO ready while full");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty |-> !out_valid)
  else $error("FIFO valid while empty");

  // The formatter breaks system calls inside a property across lines, so
  // this one is laid out by hand.
  // verilog_format: off
  property p_out_held;
    @(posedge clk) disable iff (!rst_n) stalled |=> out_valid && $stable(out_data);
  endproperty
  // verilog_format: on

  a_out_held :
  assert property (p_out_held)
  else $error("FIFO output changed before it was taken");

  // --------------------------------------------------------------------------
  // Level and order
  // --------------------------------------------------------------------------
  a_level :
  assert property (@(posedge clk) disable iff (!rst_n) level == expected_level)
  else $error("FIFO level %0d, expected %0d", level, expected_level);

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (full == (level == LEVEL_W'(DEPTH))) && (empty == (level == '0)))
  else $error("FIFO flags full %b empty %b at level %0d", full, empty, level);

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> out_data == expected_data)
  else $error("FIFO data %h, expected %h", out_data, expected_data);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) full);

  c_push_pop :
  cover property (@(posedge clk) disable iff (!rst_n) push && pop);

  c_push_blocked :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready);

endmodule

`ifndef SYNTHESIS
bind nmt_fifo nmt_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .level    (level),
    .full     (full),
    .empty    (empty)
);

bind nmt_fifo_flop nmt_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .level    (level),
    .full     (full),
    .empty    (empty)
);
`endif
