// ============================================================================
// nmt_olist_tb.sv : ordered-list engine unit testbench
// ============================================================================

module nmt_olist_tb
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
);

  // --------------------------------------------------------------------------
  // Sizes and limits
  // --------------------------------------------------------------------------
  localparam int unsigned MAX_KIDS = ENTRIES * SLOTS / 2;
  localparam int unsigned POOL_CAP = (POOL_SIZE - PARENTS) * ENTRIES / 2;
  localparam int unsigned ID_SPACE = (LOC_EN && LOC_DEPTH < 65536) ? LOC_DEPTH : 65536;
  localparam int unsigned TAGS = 1 << TAG_W;
  localparam int unsigned RSP_LIMIT = 256;
  localparam int unsigned WALK_LIMIT = PARENTS + POOL_SIZE + 16;
  localparam int unsigned STALL_LIMIT = 2000;
  localparam int unsigned PRINT_LIMIT = 20;
  localparam int KEY_MASK = 32'h00ff_ffff;

  localparam int DEC = 0;
  localparam int MNT = 1;

  localparam int DEF_ENTRY = 1;
  localparam int DEF_KEY = 2;
  localparam int DEF_EXT_STATUS = 4;
  localparam int DEF_EXT_ENTRY = 8;

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  import "DPI-C" function int olm_create(
    input int parents,
    input int max_children,
    input int head_n,
    input int loc_en
  );
  import "DPI-C" function void olm_reset();
  import "DPI-C" function int olm_apply(
    input  int op,
    input  int parent,
    input  int id,
    input  int rank,
    input  int key,
    input  int req_key,
    output int status,
    output int out_id,
    output int out_rank,
    output int out_key,
    output int out_req_key,
    output int defined,
    output int head_changed,
    output int head_count
  );
  import "DPI-C" function int olm_head(
    input  int parent,
    input  int index,
    output int id,
    output int rank,
    output int key
  );
  import "DPI-C" function int olm_count(input int parent);
  import "DPI-C" function int olm_total();
  import "DPI-C" function int olm_find(input int id);
  import "DPI-C" function void olm_options(
    input int bound_valid,
    input int bound_id,
    input int bound_rank,
    input int bound_key,
    input int ext_valid,
    input int ext_id
  );
  import "DPI-C" function void olm_option_result(
    output int bound_won,
    output int ext_status,
    output int ext_id,
    output int ext_rank,
    output int ext_key,
    output int defined
  );
  import "DPI-C" function int olm_last_position();
  import "DPI-C" function int olm_min_key(input int parent);
  import "DPI-C" function int olm_spread(
    input int parent,
    input int ref_key
  );
  import "DPI-C" function string olm_error();

  // --------------------------------------------------------------------------
  // Clock, reset and engine
  // --------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  nmt_olist_if #(
      .PARENT_W(PARENT_W),
      .TAG_W   (TAG_W),
      .HEAD_N  (HEAD_N)
  ) bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

`ifdef NMT_OLIST_MOCK
  nmt_olist_mock #(
      .PARENTS   (PARENTS),
      .POOL_SIZE (POOL_SIZE),
      .BANKS     (BANKS),
      .ENTRIES   (ENTRIES),
      .SLOTS     (SLOTS),
      .LOC_EN    (LOC_EN),
      .LOC_DEPTH (LOC_DEPTH),
      .DESC_FLOPS(DESC_FLOPS),
      .MNT_SHARE (MNT_SHARE),
      .PARENT_W  (PARENT_W),
      .TAG_W     (TAG_W),
      .HEAD_N    (HEAD_N)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (bus)
  );
`else
  nmt_olist #(
      .PARENTS   (PARENTS),
      .POOL_SIZE (POOL_SIZE),
      .BANKS     (BANKS),
      .ENTRIES   (ENTRIES),
      .SLOTS     (SLOTS),
      .LOC_EN    (LOC_EN),
      .LOC_DEPTH (LOC_DEPTH),
      .DESC_FLOPS(DESC_FLOPS),
      .MNT_SHARE (MNT_SHARE),
      .PARENT_W  (PARENT_W),
      .TAG_W     (TAG_W),
      .HEAD_N    (HEAD_N)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (bus)
  );
