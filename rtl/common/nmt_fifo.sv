// ============================================================================
// nmt_fifo.sv : synchronous FIFO in flops or RAM
// ============================================================================
module nmt_fifo #(
    parameter int unsigned WIDTH       = 32,
    parameter int unsigned DEPTH       = 4,
    parameter bit          RAM_STORAGE = 1'b0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [          WIDTH-1:0] in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [          WIDTH-1:0] out_data,
    output logic [$clog2(DEPTH+1)-1:0] level,
    output logic                       full,
    output logic                       empty
);

  if (!RAM_STORAGE) begin : g_flop
    nmt_fifo_flop #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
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

  end else begin : g_ram
    // ------------------------------------------------------------------------
    // RAM with a prefetch buffer
    // ------------------------------------------------------------------------
    // The RAM read takes a cycle, so a three-entry buffer in flops sits in
    // front of the output. A fetch is issued only while the buffer has room
    // for it and for the fetch already in flight, which keeps one entry per
    // cycle flowing without a path from out_ready to the RAM.
    localparam int unsigned PTR_W = $clog2(DEPTH);
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
    localparam int unsigned BUFFER_DEPTH = 3;
    localparam int unsigned BUFFER_LEVEL_W = $clog2(BUFFER_DEPTH + 1);
    localparam int unsigned CREDIT_W = BUFFER_LEVEL_W + 1;
    localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

    logic [         PTR_W-1:0] wr_ptr_q;
    logic [         PTR_W-1:0] rd_ptr_q;
    logic [       LEVEL_W-1:0] level_q;
    logic [       LEVEL_W-1:0] stored_q;
    logic                      push;
    logic                      pop;
    logic                      fetch;
    logic                      fetch_q;
    logic [         WIDTH-1:0] ram_data;
    logic [BUFFER_LEVEL_W-1:0] buffer_level;

    // The buffer always has room for a fetch, so its ready and flags are
    // left unused.
    /* verilator lint_off UNUSEDSIGNAL */
    logic                      buffer_ready;
    logic                      buffer_full;
    logic                      buffer_empty;
    /* verilator lint_on UNUSEDSIGNAL */

    // Flags and handshakes
    assign full = level_q == LEVEL_W'(DEPTH);
    assign empty = level_q == '0;
    assign in_ready = rst_n && !full;
    assign push = in_valid && in_ready;
    assign pop = out_valid && out_ready;
    assign level = level_q;

    // The fetch is gated by reset, because the storage is read from the
    // first edge and its pointers hold no value until reset has cleared them.
    assign fetch = rst_n && (stored_q != '0) &&
        ({1'b0, buffer_level} + CREDIT_W'(fetch_q) < CREDIT_W'(BUFFER_DEPTH));

    // Pointers and levels
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
        level_q  <= '0;
        stored_q <= '0;
        fetch_q  <= 1'b0;
      end else begin
        fetch_q <= fetch;

        if (push) begin
          wr_ptr_q <= (wr_ptr_q == LAST) ? '0 : wr_ptr_q + PTR_W'(1);
        end

        if (fetch) begin
          rd_ptr_q <= (rd_ptr_q == LAST) ? '0 : rd_ptr_q + PTR_W'(1);
        end

        if (push && !pop) begin
          level_q <= level_q + LEVEL_W'(1);
        end else if (pop && !push) begin
          level_q <= level_q - LEVEL_W'(1);
        end

        if (push && !fetch) begin
          stored_q <= stored_q + LEVEL_W'(1);
        end else if (fetch && !push) begin
          stored_q <= stored_q - LEVEL_W'(1);
        end
      end
    end

    // Storage
    nmt_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk    (clk),
        .rd_en  (fetch),
        .rd_addr(rd_ptr_q),
        .rd_data(ram_data),
        .wr_en  (push),
        .wr_addr(wr_ptr_q),
        .wr_data(in_data)
    );

    // Prefetch buffer
    nmt_fifo_flop #(
        .WIDTH(WIDTH),
        .DEPTH(BUFFER_DEPTH)
    ) u_buffer (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (fetch_q),
        .in_ready (buffer_ready),
        .in_data  (ram_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .level    (buffer_level),
        .full     (buffer_full),
        .empty    (buffer_empty)
    );
  end

endmodule
