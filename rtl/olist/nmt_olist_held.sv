// ============================================================================
// nmt_olist_held.sv : descriptor rows of the parents in flight
// ============================================================================
module nmt_olist_held #(
    parameter int unsigned HELD     = 16,
    parameter int unsigned WIDTH    = 64,
    parameter int unsigned PARENT_W = 10,
    parameter int unsigned REFS_W   = 6
) (
    input logic clk,
    input logic rst_n,

    // Parent of the request waiting to issue
    input  logic [    PARENT_W-1:0] find_parent,
    output logic                    find_hit,
    output logic [$clog2(HELD)-1:0] find_index,
    output logic                    free_valid,
    output logic [$clog2(HELD)-1:0] free_index,

    // A new request issues, and takes a free entry on a miss
    input logic                    take,
    input logic                    take_new,
    input logic [$clog2(HELD)-1:0] take_index,
    input logic [    PARENT_W-1:0] take_parent,

    // Descriptor read for a new entry, landing one cycle after take_new
    input logic [WIDTH-1:0] load_data,

    // Operation leaving the pipeline, with its descriptor change
    input logic                    done,
    input logic [$clog2(HELD)-1:0] done_index,
    input logic                    update,
    input logic [$clog2(HELD)-1:0] update_index,
    input logic [       WIDTH-1:0] update_data,

    // Entries as held, and one entry as it is after this cycle
    output logic [       WIDTH-1:0] rows      [HELD],
    input  logic [$clog2(HELD)-1:0] next_index,
    output logic [       WIDTH-1:0] next_row,

    // Write-back of an entry whose last operation has left
    output logic                wb_en,
    output logic [PARENT_W-1:0] wb_parent,
    output logic [   WIDTH-1:0] wb_data
);

  localparam int unsigned INDEX_W = $clog2(HELD);

  logic [    HELD-1:0] valid_q;
  logic [PARENT_W-1:0] parent_q     [HELD];
  logic [  REFS_W-1:0] refs_q       [HELD];
  logic [   WIDTH-1:0] row_q        [HELD];
  logic [   WIDTH-1:0] row_next     [HELD];
  logic [  REFS_W-1:0] refs_next    [HELD];
  logic                load_q;
  logic [ INDEX_W-1:0] load_index_q;

  // --------------------------------------------------------------------------
  // Lookup
  // --------------------------------------------------------------------------
  always_comb begin
    find_hit   = 1'b0;
    find_index = '0;
    free_valid = 1'b0;
    free_index = '0;
    for (int index = HELD - 1; index >= 0; index--) begin
      if (valid_q[index] && parent_q[index] == find_parent) begin
        find_hit   = 1'b1;
        find_index = INDEX_W'(index);
      end
      if (!valid_q[index]) begin
        free_valid = 1'b1;
        free_index = INDEX_W'(index);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Next contents and references
  // --------------------------------------------------------------------------
  always_comb begin
    for (int unsigned index = 0; index < HELD; index++) begin
      row_next[index]  = row_q[index];
      refs_next[index] = refs_q[index];
      if (load_q && load_index_q == INDEX_W'(index)) begin
        row_next[index] = load_data;
      end
      if (update && update_index == INDEX_W'(index)) begin
        row_next[index] = update_data;
      end
      if (take && take_index == INDEX_W'(index)) begin
        refs_next[index] = refs_next[index] + REFS_W'(1);
      end
      if (done && done_index == INDEX_W'(index)) begin
        refs_next[index] = refs_next[index] - REFS_W'(1);
      end
    end
  end

  assign next_row  = row_next[next_index];

  // The entry is written back in the cycle its last reference leaves, so a
  // request that joins it in that cycle keeps it and never reads the RAM.
  assign wb_en     = done && valid_q[done_index] && refs_next[done_index] == '0;
  assign wb_parent = parent_q[done_index];
  assign wb_data   = row_next[done_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      load_q  <= 1'b0;
      for (int unsigned index = 0; index < HELD; index++) begin
        refs_q[index] <= '0;
      end
    end else begin
      load_q <= take && take_new;
      for (int unsigned index = 0; index < HELD; index++) begin
        refs_q[index] <= refs_next[index];
      end
      if (wb_en) begin
        valid_q[done_index] <= 1'b0;
      end
      if (take && take_new) begin
        valid_q[take_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take && take_new) begin
      parent_q[take_index] <= take_parent;
    end
    load_index_q <= take_index;
    for (int unsigned index = 0; index < HELD; index++) begin
      row_q[index] <= row_next[index];
    end
  end

  for (genvar index = 0; index < HELD; index++) begin : g_rows
    assign rows[index] = row_q[index];
  end

endmodule