`endif

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [2:0]  op;
    logic [15:0] parent;
    logic [15:0] id;
    logic [23:0] rank;
    logic [23:0] key;
    logic [23:0] req_key;
    logic        stream;
    logic        bound_valid;
    logic [15:0] bound_id;
    logic [23:0] bound_rank;
    logic [23:0] bound_key;
    logic        ext_valid;
    logic [15:0] ext_id;
    logic [15:0] mark;
  } request_t;

  request_t        dec_q     [$];
  request_t        mnt_q     [$];

  // --------------------------------------------------------------------------
  // Random numbers
  // --------------------------------------------------------------------------
  // A private generator keeps every run reproducible from the seed name.
  longint unsigned rng_state;

  function automatic longint unsigned name_hash(input string name);
    longint unsigned hash = 64'hcbf2_9ce4_8422_2325;
    for (int i = 0; i < name.len(); i++) begin
      hash = (hash ^ longint'(name[i])) * 64'h0000_0100_0000_01b3;
    end
    return hash;
  endfunction

  function int unsigned rnd(input int unsigned range);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return (range == 0) ? 0 : int'((rng_state >> 16) % longint'(range));
  endfunction

  function bit chance(input int unsigned percent);
    return rnd(100) < percent;
  endfunction

  // --------------------------------------------------------------------------
  // Errors
  // --------------------------------------------------------------------------
  int unsigned errors;
  int unsigned cycle;
  bit          trace;

  int unsigned kind_errors[string];

  function void fail_kind(input string kind, input string text);
    errors++;
    if (!kind_errors.exists(kind)) kind_errors[kind] = 0;
    kind_errors[kind]++;
    if (kind_errors[kind] <= PRINT_LIMIT) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function void fail(input string text);
    fail_kind("result", text);
  endfunction

  function string entry_text(input int id, input int rank, input int key);
    return $sformatf("(id %0d rank 0x%06x key 0x%06x)", id, rank & KEY_MASK, key & KEY_MASK);
  endfunction

  // --------------------------------------------------------------------------
  // Id pool
  // --------------------------------------------------------------------------
  int free_ids[ID_SPACE];
  int free_at[ID_SPACE];
  int free_count;
  int id_limit;  // ids at and above it belong to the twin parents

  // Twin parents
  int twin_offset;  // parent distance to the twin, 0 when there are no twins
  int unsigned twin_filled;
  int unsigned twin_compared;
  string twin_results[PARENTS][$];

  function void ids_reset();
    for (int i = 0; i < int'(ID_SPACE); i++) begin
      free_ids[i] = i;
      free_at[i]  = (i < id_limit) ? i : -1;
    end
    free_count = id_limit;
  endfunction

  // An id removed by a request is pushed again only after that request's
  // response, so ids with a removal in flight are drawn again.
  int id_busy[65536];

  // A twin id is pushed right after its own id, so both must be idle
  function bit id_idle(input int id);
    return id_busy[id] == 0 && (id_limit == int'(ID_SPACE) || id_busy[id+id_limit] == 0);
  endfunction

  function int id_take();
    int at;
    int id;
    if (free_count == 0) return -1;
    at = rnd(free_count);
    for (int tries = 0; tries < 64 && !id_idle(free_ids[at]); tries++) at = rnd(free_count);
    for (int i = 0; i < free_count && !id_idle(free_ids[at]); i++) at = i;
    if (!id_idle(free_ids[at])) return -1;
    id = free_ids[at];
    free_count--;
    free_ids[at]          = free_ids[free_count];
    free_at[free_ids[at]] = at;
    free_at[id]           = -1;
    return id;
  endfunction

  // A free id that may be pushed now. Two removals per outstanding request
  // at most are waiting for their response.
  function bit id_ready();
    if (free_count > 2 * int'(TAGS)) return 1'b1;
    for (int i = 0; i < free_count; i++) if (id_idle(free_ids[i])) return 1'b1;
    return 1'b0;
  endfunction

  function void id_give(input int id);
    if (id < 0 || id >= id_limit || free_at[id] >= 0) return;
    free_ids[free_count] = id;
    free_at[id]          = free_count;
    free_count++;
  endfunction

  // --------------------------------------------------------------------------
  // Scoreboard state
  // --------------------------------------------------------------------------
  // Tags are reserved when offered and become outstanding when accepted.
  localparam int TAG_FREE = 0;
  localparam int TAG_OFFERED = 1;
  localparam int TAG_OUT = 2;

  int                  tag_state          [   TAGS];
  int                  exp_op             [   TAGS];
  int                  exp_parent         [   TAGS];
  int                  exp_status         [   TAGS];
  int                  exp_id             [   TAGS];
  int                  exp_rank           [   TAGS];
  int                  exp_key            [   TAGS];
  int                  exp_req_key        [   TAGS];
  int                  exp_defined        [   TAGS];
  int                  exp_head           [   TAGS];
  int                  exp_head_count     [   TAGS];
  olist_entry_t        exp_head_entry     [   TAGS] [HEAD_N];
  int                  exp_seq            [   TAGS];
  bit                  offered_stream     [   TAGS];
  int                  offered_mark       [   TAGS];
  int                  exp_pushed         [   TAGS];
  int                  exp_bound          [   TAGS];
  int                  exp_ext_defined    [   TAGS];
  int                  exp_ext_status     [   TAGS];
  olist_entry_t        exp_ext_entry      [   TAGS];
  int                  exp_removed        [   TAGS] [     2];
  int unsigned         exp_cycle          [   TAGS];

  int                  accept_seq         [PARENTS];
  int                  response_seq       [PARENTS];
  int                  pending_push       [PARENTS];
  int                  pending_total;
  int                  outstanding;
  int                  net_listed         [  65536];

  // Statistics
  int unsigned         accepted;
  int unsigned         responses;
  int unsigned         head_reports;
  int unsigned         status_seen        [      8];
  int unsigned         op_seen            [      8];
  int unsigned         first_cycle_offers;
  int unsigned         resets_done;
  int unsigned         perf_replays;
  int unsigned         perf_bank_stalls;
  int unsigned         perf_hazard_stalls;
  int unsigned         perf_ops;
  int unsigned         mnt_wait;
  int unsigned         walk_cycles;
  int unsigned         last_accept;
  int                  peak_total;
  int unsigned         keys_high;
  int unsigned         keys_low;
  logic         [31:0] observed           [      $];
  int unsigned         idle_cycles;
  bit                  init_seen;

  // Waits at the ports
  bit                  wait_check;
  bit                  slot_check;
  int unsigned         wait_cycles;
  int unsigned         wait_same_parent;
  int unsigned         wait_counted;
  int unsigned         wait_uncounted;
  bit                  wait_open;
  int                  accept_parent;
  int unsigned         accept_cycle;

  // Marked requests of the reach checks
  bit                  reach_check;
  int unsigned         reach_cases;
  int unsigned         reach_hits;
  int unsigned         reach_near;
  int                  mark_next;
  int unsigned         mark_response      [int];
  int unsigned         mark_bank_accept   [int];
  int unsigned         mark_bank_response [int];

  function void scoreboard_reset();
    for (int t = 0; t < int'(TAGS); t++) tag_state[t] = TAG_FREE;
    for (int p = 0; p < int'(PARENTS); p++) begin
      accept_seq[p]   = 0;
      response_seq[p] = 0;
      pending_push[p] = 0;
    end
    for (int i = 0; i < 65536; i++) begin
      net_listed[i] = 0;
      id_busy[i]    = 0;
    end
    for (int p = 0; p < int'(PARENTS); p++) twin_results[p].delete();
    pending_total = 0;
    outstanding   = 0;
    mnt_wait      = 0;
    walk_cycles   = 0;
    idle_cycles   = 0;
    init_seen     = 1'b0;
    wait_open     = 1'b0;
    slot_check    = 1'b0;
    accept_parent = -1;
    mark_response.delete();
    mark_bank_accept.delete();
    mark_bank_response.delete();
    dec_q.delete();
    mnt_q.delete();
    ids_reset();
    olm_reset();
  endfunction

  function int tag_take();
    int start;
    start = rnd(TAGS);
    for (int i = 0; i < int'(TAGS); i++) begin
      if (tag_state[(start+i)%TAGS] == TAG_FREE) return (start + i) % TAGS;
    end
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // Acceptance: apply to the model in request order
  // --------------------------------------------------------------------------
  function void accept(input int port, input int op, input int parent, input olist_entry_t entry,
                       input int req_key, input int tag);
    int    code;
    int    status;
    int    out_id;
    int    out_rank;
    int    out_key;
    int    out_req_key;
    int    defined;
    int    head_changed;
    int    head_count;
    int    bound_won;
    int    ext_status;
    int    ext_id;
    int    ext_rank;
    int    ext_key;
    int    ext_defined;
    string option_text;
    int    id;
    int    rank;
    int    key;

    if (tag_state[tag] != TAG_OFFERED) begin
      fail($sformatf("accepted tag %0d that the testbench did not offer", tag));
    end
    if (parent >= int'(PARENTS)) begin
      fail($sformatf("accepted request on parent %0d", parent));
      return;
    end

    if (port == DEC) begin
      olm_options(int'(bus.dec_bound_valid), int'(bus.dec_bound.id), int'(bus.dec_bound.rank),
                  int'(bus.dec_bound.key), int'(bus.dec_ext_valid), int'(bus.dec_ext_id));
    end else begin
      olm_options(0, 0, 0, 0, 0, 0);
    end
    code = olm_apply(
        op,
        parent,
        int'(entry.id),
        int'(entry.rank),
        int'(entry.key),
        req_key,
        status,
        out_id,
        out_rank,
        out_key,
        out_req_key,
        defined,
        head_changed,
        head_count
    );
    if (code != 0) begin
      $display("FATAL testbench broke a precondition: %s", olm_error());
      $fatal(1, "stimulus error");
    end
    olm_option_result(bound_won, ext_status, ext_id, ext_rank, ext_key, ext_defined);

    if (trace) begin
      option_text = "";
      if (port == DEC && bus.dec_bound_valid) begin
        option_text = {
          option_text,
          " bound ",
          entry_text(int'(bus.dec_bound.id), int'(bus.dec_bound.rank), int'(bus.dec_bound.key))
        };
      end
      if (port == DEC && bus.dec_ext_valid) begin
        option_text = {option_text, $sformatf(" extract %0d", bus.dec_ext_id)};
      end
      $display("cycle %0d accept tag %0d op %0d parent %0d %s key 0x%06x%s", cycle, tag, op,
               parent, entry_text(int'(entry.id), int'(entry.rank), int'(entry.key)),
               req_key & KEY_MASK, option_text);
      $display("  expect status %0d %s key 0x%06x bound %0d extract %0d %s", status, entry_text(
               out_id, out_rank, out_key), out_req_key, bound_won, ext_status, entry_text(
               ext_id, ext_rank, ext_key));
    end
    accepted++;
    op_seen[op]++;
    if (olm_total() > peak_total) peak_total = olm_total();
    last_accept = cycle;
    if (op == OL_DEQ || op == OL_PUSH_DEQ) begin
      if (req_key >= 24'hf0_0000) keys_high++;
      if (req_key < 24'h10_0000) keys_low++;
    end
    tag_state[tag] = TAG_OUT;
    outstanding++;
    exp_op[tag] = op;
    exp_parent[tag] = parent;
    exp_status[tag] = status;
    exp_id[tag] = out_id;
    exp_rank[tag] = out_rank;
    exp_key[tag] = out_key;
    exp_req_key[tag] = out_req_key;
    exp_defined[tag] = defined;
    exp_head[tag] = head_changed;
    exp_head_count[tag] = head_count;
    exp_pushed[tag] = int'(entry.id);
    exp_bound[tag] = bound_won;
    exp_ext_defined[tag] = ext_defined;
    exp_ext_status[tag] = ext_status;
    exp_ext_entry[tag] = '{
        id: entry_id_t'(ext_id),
        rank: key_t'(ext_rank),
        key: key_t'(ext_key)
    };
    exp_removed[tag][0] = (status == OLS_OK && (defined & DEF_ENTRY) != 0 && op != OL_PUSH &&
                           bound_won == 0) ? out_id : -1;
    exp_removed[tag][1] = (ext_defined & DEF_EXT_ENTRY) != 0 ? ext_id : -1;
    for (int i = 0; i < 2; i++) begin
      if (exp_removed[tag][i] >= 0) id_busy[exp_removed[tag][i]]++;
    end
    exp_seq[tag]   = accept_seq[parent];
    exp_cycle[tag] = cycle;
    if (offered_mark[tag] != 0) mark_bank_accept[offered_mark[tag]] = perf_bank_stalls;
    accept_seq[parent]++;
    for (int i = 0; i < head_count; i++) begin
      void'(olm_head(parent, i, id, rank, key));
      exp_head_entry[tag][i] = '{id: entry_id_t'(id), rank: key_t'(rank), key: key_t'(key)};
    end

    if (op == OL_PUSH && !offered_stream[tag]) begin
      pending_push[parent]--;
      pending_total--;
    end
    if (offered_stream[tag]) begin
      stream_note(op, parent, int'(entry.id), req_key, status, out_id, out_req_key,
                  olm_last_position(), bound_won, ext_id, ext_defined);
    end
    if ((op == OL_PUSH || op == OL_PUSH_DEQ) && olm_find(int'(entry.id)) < 0) begin
      id_give(int'(entry.id));
    end
    if (status == OLS_OK && (defined & DEF_ENTRY) != 0 && olm_find(out_id) < 0) id_give(out_id);
    if ((ext_defined & DEF_EXT_ENTRY) != 0 && olm_find(ext_id) < 0) id_give(ext_id);
    if (port == DEC && bus.dec_bound_valid && olm_find(int'(bus.dec_bound.id)) < 0) begin
      id_give(int'(bus.dec_bound.id));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------
  function void check_response();
    int tag;
    int parent;
    tag = int'(bus.rsp_tag);
    if (tag_state[tag] != TAG_OUT) begin
      fail($sformatf("response with tag %0d that is not outstanding", tag));
      return;
    end
    parent = exp_parent[tag];
    responses++;
    if (offered_mark[tag] != 0) begin
      mark_response[offered_mark[tag]]      = cycle;
      mark_bank_response[offered_mark[tag]] = perf_bank_stalls;
    end
    if (trace) begin
      $display("cycle %0d response tag %0d status %0d %s key 0x%06x bound %0b extract %0d %s",
               cycle, tag, int'(bus.rsp_status), entry_text(
               int'(bus.rsp_entry.id), int'(bus.rsp_entry.rank), int'(bus.rsp_entry.key)),
               int'(bus.rsp_key), bus.rsp_bound, int'(bus.rsp_ext_status),
               entry_text(int'(bus.rsp_ext_entry.id), int'(bus.rsp_ext_entry.rank),
                          int'(bus.rsp_ext_entry.key)));
    end
    status_seen[exp_status[tag]]++;

    if (int'(bus.rsp_op) != exp_op[tag] || int'(bus.rsp_parent) != parent) begin
      fail($sformatf(
           "tag %0d: op %0d parent %0d, expected op %0d parent %0d",
           tag,
           int'(bus.rsp_op),
           int'(bus.rsp_parent),
           exp_op[tag],
           parent
           ));
    end
    if (exp_seq[tag] != response_seq[parent]) begin
      fail_kind("order", $sformatf(
                "tag %0d: response %0d of parent %0d leaves before response %0d",
                tag,
                exp_seq[tag],
                parent,
                response_seq[parent]
                ));
    end
    response_seq[parent] = exp_seq[tag] + 1;

    if (int'(bus.rsp_status) != exp_status[tag]) begin
      fail($sformatf(
           "tag %0d op %0d parent %0d: status %0d, expected %0d",
           tag,
           exp_op[tag],
           parent,
           int'(bus.rsp_status),
           exp_status[tag]
           ));
    end else if ((exp_defined[tag] & DEF_ENTRY) != 0 &&
                 (int'(bus.rsp_entry.id) != exp_id[tag] ||
                  int'(bus.rsp_entry.rank) != exp_rank[tag] ||
                  int'(bus.rsp_entry.key) != exp_key[tag])) begin
      fail($sformatf(
           "tag %0d op %0d parent %0d: entry %s, expected %s",
           tag,
           exp_op[tag],
           parent,
           entry_text(
               int'(bus.rsp_entry.id), int'(bus.rsp_entry.rank), int'(bus.rsp_entry.key)
           ),
           entry_text(
               exp_id[tag], exp_rank[tag], exp_key[tag]
           )
           ));
    end
    if ((exp_defined[tag] & DEF_KEY) != 0 && int'(bus.rsp_key) != exp_req_key[tag]) begin
      fail($sformatf(
           "tag %0d op %0d parent %0d: key 0x%06x, expected 0x%06x",
           tag,
           exp_op[tag],
           parent,
           int'(bus.rsp_key),
           exp_req_key[tag]
           ));
    end

    // Options
    if (bus.rsp_bound !== 1'(exp_bound[tag])) begin
      fail_kind("bound", $sformatf(
                "tag %0d op %0d parent %0d: rsp_bound %0b, expected %0d",
                tag,
                exp_op[tag],
                parent,
                bus.rsp_bound,
                exp_bound[tag]
                ));
    end
    if ((exp_ext_defined[tag] & DEF_EXT_STATUS) != 0 &&
        int'(bus.rsp_ext_status) != exp_ext_status[tag]) begin
      fail_kind("extract", $sformatf(
                "tag %0d op %0d parent %0d: extract option status %0d, expected %0d",
                tag,
                exp_op[tag],
                parent,
                int'(bus.rsp_ext_status),
                exp_ext_status[tag]
                ));
    end else if ((exp_ext_defined[tag] & DEF_EXT_ENTRY) != 0 &&
                 bus.rsp_ext_entry != exp_ext_entry[tag]) begin
      fail_kind("extract", $sformatf(
                "tag %0d op %0d parent %0d: extract option entry %s, expected %s",
                tag,
                exp_op[tag],
                parent,
                entry_text(
                    int'(bus.rsp_ext_entry.id),
                    int'(bus.rsp_ext_entry.rank),
                    int'(bus.rsp_ext_entry.key)
                ),
                entry_text(
                    int'(exp_ext_entry[tag].id),
                    int'(exp_ext_entry[tag].rank),
                    int'(exp_ext_entry[tag].key)
                )
                ));
    end

    // Head report in the same cycle
    if (exp_head[tag] != 0) begin
      if (!bus.head_valid) begin
        fail_kind("head", $sformatf(
                  "tag %0d op %0d parent %0d: no head report, expected %0d entries",
                  tag,
                  exp_op[tag],
                  parent,
                  exp_head_count[tag]
                  ));
      end else begin
        head_reports++;
        if (int'(bus.head_parent) != parent || int'(bus.head_count) != exp_head_count[tag]) begin
          fail_kind("head", $sformatf(
                    "tag %0d: head report parent %0d count %0d, expected %0d and %0d",
                    tag,
                    int'(bus.head_parent),
                    int'(bus.head_count),
                    parent,
                    exp_head_count[tag]
                    ));
        end else begin
          for (int i = 0; i < exp_head_count[tag]; i++) begin
            if (bus.head_entry[i] != exp_head_entry[tag][i]) begin
              fail_kind("head", $sformatf(
                        "tag %0d parent %0d: head entry %0d %s, expected %s",
                        tag,
                        parent,
                        i,
                        entry_text(
                            int'(bus.head_entry[i].id),
                            int'(bus.head_entry[i].rank),
                            int'(bus.head_entry[i].key)
                        ),
                        entry_text(
                            int'(exp_head_entry[tag][i].id),
                            int'(exp_head_entry[tag][i].rank),
                            int'(exp_head_entry[tag][i].key)
                        )
                        ));
            end
          end
        end
      end
    end else if (bus.head_valid) begin
      fail_kind("head", $sformatf(
                "tag %0d op %0d parent %0d: head report for unchanged first entries",
                tag,
                exp_op[tag],
                parent
                ));
    end

    // Ledger from what the engine returned
    if (int'(bus.rsp_status) == OLS_OK) begin
      case (exp_op[tag])
        OL_PUSH:                 net_listed[exp_pushed[tag]]++;
        OL_PUSH_DEQ: begin
          net_listed[exp_pushed[tag]]++;
          if (!bus.rsp_bound) net_listed[int'(bus.rsp_entry.id)]--;
        end
        OL_DEQ:                  if (!bus.rsp_bound) net_listed[int'(bus.rsp_entry.id)]--;
        OL_EXTRACT, OL_DEQ_HEAD: net_listed[int'(bus.rsp_entry.id)]--;
        default:                 ;
      endcase
    end
    if ((exp_ext_defined[tag] & DEF_EXT_STATUS) != 0 && int'(bus.rsp_ext_status) == OLS_OK) begin
      net_listed[int'(bus.rsp_ext_entry.id)]--;
    end
    for (int i = 0; i < 2; i++) begin
      if (exp_removed[tag][i] >= 0) id_busy[exp_removed[tag][i]]--;
    end

    if (twin_offset > 0) twin_check(tag, parent);

    observed.push_back(
        {8'(parent), 4'(int'(bus.rsp_status)), 3'(0), bus.rsp_bound, 16'(bus.rsp_entry.id)});
    if (observed.size() > 4096) void'(observed.pop_front());

    tag_state[tag] = TAG_FREE;
    outstanding--;
  endfunction

  // --------------------------------------------------------------------------
  // Port rules and watchdog
  // --------------------------------------------------------------------------
  function void check_ports();
    bit dec_take;
    bit mnt_take;
    dec_take = bus.dec_valid && bus.dec_ready;
    mnt_take = bus.mnt_valid && bus.mnt_ready;

    if (!init_seen && bus.init_done) begin
      init_seen = 1'b1;
      if (bus.dec_valid || bus.mnt_valid) first_cycle_offers++;
    end
    if (init_seen && !bus.init_done) fail_kind("reset", "init_done fell without reset");
    if (!bus.init_done) begin
      walk_cycles++;
      if (walk_cycles == WALK_LIMIT + 1) begin
        fail_kind("reset", $sformatf("init_done still low %0d cycles after reset", WALK_LIMIT));
      end
      if (bus.dec_ready || bus.mnt_ready) fail_kind("reset", "ready high before init_done");
    end

    if (bus.dec_valid && bus.mnt_valid && bus.dec_ready && bus.mnt_ready) begin
      fail_kind("ready", "dec_ready and mnt_ready high together with both requests valid");
    end
    if (dec_take && mnt_wait >= MNT_SHARE) begin
      fail_kind("share", $sformatf(
                "decision accepted while a maintenance request waited %0d cycles", mnt_wait));
    end
    if (mnt_take && bus.dec_valid && !dec_take && mnt_wait < MNT_SHARE) begin
      fail_kind("priority", $sformatf(
                "mnt op %0d parent %0d taken after %0d cycles ahead of dec op %0d parent %0d",
                int'(bus.mnt_op),
                int'(bus.mnt_parent),
                mnt_wait,
                int'(bus.dec_op),
                int'(bus.dec_parent)
                ));
    end
    mnt_wait = (bus.mnt_valid && !mnt_take) ? mnt_wait + 1 : 0;

    for (int t = 0; t < int'(TAGS); t++) begin
      if (tag_state[t] == TAG_OUT && cycle - exp_cycle[t] == RSP_LIMIT + 1) begin
        fail_kind("latency", $sformatf(
                  "tag %0d op %0d parent %0d: no response %0d cycles after acceptance",
                  t,
                  exp_op[t],
                  exp_parent[t],
                  RSP_LIMIT
                  ));
      end
    end

    if (dec_take || mnt_take || bus.rsp_valid || !(bus.dec_valid || bus.mnt_valid
        || outstanding > 0)) begin
      idle_cycles = 0;
    end else begin
      idle_cycles++;
      if (idle_cycles == STALL_LIMIT) $fatal(1, "no progress for %0d cycles", STALL_LIMIT);
    end

    perf_ops += 32'(bus.perf_op);
    perf_replays += 32'(bus.perf_replay);
    perf_bank_stalls += 32'(bus.perf_bank_stall);
    perf_hazard_stalls += 32'(bus.perf_hazard_stall);
    check_waits(dec_take, mnt_take);
  endfunction

  // A cycle in which a request is offered and none is accepted is a wait.
  // Every wait must raise perf_hazard_stall or perf_bank_stall in its own
  // cycle or, for a registered counter, in the next one, and the counters
  // must be high in at least as many cycles as there are waits.
  function void check_waits(input bit dec_take, input bit mnt_take);
    bit waits;
    bit counted;
    int parent;
    counted = bus.perf_hazard_stall || bus.perf_bank_stall;
    if (counted) wait_counted++;
    if (wait_open && !counted) begin
      wait_uncounted++;
      if (wait_check) begin
        fail_kind("wait", $sformatf("request waited in cycle %0d with no stall counter raised",
                                    cycle - 1));
      end
    end
    waits = bus.init_done && (bus.dec_valid || bus.mnt_valid) && !dec_take && !mnt_take;
    wait_open = waits && !counted;
    if (waits) begin
      wait_cycles++;
      parent = bus.dec_valid ? int'(bus.dec_parent) : int'(bus.mnt_parent);
      if (parent == accept_parent && accept_cycle == cycle - 1) wait_same_parent++;
      else if (slot_check) fail_kind("slot", $sformatf("request on parent %0d waited", parent));
    end
    if (dec_take || mnt_take) begin
      accept_parent = dec_take ? int'(bus.dec_parent) : int'(bus.mnt_parent);
      accept_cycle  = cycle;
    end
  endfunction

  // Waits listed in the specification are counted, and nothing replays
  function void report_waits();
    $display("  waits %0d cycles, %0d one cycle after an acceptance on the same parent, %0d other",
             wait_cycles, wait_same_parent, wait_cycles - wait_same_parent);
    $display("  stall counter high in %0d cycles, %0d waits with no counter", wait_counted,
             wait_uncounted);
    if (!wait_check) return;
    if (wait_counted < wait_cycles) begin
      fail_kind("wait", $sformatf("%0d waits but a stall counter high in only %0d cycles",
                                  wait_cycles, wait_counted));
    end
    if (perf_replays != 0) begin
      fail_kind("replay", $sformatf("perf_replay pulsed %0d times", perf_replays));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus settings
  // --------------------------------------------------------------------------
  int random_budget;  // random requests still to generate
  int active_parents;  // random traffic goes to parents below this
  int fill_target;  // per-parent entry count the mix steers to
  int span;  // width of the rank and key window
  int drift;  // largest step of a parent's window base
  int gap_percent[2];  // idle cycles per port
  int cross_percent;  // requests sent through the other port
  int clamp_percent;  // DEQ keys placed before the window
  int badop_percent;
  int opt_percent;  // decisions that carry a bound entry or an EXTRACT option
  int weight_push;
  int weight_deq;
  int weight_push_deq;
  int weight_extract;
  int weight_deq_head;
  int base[PARENTS];
  bit equal_ranks;

  function void settings_default();
    random_budget   = 0;
    active_parents  = PARENTS;
    fill_target     = 64;
    span            = 1 << 12;
    drift           = 1 << 6;
    gap_percent[0]  = 20;
    gap_percent[1]  = 30;
    cross_percent   = 15;
    clamp_percent   = 10;
    badop_percent   = 1;
    opt_percent     = 0;
    weight_push     = 30;
    weight_deq      = 25;
    weight_push_deq = 25;
    weight_extract  = LOC_EN ? 15 : 3;
    weight_deq_head = 5;
    equal_ranks     = 1'b0;
    id_limit        = ID_SPACE;
    twin_offset     = 0;
    for (int p = 0; p < int'(PARENTS); p++) base[p] = 24'h10_0000 * p;
  endfunction

  // --------------------------------------------------------------------------
  // Random requests
  // --------------------------------------------------------------------------
  function int window_value(input int parent);
    return (base[parent] + int'(rnd(span))) & KEY_MASK;
  endfunction

  function void move_window(input int parent);
    int next;
    next = (base[parent] + int'(rnd(drift + 1))) & KEY_MASK;
    if (olm_spread(parent, next) < (1 << 21)) base[parent] = next;
  endfunction

  function bit push_room(input int parent);
    return id_ready() && olm_total() + pending_total + (twin_offset > 0 ? 1 : 0) < int'(POOL_CAP) &&
        olm_count(parent) + pending_push[parent] < int'(MAX_KIDS);
  endfunction

  function request_t make_push(input int op, input int parent, input int rank, input int key,
                               input int req_key);
    request_t r;
    int       id;
    id = id_take();
    if (id < 0) $fatal(1, "id pool exhausted");
    r         = '0;
    r.op      = 3'(op);
    r.parent  = 16'(parent);
    r.id      = 16'(id);
    r.rank    = 24'(rank);
    r.key     = 24'(key);
    r.req_key = 24'(req_key);
    r.stream  = 1'b0;
    if (op == OL_PUSH) begin
      pending_push[parent]++;
      pending_total++;
    end
    return r;
  endfunction

  function request_t make_request(input int op, input int parent, input int id, input int req_key);
    request_t r;
    r         = '0;
    r.op      = 3'(op);
    r.parent  = 16'(parent);
    r.id      = 16'(id);
    r.req_key = 24'(req_key);
    return r;
  endfunction

  function int deq_key(input int parent);
    if (chance(clamp_percent)) return (base[parent] - int'(rnd(span)) - 1) & KEY_MASK;
    return window_value(parent);
  endfunction

  function int extract_target(input int parent);
    int count;
    int id;
    int rank;
    int key;
    count = olm_count(parent);
    if (count == 0 || chance(8)) return int'(rnd(id_limit));
    void'(olm_head(parent, rnd(count), id, rank, key));
    return id;
  endfunction

  // With twins each port keeps its own parents, because requests of one
  // parent that meet from both ports could be taken in another order than
  // those of its twin. The maintenance port then needs a second parent.
  function int draw_parent(input int port);
    if (twin_offset == 0) return rnd(active_parents);
    if (active_parents < 2) return 0;
    return port + 2 * int'(rnd((active_parents - port + 1) / 2));
  endfunction

  function request_t random_request(input int port);
    int parent;
    int count;
    int op;
    int roll;
    int weight_add;
    int weight_pair;
    int weight_remove;
    int rank;
    parent = draw_parent(port);
    count  = olm_count(parent) + pending_push[parent];
    move_window(parent);

    if (chance(badop_percent)) return make_request(5 + rnd(3), parent, 0, 0);

    // Steer the count toward the fill target
    weight_add    = weight_push;
    weight_remove = weight_deq + weight_extract + weight_deq_head;
    if (count < fill_target) weight_add = weight_add * 3;
    else if (count > fill_target) weight_remove = weight_remove * 3;
    if (!push_room(parent)) weight_add = 0;

    // Decision port draws decisions, maintenance port draws updates
    if ((port == DEC) != chance(cross_percent)) begin
      weight_pair = (count < int'(MAX_KIDS) && id_ready()) ? weight_push_deq : 0;
      roll        = rnd(weight_deq + weight_deq_head + weight_pair);
      if (roll < weight_deq) op = OL_DEQ;
      else if (roll < weight_deq + weight_deq_head) op = OL_DEQ_HEAD;
      else op = OL_PUSH_DEQ;
    end else begin
      roll = rnd(weight_add + weight_extract + 1);
      op   = (roll < weight_add) ? OL_PUSH : (weight_extract > 0 ? OL_EXTRACT : OL_DEQ);
    end
    if (op == OL_PUSH_DEQ && count < fill_target / 2 && push_room(parent) && chance(50)) begin
      op = OL_PUSH;
    end

    rank = equal_ranks ? base[parent] : window_value(parent);
    case (op)
      OL_PUSH: return make_push(op, parent, rank, window_value(parent), 0);
      OL_PUSH_DEQ:
      return with_options(port, make_push(op, parent, rank, window_value(parent), deq_key(parent)));
      OL_DEQ: return with_options(port, make_request(op, parent, 0, deq_key(parent)));
      OL_EXTRACT: return make_request(op, parent, extract_target(parent), 0);
      default: return make_request(op, parent, 0, 0);
    endcase
  endfunction

  // Options exist on the decision port only. The bound takes an id of its
  // own, never listed, and the EXTRACT option names a listed id of the
  // parent, now and then an id that is not there.
  function request_t with_options(input int port, input request_t r);
    int id;
    if (port != DEC || opt_percent == 0 || !chance(opt_percent)) return r;
    if (chance(60)) begin
      id = id_take();
      if (id >= 0) begin
        r.bound_valid = 1'b1;
        r.bound_id    = 16'(id);
        r.bound_rank  = 24'(window_value(int'(r.parent)) - (chance(20) ? span / 2 : 0));
        r.bound_key   = 24'(chance(30) ? deq_key(int'(r.parent)) : window_value(int'(r.parent)));
        if (chance(10) && r.op == OL_PUSH_DEQ) r.bound_rank = r.rank;
      end
    end
    if (chance(60)) begin
      id = extract_target(int'(r.parent));
      if (!(r.op == OL_PUSH_DEQ && id == int'(r.id)) && !(r.bound_valid && id == int'(r.bound_id)))
      begin
        r.ext_valid = 1'b1;
        r.ext_id    = 16'(id);
      end
    end
    return r;
  endfunction

  // --------------------------------------------------------------------------
  // Twin parents
  // --------------------------------------------------------------------------
  // A twin request repeats a random request on the parent twin_offset higher,
  // with every id moved up by id_limit. Where the original DEQ or DEQ_HEAD
  // carries a zero entry, the twin carries a listed id, a rank ahead of the
  // window and an early key, which would win or be removed if the entry were
  // read.
  function request_t twin_request(input request_t r);
    request_t twin;
    int       parent;
    int       count;
    int       id;
    int       rank;
    int       key;
    twin        = r;
    parent      = int'(r.parent);
    twin.parent = 16'(parent + twin_offset);
    if (r.op == OL_PUSH || r.op == OL_PUSH_DEQ || r.op == OL_EXTRACT) begin
      twin.id = 16'(int'(r.id) + id_limit);
    end
    if (r.bound_valid) twin.bound_id = 16'(int'(r.bound_id) + id_limit);
    if (r.ext_valid) twin.ext_id = 16'(int'(r.ext_id) + id_limit);
    if (r.op == OL_PUSH) begin
      pending_push[parent+twin_offset]++;
      pending_total++;
    end

    if (r.op == OL_DEQ || r.op == OL_DEQ_HEAD) begin
      count = olm_count(parent + twin_offset);
      if (count > 0 && chance(50)) begin
        void'(olm_head(parent + twin_offset, rnd(count), id, rank, key));
      end else begin
        id = rnd(ID_SPACE);
      end
      rank      = chance(50) ? base[parent] - span : window_value(parent);
      key       = chance(50) ? base[parent] - span : window_value(parent);
      twin.id   = 16'(id);
      twin.rank = 24'(rank);
      twin.key  = 24'(key);
      if (twin.id != 0 || twin.rank != 0 || twin.key != 0) twin_filled++;
    end
    return twin;
  endfunction

  // Response fields that the specification defines, with twin ids moved down
  function string twin_text(input int tag);
    string text;
    text = $sformatf("op %0d status %0d", exp_op[tag], int'(bus.rsp_status));
    if ((exp_defined[tag] & DEF_ENTRY) != 0) begin
      text = {
        text,
        " entry ",
        entry_text(
            int'(bus.rsp_entry.id) % id_limit, int'(bus.rsp_entry.rank), int'(bus.rsp_entry.key)
        )
      };
    end
    if ((exp_defined[tag] & DEF_KEY) != 0) text = {text, $sformatf(" key 0x%06x", bus.rsp_key)};
    text = {text, $sformatf(" bound %0b", bus.rsp_bound)};
    if ((exp_ext_defined[tag] & DEF_EXT_STATUS) != 0) begin
      text = {text, $sformatf(" extract %0d", int'(bus.rsp_ext_status))};
    end
    if ((exp_ext_defined[tag] & DEF_EXT_ENTRY) != 0) begin
      text = {
        text,
        " ",
        entry_text(
            int'(bus.rsp_ext_entry.id) % id_limit,
            int'(bus.rsp_ext_entry.rank),
            int'(bus.rsp_ext_entry.key)
        )
      };
    end
    if (bus.head_valid) begin
      text = {text, $sformatf(" head %0d", int'(bus.head_count))};
      for (int i = 0; i < int'(bus.head_count) && i < int'(HEAD_N); i++) begin
        text = {
          text,
          " ",
          entry_text(
              int'(bus.head_entry[i].id) % id_limit,
              int'(bus.head_entry[i].rank),
              int'(bus.head_entry[i].key)
          )
        };
      end
    end
    return text;
  endfunction

  // The n-th responses of a parent and of its twin must match
  function void twin_check(input int tag, input int parent);
    int    other;
    string text;
    string seen;
    other = (parent < twin_offset) ? parent + twin_offset : parent - twin_offset;
    text  = twin_text(tag);
    if (twin_results[other].size() == 0) begin
      twin_results[parent].push_back(text);
      return;
    end
    seen = twin_results[other].pop_front();
    twin_compared++;
    if (seen != text) begin
      fail_kind("twin", $sformatf(
                "parent %0d and twin %0d differ: %s against %s",
                (parent < twin_offset) ? parent : other,
                (parent < twin_offset) ? other : parent,
                (parent < twin_offset) ? text : seen,
                (parent < twin_offset) ? seen : text
                ));
    end
  endfunction

  function void generate_requests();
    if (stream_budget > 0 && dec_q.size() == 0) begin
      dec_q.push_back(stream_request());
      stream_budget--;
    end
    if (random_budget > 0 && dec_q.size() < 2) begin
      dec_q.push_back(random_request(DEC));
      if (twin_offset > 0) dec_q.push_back(twin_request(dec_q[dec_q.size()-1]));
      random_budget--;
    end
    if (random_budget > 0 && mnt_q.size() < 2 && (twin_offset == 0 || active_parents > 1)) begin
      mnt_q.push_back(random_request(MNT));
      if (twin_offset > 0) mnt_q.push_back(twin_request(mnt_q[mnt_q.size()-1]));
      random_budget--;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Drivers
  // --------------------------------------------------------------------------
  int offered_tag[2];
  bit offered    [2];

  task automatic drive(input int port);
    request_t r;
    bit       taken;
    bit       next;
    int       tag;
    taken = (port == DEC) ? (bus.dec_valid && bus.dec_ready) : (bus.mnt_valid && bus.mnt_ready);
    if (offered[port] && !taken) return;
    offered[port] = 1'b0;
    next          = ((port == DEC) ? dec_q.size() : mnt_q.size()) > 0 && !chance(gap_percent[port]);
    tag           = next ? tag_take() : -1;
    if (tag >= 0) begin
      r                   = (port == DEC) ? dec_q.pop_front() : mnt_q.pop_front();
      tag_state[tag]      = TAG_OFFERED;
      offered_stream[tag] = r.stream;
      offered_mark[tag]   = int'(r.mark);
      offered[port]       = 1'b1;
      offered_tag[port]   = tag;
    end
    if (port == DEC) begin
      bus.dec_valid <= offered[port];
      if (offered[port]) begin
        bus.dec_op          <= olist_op_e'(r.op);
        bus.dec_parent      <= PARENT_W'(r.parent);
        bus.dec_entry       <= '{id: r.id, rank: r.rank, key: r.key};
        bus.dec_key         <= r.req_key;
        bus.dec_tag         <= TAG_W'(tag);
        bus.dec_bound_valid <= r.bound_valid;
        bus.dec_bound       <= '{id: r.bound_id, rank: r.bound_rank, key: r.bound_key};
        bus.dec_ext_valid   <= r.ext_valid;
        bus.dec_ext_id      <= r.ext_id;
      end
    end else begin
      bus.mnt_valid <= offered[port];
      if (offered[port]) begin
        bus.mnt_op     <= olist_op_e'(r.op);
        bus.mnt_parent <= PARENT_W'(r.parent);
        bus.mnt_entry  <= '{id: r.id, rank: r.rank, key: r.key};
        bus.mnt_key    <= r.req_key;
        bus.mnt_tag    <= TAG_W'(tag);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Main loop
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (bus.dec_ready || bus.mnt_ready) begin
        fail_kind("reset", $sformatf(
                  "ready high during reset (dec valid %0b ready %0b, mnt valid %0b ready %0b)",
                  bus.dec_valid,
                  bus.dec_ready,
                  bus.mnt_valid,
                  bus.mnt_ready
                  ));
      end
      scoreboard_reset();
      offered[DEC] = 1'b0;
      offered[MNT] = 1'b0;
      bus.dec_valid <= 1'b0;
      bus.mnt_valid <= 1'b0;
    end else begin
      check_ports();
      if (bus.rsp_valid) check_response();
      else if (bus.head_valid) fail_kind("head", "head report without a response");
      if (bus.dec_valid && bus.dec_ready) begin
        accept(DEC, int'(bus.dec_op), int'(bus.dec_parent), bus.dec_entry, int'(bus.dec_key),
               int'(bus.dec_tag));
      end
      if (bus.mnt_valid && bus.mnt_ready) begin
        accept(MNT, int'(bus.mnt_op), int'(bus.mnt_parent), bus.mnt_entry, int'(bus.mnt_key),
               int'(bus.mnt_tag));
      end
      generate_requests();
      drive(DEC);
      drive(MNT);
    end
  end

  // --------------------------------------------------------------------------
  // Test steps
  // --------------------------------------------------------------------------
  task automatic wait_quiet();
    while (random_budget > 0 || stream_budget > 0 || dec_q.size() > 0 || mnt_q.size() > 0 || offered[DEC] ||
           offered[MNT] || outstanding > 0 || !bus.init_done) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic run_random(input int count);
    random_budget = count;
    wait_quiet();
  endtask

  task automatic put(input int port, input request_t r);
    if (port == DEC) dec_q.push_back(r);
    else mnt_q.push_back(r);
  endtask

  task automatic put_push(input int port, input int op, input int parent, input int rank,
                          input int key, input int req_key);
    put(port, make_push(op, parent, rank & KEY_MASK, key & KEY_MASK, req_key & KEY_MASK));
  endtask

  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    resets_done++;
  endtask

  // Empties every parent and checks that nothing was lost or duplicated
  task automatic drain();
    int ids   [$];
    int id;
    int rank;
    int key;
    int count;
    int port;
    wait_quiet();
    gap_percent[DEC] = 10;
    gap_percent[MNT] = 10;
    // EXTRACT and DEQ_HEAD may meet on one entry, so repeat until empty
    for (int round = 0; round < 4 && olm_total() > 0; round++) begin
      for (int p = 0; p < int'(PARENTS); p++) begin
        count = olm_count(p);
        ids.delete();
        for (int i = 0; i < count; i++) begin
          void'(olm_head(p, i, id, rank, key));
          ids.push_back(id);
        end
        ids.shuffle();
        port = (p + round) % 2;
        for (int i = 0; i < count; i++) begin
          if (LOC_EN && (p % 2 == 0 || chance(30))) begin
            put(port, make_request(OL_EXTRACT, p, ids[i], 0));
          end else begin
            put(port, make_request(OL_DEQ_HEAD, p, 0, 0));
          end
        end
      end
      wait_quiet();
    end

    for (int p = 0; p < int'(PARENTS); p++) begin
      put(p % 2, make_request(OL_DEQ_HEAD, p, 0, 0));
      put(1 - p % 2, make_request(OL_DEQ, p, 0, base[p]));
    end
    wait_quiet();

    if (olm_total() != 0) fail($sformatf("model holds %0d entries after the drain", olm_total()));
    count = 0;
    for (int i = 0; i < 65536; i++) begin
      if (net_listed[i] != 0) begin
        count++;
        if (count <= 5)
          fail($sformatf("id %0d pushed %0d more times than removed", i, net_listed[i]));
      end
    end
    if (count > 0) fail($sformatf("%0d ids lost or duplicated", count));
  endtask

  `include "nmt_olist_tb_tests.svh"

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  string scenario;
  string seed_name;
  int    ops;

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "mixed";
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "default";
    if (!$value$plusargs("ops=%d", ops)) ops = 20000;
    trace     = $test$plusargs("trace");
    wait_check = $test$plusargs("waits");
    reach_check = $test$plusargs("reach");
    reach_cases = 0;
    reach_excused = 0;
    reach_hits = 0;
    reach_near = 0;
    mark_next = 0;
    rng_state = name_hash(seed_name) | 64'h1;
    if (olm_create(PARENTS, MAX_KIDS, HEAD_N, int'(LOC_EN)) != 0) $fatal(1, "model set-up failed");
    settings_default();
    offered[DEC] = 1'b0;
    offered[MNT] = 1'b0;
    errors       = 0;
    cycle        = 0;
    $display("olist test %s, seed %s, PARENTS %0d POOL_SIZE %0d LOC_EN %0d HEAD_N %0d", scenario,
             seed_name, PARENTS, POOL_SIZE, LOC_EN, HEAD_N);

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    run_scenario(scenario, ops);
    drain();
    report();
    $finish;
  end

  final begin
    if (errors != 0) $display("FAIL %0d errors", errors);
  end

endmodule
