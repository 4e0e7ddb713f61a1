// ============================================================================
// elab_split.v : cut wide word-level cells into 64-bit slices
// ============================================================================
// The loop search of the Yosys check pass costs the square of a cell's port
// width, so the row-wide multiplexers of the list engines are cut into
// slices before the check, in make elab and in the flow's synthesis. Each
// slice computes the same bits as the cell it replaces, so drivers, users
// and loops are unchanged.

// ----------------------------------------------------------------------------
// Two-way multiplexer
// ----------------------------------------------------------------------------
(* techmap_celltype = "$mux" *)
module nmt_split_mux (
    A,
    B,
    S,
    Y
);
  parameter WIDTH = 1;

  localparam SLICE = 64;

  input [WIDTH-1:0] A;
  input [WIDTH-1:0] B;
  input S;
  output [WIDTH-1:0] Y;

  generate
    if (WIDTH <= SLICE) begin : g_keep
      wire _TECHMAP_FAIL_ = 1'b1;
    end else begin : g_split
      genvar base;
      for (base = 0; base < WIDTH; base = base + SLICE) begin : g_slice
        localparam BITS = (WIDTH - base < SLICE) ? WIDTH - base : SLICE;
        \$mux #(
            .WIDTH(BITS)
        ) u_slice (
            .A(A[base+:BITS]),
            .B(B[base+:BITS]),
            .S(S),
            .Y(Y[base+:BITS])
        );
      end
    end
  endgenerate
endmodule

// ----------------------------------------------------------------------------
// Bitwise multiplexer
// ----------------------------------------------------------------------------
(* techmap_celltype = "$bwmux" *)
module nmt_split_bwmux (
    A,
    B,
    S,
    Y
);
  parameter WIDTH = 1;

  localparam SLICE = 64;

  input [WIDTH-1:0] A;
  input [WIDTH-1:0] B;
  input [WIDTH-1:0] S;
  output [WIDTH-1:0] Y;

  generate
    if (WIDTH <= SLICE) begin : g_keep
      wire _TECHMAP_FAIL_ = 1'b1;
    end else begin : g_split
      genvar base;
      for (base = 0; base < WIDTH; base = base + SLICE) begin : g_slice
        localparam BITS = (WIDTH - base < SLICE) ? WIDTH - base : SLICE;
        \$bwmux #(
            .WIDTH(BITS)
        ) u_slice (
            .A(A[base+:BITS]),
            .B(B[base+:BITS]),
            .S(S[base+:BITS]),
            .Y(Y[base+:BITS])
        );
      end
    end
  endgenerate
endmodule

// ----------------------------------------------------------------------------
// Parallel multiplexer
// ----------------------------------------------------------------------------
(* techmap_celltype = "$pmux" *)
module nmt_split_pmux (
    A,
    B,
    S,
    Y
);
  parameter WIDTH = 1;
  parameter S_WIDTH = 1;

  localparam SLICE = 64;

  input [WIDTH-1:0] A;
  input [WIDTH*S_WIDTH-1:0] B;
  input [S_WIDTH-1:0] S;
  output [WIDTH-1:0] Y;

  generate
    if (WIDTH <= SLICE) begin : g_keep
      wire _TECHMAP_FAIL_ = 1'b1;
    end else begin : g_split
      genvar base, word;
      for (base = 0; base < WIDTH; base = base + SLICE) begin : g_slice
        localparam BITS = (WIDTH - base < SLICE) ? WIDTH - base : SLICE;
        wire [BITS*S_WIDTH-1:0] slice_b;
        for (word = 0; word < S_WIDTH; word = word + 1) begin : g_word
          assign slice_b[word*BITS+:BITS] = B[word*WIDTH+base+:BITS];
        end
        \$pmux #(
            .WIDTH  (BITS),
            .S_WIDTH(S_WIDTH)
        ) u_slice (
            .A(A[base+:BITS]),
            .B(slice_b),
            .S(S),
            .Y(Y[base+:BITS])
        );
      end
    end
  endgenerate
endmodule

// ----------------------------------------------------------------------------
// Binary-select multiplexer
// ----------------------------------------------------------------------------
(* techmap_celltype = "$bmux" *)
module nmt_split_bmux (
    A,
    S,
    Y
);
  parameter WIDTH = 1;
  parameter S_WIDTH = 1;

  localparam SLICE = 64;
  localparam WORDS = 1 << S_WIDTH;

  input [WIDTH*WORDS-1:0] A;
  input [S_WIDTH-1:0] S;
  output [WIDTH-1:0] Y;

  generate
    if (WIDTH <= SLICE) begin : g_keep
      wire _TECHMAP_FAIL_ = 1'b1;
    end else begin : g_split
      genvar base, word;
      for (base = 0; base < WIDTH; base = base + SLICE) begin : g_slice
        localparam BITS = (WIDTH - base < SLICE) ? WIDTH - base : SLICE;
        wire [BITS*WORDS-1:0] slice_a;
        for (word = 0; word < WORDS; word = word + 1) begin : g_word
          assign slice_a[word*BITS+:BITS] = A[word*WIDTH+base+:BITS];
        end
        \$bmux #(
            .WIDTH  (BITS),
            .S_WIDTH(S_WIDTH)
        ) u_slice (
            .A(slice_a),
            .S(S),
            .Y(Y[base+:BITS])
        );
      end
    end
  endgenerate
endmodule

