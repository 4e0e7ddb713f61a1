// ============================================================================
// nmt_olist_one_sublist_tb.sv : list engine on parents of one sublist
// ============================================================================
`timescale 1ns / 1ps

module nmt_olist_one_sublist_tb
  import nmt_pkg::*;
#(
    parameter int unsigned PARENTS   = 8,
    parameter int unsigned POOL_SIZE = 24,
    parameter int unsigned BANKS     = 2,
    parameter int unsigned ENTRIES   = 8,
    parameter int unsigned SLOTS     = 4,
    parameter bit          FLOPS     = 1'b0,
    parameter int unsigned REQUESTS  = 4000
);

  localparam int unsigned PARENT_W = 10;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned IN_FLIGHT = 32;
  localparam int unsigned WATCHDOG = 2000;
  localparam int unsigned RANK_BASE = 1000;
  localparam int unsigned RANK_SPAN = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  nmt_olist_if #(
      .PARENT_W(PARENT_W),
      .TAG_W   (TAG_W),
      .HEAD_N  (1)
  ) bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  nmt_olist #(
      .PARENTS   (PARENTS),
      .POOL_SIZE (POOL_SIZE),
      .BANKS     (BANKS),
      .ENTRIES   (ENTRIES),
      .SLOTS     (SLOTS),
      .LOC_EN    (1'b0),
      .DESC_FLOPS(FLOPS),
      .PARENT_W  (PARENT_W),
      .TAG_W     (TAG_W),
      .HEAD_N    (1)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (bus)
  );

  // --------------------------------------------------------------------------
  // Reference lists
  // --------------------------------------------------------------------------
  // Every parent holds fewer entries than a sublist, so no operation needs a
  // neighbour row, and a bank wait can only come from a row read or written
  // that the operation does not use.
  typedef struct {
    logic         valid;
    olist_op_e    op;
    int unsigned  parent;
    olist_entry_t entry;
  } expect_t;

  olist_entry_t lists             [   PARENTS] [$];
  expect_t      expected          [1 << TAG_W];
  int unsigned  errors = 0;
  int unsigned  accepted = 0;
  int unsigned  responses = 0;
  int unsigned  bank_waits = 0;
  longint       cycle = 0;
  longint       last_response = 0;
  logic         pending = 1'b0;

  task automatic error(input string text);
    $display("ERROR: cycle %0d: %s", cycle, text);
    errors++;
  endtask

  function automatic void insert(input int unsigned parent, input olist_entry_t entry);
    int unsigned place;
    place = lists[parent].size();
    for (int unsigned i = 0; i < lists[parent].size(); i++) begin
      if (lists[parent][i].rank > entry.rank) begin
        place = i;
        break;
      end
    end
    lists[parent].insert(place, entry);
  endfunction

  // --------------------------------------------------------------------------
  // Acceptance, responses and waits
  // --------------------------------------------------------------------------
  // Sampled half way between the falling edge, where requests change, and
  // the rising edge that makes the transfer, so that no sample races the
  // engine's own flops.
  always @(negedge clk) begin
    #0.5;
    cycle = cycle + 1;
    if (rst_n) begin
      if (bus.mnt_valid && bus.mnt_ready) begin
        expected[bus.mnt_tag] = '{1'b1, OL_PUSH, int'(bus.mnt_parent), bus.mnt_entry};
        insert(int'(bus.mnt_parent), bus.mnt_entry);
        accepted++;
        pending = 1'b0;
      end
      if (bus.dec_valid && bus.dec_ready) begin
        expected[bus.dec_tag] = '{
            1'b1,
            OL_DEQ,
            int'(bus.dec_parent),
            lists[bus.dec_parent].pop_front()
        };
        accepted++;
        pending = 1'b0;
      end

      if (bus.rsp_valid) begin
        expect_t want;
        want = expected[bus.rsp_tag];
        if (!want.valid) begin
          error($sformatf("response with tag %0d not in flight", bus.rsp_tag));
        end else if (bus.rsp_op != want.op || int'(bus.rsp_parent) != want.parent ||
                     bus.rsp_status != OLS_OK) begin
          error($sformatf(
                "tag %0d: got %s on parent %0d with %s, want %s on parent %0d",
                bus.rsp_tag,
                bus.rsp_op.name(),
                bus.rsp_parent,
                bus.rsp_status.name(),
                want.op.name(),
                want.parent
                ));
        end else if (want.op == OL_DEQ && (bus.rsp_entry.id != want.entry.id ||
                                            bus.rsp_entry.rank != want.entry.rank)) begin
          error($sformatf(
                "tag %0d: DEQ gave id %0d rank %0d, want id %0d rank %0d",
                bus.rsp_tag,
                bus.rsp_entry.id,
                bus.rsp_entry.rank,
                want.entry.id,
                want.entry.rank
                ));
        end
        expected[bus.rsp_tag].valid = 1'b0;
        responses++;
        last_response = cycle;
      end

      if (bus.perf_bank_stall) begin
        if (bank_waits < 5) begin
          error("bank wait on a parent with one sublist");
        end
        bank_waits++;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------
  // One request at a time on either port, so that the acceptance order alone
  // fixes what each operation sees.
  initial begin
    int unsigned  parent;
    int unsigned  size;
    int unsigned  next_id;
    olist_entry_t entry;

    bus.dec_valid       = 1'b0;
    bus.dec_op          = OL_DEQ;
    bus.dec_parent      = '0;
    bus.dec_entry       = '0;
    bus.dec_key         = '0;
    bus.dec_tag         = '0;
    bus.dec_bound_valid = 1'b0;
    bus.dec_bound       = '0;
    bus.dec_ext_valid   = 1'b0;
    bus.dec_ext_id      = '0;
    bus.mnt_valid       = 1'b0;
    bus.mnt_op          = OL_PUSH;
    bus.mnt_parent      = '0;
    bus.mnt_entry       = '0;
    bus.mnt_key         = '0;
    bus.mnt_tag         = '0;
    next_id             = 1;

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    while (!bus.init_done) @(negedge clk);

    forever begin
      @(negedge clk);
      if (pending) begin
        continue;
      end
      bus.dec_valid = 1'b0;
      bus.mnt_valid = 1'b0;
      if (accepted == REQUESTS) begin
        break;
      end
      if (accepted - responses >= IN_FLIGHT || expected[TAG_W'(accepted)].valid || $urandom_range(
              3
          ) == 0) begin
        continue;
      end

      parent = $urandom_range(PARENTS - 1);
      size   = lists[parent].size();
      if (size == 0 || (size < ENTRIES - 1 && $urandom_range(1) == 0)) begin
        entry.id   = ENTRY_ID_W'(next_id);
        entry.rank = KEY_W'(RANK_BASE + $urandom_range(RANK_SPAN));
        entry.key  = '0;
        next_id++;
        bus.mnt_valid  = 1'b1;
        bus.mnt_op     = OL_PUSH;
        bus.mnt_parent = PARENT_W'(parent);
        bus.mnt_entry  = entry;
        bus.mnt_tag    = TAG_W'(accepted);
        pending        = 1'b1;
      end else begin
        bus.dec_valid  = 1'b1;
        bus.dec_op     = OL_DEQ;
        bus.dec_parent = PARENT_W'(parent);
        bus.dec_key    = '0;
        bus.dec_tag    = TAG_W'(accepted);
        pending        = 1'b1;
      end
    end
    while (responses < accepted && cycle - last_response < WATCHDOG) @(negedge clk);
    if (responses < accepted) begin
      error($sformatf("watchdog, %0d of %0d responses", responses, accepted));
    end
    if (errors != 0 || bank_waits != 0) begin
      $fatal(1, "TEST FAILED: %0d errors, %0d bank waits in %0d requests", errors, bank_waits,
             accepted);
    end
    $display("PASS: %0d requests, %0d responses, no bank wait, %0d cycles", accepted, responses,
             cycle);
    $finish;
  end

endmodule
