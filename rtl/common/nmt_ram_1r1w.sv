// ============================================================================
// nmt_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================
module nmt_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     clk,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data,  // registered: valid the cycle after rd_en
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data
);

  // --------------------------------------------------------------------------
  // Macro selection
  // --------------------------------------------------------------------------
  localparam int unsigned MACRO_MIN_BITS = 4096;

  // ASAP7 1R1W register files
  localparam int unsigned MACRO_128X64 = 0;
  localparam int unsigned MACRO_64X64 = 1;
  localparam int unsigned MACRO_32X46 = 2;
  localparam int unsigned MACRO_KINDS = 3;

  localparam int unsigned MACRO_DEPTHS[MACRO_KINDS] = '{128, 64, 32};
  localparam int unsigned MACRO_WIDTHS[MACRO_KINDS] = '{64, 64, 46};

  // Tiles of each kind, and their area in um2 / 1000 from the Liberty files
  localparam int unsigned TILES_128X64 = ((DEPTH + 127) / 128) * ((WIDTH + 63) / 64);
  localparam int unsigned TILES_64X64 = ((DEPTH + 63) / 64) * ((WIDTH + 63) / 64);
  localparam int unsigned TILES_32X46 = ((DEPTH + 31) / 32) * ((WIDTH + 45) / 46);

  localparam longint unsigned AREA_128X64 = 64'(TILES_128X64) * 64'(275_188);
  localparam longint unsigned AREA_64X64 = 64'(TILES_64X64) * 64'(229_324);
  localparam longint unsigned AREA_32X46 = 64'(TILES_32X46) * 64'(82_413);

  // Smallest total area wins, ties to the deeper macro
  localparam int unsigned MACRO =
      (AREA_128X64 <= AREA_64X64 && AREA_128X64 <= AREA_32X46) ? MACRO_128X64 :
      (AREA_64X64 <= AREA_32X46) ? MACRO_64X64 : MACRO_32X46;

`ifdef NMT_ASAP7_MACROS
  localparam bit MACROS_ENABLED = 1'b1;
`else
  localparam bit MACROS_ENABLED = 1'b0;
`endif
  localparam bit USE_MACROS = MACROS_ENABLED && (WIDTH * DEPTH > MACRO_MIN_BITS);

  localparam int unsigned MACRO_DEPTH = MACRO_DEPTHS[MACRO];
  localparam int unsigned MACRO_WIDTH = MACRO_WIDTHS[MACRO];
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = USE_MACROS ? (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH : 1;
  localparam int unsigned COLS = USE_MACROS ? (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH : 1;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  // Per-row port enables, at most one of each per cycle
  logic [ROWS-1:0] rd_row_en;
  logic [ROWS-1:0] wr_row_en;

  if (DEPTH < 2) begin : g_depth_check
    $error("nmt_ram_1r1w: DEPTH must be at least 2");
  end

  if (USE_MACROS) begin : g_macro
    // ------------------------------------------------------------------------
    // Macro tiling
    // ------------------------------------------------------------------------
    localparam int unsigned EXT_ADDR_W = ROW_W + MACRO_ADDR_W;
    localparam int unsigned PAD_WIDTH = COLS * MACRO_WIDTH;

    logic [EXT_ADDR_W-1:0] rd_addr_ext;
    logic [EXT_ADDR_W-1:0] wr_addr_ext;
    logic [     ROW_W-1:0] rd_row;
    logic [     ROW_W-1:0] wr_row;
    logic [     ROW_W-1:0] rd_row_q;
    logic [ PAD_WIDTH-1:0] wr_data_pad;

    // Rows past ROWS and columns past WIDTH are padding and never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ PAD_WIDTH-1:0] row_data    [2**ROW_W];
    /* verilator lint_on UNUSEDSIGNAL */

    assign rd_addr_ext = EXT_ADDR_W'(rd_addr);
    assign wr_addr_ext = EXT_ADDR_W'(wr_addr);
    assign rd_row      = rd_addr_ext[MACRO_ADDR_W+:ROW_W];
    assign wr_row      = wr_addr_ext[MACRO_ADDR_W+:ROW_W];
    assign wr_data_pad = PAD_WIDTH'(wr_data);

    // Row decode
    for (genvar row = 0; row < ROWS; row++) begin : g_decode
      assign rd_row_en[row] = rd_en && (rd_row == ROW_W'(row));
      assign wr_row_en[row] = wr_en && (wr_row == ROW_W'(row));
    end

    // Macro array
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (MACRO == MACRO_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (rd_row_en[row]),
              .raddr_in (rd_addr_ext[MACRO_ADDR_W-1:0]),
              .rdata_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (wr_row_en[row]),
              .waddr_in (wr_addr_ext[MACRO_ADDR_W-1:0]),
              .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else if (MACRO == MACRO_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (rd_row_en[row]),
              .raddr_in (rd_addr_ext[MACRO_ADDR_W-1:0]),
              .rdata_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (wr_row_en[row]),
              .waddr_in (wr_addr_ext[MACRO_ADDR_W-1:0]),
              .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else if (MACRO == MACRO_32X46) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (rd_row_en[row]),
              .raddr_in (rd_addr_ext[MACRO_ADDR_W-1:0]),
              .rdata_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (wr_row_en[row]),
              .waddr_in (wr_addr_ext[MACRO_ADDR_W-1:0]),
              .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end

    for (genvar row = ROWS; row < 2 ** ROW_W; row++) begin : g_unused_row
      assign row_data[row] = '0;
    end

    // Read row select
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    assign rd_data = row_data[rd_row_q][WIDTH-1:0];

  end else begin : g_flop
    // ------------------------------------------------------------------------
    // Behavioural array
    // ------------------------------------------------------------------------
    logic [WIDTH-1:0] mem[DEPTH];

    assign rd_row_en = rd_en;
    assign wr_row_en = wr_en;

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end

`ifdef VERILATOR
    // Fill with random words, because a zero start under this simulator
    // would hide a read before the first write.
    initial begin
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
          mem[entry][bit_index] = 1'($urandom);
        end
      end
    end
`endif
  end

endmodule