// ----------------------------------------------------------------------------
// Demultiplexer
// ----------------------------------------------------------------------------
(* techmap_celltype = "$demux" *)
module nmt_split_demux (
    A,
    S,
    Y
);
  parameter WIDTH = 1;
  parameter S_WIDTH = 1;

  localparam SLICE = 64;
  localparam WORDS = 1 << S_WIDTH;

  input [WIDTH-1:0] A;
  input [S_WIDTH-1:0] S;
  output [WIDTH*WORDS-1:0] Y;

  generate
    if (WIDTH <= SLICE) begin : g_keep
      wire _TECHMAP_FAIL_ = 1'b1;
    end else begin : g_split
      genvar base, word;
      for (base = 0; base < WIDTH; base = base + SLICE) begin : g_slice
        localparam BITS = (WIDTH - base < SLICE) ? WIDTH - base : SLICE;
        wire [BITS*WORDS-1:0] slice_y;
        for (word = 0; word < WORDS; word = word + 1) begin : g_word
          assign Y[word*WIDTH+base+:BITS] = slice_y[word*BITS+:BITS];
        end
        \$demux #(
            .WIDTH  (BITS),
            .S_WIDTH(S_WIDTH)
        ) u_slice (
            .A(A[base+:BITS]),
            .S(S),
            .Y(slice_y)
        );
      end
    end
  endgenerate
endmodule

// ----------------------------------------------------------------------------
// Bitwise gates of equal operand widths
// ----------------------------------------------------------------------------
(* techmap_celltype = "$and $or $xor $xnor" *)
module nmt_split_bitwise (
    A,
    B,
    Y
);
  parameter A_SIGNED = 0;
  parameter B_SIGNED = 0;
  parameter A_WIDTH = 1;
  parameter B_WIDTH = 1;
  parameter Y_WIDTH = 1;
  parameter _TECHMAP_CELLTYPE_ = "";

  localparam SLICE = 64;

  input [A_WIDTH-1:0] A;
  input [B_WIDTH-1:0] B;
  output [Y_WIDTH-1:0] Y;

  generate
    if (Y_WIDTH <= SLICE || A_WIDTH != Y_WIDTH || B_WIDTH != Y_WIDTH) begin : g_keep
      wire _TECHMAP_FAIL_ = 1'b1;
    end else begin : g_split
      genvar base;
      for (base = 0; base < Y_WIDTH; base = base + SLICE) begin : g_slice
        localparam BITS = (Y_WIDTH - base < SLICE) ? Y_WIDTH - base : SLICE;
        if (_TECHMAP_CELLTYPE_ == "$and") begin : g_and
          \$and #(
              .A_SIGNED(0),
              .B_SIGNED(0),
              .A_WIDTH (BITS),
              .B_WIDTH (BITS),
              .Y_WIDTH (BITS)
          ) u_slice (
              .A(A[base+:BITS]),
              .B(B[base+:BITS]),
              .Y(Y[base+:BITS])
          );
        end else if (_TECHMAP_CELLTYPE_ == "$or") begin : g_or
          \$or #(
              .A_SIGNED(0),
              .B_SIGNED(0),
              .A_WIDTH (BITS),
              .B_WIDTH (BITS),
              .Y_WIDTH (BITS)
          ) u_slice (
              .A(A[base+:BITS]),
              .B(B[base+:BITS]),
              .Y(Y[base+:BITS])
          );
        end else if (_TECHMAP_CELLTYPE_ == "$xor") begin : g_xor
          \$xor #(
              .A_SIGNED(0),
              .B_SIGNED(0),
              .A_WIDTH (BITS),
              .B_WIDTH (BITS),
              .Y_WIDTH (BITS)
          ) u_slice (
              .A(A[base+:BITS]),
              .B(B[base+:BITS]),
              .Y(Y[base+:BITS])
          );
        end else begin : g_xnor
          \$xnor #(
              .A_SIGNED(0),
              .B_SIGNED(0),
              .A_WIDTH (BITS),
              .B_WIDTH (BITS),
              .Y_WIDTH (BITS)
          ) u_slice (
              .A(A[base+:BITS]),
              .B(B[base+:BITS]),
              .Y(Y[base+:BITS])
          );
        end
      end
    end
  endgenerate
endmodule

// ----------------------------------------------------------------------------
// Inverter
// ----------------------------------------------------------------------------
(* techmap_celltype = "$not" *)
module nmt_split_not (
    A,
    Y
);
  parameter A_SIGNED = 0;
  parameter A_WIDTH = 1;
  parameter Y_WIDTH = 1;

  localparam SLICE = 64;

  input [A_WIDTH-1:0] A;
  output [Y_WIDTH-1:0] Y;

  generate
    if (Y_WIDTH <= SLICE || A_WIDTH != Y_WIDTH) begin : g_keep
      wire _TECHMAP_FAIL_ = 1'b1;
    end else begin : g_split
      genvar base;
      for (base = 0; base < Y_WIDTH; base = base + SLICE) begin : g_slice
        localparam BITS = (Y_WIDTH - base < SLICE) ? Y_WIDTH - base : SLICE;
        \$not #(
            .A_SIGNED(0),
            .A_WIDTH (BITS),
            .Y_WIDTH (BITS)
        ) u_slice (
            .A(A[base+:BITS]),
            .Y(Y[base+:BITS])
        );
      end
    end
  endgenerate
endmodule
