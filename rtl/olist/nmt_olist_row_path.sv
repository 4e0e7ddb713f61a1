// ============================================================================
// nmt_olist_row_path.sv : sublist row banks, reads, writes and row registers
// ============================================================================
module nmt_olist_row_path
  import nmt_pkg::*;
#(
    parameter int unsigned PARENTS   = 64,
    parameter int unsigned POOL_SIZE = 192,
    parameter int unsigned BANKS     = 4,
    parameter int unsigned ENTRIES   = 64,
    parameter int unsigned SLOTS     = 32,
    parameter int unsigned LOC_DEPTH = 4096,
    parameter int unsigned HELD      = 16,
    parameter int unsigned PARENT_W  = 10,
    // The tag width shares its name with the package's tag width.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned TAG_W     = 8,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned HEAD_N    = 1
) (
    clk,
    rst_n,
    advance,
    advance_q,
    read_op,
    land_op,
    write_op,
    edited_target,
    edited_other,
    edited_spill,
    compare_row,
    compare_push_row,
    edit_left,
    edit_target,
    edit_right,
    write_rows,
    read_stall,
    write_stall,
    bank_wr_en,
    bank_wr_addr,
    bank_wr_data
);

  // Ports are declared here because their types come from the shared record
  // definitions, which depend on the parameters.
  `include "nmt_olist_types.svh"

  input logic clk;
  input logic rst_n;
  input logic advance;
  input logic advance_q;
  // Each stage reads only its own fields of the record.
  /* verilator lint_off UNUSEDSIGNAL */
  input op_t read_op;
  input op_t land_op;
  input op_t write_op;
  /* verilator lint_on UNUSEDSIGNAL */
  input row_t edited_target;
  input row_t edited_other;
  input row_t edited_spill;
  output row_t compare_row;
  output row_t compare_push_row;
  output row_t edit_left;
  output row_t edit_target;
  output row_t edit_right;
  output row_t write_rows[2];
  output logic read_stall;
  output logic write_stall;
  output logic [BANKS-1:0] bank_wr_en;
  output logic [ROW_ADDR_W-1:0] bank_wr_addr[BANKS];
  output row_t bank_wr_data[BANKS];

  // Rows are read for the target and both neighbours. A PUSH_DEQ whose
  // pushed entry goes into another sublist in the same pass reads no
  // neighbour of its removal, so that sublist takes the left row and the
  // sublist after it, which takes a spilled tail, the right row.
  localparam int unsigned ROW_READS = 3;
  localparam int unsigned ROW_WRITES = 3;
  localparam int unsigned ROW_LEFT = 0;
  localparam int unsigned ROW_TARGET = 1;
  localparam int unsigned ROW_RIGHT = 2;

  // --------------------------------------------------------------------------
  // Sublist rows
  // --------------------------------------------------------------------------
  logic [     BANKS-1:0] bank_rd_en;
  logic [ROW_ADDR_W-1:0] bank_rd_addr[BANKS];
  row_t                  bank_rd_data[BANKS];

  // Every RAM port is gated by reset, because the pipeline flops that drive
  // them hold no value until the first reset edge has cleared them.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    nmt_ram_1r1w #(
        .WIDTH($bits(row_t)),
        .DEPTH(ROW_DEPTH)
    ) u_rows (
        .clk    (clk),
        .rd_en  (bank_rd_en[bank] && rst_n),
        .rd_addr(bank_rd_addr[bank]),
        .rd_data(bank_rd_data[bank]),
        .wr_en  (bank_wr_en[bank] && rst_n),
        .wr_addr(bank_wr_addr[bank]),
        .wr_data(bank_wr_data[bank])
    );
  end

  // --------------------------------------------------------------------------
  // Row scheduling
  // --------------------------------------------------------------------------
  ptr_t                  read_ptr       [ ROW_READS];
  ptr_t                  land_ptr       [ ROW_READS];
  logic [ ROW_READS-1:0] read_need;
  row_t                  land_rows      [ ROW_READS];
  row_t                  enc_rows_q     [ ROW_READS];
  row_t                  write_row_q    [ROW_WRITES];
  row_t                  write_buffer_q;
  row_t                  land_target;
  ptr_t                  write_ptr      [ROW_WRITES];
  logic [ROW_WRITES-1:0] write_need;

  always_comb begin
    read_ptr[ROW_TARGET]  = read_op.ptr_target;
    land_ptr[ROW_TARGET]  = land_op.ptr_target;
    read_need[ROW_TARGET] = read_op.valid && read_op.read_target;
    read_ptr[ROW_LEFT]    = read_op.ptr_left;
    read_ptr[ROW_RIGHT]   = read_op.ptr_right;
    land_ptr[ROW_LEFT]    = land_op.ptr_left;
    land_ptr[ROW_RIGHT]   = land_op.ptr_right;
    read_need[ROW_LEFT]   = read_op.valid && read_op.read_left;
    read_need[ROW_RIGHT]  = read_op.valid && read_op.read_right;

    // Pushed entry's sublist and the one after it
    if (read_op.side_push) begin
      read_ptr[ROW_LEFT]   = read_op.ptr_push;
      read_ptr[ROW_RIGHT]  = read_op.ptr_push_right;
      read_need[ROW_LEFT]  = read_op.valid;
      read_need[ROW_RIGHT] = read_op.valid && read_op.push_split_right;
    end
    if (land_op.side_push) begin
      land_ptr[ROW_LEFT]  = land_op.ptr_push;
      land_ptr[ROW_RIGHT] = land_op.ptr_push_right;
    end
  end

  assign write_ptr[0] = write_op.ptr_target;
  assign write_ptr[1] = write_op.other_ptr;
  assign write_ptr[2] = write_op.spill_ptr;
  assign write_need = {write_op.spill_write, write_op.other_write, write_op.target_write} &
      {ROW_WRITES{write_op.valid}};

  nmt_olist_rows #(
      .ENTRIES   (ENTRIES),
      .BANKS     (BANKS),
      .PTR_W     (PTR_W),
      .ROW_ADDR_W(ROW_ADDR_W),
      .READS     (ROW_READS),
      .WRITES    (ROW_WRITES)
  ) u_rows (
      .clk         (clk),
      .rst_n       (rst_n),
      .advance     (advance),
      .advance_q   (advance_q),
      .read_need   (read_need),
      .read_ptr    (read_ptr),
      .land_ptr    (land_ptr),
      .land_rows   (land_rows),
      .read_stall  (read_stall),
      .write_need  (write_need),
      .write_ptr   (write_ptr),
      .write_rows  (write_row_q),
      .write_stall (write_stall),
      .bank_rd_en  (bank_rd_en),
      .bank_rd_addr(bank_rd_addr),
      .bank_rd_data(bank_rd_data),
      .bank_wr_en  (bank_wr_en),
      .bank_wr_addr(bank_wr_addr),
      .bank_wr_data(bank_wr_data)
  );

  // --------------------------------------------------------------------------
  // Row registers
  // --------------------------------------------------------------------------
  // A dirty target lands from the newest older operation on it: from its
  // edited row in the write stage, or from the write buffer in the cycle
  // after, when the RAM read of the same cycle returned the old contents.
  always_comb begin
    case (land_op.fwd_source)
      FWD_WRITE:  land_target = write_row_q[0];
      FWD_BUFFER: land_target = write_buffer_q;
      default:    land_target = land_rows[ROW_TARGET];
    endcase
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int unsigned row = 0; row < ROW_READS; row++) begin
        enc_rows_q[row] <= land_rows[row];
      end
      enc_rows_q[ROW_TARGET] <= land_target;
      write_row_q[0]         <= edited_target;
      write_row_q[1]         <= edited_other;
      write_row_q[2]         <= edited_spill;
      write_buffer_q         <= write_row_q[0];
    end
  end

  assign compare_row      = land_target;
  assign compare_push_row = land_rows[ROW_LEFT];
  assign edit_left        = enc_rows_q[ROW_LEFT];
  assign edit_target      = enc_rows_q[ROW_TARGET];
  assign edit_right       = enc_rows_q[ROW_RIGHT];
  assign write_rows[0]    = write_row_q[0];
  assign write_rows[1]    = write_row_q[1];

endmodule
