// ============================================================================
// nmt_olist_smoke_tb.sv : ordered-list engine smoke test
// ============================================================================
`timescale 1ns / 1ps

module nmt_olist_smoke_tb
  import nmt_pkg::*;
#(
    parameter int unsigned PARENTS   = 4,
    parameter int unsigned POOL_SIZE = 24,
    parameter int unsigned ENTRIES   = 4,
    parameter int unsigned SLOTS     = 4,
    parameter int unsigned HEAD_N    = 2,
    parameter int unsigned LOC_DEPTH = 64,
    parameter int unsigned REQUESTS  = 20000
);

  localparam int unsigned PARENT_W = 10;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned LIST_MAX = ENTRIES * SLOTS / 2;
  localparam int unsigned KEY_SPAN = 400;
  localparam int unsigned WATCHDOG = 2000;
  localparam int unsigned RSP_LIMIT = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  nmt_olist_if #(
      .PARENT_W(PARENT_W),
      .TAG_W   (TAG_W),
      .HEAD_N  (HEAD_N)
  ) bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  nmt_olist #(
      .PARENTS  (PARENTS),
      .POOL_SIZE(POOL_SIZE),
      .ENTRIES  (ENTRIES),
      .SLOTS    (SLOTS),
      .LOC_DEPTH(LOC_DEPTH),
      .PARENT_W (PARENT_W),
      .TAG_W    (TAG_W),
      .HEAD_N   (HEAD_N)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (bus)
  );

  // --------------------------------------------------------------------------
  // Reference lists
  // --------------------------------------------------------------------------
  typedef struct {
    olist_op_e        op;
    olist_status_e    status;
    olist_entry_t     entry;
    key_t             key;
    logic             head_valid;
    int               head_count;
    olist_entry_t     head[HEAD_N];
    logic [TAG_W-1:0] tag;
    longint           accepted;
  } expect_t;

  olist_entry_t lists             [  PARENTS] [$];
  int           owner             [LOC_DEPTH];
  expect_t      expected          [  PARENTS] [$];
  int           errors = 0;
  longint       cycle = 0;
  longint       last_progress = 0;
  int           responses = 0;
  int           accepted = 0;
  key_t         base;

  function automatic key_t later(input key_t a, input key_t b);
    return key_le(a, b) ? b : a;
  endfunction

  function automatic void snapshot(input int parent, output int count,
                                   output olist_entry_t head[HEAD_N]);
    count = (lists[parent].size() < HEAD_N) ? lists[parent].size() : HEAD_N;
    for (int index = 0; index < HEAD_N; index++) begin
      head[index] = (index < count) ? lists[parent][index] : '0;
    end
  endfunction

  function automatic void insert(input int parent, input olist_entry_t entry);
    int place;
    place = lists[parent].size();
    for (int index = 0; index < lists[parent].size(); index++) begin
      if (!key_le(lists[parent][index].rank, entry.rank)) begin
        place = index;
        break;
      end
    end
    lists[parent].insert(place, entry);
  endfunction

  function automatic expect_t apply(input olist_op_e op, input int parent,
                                    input olist_entry_t entry, input key_t key);
    expect_t      result;
    int           before_count;
    int           after_count;
    olist_entry_t prior        [HEAD_N];
    olist_entry_t latest       [HEAD_N];
    result.op     = op;
    result.status = OLS_OK;
    result.entry  = entry;
    result.key    = key;
    snapshot(parent, before_count, prior);
    case (op)
      OL_PUSH: begin
        if (lists[parent].size() == LIST_MAX) begin
          result.status   = OLS_FULL;
          owner[entry.id] = -1;
        end else begin
          insert(parent, entry);
          owner[entry.id] = parent;
        end
      end
      OL_DEQ, OL_PUSH_DEQ: begin
        if (op == OL_PUSH_DEQ && lists[parent].size() == LIST_MAX) begin
          result.status   = OLS_FULL;
          owner[entry.id] = -1;
        end else begin
          if (op == OL_PUSH_DEQ) begin
            insert(parent, entry);
          end
          if (lists[parent].size() == 0) begin
            result.status = OLS_EMPTY;
          end else begin
            key_t smallest;
            smallest = lists[parent][0].key;
            foreach (lists[parent][index]) begin
              if (key_lt(lists[parent][index].key, smallest)) begin
                smallest = lists[parent][index].key;
              end
            end
            result.key = later(key, smallest);
            foreach (lists[parent][index]) begin
              if (key_le(lists[parent][index].key, result.key)) begin
                result.entry = lists[parent][index];
                lists[parent].delete(index);
                break;
              end
            end
            owner[result.entry.id] = -1;
            if (op == OL_PUSH_DEQ && result.entry.id != entry.id) begin
              owner[entry.id] = parent;
            end
          end
        end
      end
      OL_EXTRACT: begin
        result.status = OLS_ABSENT;
        foreach (lists[parent][index]) begin
          if (lists[parent][index].id == entry.id) begin
            result.entry  = lists[parent][index];
            result.status = OLS_OK;
            lists[parent].delete(index);
            owner[entry.id] = -1;
            break;
          end
        end
      end
      OL_DEQ_HEAD: begin
        if (lists[parent].size() == 0) begin
          result.status = OLS_EMPTY;
        end else begin
          result.entry           = lists[parent].pop_front();
          owner[result.entry.id] = -1;
        end
      end
      default: result.status = OLS_BADOP;
    endcase
    snapshot(parent, after_count, latest);
    result.head_count = after_count;
    result.head       = latest;
    result.head_valid = before_count != after_count;
    for (int index = 0; index < after_count; index++) begin
      if (prior[index] != latest[index]) begin
        result.head_valid = 1'b1;
      end
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Request generation
  // --------------------------------------------------------------------------
  function automatic key_t near_base();
    return base + key_t'($urandom_range(0, KEY_SPAN));
  endfunction

  function automatic int free_id();
    for (int attempt = 0; attempt < 64; attempt++) begin
      int id;
      id = $urandom_range(0, LOC_DEPTH - 1);
      if (owner[id] < 0) begin
        return id;
      end
    end
    return -1;
  endfunction

  task automatic new_request(output logic valid, output olist_op_e op,
                             output logic [PARENT_W-1:0] parent, output olist_entry_t entry,
                             output key_t key, input int port);
    int pick;
    int id;
    pick   = $urandom_range(0, 99);
    parent = PARENT_W'($urandom_range(0, PARENTS - 1));
    entry  = '{id: '0, rank: near_base(), key: near_base()};
    key    = near_base();
    valid  = 1'b1;
    id     = free_id();
    if (pick < 38) begin
      op = OL_PUSH;
    end else if (pick < 55) begin
      op = OL_DEQ;
    end else if (pick < 75) begin
      op = OL_PUSH_DEQ;
    end else if (pick < 93) begin
      op = OL_EXTRACT;
      id = $urandom_range(0, LOC_DEPTH - 1);
    end else if (pick < 98) begin
      op = OL_DEQ_HEAD;
    end else begin
      op = olist_op_e'(3'd7);
    end
    if (id < 0) begin
      op = OL_DEQ;
      id = 0;
    end
    entry.id = entry_id_t'(id);
    // Reserve the id so that the other port cannot push it as well
    if (op == OL_PUSH || op == OL_PUSH_DEQ) begin
      owner[id] = PARENTS + port;
    end
  endtask

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  logic [TAG_W-1:0] tag_next = '0;
  int               issued = 0;

  initial begin
    base = 24'hFF_F000;
    for (int id = 0; id < LOC_DEPTH; id++) begin
      owner[id] = -1;
    end
    bus.dec_valid = 1'b0;
    bus.mnt_valid = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  // Transfers are taken at the rising edge and new requests driven at the
  // falling edge, so the handshake rules hold.
  logic dec_taken = 1'b0;
  logic mnt_taken = 1'b0;

  always @(posedge clk) begin
    cycle     <= cycle + 1;
    dec_taken <= 1'b0;
    mnt_taken <= 1'b0;
    if (rst_n && bus.init_done) begin
      if (bus.dec_valid && bus.dec_ready) begin
        expect_t result;
        result          = apply(bus.dec_op, int'(bus.dec_parent), bus.dec_entry, bus.dec_key);
        result.tag      = bus.dec_tag;
        result.accepted = cycle;
        expected[bus.dec_parent].push_back(result);
        accepted++;
        dec_taken <= 1'b1;
      end
      if (bus.mnt_valid && bus.mnt_ready) begin
        expect_t result;
        result          = apply(bus.mnt_op, int'(bus.mnt_parent), bus.mnt_entry, bus.mnt_key);
        result.tag      = bus.mnt_tag;
        result.accepted = cycle;
        expected[bus.mnt_parent].push_back(result);
        accepted++;
        mnt_taken <= 1'b1;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && bus.init_done) begin
      if (!bus.dec_valid || dec_taken) begin
        if (issued < REQUESTS && $urandom_range(0, 99) < 70) begin
          new_request(bus.dec_valid, bus.dec_op, bus.dec_parent, bus.dec_entry, bus.dec_key, 0);
          bus.dec_tag = tag_next;
          tag_next++;
          issued++;
        end else begin
          bus.dec_valid = 1'b0;
        end
      end
      if (!bus.mnt_valid || mnt_taken) begin
        if (issued < REQUESTS && $urandom_range(0, 99) < 40) begin
          new_request(bus.mnt_valid, bus.mnt_op, bus.mnt_parent, bus.mnt_entry, bus.mnt_key, 1);
          bus.mnt_tag = tag_next;
          tag_next++;
          issued++;
        end else begin
          bus.mnt_valid = 1'b0;
        end
      end
      if (cycle % 64 == 0) begin
        base = base + key_t'(3);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Response check
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && bus.rsp_valid) begin
      expect_t want;
      int      parent;
      parent = int'(bus.rsp_parent);
      last_progress <= cycle;
      responses++;
      if (parent >= PARENTS || expected[parent].size() == 0) begin
        $display("ERROR cycle %0d: unexpected response on parent %0d", cycle, parent);
        errors++;
      end else begin
        want = expected[parent].pop_front();
        if (bus.rsp_op != want.op || bus.rsp_status != want.status ||
            bus.rsp_tag != want.tag ||
            (want.status == OLS_OK && bus.rsp_entry != want.entry) ||
            ((want.op == OL_DEQ || want.op == OL_PUSH_DEQ) && bus.rsp_key != want.key)) begin
          $display("ERROR cycle %0d parent %0d tag %0d: got %s %s id %0d rank %0h key %0h k %0h",
                   cycle, parent, bus.rsp_tag, bus.rsp_op.name(), bus.rsp_status.name(),
                   bus.rsp_entry.id, bus.rsp_entry.rank, bus.rsp_entry.key, bus.rsp_key);
          $display("  want %s %s id %0d rank %0h key %0h k %0h", want.op.name(),
                   want.status.name(), want.entry.id, want.entry.rank, want.entry.key, want.key);
          errors++;
        end
        if (cycle - want.accepted > RSP_LIMIT) begin
          $display("ERROR cycle %0d: response latest %0d cycles", cycle, cycle - want.accepted);
          errors++;
        end
        if (bus.head_valid != want.head_valid) begin
          $display("ERROR cycle %0d parent %0d: head_valid %0b, want %0b (%s)", cycle, parent,
                   bus.head_valid, want.head_valid, want.op.name());
          errors++;
        end else if (want.head_valid) begin
          if (int'(bus.head_count) != want.head_count) begin
            $display("ERROR cycle %0d parent %0d: head_count %0d, want %0d", cycle, parent,
                     bus.head_count, want.head_count);
            errors++;
          end
          for (int index = 0; index < want.head_count; index++) begin
            if (bus.head_entry[index] != want.head[index]) begin
              $display("ERROR cycle %0d parent %0d: %s head %0d id %0d, want %0d", cycle, parent,
                       want.op.name(), index, bus.head_entry[index].id, want.head[index].id);
              errors++;
            end
          end
        end
      end
      if (errors > 10) begin
        $fatal(1, "FAIL: too many errors");
      end
    end
  end

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && cycle - last_progress > WATCHDOG && accepted != responses) begin
      $fatal(1, "FAIL: watchdog, %0d accepted and %0d responses", accepted, responses);
    end
    if (cycle > 10 + WATCHDOG && issued >= REQUESTS && accepted == responses &&
        !bus.dec_valid && !bus.mnt_valid) begin
      if (errors != 0) begin
        $fatal(1, "FAIL: %0d errors", errors);
      end
      $display("PASS: %0d requests, %0d cycles", accepted, cycle);
      $finish;
    end
    if (cycle > 200 * REQUESTS) begin
      $fatal(1, "FAIL: test did not finish");
    end
  end

endmodule
