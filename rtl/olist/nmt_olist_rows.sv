// ============================================================================
// nmt_olist_rows.sv : sublist row bank scheduling
// ============================================================================
module nmt_olist_rows
  import nmt_pkg::*;
#(
    parameter int unsigned ENTRIES    = 64,
    parameter int unsigned BANKS      = 4,
    parameter int unsigned PTR_W      = 8,
    parameter int unsigned ROW_ADDR_W = 6,
    parameter int unsigned READS      = 3,
    parameter int unsigned WRITES     = 3
) (
    input logic clk,
    input logic rst_n,
    input logic advance,
    input logic advance_q,

    // Reads of the operation in the read stage
    input  logic         [  READS-1:0] read_need,
    input  logic         [  PTR_W-1:0] read_ptr  [READS],
    // Rows land by the bank of their read, so the landing pointers are not
    // needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [  PTR_W-1:0] land_ptr  [READS],
    /* verilator lint_on UNUSEDSIGNAL */
    output olist_entry_t [ENTRIES-1:0] land_rows [READS],
    output logic                       read_stall,

    // Writes of the operation in the write stage
    input  logic         [ WRITES-1:0] write_need,
    input  logic         [  PTR_W-1:0] write_ptr  [WRITES],
    input  olist_entry_t [ENTRIES-1:0] write_rows [WRITES],
    output logic                       write_stall,

    // Bank ports
    output logic         [     BANKS-1:0] bank_rd_en,
    output logic         [ROW_ADDR_W-1:0] bank_rd_addr[BANKS],
    input  olist_entry_t [   ENTRIES-1:0] bank_rd_data[BANKS],
    output logic         [     BANKS-1:0] bank_wr_en,
    output logic         [ROW_ADDR_W-1:0] bank_wr_addr[BANKS],
    output olist_entry_t [   ENTRIES-1:0] bank_wr_data[BANKS]
);

  localparam int unsigned BANK_W = $clog2(BANKS);

  typedef olist_entry_t [ENTRIES-1:0] row_t;

  // The bank is the low bits of the pointer.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BANK_W-1:0] bank_of(input logic [PTR_W-1:0] ptr);
    return ptr[BANK_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [ROW_ADDR_W-1:0] row_of(input logic [PTR_W-1:0] ptr);
    return ROW_ADDR_W'(ptr >> BANK_W);
  endfunction

  // --------------------------------------------------------------------------
  // Reads
  // --------------------------------------------------------------------------
  // Rows that share a bank are read in successive cycles while the stage
  // holds. Each read lands one cycle later in the stage that then owns the
  // operation, so a row read while the pipeline waits is kept in the read
  // stage until it moves.
  logic [READS-1:0] read_done_q;
  logic [READS-1:0] read_pick;
  logic [READS-1:0] read_pick_q;
  logic [BANKS-1:0] read_bank_q [READS];
  row_t             read_data   [READS];
  row_t             read_rows   [READS];
  row_t             read_hold_q [READS];
  row_t             land_hold_q [READS];

  always_comb begin
    read_pick  = '0;
    bank_rd_en = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      bank_rd_addr[bank] = '0;
    end
    for (int unsigned row = 0; row < READS; row++) begin
      if (read_need[row] && !read_done_q[row] && !bank_rd_en[bank_of(read_ptr[row])]) begin
        read_pick[row]                       = 1'b1;
        bank_rd_en[bank_of(read_ptr[row])]   = 1'b1;
        bank_rd_addr[bank_of(read_ptr[row])] = row_of(read_ptr[row]);
      end
    end
    read_stall = (read_need & ~read_done_q & ~read_pick) != '0;
  end

  // The bank of each read is kept one-hot for the cycle in which its data
  // lands, so one AND-OR select per row serves the read and the land stage.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_done_q <= '0;
      read_pick_q <= '0;
      for (int unsigned row = 0; row < READS; row++) begin
        read_bank_q[row] <= '0;
      end
    end else begin
      read_pick_q <= read_pick;
      if (advance) begin
        read_done_q <= '0;
      end else begin
        read_done_q <= read_done_q | read_pick;
      end
      for (int unsigned row = 0; row < READS; row++) begin
        read_bank_q[row] <= read_pick[row] ? BANKS'(1) << bank_of(read_ptr[row]) : '0;
      end
    end
  end

  always_comb begin
    for (int unsigned row = 0; row < READS; row++) begin
      read_data[row] = '0;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        read_data[row] = read_data[row] |
            (bank_rd_data[bank] & {$bits(row_t) {read_bank_q[row][bank]}});
      end
    end
  end

  always_comb begin
    for (int unsigned row = 0; row < READS; row++) begin
      read_rows[row] = (read_pick_q[row] && !advance_q) ? read_data[row] : read_hold_q[row];
      land_rows[row] = (read_pick_q[row] && advance_q) ? read_data[row] : land_hold_q[row];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned row = 0; row < READS; row++) begin
      read_hold_q[row] <= read_rows[row];
      land_hold_q[row] <= advance ? read_rows[row] : land_rows[row];
    end
  end

  // --------------------------------------------------------------------------
  // Writes
  // --------------------------------------------------------------------------
  // At most one row takes a bank, so the write data is an AND-OR of the rows
  // under a one-hot select.
  logic [WRITES-1:0] write_done_q;
  logic [WRITES-1:0] write_pick;
  logic [WRITES-1:0] write_select [BANKS];

  always_comb begin
    write_pick = '0;
    bank_wr_en = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      bank_wr_addr[bank] = '0;
      write_select[bank] = '0;
    end
    for (int unsigned row = 0; row < WRITES; row++) begin
      if (write_need[row] && !write_done_q[row] && !bank_wr_en[bank_of(write_ptr[row])]) begin
        write_pick[row]                            = 1'b1;
        bank_wr_en[bank_of(write_ptr[row])]        = 1'b1;
        bank_wr_addr[bank_of(write_ptr[row])]      = row_of(write_ptr[row]);
        write_select[bank_of(write_ptr[row])][row] = 1'b1;
      end
    end
    write_stall = (write_need & ~write_done_q & ~write_pick) != '0;
  end

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      bank_wr_data[bank] = '0;
      for (int unsigned row = 0; row < WRITES; row++) begin
        bank_wr_data[bank] = bank_wr_data[bank] |
            (write_rows[row] & {$bits(row_t) {write_select[bank][row]}});
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || advance) begin
      write_done_q <= '0;
    end else begin
      write_done_q <= write_done_q | write_pick;
    end
  end

endmodule
