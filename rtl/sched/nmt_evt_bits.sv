// ============================================================================
// nmt_evt_bits.sv : one bit per flow, set or toggled in place
// ============================================================================
module nmt_evt_bits
  import nmt_pkg::*;
#(
    parameter int unsigned NUM_FLOWS  = FLOWS,
    parameter bit          TOGGLE     = 1'b0,
    parameter bit          LATE_VALUE = 1'b0,
    parameter int unsigned ROW_W      = 64,
    parameter int unsigned ROWS       = NUM_FLOWS / ROW_W,
    parameter int unsigned ROW_ADDR_W = $clog2(ROWS)
) (
    input logic clk,
    input logic rst_n,

    // Initialization walk
    input logic                  walking,
    input logic [ROW_ADDR_W-1:0] walk_row,

    // Update, written one cycle later. With LATE_VALUE the value is taken
    // in that later cycle.
    input logic     update_valid,
    input flow_id_t update_flow,
    input logic     update_value,
    input logic     update_late_value,

    // Row read, data in the next cycle
    input  logic                  rd_en,
    input  logic [ROW_ADDR_W-1:0] rd_row,
    output logic [     ROW_W-1:0] rd_data
);

  localparam int unsigned COLUMN_W = $clog2(ROW_W);

  typedef logic [ROW_ADDR_W-1:0] row_t;
  typedef logic [COLUMN_W-1:0] column_t;
  typedef logic [ROW_W-1:0] word_t;

  function automatic row_t row_of(input flow_id_t flow);
    return row_t'(flow >> COLUMN_W);
  endfunction

  // --------------------------------------------------------------------------
  // Read-modify-write
  // --------------------------------------------------------------------------
  // The macros have no write mask, so an update reads its row from a copy of
  // the table and writes the whole row to both copies a cycle later. A write
  // in the read cycle is missed by the read and taken from the last write.
  logic     update_last_q;
  flow_id_t update_flow_q;
  logic     update_value_q;
  logic     write_last_q;
  row_t     write_row_q;
  word_t    write_word_q;
  word_t    copy_data;
  word_t    base_word;
  word_t    new_word;
  row_t     update_row;
  column_t  update_column;
  logic     write_en;
  row_t     write_row;
  word_t    write_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_last_q <= 1'b0;
      write_last_q  <= 1'b0;
    end else begin
      update_last_q <= update_valid;
      write_last_q  <= update_last_q;
    end
  end

  assign update_row    = row_of(update_flow_q);
  assign update_column = column_t'(update_flow_q);
  assign base_word     = (write_last_q && write_row_q == update_row) ? write_word_q : copy_data;

  always_comb begin
    new_word = base_word;
    if (TOGGLE) begin
      new_word[update_column] = !base_word[update_column];
    end else if (LATE_VALUE) begin
      new_word[update_column] = update_late_value;
    end else begin
      new_word[update_column] = update_value_q;
    end
  end

  always_ff @(posedge clk) begin
    update_flow_q  <= update_flow;
    update_value_q <= update_value;
    write_row_q    <= update_row;
    write_word_q   <= new_word;
  end

  assign write_en   = walking || update_last_q;
  assign write_row  = walking ? walk_row : update_row;
  assign write_word = walking ? '0 : new_word;

  // --------------------------------------------------------------------------
  // Table and its copy
  // --------------------------------------------------------------------------
  nmt_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(ROWS)
  ) u_table (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_row),
      .rd_data(rd_data),
      .wr_en  (write_en),
      .wr_addr(write_row),
      .wr_data(write_word)
  );

  nmt_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(ROWS)
  ) u_copy (
      .clk    (clk),
      .rd_en  (update_valid),
      .rd_addr(row_of(update_flow)),
      .rd_data(copy_data),
      .wr_en  (write_en),
      .wr_addr(write_row),
      .wr_data(write_word)
  );

endmodule
