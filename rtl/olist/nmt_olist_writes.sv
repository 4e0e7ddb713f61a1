// ============================================================================
// nmt_olist_writes.sv : location writes, pushed ids and sublist frees
// ============================================================================
module nmt_olist_writes
  import nmt_pkg::*;
#(
    parameter int unsigned PARENTS   = 64,
    parameter int unsigned POOL_SIZE = 192,
    parameter int unsigned BANKS     = 4,
    parameter int unsigned ENTRIES   = 64,
    parameter int unsigned SLOTS     = 32,
    parameter bit          LOC_EN    = 1'b1,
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
    write_op,
    read_id,
    loc_wr_en,
    loc_wr_addr,
    loc_wr_data,
    loc_known,
    loc_stall,
    free_valid,
    free_ptr
);

  // Ports are declared here because their types come from the shared record
  // definitions, which depend on the parameters.
  `include "nmt_olist_types.svh"

  input logic clk;
  input logic rst_n;
  input logic advance;
  // The write stage reads only its own fields of the record.
  /* verilator lint_off UNUSEDSIGNAL */
  input op_t write_op;
  input entry_id_t read_id;
  /* verilator lint_on UNUSEDSIGNAL */
  output logic loc_wr_en;
  output logic [LOC_ADDR_W-1:0] loc_wr_addr;
  output ptr_t loc_wr_data;
  output logic loc_known;
  output logic loc_stall;
  output logic free_valid;
  output ptr_t free_ptr;

  logic [1:0] loc_need;
  logic [1:0] loc_pick;
  logic [1:0] loc_done_q;
  logic       free_done_q;

  // --------------------------------------------------------------------------
  // Location writes
  // --------------------------------------------------------------------------
  // One location write per cycle, the pushed entry first
  always_comb begin
    loc_need    = {write_op.loc_shift_valid, write_op.loc_entry_valid} & {2{write_op.valid}};
    loc_pick    = '0;
    loc_wr_en   = 1'b0;
    loc_wr_addr = LOC_ADDR_W'(write_op.entry.id);
    loc_wr_data = write_op.loc_entry_ptr;
    if (loc_need[0] && !loc_done_q[0]) begin
      loc_pick[0] = 1'b1;
      loc_wr_en   = 1'b1;
    end else if (loc_need[1] && !loc_done_q[1]) begin
      loc_pick[1] = 1'b1;
      loc_wr_en   = 1'b1;
      loc_wr_addr = LOC_ADDR_W'(write_op.loc_shift_id);
      loc_wr_data = write_op.loc_shift_ptr;
    end
    loc_stall = (loc_need & ~loc_done_q & ~loc_pick) != '0;
  end

  // --------------------------------------------------------------------------
  // Pushed ids
  // --------------------------------------------------------------------------
  // Ids pushed since reset. The location entry of any other id is unknown
  // and is never read, so EXTRACT of such an id finds no sublist.
  if (LOC_EN) begin : g_pushed
    // Bits are kept in words so that the reset is a short loop.
    localparam int unsigned BIT_W = (LOC_ADDR_W < 6) ? LOC_ADDR_W : 6;
    localparam int unsigned WORDS = 1 << (LOC_ADDR_W - BIT_W);
    localparam int unsigned WORD_IDX_W = (WORDS > 1) ? $clog2(WORDS) : 1;

    logic [(1<<BIT_W)-1:0] pushed_q   [WORDS];
    logic [WORD_IDX_W-1:0] set_word;
    logic [WORD_IDX_W-1:0] read_word;
    logic [LOC_ADDR_W-1:0] read_index;

    assign set_word   = WORD_IDX_W'(loc_wr_addr >> BIT_W);
    assign read_index = LOC_ADDR_W'(read_id);
    assign read_word  = WORD_IDX_W'(read_index >> BIT_W);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int unsigned word = 0; word < WORDS; word++) begin
          pushed_q[word] <= '0;
        end
      end else if (loc_wr_en && loc_pick[0]) begin
        pushed_q[set_word][loc_wr_addr[BIT_W-1:0]] <= 1'b1;
      end
    end

    assign loc_known = pushed_q[read_word][read_index[BIT_W-1:0]];
  end else begin : g_no_pushed
    assign loc_known = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Sublist frees
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || advance) begin
      loc_done_q  <= '0;
      free_done_q <= 1'b0;
    end else begin
      loc_done_q  <= loc_done_q | loc_pick;
      free_done_q <= free_done_q | free_valid;
    end
  end

  // One sublist is freed at most per operation
  always_comb begin
    free_valid = write_op.valid && !free_done_q && (write_op.target_freed || write_op.other_freed);
    free_ptr   = write_op.target_freed ? write_op.ptr_target : write_op.other_ptr;
  end

endmodule
