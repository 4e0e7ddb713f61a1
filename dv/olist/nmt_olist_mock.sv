// ============================================================================
// nmt_olist_mock.sv : testbench mock of nmt_olist, never shipped
// ============================================================================
// Behavioural stand-in used only to check the unit testbench itself. It is in
// no RTL file list. A fault can be injected (+mock_fault=entry, key, head,
// order, ready, share, drop, bound or extract) to show that the testbench
// catches it.

module nmt_olist_mock
  import nmt_pkg::*;
#(
    parameter int unsigned PARENTS    = 64,
    parameter int unsigned POOL_SIZE  = 192,
    parameter int unsigned BANKS      = 4,
    parameter int unsigned ENTRIES    = 64,
    parameter int unsigned SLOTS      = 32,
    parameter bit          LOC_EN     = 1'b1,
    parameter int unsigned LOC_DEPTH  = 4096,
    parameter bit          DESC_FLOPS = 1'b0,
    parameter int unsigned MNT_SHARE  = 4,
    parameter int unsigned PARENT_W   = 10,
    parameter int unsigned TAG_W      = 8,
    parameter int unsigned HEAD_N     = 1
) (
    input logic               clk,
    input logic               rst_n,
          nmt_olist_if.engine bus
);

  localparam int unsigned MAX_KIDS = ENTRIES * SLOTS / 2;
  localparam int unsigned WALK = PARENTS + POOL_SIZE;
  localparam int unsigned HEAD_CNT_W = $clog2(HEAD_N + 1);

  typedef struct {
    int unsigned         due;
    olist_op_e           op;
    logic [PARENT_W-1:0] parent;
    logic [TAG_W-1:0]    tag;
    olist_status_e       status;
    olist_entry_t        entry;
    key_t                key;
    bit                  bound;
    olist_status_e       ext_status;
    olist_entry_t        ext_entry;
    bit                  head;
    int                  head_count;
    olist_entry_t        head_entry[HEAD_N];
  } response_t;

  olist_entry_t        lists       [PARENTS] [$];
  response_t           pending     [      $];
  int unsigned         now;
  int unsigned         walk_count;
  int unsigned         mnt_wait;
  int unsigned         fault_count;
  logic         [15:0] lfsr;
  string               fault;

  bit                  steady;

  initial if (!$value$plusargs("mock_fault=%s", fault)) fault = "none";
  initial steady = $test$plusargs("mock_steady");

  // --------------------------------------------------------------------------
  // Ready
  // --------------------------------------------------------------------------
  logic stall;
  logic mnt_first;

  // +mock_steady takes a request in every cycle and answers each after the
  // same latency, as an engine that overlaps operations on one parent would
  assign stall = !steady && lfsr[3:0] == 4'd0;
  assign mnt_first = mnt_wait >= MNT_SHARE && fault != "share";
  assign bus.dec_ready = rst_n && bus.init_done && !stall && !(mnt_first && bus.mnt_valid);
  assign bus.mnt_ready = rst_n && bus.init_done && !stall && (mnt_first || !bus.dec_valid ||
                                                     fault == "ready");

  // --------------------------------------------------------------------------
  // List behaviour
  // --------------------------------------------------------------------------
  function automatic void apply(input olist_op_e op, input int parent, input olist_entry_t entry,
                                input key_t key, input bit bound_valid, input olist_entry_t bound,
                                input bit ext_valid, input entry_id_t ext_id, inout response_t rsp);
    olist_entry_t previous [$];
    int           at;
    int           bound_at;
    key_t         smallest;
    int           count;
    bit           decision;

    count = lists[parent].size();
    for (int i = 0; i < count && i < int'(HEAD_N); i++) previous.push_back(lists[parent][i]);
    decision       = op == OL_DEQ || op == OL_PUSH_DEQ;
    rsp.status     = OLS_BADOP;
    rsp.entry      = '0;
    rsp.key        = key;
    rsp.bound      = 1'b0;
    rsp.ext_status = OLS_BADOP;
    rsp.ext_entry  = '0;

    // EXTRACT option first
    if (decision && ext_valid && LOC_EN) begin
      rsp.ext_status = OLS_ABSENT;
      for (int i = 0; i < count; i++) begin
        if (lists[parent][i].id == ext_id) begin
          rsp.ext_entry  = lists[parent][i];
          rsp.ext_status = OLS_OK;
          lists[parent].delete(i);
          break;
        end
      end
      count = lists[parent].size();
    end

    case (op)
      OL_PUSH, OL_PUSH_DEQ: begin
        if (count >= int'(MAX_KIDS)) begin
          rsp.status = OLS_FULL;
        end else begin
          at = count;
          while (at > 0 && !key_le(lists[parent][at-1].rank, entry.rank)) at--;
          lists[parent].insert(at, entry);
          rsp.status = OLS_OK;
          rsp.entry  = entry;
        end
      end
      OL_EXTRACT: begin
        if (LOC_EN) begin
          rsp.status = OLS_ABSENT;
          for (int i = 0; i < count; i++) begin
            if (lists[parent][i].id == entry.id) begin
              rsp.entry  = lists[parent][i];
              rsp.status = OLS_OK;
              lists[parent].delete(i);
              break;
            end
          end
        end
      end
      OL_DEQ_HEAD, OL_DEQ: begin
        rsp.status = (count == 0) ? OLS_EMPTY : OLS_OK;
        if (op == OL_DEQ_HEAD && count > 0) begin
          rsp.entry = lists[parent].pop_front();
        end
      end
      default: ;
    endcase

    // DEQ part, with the bound placed after every entry of equal or smaller rank
    if (op == OL_DEQ || (op == OL_PUSH_DEQ && rsp.status == OLS_OK)) begin
      count    = lists[parent].size();
      bound_at = count;
      if (bound_valid) begin
        while (bound_at > 0 && !key_le(lists[parent][bound_at-1].rank, bound.rank)) bound_at--;
      end
      smallest = bound_valid ? bound.key : key;
      if (count > 0 && !bound_valid) smallest = lists[parent][0].key;
      foreach (lists[parent][i])
      if (key_lt(lists[parent][i].key, smallest)) smallest = lists[parent][i].key;
      if ((count > 0 || bound_valid) && key_le(rsp.key, smallest)) rsp.key = smallest;
      rsp.status = OLS_EMPTY;
      rsp.entry  = '0;
      for (int i = 0; i <= count; i++) begin
        if (bound_valid && i == bound_at && key_le(bound.key, rsp.key)) begin
          rsp.entry  = bound;
          rsp.status = OLS_OK;
          rsp.bound  = 1'b1;
          break;
        end
        if (i < count && key_le(lists[parent][i].key, rsp.key)) begin
          rsp.entry  = lists[parent][i];
          rsp.status = OLS_OK;
          lists[parent].delete(i);
          break;
        end
      end
    end

    count          = lists[parent].size();
    rsp.head_count = (count < int'(HEAD_N)) ? count : int'(HEAD_N);
    rsp.head       = rsp.head_count != previous.size();
    for (int i = 0; i < rsp.head_count; i++) begin
      rsp.head_entry[i] = lists[parent][i];
      if (i < previous.size() && previous[i] != lists[parent][i]) rsp.head = 1'b1;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Requests and responses
  // --------------------------------------------------------------------------
  // Latency depends on the parent except under +mock_steady, so responses
  // of different parents overtake each other while each parent keeps its
  // order.
  always_ff @(posedge clk) begin
    response_t rsp;
    int        pick;
    bit        dec_take;
    bit        mnt_take;

    dec_take = bus.dec_valid && bus.dec_ready;
    mnt_take = bus.mnt_valid && bus.mnt_ready;
    now                   <= now + 1;
    lfsr                  <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
    bus.rsp_valid         <= 1'b0;
    bus.head_valid        <= 1'b0;
    bus.perf_op           <= dec_take || mnt_take;
    bus.perf_replay       <= 1'b0;
    bus.perf_bank_stall   <= 1'b0;
    bus.perf_hazard_stall <= stall && (bus.dec_valid || bus.mnt_valid);

    if (!rst_n) begin
      for (int p = 0; p < int'(PARENTS); p++) lists[p].delete();
      pending.delete();
      walk_count            <= 0;
      mnt_wait              <= 0;
      fault_count           <= 0;
      lfsr                  <= 16'hace1;
      bus.init_done         <= 1'b0;
      bus.perf_op           <= 1'b0;
      bus.perf_hazard_stall <= 1'b0;
    end else begin
      if (!bus.init_done) begin
        walk_count    <= walk_count + 1;
        bus.init_done <= walk_count + 1 >= WALK;
      end
      mnt_wait <= (bus.mnt_valid && !mnt_take) ? mnt_wait + 1 : 0;

      if (dec_take || mnt_take) begin
        rsp.op     = mnt_take ? bus.mnt_op : bus.dec_op;
        rsp.parent = mnt_take ? bus.mnt_parent : bus.dec_parent;
        rsp.tag    = mnt_take ? bus.mnt_tag : bus.dec_tag;
        rsp.due    = now + 3 + (steady ? 0 : int'(rsp.parent % 5));
        apply(rsp.op, int'(rsp.parent), mnt_take ? bus.mnt_entry : bus.dec_entry,
              mnt_take ? bus.mnt_key : bus.dec_key, !mnt_take && bus.dec_bound_valid, bus.dec_bound,
              !mnt_take && bus.dec_ext_valid, bus.dec_ext_id, rsp);
        pending.push_back(rsp);
      end

      // oldest due response first
      pick = -1;
      for (int i = 0; i < pending.size(); i++) begin
        if (pending[i].due <= now && (pick < 0 || pending[i].due < pending[pick].due)) pick = i;
      end
      if (fault == "order" && pick >= 0 && pending.size() > 1 && now % 97 == 0) pick = 1;
      if (pick >= 0) begin
        rsp = pending[pick];
        pending.delete(pick);

        // one fault, on the first response after 500 that carries the field
        if (fault_count >= 500 && fault_count < 1000) begin
          fault_count <= 1000;
          if (fault == "entry" && rsp.status == OLS_OK) rsp.entry.rank = rsp.entry.rank + 1;
          else if (fault == "key" && rsp.status == OLS_OK &&
                   (rsp.op == OL_DEQ || rsp.op == OL_PUSH_DEQ))
            rsp.key = rsp.key + 1;
          else if (fault == "head") rsp.head = !rsp.head;
          else if (fault == "bound" && (rsp.op == OL_DEQ || rsp.op == OL_PUSH_DEQ))
            rsp.bound = !rsp.bound;
          else if (fault == "extract" && rsp.ext_status == OLS_OK)
            rsp.ext_entry.key = rsp.ext_entry.key + 1;
          else if (fault == "drop") pick = -1;
          else fault_count <= fault_count;
        end else if (fault_count < 500) begin
          fault_count <= fault_count + 1;
        end
      end

      if (pick >= 0) begin
        bus.rsp_valid      <= 1'b1;
        bus.rsp_op         <= rsp.op;
        bus.rsp_parent     <= rsp.parent;
        bus.rsp_tag        <= rsp.tag;
        bus.rsp_status     <= rsp.status;
        bus.rsp_entry      <= rsp.entry;
        bus.rsp_key        <= rsp.key;
        bus.rsp_bound      <= rsp.bound;
        bus.rsp_ext_status <= rsp.ext_status;
        bus.rsp_ext_entry  <= rsp.ext_entry;
        bus.head_valid     <= rsp.head;
        bus.head_parent    <= rsp.parent;
        bus.head_count     <= HEAD_CNT_W'(rsp.head_count);
        for (int i = 0; i < int'(HEAD_N); i++) bus.head_entry[i] <= rsp.head_entry[i];
      end
    end
  end

endmodule
