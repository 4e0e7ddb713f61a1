// ============================================================================
// nmt_olist_tb_tests.svh : ordered-list engine test scenarios
// ============================================================================

  // --------------------------------------------------------------------------
  // Hand-written expectations
  // --------------------------------------------------------------------------
  // Directed cases check the responses against values worked out from the
  // specification as well as against the model.
  function logic [31:0] observed_back(input int parent, input int back);
    int seen;
    seen = 0;
    for (int i = observed.size() - 1; i >= 0; i--) begin
      if (int'(observed[i][31:24]) == parent) begin
        if (seen == back) return observed[i];
        seen++;
      end
    end
    return 32'hffff_ffff;
  endfunction

  // ids lists the expected ids of the last responses of a parent, oldest first
  function void expect_ids(input string what, input int parent, input int status,
                           input int ids[$]);
    logic [31:0] seen;
    for (int i = 0; i < ids.size(); i++) begin
      seen = observed_back(parent, ids.size() - 1 - i);
      if (int'(seen[23:20]) != status || (status == OLS_OK && int'(seen[15:0]) != ids[i])) begin
        fail($sformatf("%s: response %0d is status %0d id %0d, expected status %0d id %0d",
                       what, i, int'(seen[23:20]), int'(seen[15:0]), status, ids[i]));
      end
    end
  endfunction

  function void expect_head(input string what, input int parent, input int count, input int id);
    int head_id;
    int rank;
    int key;
    if (olm_count(parent) != count) begin
      fail($sformatf("%s: parent %0d holds %0d entries, expected %0d", what, parent,
                     olm_count(parent), count));
    end
    if (count > 0) begin
      void'(olm_head(parent, 0, head_id, rank, key));
      if (head_id != id) fail($sformatf("%s: first id %0d, expected %0d", what, head_id, id));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Reach checks
  // --------------------------------------------------------------------------
  // A case is a pair of requests on one parent. Both pass P to W without a
  // stop, so the distance of their responses is that of their P stages. At
  // two cycles the second request compares the first one's edited rows from
  // the X registers, at three or four from the write buffer, and further
  // apart the rows were already written and the case was not reached. Waits
  // of the second request in P (a fix-up, more candidates than lanes) may
  // push a case from two to four cycles, so a run passes when every case is
  // within four cycles and at least one is at two.
  localparam int REACH_SLOT = 2;
  localparam int REACH_FORWARD = 4;

  int last_mark;
  int unsigned reach_distance[int];  // cases per response distance in cycles
  int unsigned reach_excused;

  function request_t marked(input request_t r);
    mark_next = (mark_next % 65535) + 1;
    last_mark = mark_next;
    r.mark    = 16'(mark_next);
    return r;
  endfunction

  function void expect_slot(input string what, input int first, input int second);
    int distance;
    reach_cases++;
    if (!mark_response.exists(first) || !mark_response.exists(second)) begin
      fail_kind("reach", $sformatf("%s: no response to a marked request", what));
      return;
    end
    distance = int'(mark_response[second]) - int'(mark_response[first]);
    if (!reach_distance.exists(distance)) reach_distance[distance] = 0;
    reach_distance[distance]++;
    if (distance <= REACH_SLOT) begin
      reach_hits++;
    end else if (distance <= REACH_FORWARD) begin
      reach_near++;
    end else if (reach_check) begin
      fail_kind("reach", $sformatf("%s: not reached, responses %0d cycles apart", what,
                                   distance));
    end
  endfunction

  // A stream makes a case of every two consecutive requests. Over a long
  // stream an operation may also wait for a bank port, so a pair is allowed
  // one more cycle beyond REACH_FORWARD for each cycle with perf_bank_stall
  // high between the first acceptance and the second response.
  function void expect_stream_slots(input string what, input int first, input int last);
    int distance;
    for (int m = first; m < last; m++) begin
      distance = mark_response.exists(m) && mark_response.exists(m + 1) ?
          int'(mark_response[m+1]) - int'(mark_response[m]) : 0;
      if (distance > REACH_FORWARD &&
          distance <= REACH_FORWARD + int'(mark_bank_response[m+1] - mark_bank_accept[m])) begin
        reach_excused++;
        if (!reach_distance.exists(distance)) reach_distance[distance] = 0;
        reach_distance[distance]++;
      end else begin
        expect_slot($sformatf("%s, requests %0d and %0d", what, m - first, m - first + 1), m,
                    m + 1);
      end
    end
  endfunction

  function void report_reach();
    string text;
    if (reach_cases > 0 || reach_check) begin
      $display("  reach %0d of %0d cases one slot apart, %0d more within %0d cycles", reach_hits,
               reach_cases, reach_near, REACH_FORWARD);
      if (reach_excused > 0) begin
        $display("  %0d more stream pairs within the allowance for bank waits", reach_excused);
      end
      text = "";
      foreach (reach_distance[distance]) begin
        text = {text, $sformatf(" %0d (%0d)", distance, reach_distance[distance])};
      end
      if (text.len() > 0) $display("  reach distances in cycles (cases):%s", text);
    end
    if (reach_check && reach_hits == 0) fail_kind("reach", "no case one slot apart");
  endfunction

  // --------------------------------------------------------------------------
  // Directed building blocks
  // --------------------------------------------------------------------------
  function int last_id(input int port);
    request_t r;
    r = (port == DEC) ? dec_q[dec_q.size()-1] : mnt_q[mnt_q.size()-1];
    return int'(r.id);
  endfunction

  task automatic fill(input int port, input int parent, input int count, input int first_rank,
                      input int step, input bit random_keys);
    for (int i = 0; i < count; i++) begin
      put_push(port, OL_PUSH, parent, first_rank + i * step,
               random_keys ? window_value(parent) : base[parent], 0);
    end
    wait_quiet();
  endtask

  // The model leaves its outputs unwritten past the parent's count, so such
  // a read stops the run rather than send an undefined id to the engine.
  function int id_at(input int parent, input int index);
    int id;
    int rank;
    int key;
    if (olm_head(parent, index, id, rank, key) == 0) begin
      $fatal(1, "parent %0d holds %0d entries, none at position %0d", parent, olm_count(parent),
             index);
    end
    return id;
  endfunction

  function int rank_at(input int parent, input int index);
    int id;
    int rank;
    int key;
    if (olm_head(parent, index, id, rank, key) == 0) begin
      $fatal(1, "parent %0d holds %0d entries, none at position %0d", parent, olm_count(parent),
             index);
    end
    return rank;
  endfunction

  // --------------------------------------------------------------------------
  // Split and borrow on one parent
  // --------------------------------------------------------------------------
  // Each pair pushes into one 64-entry block of the list and extracts from
  // the block next to it in the following cycle.
  task automatic test_split();
    int count;
    int block;
    int next;
    int at;
    int port;
    bit used[int];
    gap_percent[DEC] = 0;
    gap_percent[MNT] = 0;
    fill(MNT, 0, 3 * ENTRIES, base[0], 16, 1'b1);
    fill(DEC, 1, 3 * ENTRIES, base[1] + 16 * 3 * ENTRIES, -16, 1'b1);

    for (int round = 0; round < 12; round++) begin
      for (int parent = 0; parent < 2; parent++) begin
        count = olm_count(parent);
        used.delete();
        port = round % 2;
        for (int pair = 0; pair < 24; pair++) begin
          block = rnd(count / ENTRIES);
          next = (block == 0 || chance(50)) ? block + 1 : block - 1;
          if (next * ENTRIES >= count) next = block - 1;
          at = next * ENTRIES + rnd(ENTRIES);
          if (at >= count || used.exists(at)) continue;
          used[at] = 1'b1;
          put_push(port, OL_PUSH, parent, rank_at(parent, block * ENTRIES + rnd(ENTRIES)) + 1,
                   window_value(parent), 0);
          put(port, make_request(OL_EXTRACT, parent, id_at(parent, at), 0));
        end
        if (round % 3 == 2) fill(MNT, parent, ENTRIES / 2, base[parent] + rnd(span), 0, 1'b1);
      end
      wait_quiet();
    end
    active_parents = 2;
    fill_target = 3 * ENTRIES;
    run_random(4000);
  endtask

  // --------------------------------------------------------------------------
  // Equal ranks
  // --------------------------------------------------------------------------
  task automatic test_equal();
    int rank;
    int at;
    bit used[int];
    rank = base[0];
    gap_percent[DEC] = 5;
    gap_percent[MNT] = 5;
    fill(MNT, 0, MAX_KIDS - 24, rank, 0, 1'b1);

    for (int round = 0; round < 4; round++) begin
      used.delete();
      for (int i = 0; i < 48; i++) begin
        at = MAX_KIDS / 4 + rnd(MAX_KIDS / 2);
        if (at >= olm_count(0) || used.exists(at)) continue;
        used[at] = 1'b1;
        put(i % 2, make_request(OL_EXTRACT, 0, id_at(0, at), 0));
        if (i % 3 == 0) put_push(MNT, OL_PUSH, 0, rank - (chance(30) ? 1 : 0), base[0], 0);
        if (i % 8 == 0) put(DEC, make_request(OL_DEQ, 0, 0, window_value(0)));
      end
      wait_quiet();
    end

    fill(MNT, 0, MAX_KIDS - olm_count(0), rank, 0, 1'b1);
    if (olm_count(0) != int'(MAX_KIDS)) fail("equal-rank parent is not full");
    put_push(MNT, OL_PUSH, 0, rank, base[0], 0);
    wait_quiet();
    expect_ids("push into a full parent of equal ranks", 0, OLS_FULL, '{0});

    active_parents = 1;
    equal_ranks = 1'b1;
    fill_target = MAX_KIDS - 64;
    drift = 0;
    run_random(3000);
  endtask

  // --------------------------------------------------------------------------
  // Full parent and pool at its bound
  // --------------------------------------------------------------------------
  task automatic test_full();
    int share;
    int first;
    gap_percent[DEC] = 0;
    gap_percent[MNT] = 0;
    fill(MNT, 0, MAX_KIDS, base[0], 1, 1'b1);
    first = id_at(0, 0);

    put_push(MNT, OL_PUSH, 0, base[0] - 1, base[0], 0);
    put_push(MNT, OL_PUSH_DEQ, 0, base[0] - 1, base[0], base[0] + span);
    wait_quiet();
    expect_ids("push and push-deq into a full parent", 0, OLS_FULL, '{0, 0});
    put(MNT, make_request(OL_DEQ_HEAD, 0, 0, 0));
    wait_quiet();
    expect_ids("dequeue from a full parent", 0, OLS_OK, '{first});

    put_push(DEC, OL_PUSH, 0, base[0] + span, base[0], 0);
    put_push(DEC, OL_PUSH, 0, base[0] + span, base[0], 0);
    put_push(DEC, OL_PUSH_DEQ, 0, base[0] - 1, base[0], base[0] + span);
    wait_quiet();
    expect_ids("refill to full", 0, OLS_FULL, '{0, 0});

    // Spread the rest of the pool over the other parents
    share = (int'(POOL_CAP) - olm_total()) / (int'(PARENTS) - 1);
    for (int p = 1; p < int'(PARENTS); p++) begin
      fill(p % 2, p, (p == 1) ? int'(POOL_CAP) - olm_total() - share * (int'(PARENTS) - 2) : share,
           base[p], 3, 1'b1);
    end
    if (olm_total() != int'(POOL_CAP)) fail($sformatf("pool holds %0d entries, expected %0d",
                                                     olm_total(), POOL_CAP));

    gap_percent[DEC] = 10;
    gap_percent[MNT] = 10;
    fill_target = POOL_CAP / PARENTS;
    run_random(6000);
  endtask

  // --------------------------------------------------------------------------
  // Clamp
  // --------------------------------------------------------------------------
  task automatic test_clamp();
    int a;
    int b;
    int e;
    int key;
    for (int p = 0; p < 8; p++) begin
      key = base[p] + 4096;

      // DEQ key before every listed key
      put_push(MNT, OL_PUSH, p, key + 100, key + 500, 0);
      a = last_id(MNT);
      put_push(MNT, OL_PUSH, p, key + 200, key + 300, 0);
      b = last_id(MNT);
      wait_quiet();
      put(DEC, make_request(OL_DEQ, p, 0, key - 1000));
      wait_quiet();
      expect_ids("DEQ before every key returns the smallest key", p, OLS_OK, '{b});

      // Pushed entry is the only eligible one
      put_push(DEC, OL_PUSH_DEQ, p, key + 300, key + 200, key + 100);
      e = last_id(DEC);
      wait_quiet();
      expect_ids("PUSH_DEQ returns the only eligible pushed entry", p, OLS_OK, '{e});
      expect_head("list unchanged", p, 1, a);

      // Pushed entry ties with the listed one
      put_push(DEC, OL_PUSH_DEQ, p, key + 100, key + 500, key + 600);
      e = last_id(DEC);
      wait_quiet();
      expect_ids("PUSH_DEQ tie goes to the listed entry", p, OLS_OK, '{a});
      expect_head("pushed entry stays", p, 1, e);
      a = e;

      // Pushed entry loses
      put_push(DEC, OL_PUSH_DEQ, p, key + 150, key + 400, key + 600);
      e = last_id(DEC);
      wait_quiet();
      expect_ids("PUSH_DEQ with a worse pushed entry", p, OLS_OK, '{a});
      expect_head("pushed entry listed", p, 1, e);

      // Empty parent
      put(DEC, make_request(OL_DEQ_HEAD, p, 0, 0));
      put(DEC, make_request(OL_DEQ, p, 0, key));
      put(DEC, make_request(OL_DEQ, p, 0, key + 7));
      wait_quiet();
      expect_ids("DEQ on an empty parent", p, OLS_EMPTY, '{0, 0});
      put_push(DEC, OL_PUSH_DEQ, p, key + 10, key + 900, key);
      e = last_id(DEC);
      wait_quiet();
      expect_ids("PUSH_DEQ on an empty parent", p, OLS_OK, '{e});
    end

    clamp_percent = 60;
    fill_target = 32;
    run_random(10000);
  endtask

  // --------------------------------------------------------------------------
  // Pending-entry race
  // --------------------------------------------------------------------------
  task automatic test_race();
    int x;
    int p1;
    int p2;
    int p3;
    int key;
    int parent;
    gap_percent[DEC] = 0;
    gap_percent[MNT] = 0;
    key = base[0];

    // X 500 listed, then P1 900 and P2 10 back to back
    put_push(MNT, OL_PUSH, 0, key + 500, key, 0);
    x = last_id(MNT);
    wait_quiet();
    put_push(DEC, OL_PUSH_DEQ, 0, key + 900, key, key + 50);
    p1 = last_id(DEC);
    put_push(DEC, OL_PUSH_DEQ, 0, key + 10, key, key + 50);
    p2 = last_id(DEC);
    put_push(DEC, OL_PUSH_DEQ, 0, key + 950, key, key + 50);
    p3 = last_id(DEC);
    wait_quiet();
    expect_ids("back-to-back PUSH_DEQ, better entry later", 0, OLS_OK, '{x, p2, p1});
    expect_head("last pushed entry listed", 0, 1, p3);

    // Each pushed entry beats the list
    put_push(DEC, OL_PUSH_DEQ, 0, key + 20, key, key + 50);
    p1 = last_id(DEC);
    put_push(DEC, OL_PUSH_DEQ, 0, key + 5, key, key + 50);
    p2 = last_id(DEC);
    put_push(DEC, OL_PUSH_DEQ, 0, key + 5, key, key + 50);
    x = last_id(DEC);
    wait_quiet();
    expect_ids("pushed entries returned at once", 0, OLS_OK, '{p1, p2, x});
    expect_head("list unchanged", 0, 1, p3);

    // Random bursts of PUSH_DEQ on one parent at a time
    for (int burst = 0; burst < 300; burst++) begin
      parent = rnd(PARENTS);
      if (olm_count(parent) < 4) begin
        put_push(MNT, OL_PUSH, parent, window_value(parent), base[parent], 0);
      end
      for (int i = 0; i < 8; i++) begin
        put_push(DEC, OL_PUSH_DEQ, parent, window_value(parent),
                 chance(80) ? base[parent] : window_value(parent),
                 chance(20) ? base[parent] - 1 : base[parent] + span);
      end
      if (burst % 4 == 3) wait_quiet();
    end
    wait_quiet();
  endtask

  // --------------------------------------------------------------------------
  // Reset under traffic
  // --------------------------------------------------------------------------
  task automatic test_reset(input int count);
    int resets;
    int offers;
    random_budget = count;
    while (!bus.init_done) @(posedge clk);
    @(posedge clk);
    resets = resets_done;
    offers = first_cycle_offers;
    for (int i = 0; i < 3; i++) begin
      repeat (500 + rnd(2500)) @(posedge clk);
      for (int wait_cycles = 0; wait_cycles < 1000 && outstanding == 0; wait_cycles++) begin
        @(posedge clk);
      end
      if (outstanding == 0) fail("no request in flight at reset");
      apply_reset(1 + rnd(4));
      random_budget += count / 4;
    end
    wait_quiet();
    if (first_cycle_offers - offers < resets_done - resets) begin
      fail($sformatf("only %0d of %0d resets saw a request in the init_done cycle",
                     first_cycle_offers - offers, resets_done - resets));
    end
  endtask

  // --------------------------------------------------------------------------
  // Release-list configuration
  // --------------------------------------------------------------------------
  task automatic test_release(input int count);
    int p;
    p = 0;
    put(DEC, make_request(OL_DEQ_HEAD, p, 0, 0));
    wait_quiet();
    expect_ids("DEQ_HEAD on an empty parent", p, OLS_EMPTY, '{0});
    put_push(MNT, OL_PUSH, p, base[p] + 10, base[p], 0);
    put(MNT, make_request(OL_EXTRACT, p, last_id(MNT), 0));
    wait_quiet();
    expect_ids("EXTRACT without a location table", p, OLS_BADOP, '{0});
    expect_head("entry kept", p, 1, id_at(p, 0));

    span = 64;
    fill_target = 24;
    weight_push = 40;
    weight_deq = 10;
    weight_push_deq = 10;
    weight_extract = 4;
    weight_deq_head = 40;
    badop_percent = 2;
    run_random(count);
  endtask

  // --------------------------------------------------------------------------
  // Decision streams
  // --------------------------------------------------------------------------
  // A stream offers a decision in every cycle and pushes each winner back a
  // fixed number of decisions later, as the class path does with its best
  // pending tenant. The next request is made from the model state of the
  // requests accepted so far. With options drawn in, a WF2Q+ decision carries
  // the last winner as its bound entry, as a refill carries the granted
  // flow, and some decisions extract a listed entry, which joins the waiting
  // entries.
  localparam int STREAM_WFQ = 0;
  localparam int STREAM_ALTERNATE = 1;
  localparam int STREAM_CLAMP = 2;
  localparam int STREAM_DIRTY = 3;
  localparam int FRAME_UNIT = 64;
  localparam int VTIME_FRACTION = 8;
  localparam longint VTIME_START = 64'h00ff_f000;
  localparam longint STREAM_LAG_LIMIT = 64'h0020_0000;

  int          stream_budget;
  int          stream_kind;
  int          stream_parents;
  int          stream_lag;
  int          stream_slow;
  int          stream_fill;
  int          stream_bound_percent;
  int          stream_ext_percent;
  bit          stream_current_key;
  int          frame_length;
  int          flow_weight     [ ID_SPACE];
  longint      flow_start      [ ID_SPACE];
  longint      flow_finish     [ ID_SPACE];
  int          waiting         [  PARENTS] [$];
  longint      vtime           [  PARENTS];
  longint      key_history     [  PARENTS] [$];
  int          weight_sum      [  PARENTS];
  int          stream_made     [  PARENTS];
  int          last_block      [  PARENTS];
  int          last_pushed     [  PARENTS];

  int unsigned stream_decisions;
  int unsigned stream_clamps;
  int unsigned stream_switches;
  int unsigned stream_deep;
  int unsigned stream_took_pushed;
  int unsigned stream_bound_wins;
  int unsigned stream_extracts;
  int unsigned stream_rekeys;

  function void stream_reset(input int kind, input int parents, input int lag);
    stream_budget  = 0;
    stream_kind    = kind;
    stream_parents = parents;
    stream_lag     = lag;
    stream_slow    = 1;
    stream_fill    = 3 * ENTRIES + ENTRIES / 2;
    stream_bound_percent = 0;
    stream_ext_percent = 0;
    stream_current_key = 1'b0;
    frame_length   = 0;
    for (int p = 0; p < int'(PARENTS); p++) begin
      waiting[p].delete();
      key_history[p].delete();
      vtime[p]       = VTIME_START << VTIME_FRACTION;
      weight_sum[p]  = 0;
      stream_made[p] = 0;
      last_block[p]  = -1;
      last_pushed[p] = -1;
    end
    stream_statistics_reset();
  endfunction

  function void stream_statistics_reset();
    stream_decisions   = 0;
    stream_clamps      = 0;
    stream_switches    = 0;
    stream_deep        = 0;
    stream_took_pushed = 0;
    stream_bound_wins  = 0;
    stream_extracts    = 0;
    stream_rekeys      = 0;
  endfunction

  function void id_claim(input int id);
    int at;
    at = free_at[id];
    if (at < 0) return;
    free_count--;
    free_ids[at]          = free_ids[free_count];
    free_at[free_ids[at]] = at;
    free_at[id]           = -1;
  endfunction

  function request_t stream_entry(input int op, input int parent, input int id, input longint rank,
                                  input longint key, input longint req_key);
    request_t r;
    r         = '0;
    r.op      = 3'(op);
    r.parent  = 16'(parent);
    r.id      = 16'(id);
    r.rank    = 24'(rank);
    r.key     = 24'(key);
    r.req_key = 24'(req_key);
    r.stream  = 1'b1;
    return r;
  endfunction

  // Tag advance of one frame at the flow weight, of frame_length units or of
  // 1 to 16 units when frame_length is 0
  function longint frame_tag(input int id);
    int units;
    units = (frame_length > 0) ? frame_length : 1 + int'(rnd(16));
    return longint'(units * FRAME_UNIT * 64 / flow_weight[id]);
  endfunction

  // Full-width value of a 24-bit key that lies within 2^23 of a reference
  function longint unwrap(input int key, input longint reference);
    int diff;
    diff = (key - int'(reference)) & KEY_MASK;
    if (diff >= (1 << 23)) diff -= 1 << 24;
    return reference + longint'(diff);
  endfunction

  function longint lagged_key(input int parent);
    if (key_history[parent].size() > 0) return key_history[parent][0] >>> VTIME_FRACTION;
    return vtime[parent] >>> VTIME_FRACTION;
  endfunction

  // Clamp stream. Most decision keys lie before every listed key, so the
  // winner is the first entry holding the smallest key. Half of the pushed
  // entries carry a new smallest key and go with a key under which every
  // entry is eligible, so they stay listed and the next clamped decision
  // must take them.
  function request_t clamp_request(input int parent);
    int count;
    int smallest;
    int clamp_key;
    int open_key;
    int id;
    count     = olm_count(parent);
    smallest  = (count > 0) ? olm_min_key(parent) : base[parent];
    clamp_key = (smallest - 50 - int'(rnd(100))) & KEY_MASK;
    open_key  = (smallest + 2 * span + int'(rnd(span))) & KEY_MASK;
    if (count > stream_fill + 4 || (count > 0 && chance(10))) begin
      return stream_options(smallest, stream_entry(OL_DEQ, parent, 0, 0, 0,
                                                   chance(70) ? clamp_key : open_key));
    end
    id = id_take();
    if (id < 0) $fatal(1, "id pool exhausted");
    if (count < stream_fill - 4 || count == 0) begin
      return stream_entry(OL_PUSH, parent, id, window_value(parent),
                          (smallest - 1 - int'(rnd(4))) & KEY_MASK, 0);
    end
    if (chance(50)) begin
      return stream_options(smallest, stream_entry(OL_PUSH_DEQ, parent, id, window_value(parent),
                                                   (smallest - 1 - int'(rnd(4))) & KEY_MASK,
                                                   open_key));
    end
    return stream_options(smallest, stream_entry(OL_PUSH_DEQ, parent, id, window_value(parent),
                                                 (smallest + int'(rnd(span))) & KEY_MASK,
                                                 clamp_key));
  endfunction

  // Clamp stream options: a bound with a key near the smallest listed key,
  // and an EXTRACT of a listed entry
  function request_t stream_options(input int smallest, input request_t r);
    int id;
    if (stream_bound_percent > 0 && chance(stream_bound_percent)) begin
      id = id_take();
      if (id >= 0) begin
        r.bound_valid = 1'b1;
        r.bound_id    = 16'(id);
        r.bound_rank  = 24'(window_value(int'(r.parent)));
        r.bound_key   = 24'(smallest - 60 + int'(rnd(120)));
      end
    end
    return stream_extract(r);
  endfunction

  function request_t stream_extract(input request_t r);
    int count;
    int id;
    count = olm_count(int'(r.parent));
    if (stream_ext_percent == 0 || count < 2 || !chance(stream_ext_percent)) return r;
    id = id_at(int'(r.parent), rnd(count));
    if (r.op == OL_PUSH_DEQ && id == int'(r.id)) return r;
    if (r.bound_valid && id == int'(r.bound_id)) return r;
    r.ext_valid = 1'b1;
    r.ext_id    = 16'(id);
    return r;
  endfunction

  // Refill bound: the last winner, with its smallest possible next finish tag
  // as rank and its finish tag as key
  function request_t stream_bound(input int parent, input request_t r);
    int id;
    if (stream_bound_percent == 0 || waiting[parent].size() == 0 ||
        !chance(stream_bound_percent)) begin
      return r;
    end
    id = waiting[parent][waiting[parent].size()-1];
    r.bound_valid = 1'b1;
    r.bound_id    = 16'(id);
    r.bound_rank  = 24'(flow_start[id] + longint'(FRAME_UNIT * 64 / flow_weight[id]));
    r.bound_key   = 24'(flow_start[id]);
    return r;
  endfunction

  function request_t stream_request();
    int     parent;
    int     id;
    longint key;
    parent = (stream_parents == 1) ? 0 : int'(rnd(stream_parents));
    if (stream_kind == STREAM_CLAMP) return clamp_request(parent);
    if (stream_kind == STREAM_DIRTY) return marked(dirty_request());
    if (stream_kind == STREAM_SLOT) return slot_request();

    if (stream_kind == STREAM_ALTERNATE) begin
      // Even decisions see every entry eligible, odd ones only early keys
      key = base[parent] + ((stream_made[parent] % 2 == 0) ? 8000 : 100);
    end else if (stream_current_key) begin
      // A refill uses the tenant's key after the charge, without lag
      key = vtime[parent] >>> VTIME_FRACTION;
    end else begin
      key = lagged_key(parent);
    end
    stream_made[parent]++;

    // A waiting entry whose removal has not been answered is held back
    if (waiting[parent].size() == 0 || id_busy[waiting[parent][0]] != 0) begin
      return stream_extract(stream_bound(parent, stream_entry(OL_DEQ, parent, 0, 0, 0, key)));
    end
    id = waiting[parent].pop_front();
    id_claim(id);
    stream_rekey(parent, id);

    // Entries extracted by the option go back by a plain push now and then
    if (waiting[parent].size() > stream_lag + 1) begin
      return stream_entry(OL_PUSH, parent, id, flow_finish[id], flow_start[id], 0);
    end
    return stream_extract(stream_bound(parent, stream_entry(OL_PUSH_DEQ, parent, id,
                                                            flow_finish[id], flow_start[id], key)));
  endfunction

  // A flow whose start tag lags the virtual time by more than 2^21 comes
  // back as newly backlogged, with S at the virtual time. Otherwise a flow
  // kept out of the list (by the lag, a bound win or the EXTRACT option)
  // while the clamp raises the virtual time can return far behind the
  // others, and the listed ranks of the parent come to span 2^23.
  function void stream_rekey(input int parent, input int id);
    longint current;
    current = vtime[parent] >>> VTIME_FRACTION;
    if (stream_kind != STREAM_WFQ || flow_start[id] + STREAM_LAG_LIMIT >= current) return;
    flow_start[id]  = current;
    flow_finish[id] = current + frame_tag(id);
    stream_rekeys++;
  endfunction

  // Called at acceptance, after the model has applied the request
  function void stream_note(input int op, input int parent, input int pushed, input int req_key,
                            input int status, input int winner, input int clamped,
                            input int position, input int bound_won, input int extracted,
                            input int ext_defined);
    int     block;
    longint advance;
    longint floor;
    if (op != OL_DEQ && op != OL_PUSH_DEQ) return;
    stream_decisions++;
    if ((ext_defined & DEF_EXT_ENTRY) != 0) begin
      stream_extracts++;
      if (stream_kind != STREAM_CLAMP) waiting[parent].push_back(extracted);
    end
    if (status != OLS_OK) return;
    if (bound_won != 0) begin
      // The refill would defer, and the pushed entry stays listed
      stream_bound_wins++;
      last_pushed[parent] = (op == OL_PUSH_DEQ) ? pushed : -1;
      return;
    end

    if (clamped != (req_key & KEY_MASK)) stream_clamps++;
    if (position >= int'(ENTRIES)) stream_deep++;
    block = position / int'(ENTRIES);
    if (last_block[parent] >= 0 && block != last_block[parent]) stream_switches++;
    last_block[parent] = block;
    if (winner == last_pushed[parent]) stream_took_pushed++;
    last_pushed[parent] = (op == OL_PUSH_DEQ && winner != pushed) ? pushed : -1;

    case (stream_kind)
      STREAM_CLAMP: ;
      STREAM_DIRTY: dirty_note(position);
      STREAM_ALTERNATE: begin
        alternate_requeue(winner);
        waiting[parent].push_back(winner);
      end
      default: begin
        // V is clamped up to the returned key, then advances by L x sigma
        floor = unwrap(clamped, vtime[parent] >>> VTIME_FRACTION) <<< VTIME_FRACTION;
        if (floor > vtime[parent]) vtime[parent] = floor;
        advance = ((flow_finish[winner] - flow_start[winner]) * flow_weight[winner]) <<<
            VTIME_FRACTION;
        vtime[parent] += advance / weight_sum[parent] / stream_slow;
        key_history[parent].push_back(vtime[parent]);
        while (key_history[parent].size() > stream_lag) void'(key_history[parent].pop_front());
        flow_start[winner] = flow_finish[winner];
        flow_finish[winner] += frame_tag(winner);
        waiting[parent].push_back(winner);
      end
    endcase
  endfunction

  // Lists count flows on each of the first parents, with S at the virtual
  // time, cycling through the given weights, and keeps the first stream_lag
  // flows of each parent waiting. Parents are interleaved.
  task automatic stream_flows(input int parents, input int count, input int weights[$]);
    int id;
    for (int i = 0; i < count; i++) begin
      for (int parent = 0; parent < parents; parent++) begin
        id = id_take();
        if (id < 0) $fatal(1, "id pool exhausted");
        flow_weight[id] = weights[i%weights.size()];
        weight_sum[parent] += flow_weight[id];
        flow_start[id] = vtime[parent] >>> VTIME_FRACTION;
        flow_finish[id] = flow_start[id] + frame_tag(id);
        if (i < stream_lag) waiting[parent].push_back(id);
        else put(DEC, stream_entry(OL_PUSH, parent, id, flow_finish[id], flow_start[id], 0));
      end
    end
    wait_quiet();
  endtask

  // Gives back the waiting flows and empties the stream parents
  task automatic stream_end();
    for (int parent = 0; parent < stream_parents; parent++) begin
      while (waiting[parent].size() > 0) id_give(waiting[parent].pop_front());
      empty_parent(parent);
    end
  endtask

  task automatic run_stream(input int count);
    stream_budget = count;
    wait_quiet();
  endtask

  function void stream_summary(input string name);
    $display("%s: %0d decisions, %0d clamped, %0d winners past the first %0d entries,",
             name, stream_decisions, stream_clamps, stream_deep, ENTRIES);
    $display("  %0d winners in another %0d-entry block than the one before, %0d took the entry",
             stream_switches, ENTRIES, stream_took_pushed);
    $display("  pushed by the decision before, %0d bound wins, %0d extracted by the option,",
             stream_bound_wins, stream_extracts);
    $display("  %0d flows brought back to the virtual time", stream_rekeys);
  endfunction

  // --------------------------------------------------------------------------
  // Layouts
  // --------------------------------------------------------------------------
  // Pushes in rising rank order fill sublists from the front, so the list is
  // cut into full sublists and one partly full tail. Entry i gets rank
  // base + 16 i, and keys[i] when given.
  task automatic fill_ascending(input int port, input int parent, input int count,
                                input int keys[$]);
    for (int i = 0; i < count; i++) begin
      put_push(port, OL_PUSH, parent, base[parent] + 16 * i,
               (i < keys.size()) ? keys[i] : base[parent], 0);
    end
  endtask

  function int layout_rank(input int parent, input int index);
    return (base[parent] + 16 * index) & KEY_MASK;
  endfunction

  // Rank strictly inside sublist block of an ascending layout
  function int rank_inside(input int parent, input int block);
    return (layout_rank(parent, block * ENTRIES + int'(rnd(ENTRIES - 1))) + 8) & KEY_MASK;
  endfunction

  // Removes every entry of a parent with back-to-back requests
  task automatic empty_parent(input int parent);
    int ids[$];
    int count;
    count = olm_count(parent);
    for (int i = 0; i < count; i++) ids.push_back(id_at(parent, i));
    ids.shuffle();
    if (LOC_EN && chance(50)) begin
      foreach (ids[i]) put(DEC, make_request(OL_EXTRACT, parent, ids[i], 0));
    end else begin
      for (int i = 0; i < count; i++) put(DEC, make_request(OL_DEQ_HEAD, parent, 0, 0));
    end
    wait_quiet();
    while (olm_count(parent) > 0) begin
      put(DEC, make_request(OL_DEQ_HEAD, parent, 0, 0));
      wait_quiet();
    end
  endtask

  function void back_to_back();
    gap_percent[DEC] = 0;
    gap_percent[MNT] = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Winners alternating between sublists
  // --------------------------------------------------------------------------
  // The list holds 2 x ENTRIES entries with late keys, then ENTRIES with
  // early keys, then ENTRIES / 2 more late ones, each group in its own rank
  // range. The decision key alternates, so one decision takes the first
  // entry and the next the first early one, at least a sublist further on.
  // Each winner goes back to the end of its own group with a rank advance
  // set by its weight, so the groups keep their sizes.
  localparam int ALTERNATE_GAP = 1 << 20;
  localparam int ALTERNATE_LATE = 4000;
  localparam int ALTERNATE_SIZE = 3 * ENTRIES + ENTRIES / 2;

  longint group_last[2];

  function void alternate_requeue(input int id);
    int early;
    early = (flow_start[id] == longint'(base[0])) ? 1 : 0;
    group_last[early] += longint'(16 * 32 / flow_weight[id]);
    flow_finish[id] = group_last[early];
  endfunction

  task automatic alternate_setup();
    int     id;
    int     group;
    longint rank;
    longint key;
    stream_reset(STREAM_ALTERNATE, 1, 3);
    for (int i = 0; i < ALTERNATE_SIZE + 3; i++) begin
      group = (i < 2 * int'(ENTRIES)) ? 0 : ((i < 3 * int'(ENTRIES)) ? 1 : 2);
      if (i >= ALTERNATE_SIZE) group = (i % 2 == 0) ? 0 : 1;
      key = base[0] + ((group == 1) ? 0 : ALTERNATE_LATE);
      rank = base[0] + longint'(group) * ALTERNATE_GAP + 16 * i;
      id = id_take();
      if (id < 0) $fatal(1, "id pool exhausted");
      flow_weight[id] = (i % 3 == 0) ? 1 : ((i % 3 == 1) ? 8 : 32);
      flow_start[id] = key;
      if (i < ALTERNATE_SIZE) begin
        flow_finish[id] = rank;
        if (group < 2) group_last[group] = rank;
        put(DEC, stream_entry(OL_PUSH, 0, id, rank, key, 0));
      end else begin
        // Three waiting entries start the re-push chain
        alternate_requeue(id);
        waiting[0].push_back(id);
      end
    end
    wait_quiet();
    stream_made[0] = 0;
  endtask

  task automatic test_alternate(input int count);
    back_to_back();
    alternate_setup();
    run_stream(count);
    stream_summary("alternate");
    if (stream_switches * 4 < stream_decisions * 3) begin
      fail($sformatf("only %0d of %0d winners changed block", stream_switches, stream_decisions));
    end
    stream_end();

    stream_reset(STREAM_WFQ, 1, 4);
    stream_flows(1, 3 * ENTRIES + ENTRIES / 2, '{1, 2, 8, 32, 64});
    run_stream(count);
    stream_summary("mixed-weight WF2Q+");
    stream_end();
  endtask

  // --------------------------------------------------------------------------
  // Split and borrow back to back
  // --------------------------------------------------------------------------
  // Sublists S0 to S2 full and a partly full S3, or none; then a short
  // back-to-back sequence that splits and borrows on neighbouring sublists,
  // or extracts an entry that a split or borrow has just moved.
  task automatic test_split_borrow(input int rounds);
    int p;
    int tail;
    int count;
    back_to_back();
    for (int round = 0; round < rounds; round++) begin
      p = round % int'(PARENTS);
      tail = (round % 5 == 0) ? 0 : ((round % 5 == 1) ? 1 : int'(rnd(ENTRIES)));

      // The borrow rounds need a partly full S3 to take the entry from
      if (round % 6 == 5 && tail == 0) tail = 1;
      count = 3 * ENTRIES + tail;
      fill_ascending(DEC, p, count, '{});
      wait_quiet();

      case (round % 6)
        0: begin
          // Split into a new sublist, then borrow from it at once
          put_push(DEC, OL_PUSH, p, rank_inside(p, 1), base[p], 0);
          put(DEC, make_request(OL_EXTRACT, p, id_at(p, ENTRIES + rnd(ENTRIES - 1)), 0));
          put_push(DEC, OL_PUSH, p, rank_inside(p, 1), base[p], 0);
          put(DEC, make_request(OL_EXTRACT, p, id_at(p, 2 * ENTRIES + rnd(ENTRIES)), 0));
        end
        1: begin
          // Split into the tail, borrow back, then a borrow at the front
          put_push(DEC, OL_PUSH, p, rank_inside(p, 2), base[p], 0);
          put(DEC, make_request(OL_EXTRACT, p, id_at(p, 2 * ENTRIES + rnd(ENTRIES - 1)), 0));
          put(DEC, make_request(OL_EXTRACT, p, id_at(p, rnd(ENTRIES)), 0));
          put_push(DEC, OL_PUSH, p, rank_inside(p, 0), base[p], 0);
        end
        2: begin
          // One PUSH_DEQ splits S1 and takes the head of S0, the next op
          // leaves S1 partly full between two partly full neighbours
          put_push(DEC, OL_PUSH_DEQ, p, rank_inside(p, 1), base[p] + 16, base[p] + 16);
          put(DEC, make_request(OL_EXTRACT, p, id_at(p, ENTRIES + rnd(ENTRIES - 1)), 0));
          put(DEC, make_request(OL_DEQ, p, 0, base[p] + 16));
          put_push(DEC, OL_PUSH_DEQ, p, rank_inside(p, 2), base[p] + 16, base[p] + 16);
        end
        3: begin
          // A borrow that may empty the tail, then splits past it
          put(DEC, make_request(OL_EXTRACT, p, id_at(p, 2 * ENTRIES + rnd(ENTRIES)), 0));
          put_push(DEC, OL_PUSH, p, rank_inside(p, 2), base[p], 0);
          put_push(DEC, OL_PUSH, p, layout_rank(p, count) + 8, base[p], 0);
          put(DEC, make_request(OL_EXTRACT, p, id_at(p, 3 * ENTRIES - 1), 0));
        end
        4: begin
          // EXTRACT of the tail that a split moved, one to three slots later
          put_push(DEC, OL_PUSH, p, rank_inside(p, 1), base[p], 0);
          for (int i = 0; i < (round / 6) % 3; i++) begin
            put(DEC, make_request(OL_EXTRACT, p, id_at(p, i), 0));
          end
          put(DEC, make_request(OL_EXTRACT, p, id_at(p, 2 * ENTRIES - 1), 0));
        end
        default: begin
          // EXTRACT of the entry that a borrow moved, one to three slots later
          put(DEC, make_request(OL_EXTRACT, p, id_at(p, 2 * ENTRIES + rnd(ENTRIES)), 0));
          for (int i = 0; i < (round / 6) % 3; i++) begin
            put(DEC, make_request(OL_EXTRACT, p, id_at(p, i), 0));
          end
          put(DEC, make_request(OL_EXTRACT, p, id_at(p, 3 * ENTRIES), 0));
        end
      endcase

      // Entries moved by the split are found where the location table says
      put(DEC, make_request(OL_EXTRACT, p, id_at(p, 2 * ENTRIES - 1), 0));
      put(DEC, make_request(OL_EXTRACT, p, id_at(p, 3 * ENTRIES - 1), 0));
      put(DEC, make_request(OL_DEQ_HEAD, p, 0, 0));
      put(DEC, make_request(OL_DEQ, p, 0, base[p] + 16));
      wait_quiet();
      empty_parent(p);
    end
  endtask

  // --------------------------------------------------------------------------
  // Decisions one slot behind an edit of their sublists
  // --------------------------------------------------------------------------
  // Three or four sublists with late keys and a few early ones. A decision
  // edits a sublist and the next one, in the following cycle, has its
  // candidate in that sublist, or after it, or takes the smallest key while
  // the sublists around it are dirty.
  task automatic test_behind(input int rounds);
    int p;
    int count;
    int late;
    int early;
    int keys[$];
    back_to_back();
    for (int round = 0; round < rounds; round++) begin
      p = round % int'(PARENTS);
      count = 3 * ENTRIES + int'(rnd(ENTRIES));
      late = base[p] + 1000;
      early = base[p] + 10;
      keys.delete();
      for (int i = 0; i < count; i++) keys.push_back(late + int'(rnd(100)));
      keys[2*ENTRIES+1] = early;
      keys[2*ENTRIES+2] = early + 1;
      fill_ascending(DEC, p, count, keys);
      wait_quiet();

      case (round % 5)
        0: begin
          // Both take from the first sublist
          put(DEC, make_request(OL_DEQ, p, 0, late + 200));
          put(DEC, make_request(OL_DEQ, p, 0, late + 200));
          put(DEC, make_request(OL_DEQ_HEAD, p, 0, 0));
          put(DEC, make_request(OL_DEQ, p, 0, late + 200));
        end
        1: begin
          // A late push and removal in front, then a decision whose first
          // eligible sublist lies behind the edited ones
          put_push(DEC, OL_PUSH_DEQ, p, rank_inside(p, 0), late + 150, late + 200);
          put(DEC, make_request(OL_DEQ, p, 0, early + 5));
          put_push(DEC, OL_PUSH_DEQ, p, rank_inside(p, 1), late + 150, late + 200);
          put(DEC, make_request(OL_DEQ, p, 0, early + 5));
        end
        2: begin
          // The push is early, so the decision behind it must take it
          put_push(DEC, OL_PUSH_DEQ, p, rank_inside(p, 1), early - 5, late + 200);
          put(DEC, make_request(OL_DEQ, p, 0, early + 5));
          put_push(DEC, OL_PUSH, p, rank_inside(p, 0), early - 6, 0);
          put(DEC, make_request(OL_DEQ, p, 0, early - 2));
        end
        3: begin
          // Clamped decisions back to back, the second after a removal from
          // the sublist holding the smallest key
          put(DEC, make_request(OL_DEQ, p, 0, base[p]));
          put(DEC, make_request(OL_DEQ, p, 0, base[p]));
          put_push(DEC, OL_PUSH_DEQ, p, rank_inside(p, 2), early + 2, base[p]);
          put(DEC, make_request(OL_DEQ, p, 0, base[p]));
        end
        default: begin
          // A clamped decision behind a push under the smallest key, and
          // one behind an extract next to the sublist of the smallest key
          put_push(DEC, OL_PUSH, p, rank_inside(p, 0), base[p] + 2, 0);
          put(DEC, make_request(OL_DEQ, p, 0, base[p]));
          put(DEC, make_request(OL_EXTRACT, p, id_at(p, ENTRIES + rnd(ENTRIES)), 0));
          put(DEC, make_request(OL_DEQ, p, 0, base[p]));
          put(DEC, make_request(OL_DEQ, p, 0, base[p]));
        end
      endcase
      put(DEC, make_request(OL_DEQ, p, 0, late + 200));
      wait_quiet();
      empty_parent(p);
    end
  endtask

  // --------------------------------------------------------------------------
  // Pushed entry after a split
  // --------------------------------------------------------------------------
  // Chain W (full), X (full), Y (tail). Decision A pushes e into X, which
  // moves the tail of X on, and takes an entry elsewhere. Decision B, in the
  // next slot, must take e: the key of e is too late for A and early enough
  // for B, and every other key is late.
  task automatic test_pushed_split(input int rounds);
    int p;
    int tail;
    int count;
    int late;
    int source;
    int keys[$];
    int e;
    int x_tail;
    int first;
    back_to_back();
    for (int round = 0; round < rounds; round++) begin
      p = round % int'(PARENTS);
      tail = (round % 3 == 0) ? ENTRIES : 1 + int'(rnd(ENTRIES - 1));
      count = 2 * ENTRIES + tail;
      late = base[p] + 1000;
      source = round % 3;  // A takes the head of W, the tail of Y, or the head of X
      keys.delete();
      for (int i = 0; i < count; i++) keys.push_back(late);
      case (source)
        0: keys[0] = base[p] + 10;
        1: keys[count-1] = base[p] + 10;
        default: keys[ENTRIES] = base[p] + 10;
      endcase
      fill_ascending(DEC, p, count, keys);
      wait_quiet();
      x_tail = id_at(p, 2 * ENTRIES - 1);

      // A, then B to F back to back
      put(DEC, marked(make_push(OL_PUSH_DEQ, p, rank_inside(p, 1), base[p] + 30, base[p] + 20)));
      e = last_id(DEC);
      first = last_mark;
      case (round % 4)
        0: put(DEC, marked(make_request(OL_DEQ, p, 0, base[p] + 40)));
        1: put(DEC, marked(make_push(OL_PUSH_DEQ, p, rank_inside(p, 1), late, base[p] + 40)));
        2: put(DEC, marked(make_request(OL_DEQ, p, 0, base[p] + 2)));
        default: put(DEC, marked(make_push(OL_PUSH_DEQ, p, rank_inside(p, 1), late, base[p] + 2)));
      endcase
      put(DEC, make_request(OL_DEQ, p, 0, late + 10));
      put(DEC, make_request(OL_EXTRACT, p, x_tail, 0));
      put(DEC, make_request(OL_EXTRACT, p, e, 0));
      put_push(DEC, OL_PUSH_DEQ, p, rank_inside(p, 1), late, late);
      wait_quiet();
      expect_slot($sformatf("pushed entry after a split, round %0d", round), first, last_mark);
      expect_back("decision one slot after the split", p, 4, OLS_OK, e);
      empty_parent(p);
    end
  endtask

  // --------------------------------------------------------------------------
  // PUSH_DEQ with its push and removal in different sublists
  // --------------------------------------------------------------------------
  // Full sublists S0 to S2 and a partly full S3, with late keys except the
  // early entries named below. A PUSH_DEQ takes an early entry from one
  // sublist and pushes e into another, and the decisions in the next slots
  // must see both edits. Some layouts split the sublist of the push into
  // a new sublist or into S3, borrow for the removal, or free its sublist.
  task automatic test_side_push(input int rounds);
    int p;
    int tail;
    int count;
    int late;
    int early;
    int e;
    int moved;
    int keys[$];
    back_to_back();
    for (int round = 0; round < rounds; round++) begin
      p = round % int'(PARENTS);
      tail = (round % 9 == 3 || round % 9 == 8) ? 1 : 1 + int'(rnd(ENTRIES - 1));
      count = 3 * ENTRIES + tail;
      late = base[p] + 1000;
      early = base[p] + 10;
      keys.delete();
      for (int i = 0; i < count; i++) keys.push_back(late + int'(rnd(100)));
      case (round % 9)
        0, 5, 6, 7: keys[0] = early;
        1, 2, 4: keys[2*ENTRIES] = early;
        default: keys[3*ENTRIES] = early;
      endcase
      fill_ascending(DEC, p, count, keys);
      wait_quiet();
      moved = id_at(p, ((round % 9 == 7) ? 3 : 2) * ENTRIES - 1);

      case (round % 9)
        0: begin
          // Removal from S0 and push into S3, then a decision that must
          // take e and a push behind it into S3
          put_push(DEC, OL_PUSH_DEQ, p, rank_inside(p, 3), early + 20, early + 5);
          e = last_id(DEC);
          put(DEC, make_request(OL_DEQ, p, 0, early + 30));
          put_push(DEC, OL_PUSH, p, rank_inside(p, 3), late, 0);
        end
        1: begin
          // Removal from S2, push into S3 next to it, which borrows
          put_push(DEC, OL_PUSH_DEQ, p, rank_inside(p, 3), early + 20, early + 5);
          e = last_id(DEC);
          put(DEC, make_request(OL_DEQ, p, 0, early + 30));
        end
        2: begin
          // The pushed entry precedes the winner and is eligible itself
          put_push(DEC, OL_PUSH_DEQ, p, rank_inside(p, 1), early - 5, early + 5);
          e = last_id(DEC);
          put(DEC, make_request(OL_DEQ, p, 0, early + 5));
        end
        3: begin
          // S1 made partly full first, then the removal empties S3
          put(DEC, make_request(OL_EXTRACT, p, id_at(p, ENTRIES + 1), 0));
          wait_quiet();
          put_push(DEC, OL_PUSH_DEQ, p, rank_inside(p, 1), early + 20, early + 5);
          e = last_id(DEC);
          put(DEC, make_request(OL_DEQ, p, 0, early + 30));
          put_push(DEC, OL_PUSH, p, rank_inside(p, 1), late, 0);
        end
        4: begin
          // Push into full S1 with a split, removal from S2 with a borrow
          put_push(DEC, OL_PUSH_DEQ, p, rank_inside(p, 1), early + 20, early + 5);
          e = last_id(DEC);
          put(DEC, make_request(OL_DEQ, p, 0, early + 30));
          put(DEC, make_request(OL_EXTRACT, p, moved, 0));
        end
        6: begin
          // Removal from S0 and push into full S1, whose tail goes into a
          // new sublist
          put_push(DEC, OL_PUSH_DEQ, p, rank_inside(p, 1), early + 20, early + 5);
          e = last_id(DEC);
          put(DEC, make_request(OL_DEQ, p, 0, early + 30));
          put(DEC, make_request(OL_EXTRACT, p, moved, 0));
        end
        7: begin
          // Removal from S0 and push into full S2, whose tail goes into S3
          put_push(DEC, OL_PUSH_DEQ, p, rank_inside(p, 2), early + 20, early + 5);
          e = last_id(DEC);
          put(DEC, make_request(OL_DEQ, p, 0, early + 30));
          put(DEC, make_request(OL_EXTRACT, p, moved, 0));
        end
        8: begin
          // Removal empties S3 while the push into full S1 makes a new
          // sublist
          put_push(DEC, OL_PUSH_DEQ, p, rank_inside(p, 1), early + 20, early + 5);
          e = last_id(DEC);
          put(DEC, make_request(OL_DEQ, p, 0, early + 30));
          put(DEC, make_request(OL_EXTRACT, p, moved, 0));
        end
        default: begin
          // Two PUSH_DEQs back to back on the same pair of sublists
          put_push(DEC, OL_PUSH_DEQ, p, rank_inside(p, 3), early + 20, early + 5);
          e = last_id(DEC);
          put_push(DEC, OL_PUSH_DEQ, p, rank_inside(p, 3), late, early + 30);
        end
      endcase

      // The pushed entry is found where the location table says
      put(DEC, make_request(OL_EXTRACT, p, e, 0));
      put(DEC, make_request(OL_DEQ_HEAD, p, 0, 0));
      put(DEC, make_request(OL_DEQ, p, 0, late + 200));
      wait_quiet();
      empty_parent(p);
    end
  endtask

  // --------------------------------------------------------------------------
  // Freed sublist pushed into
  // --------------------------------------------------------------------------
  // Parent P holds V (full), X (full), Y (one entry) and parent Q two full
  // sublists. P empties Y, Q splits and takes a sublist from the pool, then
  // P pushes past X, where the stale chain still shows Y.
  task automatic test_freed(input int rounds);
    int p;
    int q;
    int y;
    back_to_back();
    for (int round = 0; round < rounds; round++) begin
      p = (2 * round) % int'(PARENTS);
      q = (p + 1) % int'(PARENTS);
      fill_ascending(DEC, p, 2 * ENTRIES + 1, '{});
      fill_ascending(MNT, q, 2 * ENTRIES, '{});
      wait_quiet();
      y = id_at(p, 2 * ENTRIES);

      if (round % 2 == 0) begin
        // X borrows y, which empties Y
        put(DEC, make_request(OL_EXTRACT, p, id_at(p, ENTRIES + rnd(ENTRIES)), 0));
      end else begin
        put(DEC, make_request(OL_EXTRACT, p, y, 0));
      end
      put_push(DEC, OL_PUSH, q, rank_inside(q, 0), base[q], 0);
      put_push(DEC, OL_PUSH, p, layout_rank(p, 2 * ENTRIES + 1) + 8 * (round % 3), base[p], 0);
      put_push(DEC, OL_PUSH, q, rank_inside(q, 1), base[q], 0);
      put_push(DEC, OL_PUSH, p, layout_rank(p, 2 * ENTRIES + 4), base[p], 0);
      put_push(DEC, OL_PUSH, q, layout_rank(q, 2 * ENTRIES + 4), base[q], 0);
      put(DEC, make_request(OL_EXTRACT, p, y, 0));
      put(DEC, make_request(OL_DEQ_HEAD, q, 0, 0));
      wait_quiet();
      empty_parent(q);
      empty_parent(p);
    end
  endtask

  // --------------------------------------------------------------------------
  // Clamp at round boundaries and with dirty sublists
  // --------------------------------------------------------------------------
  // Equal weights and frame lengths with the decision key lagging by four
  // decisions: at each round boundary the key falls before every start tag
  // and is clamped.
  task automatic test_clamp_round(input int count);
    int sizes[$];
    back_to_back();
    sizes = '{8, ENTRIES + ENTRIES / 4, 3 * ENTRIES};
    foreach (sizes[i]) begin
      stream_reset(STREAM_WFQ, 1, 4);
      frame_length = 8;
      stream_flows(1, sizes[i], '{4});
      run_stream(count);
      stream_summary($sformatf("clamp round, %0d equal flows", sizes[i]));
      if (stream_clamps == 0) fail("no decision was clamped");
      stream_end();
    end
  endtask

  task automatic test_clamp_dirty(input int count);
    int fill;
    back_to_back();
    fill = 3 * ENTRIES + ENTRIES / 2;
    if (fill > int'(MAX_KIDS) - 6) fill = MAX_KIDS - 6;
    stream_reset(STREAM_CLAMP, 1, 0);
    stream_fill = fill;
    run_stream(count);
    stream_summary("clamp with dirty sublists");
    if (stream_clamps * 3 < stream_decisions) fail("fewer than a third of the decisions clamped");
    if (stream_took_pushed == 0) fail("no decision took the entry pushed just before");
    stream_end();

    if (fill > int'(POOL_CAP) / 4 - 2) fill = POOL_CAP / 4 - 2;
    stream_reset(STREAM_CLAMP, 4, 0);
    stream_fill = fill;
    run_stream(count);
    stream_summary("clamp with dirty sublists, four parents");
    stream_end();
  endtask

  // --------------------------------------------------------------------------
  // Bound entry
  // --------------------------------------------------------------------------
  // The bound takes an id of its own from the pool, which returns when the
  // request is accepted, because a bound is never listed.
  int bound_id;

  function request_t bound(input request_t r, input int rank, input int key);
    bound_id = id_take();
    if (bound_id < 0) $fatal(1, "id pool exhausted");
    r.bound_valid = 1'b1;
    r.bound_id    = 16'(bound_id);
    r.bound_rank  = 24'(rank);
    r.bound_key   = 24'(key);
    return r;
  endfunction

  function request_t extract(input request_t r, input int id);
    r.ext_valid = 1'b1;
    r.ext_id    = 16'(id);
    return r;
  endfunction

  // flags lists the expected rsp_bound of the last responses of a parent
  function void expect_bound(input string what, input int parent, input int flags[$]);
    logic [31:0] seen;
    for (int i = 0; i < flags.size(); i++) begin
      seen = observed_back(parent, flags.size() - 1 - i);
      if (int'(seen[16]) != flags[i]) begin
        fail($sformatf("%s: response %0d has rsp_bound %0d, expected %0d", what, i,
                       int'(seen[16]), flags[i]));
      end
    end
  endfunction

  // Response of a parent that lies back responses before its last one
  function void expect_back(input string what, input int parent, input int back,
                            input int status, input int id);
    logic [31:0] seen;
    seen = observed_back(parent, back);
    if (int'(seen[23:20]) != status || (status == OLS_OK && int'(seen[15:0]) != id)) begin
      fail($sformatf("%s: status %0d id %0d, expected status %0d id %0d", what,
                     int'(seen[23:20]), int'(seen[15:0]), status, id));
    end
  endfunction

  // An id that is listed nowhere, held out of the pool until given back
  function int absent_id();
    int id;
    id = id_take();
    if (id < 0) $fatal(1, "id pool exhausted");
    return id;
  endfunction

  // Entries a (rank 100, key 500) and b (rank 200, key 300) over a base k,
  // then decisions whose bound wins, loses on rank, loses a tie, wins or
  // loses the clamp, with and without a pushed entry and on an empty list.
  task automatic test_bound(input int count);
    int k;
    int a;
    int b;
    int e;
    int bound_ids[$];
    back_to_back();
    for (int p = 0; p < 8 && p < int'(PARENTS); p++) begin
      k = base[p] + 4096;
      put_push(DEC, OL_PUSH, p, k + 100, k + 500, 0);
      a = last_id(DEC);
      put_push(DEC, OL_PUSH, p, k + 200, k + 300, 0);
      b = last_id(DEC);
      wait_quiet();

      // Bound before every rank wins, and nothing is removed
      put(DEC, bound(make_request(OL_DEQ, p, 0, k + 1000), k + 50, k + 100));
      wait_quiet();
      expect_ids("bound ranked first", p, OLS_OK, '{bound_id});
      expect_bound("bound ranked first", p, '{1});
      expect_head("bound removes nothing", p, 2, a);

      // Bound ties a listed rank and loses
      put(DEC, bound(make_request(OL_DEQ, p, 0, k + 1000), k + 100, k + 100));
      wait_quiet();
      expect_ids("bound ties a listed rank", p, OLS_OK, '{a});
      expect_bound("bound ties a listed rank", p, '{0});

      // Bound ranked behind a listed entry loses
      put_push(DEC, OL_PUSH, p, k + 100, k + 500, 0);
      a = last_id(DEC);
      put(DEC, bound(make_request(OL_DEQ, p, 0, k + 1000), k + 150, k + 100));
      wait_quiet();
      expect_ids("bound ranked second", p, OLS_OK, '{a, a});
      expect_bound("bound ranked second", p, '{0, 0});

      // Clamp: b's key sets it and the bound is not eligible under it
      put_push(DEC, OL_PUSH, p, k + 100, k + 500, 0);
      a = last_id(DEC);
      put(DEC, bound(make_request(OL_DEQ, p, 0, k - 1000), k + 50, k + 400));
      wait_quiet();
      expect_ids("clamp over list and bound, list wins", p, OLS_OK, '{a, b});
      expect_bound("clamp over list and bound, list wins", p, '{0, 0});

      // Clamp: the bound holds the smallest key and wins
      put(DEC, bound(make_request(OL_DEQ, p, 0, k - 1000), k + 300, k + 200));
      wait_quiet();
      expect_ids("bound holds the clamp key", p, OLS_OK, '{bound_id});
      expect_bound("bound holds the clamp key", p, '{1});
      expect_head("bound removes nothing", p, 1, a);

      // Bound ties the pushed entry and loses
      put(DEC, bound(make_push(OL_PUSH_DEQ, p, k + 150, k, k + 100), k + 150, k));
      e = last_id(DEC);
      wait_quiet();
      expect_ids("bound ties the pushed entry", p, OLS_OK, '{e});
      expect_bound("bound ties the pushed entry", p, '{0});
      expect_head("list unchanged", p, 1, a);

      // Bound ranked before the pushed entry wins, which stays pushed
      put(DEC, bound(make_push(OL_PUSH_DEQ, p, k + 150, k, k + 100), k + 140, k));
      e = last_id(DEC);
      wait_quiet();
      expect_ids("bound before the pushed entry", p, OLS_OK, '{bound_id});
      expect_bound("bound before the pushed entry", p, '{1});
      expect_head("pushed entry stays", p, 2, a);

      // Pushed entry and bound not eligible, the clamp goes to e's key
      put(DEC, bound(make_push(OL_PUSH_DEQ, p, k + 10, k + 5000, k - 1000), k + 20, k + 50));
      wait_quiet();
      expect_ids("pushed entry and bound not eligible", p, OLS_OK, '{e});
      expect_bound("pushed entry and bound not eligible", p, '{0});

      // Pushed entry ranked before the bound, both eligible
      put(DEC, bound(make_push(OL_PUSH_DEQ, p, k + 30, k + 40, k + 100), k + 31, k + 40));
      e = last_id(DEC);
      wait_quiet();
      expect_ids("pushed entry before the bound", p, OLS_OK, '{e});
      expect_bound("pushed entry before the bound", p, '{0});

      // Empty list: the bound is returned, with and without a clamp
      empty_parent(p);
      put(DEC, bound(make_request(OL_DEQ, p, 0, k), k + 50, k + 300));
      bound_ids.delete();
      bound_ids.push_back(bound_id);
      put(DEC, bound(make_request(OL_DEQ, p, 0, k + 1000), k + 50, k + 300));
      bound_ids.push_back(bound_id);
      wait_quiet();
      expect_ids("empty list with a bound", p, OLS_OK, bound_ids);
      expect_bound("empty list with a bound", p, '{1, 1});
      put(DEC, make_request(OL_DEQ, p, 0, k));
      wait_quiet();
      expect_ids("empty list without a bound", p, OLS_EMPTY, '{0});
      expect_bound("empty list without a bound", p, '{0});

      // Empty list and a pushed entry: ties go to the pushed entry
      put(DEC, bound(make_push(OL_PUSH_DEQ, p, k + 100, k, k), k + 100, k));
      e = last_id(DEC);
      wait_quiet();
      expect_ids("bound ties the pushed entry on an empty list", p, OLS_OK, '{e});
      expect_head("list stays empty", p, 0, 0);
      put(DEC, bound(make_push(OL_PUSH_DEQ, p, k + 100, k + 500, k), k + 90, k + 400));
      e = last_id(DEC);
      wait_quiet();
      expect_ids("bound holds the clamp key on an empty list", p, OLS_OK, '{bound_id});
      expect_head("pushed entry stays", p, 1, e);

      // The option empties the list, so the bound is returned
      put(DEC, extract(bound(make_request(OL_DEQ, p, 0, k), k + 200, k + 600), e));
      wait_quiet();
      expect_ids("bound after the list is extracted", p, OLS_OK, '{bound_id});
      expect_head("list emptied by the option", p, 0, 0);
      put(DEC, extract(make_request(OL_DEQ, p, 0, k), e));
      wait_quiet();
      expect_ids("option on an empty list", p, OLS_EMPTY, '{0});
    end

    // Random traffic and streams with the options drawn in
    opt_percent = 50;
    clamp_percent = 40;
    active_parents = 2;
    fill_target = 3 * ENTRIES;
    run_random(count);
    wait_quiet();
    for (int p = 0; p < 2; p++) empty_parent(p);

    stream_reset(STREAM_CLAMP, 1, 0);
    stream_fill = (3 * ENTRIES > MAX_KIDS - 6) ? MAX_KIDS - 6 : 3 * ENTRIES;
    stream_bound_percent = 50;
    stream_ext_percent = 10;
    run_stream(count / 2);
    stream_summary("clamp with dirty sublists, bound and extract options");
    stream_end();

    stream_reset(STREAM_WFQ, 1, 4);
    stream_bound_percent = 100;
    stream_ext_percent = 10;
    stream_current_key = 1'b1;
    stream_flows(1, 3 * ENTRIES + ENTRIES / 2, '{1, 2, 8, 32, 64});
    run_stream(count / 4);
    stream_summary("mixed-weight WF2Q+ with the last winner as bound");
    stream_end();

    // One flow holds most of the weight, so its bound often wins
    stream_reset(STREAM_WFQ, 1, 2);
    stream_bound_percent = 100;
    stream_current_key = 1'b1;
    stream_flows(1, 8, '{64, 1, 1, 1, 1, 1, 1, 1});
    run_stream(count / 4);
    stream_summary("weight-dominant WF2Q+ with the last winner as bound");
    if (stream_bound_wins == 0) fail("no bound won in the weight-dominant stream");
    stream_end();
  endtask

  // --------------------------------------------------------------------------
  // Bound against a listed winner and a pushed entry
  // --------------------------------------------------------------------------
  // Full sublists S0 to S2 and a partly full S3, all late but the winner w.
  // Each round is one PUSH_DEQ with a bound, under a key that only early
  // entries meet, followed in the next slots by plain decisions. The bound
  // wins, loses on rank or loses a tie against w, with the pushed entry e in
  // another sublist (a split where that one is full) or beside w.
  task automatic test_bound_listed(input int rounds);
    int p;
    int tail;
    int count;
    int late;
    int early;
    int w_at;
    int w;
    int w_rank;
    int e;
    int b;
    int other;
    int keys[$];
    back_to_back();
    for (int round = 0; round < rounds; round++) begin
      p = round % int'(PARENTS);
      tail = 1 + int'(rnd(ENTRIES - 1));
      count = 3 * ENTRIES + tail;
      late = base[p] + 1000;
      early = base[p] + 10;
      w_at = ((round / 6) % 4) * ENTRIES;
      w_at += (w_at == 3 * ENTRIES) ? int'(rnd(tail)) : int'(rnd(ENTRIES));
      keys.delete();
      for (int i = 0; i < count; i++) keys.push_back(late + int'(rnd(100)));
      keys[w_at] = early;
      fill_ascending(DEC, p, count, keys);
      wait_quiet();
      w = id_at(p, w_at);
      w_rank = rank_at(p, w_at);
      other = (w_at / ENTRIES + 1 + int'(rnd(2))) % 3;

      case (round % 6)
        0: begin
          // Bound ranked before w wins, e goes into another sublist
          put(DEC, bound(make_push(OL_PUSH_DEQ, p, rank_inside(p, other), late, early + 5),
                         w_rank - 1, early));
          e = last_id(DEC);
          b = bound_id;
          put(DEC, make_request(OL_DEQ, p, 0, early + 5));
          wait_quiet();
          expect_ids("bound before a listed winner", p, OLS_OK, '{b, w});
          expect_bound("bound before a listed winner", p, '{1, 0});
        end
        1: begin
          // Bound ties w and loses
          put(DEC, bound(make_push(OL_PUSH_DEQ, p, rank_inside(p, other), late, early + 5),
                         w_rank, early));
          e = last_id(DEC);
          wait_quiet();
          expect_ids("bound ties a listed winner", p, OLS_OK, '{w});
          expect_bound("bound ties a listed winner", p, '{0});
        end
        2: begin
          // Bound ranked after w loses
          put(DEC, bound(make_push(OL_PUSH_DEQ, p, rank_inside(p, other), late, early + 5),
                         w_rank + 1, early));
          e = last_id(DEC);
          wait_quiet();
          expect_ids("bound after a listed winner", p, OLS_OK, '{w});
          expect_bound("bound after a listed winner", p, '{0});
        end
        3: begin
          // w, e and the bound share one rank: w wins, e is taken next
          put(DEC, bound(make_push(OL_PUSH_DEQ, p, w_rank, early, early + 5), w_rank, early));
          e = last_id(DEC);
          put(DEC, make_request(OL_DEQ, p, 0, early + 5));
          wait_quiet();
          expect_ids("three-way rank tie", p, OLS_OK, '{w, e});
          expect_bound("three-way rank tie", p, '{0, 0});
        end
        4: begin
          // e ranked before the bound wins, so the list is unchanged
          put(DEC, bound(make_push(OL_PUSH_DEQ, p, w_rank - 2, early, early + 5), w_rank - 1,
                         early));
          e = last_id(DEC);
          put(DEC, make_request(OL_DEQ, p, 0, early + 5));
          wait_quiet();
          expect_ids("pushed entry before the bound and w", p, OLS_OK, '{e, w});
          expect_bound("pushed entry before the bound and w", p, '{0, 0});
        end
        default: begin
          // The bound wins over e and w, and e stays listed for the next slot
          put(DEC, bound(make_push(OL_PUSH_DEQ, p, w_rank - 1, early, early + 5), w_rank - 2,
                         early));
          e = last_id(DEC);
          b = bound_id;
          put(DEC, make_request(OL_DEQ, p, 0, early + 5));
          put(DEC, make_request(OL_DEQ, p, 0, early + 5));
          wait_quiet();
          expect_ids("bound before the pushed entry and w", p, OLS_OK, '{b, e, w});
          expect_bound("bound before the pushed entry and w", p, '{1, 0, 0});
        end
      endcase

      // Every entry, e and the moved tails included, is still found
      put(DEC, make_request(OL_EXTRACT, p, e, 0));
      put(DEC, make_request(OL_DEQ_HEAD, p, 0, 0));
      put(DEC, make_request(OL_DEQ, p, 0, late + 200));
      wait_quiet();
      empty_parent(p);
    end
  endtask

  // --------------------------------------------------------------------------
  // PUSH_DEQ with the EXTRACT option
  // --------------------------------------------------------------------------
  // Full sublists S0 to S2 and a partly full S3, with late keys except the
  // winner's. One PUSH_DEQ extracts x, pushes e and takes the early entry w.
  // The three fall in one, two or three sublists, and some layouts split the
  // push target, borrow for the removal, or free a sublist. Decisions in
  // the next slots must see every edit.
  task automatic test_extract_option(input int rounds);
    int p;
    int tail;
    int count;
    int late;
    int early;
    int e;
    int w;
    int x;
    int push_block;
    int ext_at;
    int win_at;
    int moved[$];
    int keys[$];
    int after;
    int first;
    back_to_back();
    if (!LOC_EN) $fatal(1, "the EXTRACT option needs the location table");
    for (int round = 0; round < rounds; round++) begin
      p = round % int'(PARENTS);
      case (round % 10)
        1: tail = 4 + int'(rnd(ENTRIES - 4));
        6: tail = 1;
        default: tail = 1 + int'(rnd(ENTRIES - 1));
      endcase
      if (tail > ENTRIES - 1) tail = ENTRIES - 1;
      count = 3 * ENTRIES + tail;
      late  = base[p] + 1000;
      early = base[p] + 10;

      // Push block, extract position and winner position
      case (round % 10)
        0: begin  // one sublist: S1
          push_block = 1;
          ext_at = ENTRIES + 1;
          win_at = ENTRIES + 2;
        end
        1: begin  // one sublist: the tail S3
          push_block = 3;
          ext_at = 3 * ENTRIES + tail - 1;
          win_at = 3 * ENTRIES;
        end
        2: begin  // two: push and extract in S1, winner in S0
          push_block = 1;
          ext_at = ENTRIES + int'(rnd(ENTRIES));
          win_at = int'(rnd(ENTRIES));
        end
        3: begin  // two: split of S1 into S2, whose removal then borrows from S3
          push_block = 1;
          ext_at = 2 * ENTRIES + int'(rnd(ENTRIES / 2));
          win_at = 2 * ENTRIES + ENTRIES / 2 + int'(rnd(ENTRIES / 2));
        end
        4: begin  // three: split of S0 into a new sublist, S2 borrows, winner in S3
          push_block = 0;
          ext_at = 2 * ENTRIES + int'(rnd(ENTRIES));
          win_at = 3 * ENTRIES + int'(rnd(tail));
        end
        5: begin  // three: push into S3, extract from S0, winner in S1
          push_block = 3;
          ext_at = int'(rnd(ENTRIES));
          win_at = ENTRIES + int'(rnd(ENTRIES));
        end
        6: begin  // three: split of S1 into a new sublist, S3 freed, winner in S0
          push_block = 1;
          ext_at = 3 * ENTRIES;
          win_at = int'(rnd(ENTRIES));
        end
        7: begin  // the pushed entry wins, extract from S2
          push_block = 1;
          ext_at = 2 * ENTRIES + int'(rnd(ENTRIES));
          win_at = -1;
        end
        8: begin  // extracted id not listed, split of S1, winner in S2
          push_block = 1;
          ext_at = -1;
          win_at = 2 * ENTRIES + int'(rnd(ENTRIES));
        end
        default: begin  // three: push into S2 before a full S3 is reached, S0 borrows
          push_block = 2;
          ext_at = ENTRIES - 1 - int'(rnd(ENTRIES / 2));
          win_at = 3 * ENTRIES + int'(rnd(tail));
        end
      endcase
      if (ext_at == win_at) ext_at = (ext_at == ENTRIES + 1) ? ENTRIES + 3 : ext_at - 1;

      keys.delete();
      for (int i = 0; i < count; i++) keys.push_back(late + int'(rnd(100)));
      if (win_at >= 0) keys[win_at] = early;
      fill_ascending(DEC, p, count, keys);
      wait_quiet();
      w = (win_at >= 0) ? id_at(p, win_at) : -1;
      x = (ext_at >= 0) ? id_at(p, ext_at) : absent_id();
      moved.delete();
      moved.push_back(id_at(p, ENTRIES - 1));
      moved.push_back(id_at(p, 2 * ENTRIES - 1));
      moved.push_back(id_at(p, 2 * ENTRIES));
      moved.push_back(id_at(p, 3 * ENTRIES - 1));
      moved.push_back(id_at(p, 3 * ENTRIES));

      put(DEC, marked(extract(make_push(OL_PUSH_DEQ, p, rank_inside(p, push_block),
                                        (win_at >= 0) ? early + 20 : early, early + 5), x)));
      e = last_id(DEC);
      first = last_mark;
      case (round % 3)
        0: put(DEC, marked(make_request(OL_DEQ, p, 0, early + 30)));
        1: begin
          put(DEC, marked(extract(make_request(OL_DEQ, p, 0, early + 30),
                                  moved[rnd(moved.size())])));
        end
        default: begin
          put(DEC, marked(make_push(OL_PUSH_DEQ, p, rank_inside(p, push_block), late,
                                    early + 30)));
        end
      endcase
      after = 4;
      foreach (moved[i]) begin
        if (moved[i] != x && moved[i] != w) begin
          put(DEC, make_request(OL_EXTRACT, p, moved[i], 0));
          after++;
        end
      end
      put(DEC, make_request(OL_EXTRACT, p, e, 0));
      put(DEC, make_request(OL_DEQ_HEAD, p, 0, 0));
      put(DEC, make_request(OL_DEQ, p, 0, late + 200));
      wait_quiet();
      expect_slot($sformatf("EXTRACT option, round %0d", round), first, last_mark);
      expect_back("PUSH_DEQ with the EXTRACT option", p, after, OLS_OK, (win_at >= 0) ? w : e);
      if (ext_at < 0) id_give(x);
      empty_parent(p);
    end

    // FULL is judged after the EXTRACT option
    p = 0;
    fill_ascending(DEC, p, MAX_KIDS, '{});
    wait_quiet();
    x = absent_id();
    put(DEC, extract(make_push(OL_PUSH_DEQ, p, rank_inside(p, 1), base[p], base[p] + 1), x));
    wait_quiet();
    id_give(x);
    expect_ids("full parent, absent id", p, OLS_FULL, '{0});
    x = id_at(p, MAX_KIDS / 2);
    w = id_at(p, 0);
    put(DEC, extract(make_push(OL_PUSH_DEQ, p, rank_inside(p, 1), base[p], base[p] + 1), x));
    wait_quiet();
    expect_ids("full parent, listed id", p, OLS_OK, '{w});
    if (olm_count(p) != int'(MAX_KIDS) - 1) fail("full parent: the option did not make room");
    empty_parent(p);
  endtask

  // --------------------------------------------------------------------------
  // Two decisions one slot apart, winners in different sublists
  // --------------------------------------------------------------------------
  // Entries in sublists a and b carry the only early keys (a's earlier), so
  // the first decision must take a's and the next, one slot later, b's,
  // whichever comes first in the chain.
  // Index next to at, other than avoid, inside a list of count entries
  function int neighbour(input int at, input int avoid, input int count);
    for (int step = 1; step < 4; step++) begin
      if (at + step < count && at + step != avoid) return at + step;
      if (at - step >= 0 && at - step != avoid) return at - step;
    end
    return at;
  endfunction

  task automatic test_two_winners(input int rounds);
    int p;
    int tail;
    int count;
    int late;
    int early;
    int a;
    int b;
    int at_a;
    int at_b;
    int keys[$];
    int pairs[$];
    int first;
    back_to_back();
    pairs = '{0, 1, 0, 3, 1, 2, 2, 0, 3, 0, 1, 0, 3, 2, 2, 2};
    for (int round = 0; round < rounds; round++) begin
      p = round % int'(PARENTS);
      tail = 1 + int'(rnd(ENTRIES - 1));
      count = 3 * ENTRIES + tail;
      late = base[p] + 1000;
      early = base[p] + 10;
      at_a = pairs[(2*round)%pairs.size()] * ENTRIES;
      at_b = pairs[(2*round+1)%pairs.size()] * ENTRIES;
      at_a += (at_a == 3 * ENTRIES) ? int'(rnd(tail)) : int'(rnd(ENTRIES));
      at_b += (at_b == 3 * ENTRIES) ? int'(rnd(tail)) : int'(rnd(ENTRIES));
      if (at_b == at_a) at_b = (at_a == 0) ? 1 : at_a - 1;
      keys.delete();
      for (int i = 0; i < count; i++) keys.push_back(late + int'(rnd(100)));
      keys[at_a] = early;
      keys[at_b] = early + 10;
      fill_ascending(DEC, p, count, keys);
      wait_quiet();
      a = id_at(p, at_a);
      b = id_at(p, at_b);

      case ((round / 2) % 5)
        0: begin
          put(DEC, marked(make_request(OL_DEQ, p, 0, early + 5)));
          first = last_mark;
          put(DEC, marked(make_request(OL_DEQ, p, 0, early + 15)));
        end
        1: begin
          // Both clamped
          put(DEC, marked(make_request(OL_DEQ, p, 0, early - 20)));
          first = last_mark;
          put(DEC, marked(make_request(OL_DEQ, p, 0, early - 20)));
        end
        2: begin
          // PUSH_DEQs pushing late entries into a third sublist
          put(DEC, marked(make_push(OL_PUSH_DEQ, p, rank_inside(p, rnd(3)), late, early + 5)));
          first = last_mark;
          put(DEC, marked(make_push(OL_PUSH_DEQ, p, rank_inside(p, rnd(3)), late, early + 15)));
        end
        3: begin
          // Bounds that lose, the second one on the tie rule
          put(DEC, marked(bound(make_request(OL_DEQ, p, 0, early + 5), rank_at(p, at_a) + 1,
                                early)));
          first = last_mark;
          put(DEC, marked(bound(make_request(OL_DEQ, p, 0, early + 15), rank_at(p, at_b),
                                early + 10)));
        end
        default: begin
          // EXTRACT options on the neighbours of the winners
          put(DEC, marked(extract(make_request(OL_DEQ, p, 0, early + 5),
                                  id_at(p, neighbour(at_a, at_b, count)))));
          first = last_mark;
          put(DEC, marked(extract(make_request(OL_DEQ, p, 0, early + 15),
                                  id_at(p, neighbour(at_b, at_a, count)))));
        end
      endcase
      wait_quiet();
      expect_slot($sformatf("two winners, round %0d", round), first, last_mark);
      expect_ids("two decisions one slot apart", p, OLS_OK, '{a, b});
      put(DEC, make_request(OL_DEQ, p, 0, late + 200));
      put(DEC, make_request(OL_DEQ_HEAD, p, 0, 0));
      wait_quiet();
      empty_parent(p);
    end
  endtask

  // --------------------------------------------------------------------------
  // Pushed entry after a split, with options
  // --------------------------------------------------------------------------
  // As test_pushed_split: W (full), X (full), Y (tail), and decision A pushes
  // e into X, which splits, while taking the early entry elsewhere. A also
  // extracts an entry of W or Y, or an id that is not listed, and decision
  // B, one slot later, must take e over its bound.
  task automatic test_pushed_split_options(input int rounds);
    int p;
    int tail;
    int count;
    int late;
    int source;
    int keys[$];
    int e;
    int s;
    int x_tail;
    int e_rank;
    int other;
    back_to_back();
    for (int round = 0; round < rounds; round++) begin
      p = round % int'(PARENTS);
      tail = (round % 3 == 0) ? ENTRIES : 1 + int'(rnd(ENTRIES - 1));
      count = 2 * ENTRIES + tail;
      late = base[p] + 1000;
      source = round % 3;
      keys.delete();
      for (int i = 0; i < count; i++) keys.push_back(late);
      case (source)
        0: s = 0;
        1: s = count - 1;
        default: s = ENTRIES;
      endcase
      keys[s] = base[p] + 10;
      fill_ascending(DEC, p, count, keys);
      wait_quiet();
      s = id_at(p, s);
      x_tail = id_at(p, 2 * ENTRIES - 1);
      other = id_at(p, (round % 2 == 0) ? 1 : 2 * ENTRIES + tail / 2);
      if (other == s || other == x_tail) other = id_at(p, 2);
      e_rank = rank_inside(p, 1);

      // A extracts a listed entry while it pushes into the full X, so X
      // only splits when the option misses
      if (round % 4 >= 2) other = absent_id();
      put(DEC, extract(make_push(OL_PUSH_DEQ, p, e_rank, base[p] + 30, base[p] + 20), other));
      e = last_id(DEC);
      case (round % 4)
        0: put(DEC, bound(make_request(OL_DEQ, p, 0, base[p] + 40), e_rank, base[p] + 30));
        1: put(DEC, bound(make_request(OL_DEQ, p, 0, base[p] + 40), e_rank + 1, base[p] + 20));
        2: put(DEC, bound(make_push(OL_PUSH_DEQ, p, rank_inside(p, 1), late, base[p] + 40),
                          e_rank - 1, late));
        default:
        put(DEC, extract(bound(make_push(OL_PUSH_DEQ, p, rank_inside(p, 1), late, base[p] + 2),
                               e_rank, base[p] + 30), x_tail));
      endcase
      wait_quiet();
      expect_ids("pushed entry taken one slot after its split", p, OLS_OK, '{s, e});
      expect_bound("pushed entry taken one slot after its split", p, '{0, 0});
      if (round % 4 >= 2) id_give(other);
      put(DEC, make_request(OL_DEQ, p, 0, late + 10));
      put(DEC, make_request(OL_EXTRACT, p, x_tail, 0));
      wait_quiet();
      empty_parent(p);
    end
  endtask

  // --------------------------------------------------------------------------
  // Random streams at small sizes
  // --------------------------------------------------------------------------
  task automatic test_small(input int count);
    back_to_back();
    cross_percent = 30;
    clamp_percent = 30;
    fill_target = MAX_KIDS - 2;
    run_random(count);
    if (opt_percent == 0) return;

    // A refill-like stream on one parent with both options
    wait_quiet();
    for (int p = 0; p < active_parents; p++) empty_parent(p);
    stream_reset(STREAM_WFQ, 1, 3);
    stream_bound_percent = opt_percent;
    stream_ext_percent = opt_percent / 3;
    stream_flows(1, ((MAX_KIDS < POOL_CAP) ? MAX_KIDS : POOL_CAP) - 1, '{1, 4, 16, 64});
    run_stream(count / 4);
    stream_summary("small WF2Q+ stream with bound and extract options");
    stream_end();
  endtask

  // --------------------------------------------------------------------------
  // DEQ entry field
  // --------------------------------------------------------------------------
  // Random traffic on the lower half of the parents, each request repeated
  // at once on a twin in the upper half. The engine must ignore the entry
  // field of DEQ and DEQ_HEAD, so a twin that carries a random one there
  // gets the same responses as its original with a zero one.
  task automatic test_deq_entry(input int count);
    int leftover;
    back_to_back();
    cross_percent = 30;
    clamp_percent = 30;
    if (active_parents > int'(PARENTS) / 2) active_parents = PARENTS / 2;
    fill_target = int'(POOL_CAP) / active_parents / 2;
    if (fill_target > int'(MAX_KIDS) - 2) fill_target = MAX_KIDS - 2;
    if (fill_target > 200) fill_target = 200;
    wait_quiet();
    twin_offset = PARENTS / 2;
    id_limit = ID_SPACE / 2;
    ids_reset();
    run_random(count);

    leftover = 0;
    for (int p = 0; p < int'(PARENTS); p++) leftover += twin_results[p].size();
    twin_offset = 0;
    if (leftover != 0) fail($sformatf("%0d responses have no twin response", leftover));
    if (twin_filled == 0) fail("no twin DEQ or DEQ_HEAD carried an entry");
    $display("  %0d response pairs compared, %0d twin DEQ and DEQ_HEAD requests with an entry",
             twin_compared, twin_filled);
  endtask

  // --------------------------------------------------------------------------
  // Fix-up of a borrow whose neighbour was not read
  // --------------------------------------------------------------------------
  // Layout A: S0 partly full, S1 full, S2 full holding the winner w, S3
  // partly full. Layout B: S0 partly full, S1 full, S2 partly full, S3 full
  // holding w, and at the shipped size a partly full S4. Request a edits S0
  // alone, so that S0 is the first lane of decision b one slot later, and
  // only S1 is read beside it. Request b removes w, and its full sublist
  // then needs an entry from a partly full neighbour that was not read.
  // Request c follows in the next slot.
  task automatic test_fixup(input int rounds);
    int p;
    int layout;
    int keep;
    int keep_mid;
    int tail;
    int count;
    int late;
    int early;
    int w_at;
    int e1_at;
    int w;
    int w2;
    int nb;
    int after;
    int removed[$];
    int keys[$];
    int mark_a;
    int mark_b;
    back_to_back();
    if (!LOC_EN) $fatal(1, "the fix-up test extracts by id");
    keep = (ENTRIES >= 16) ? ENTRIES / 2 : 2;
    for (int round = 0; round < rounds; round++) begin
      p = round % int'(PARENTS);
      layout = round % 2;
      late = base[p] + 1000;
      early = base[p] + 10;
      keep_mid = (ENTRIES >= 16) ? 1 + int'(rnd(ENTRIES - 2)) : 1 + (round / 2) % 2;
      tail = (layout == 0 || ENTRIES >= 16) ? 1 + int'(rnd(ENTRIES - 2)) : 0;
      if (layout == 1 && round % 4 == 1) tail = 0;

      // Ascending fill, then S0 and in layout B S2 shrink between full
      // neighbours, then the tail goes past the last full sublist
      count = (3 + layout) * ENTRIES;
      w_at = (2 + layout) * ENTRIES + int'(rnd(ENTRIES - 1));
      keys.delete();
      for (int i = 0; i < count; i++) keys.push_back(late + int'(rnd(100)));
      keys[w_at] = early + 10;
      keys[w_at+1] = early + 20;
      if ((round / 2) % 3 == 2) begin
        e1_at = rnd(keep);
        keys[e1_at] = early;
      end
      fill_ascending(DEC, p, count, keys);
      wait_quiet();
      w  = id_at(p, w_at);
      w2 = id_at(p, w_at + 1);
      nb = (layout == 1) ? id_at(p, 2 * ENTRIES + keep_mid - 1) : -1;
      removed.delete();
      for (int i = keep; i < int'(ENTRIES); i++) removed.push_back(id_at(p, i));
      if (layout == 1) begin
        for (int i = 2 * ENTRIES + keep_mid; i < 3 * ENTRIES; i++) removed.push_back(id_at(p, i));
      end
      foreach (removed[i]) put(DEC, make_request(OL_EXTRACT, p, removed[i], 0));
      for (int i = 0; i < tail; i++) begin
        put_push(DEC, OL_PUSH, p, layout_rank(p, count + i), late + int'(rnd(100)), 0);
        if (i == 0 && layout == 0) nb = last_id(DEC);
      end
      wait_quiet();

      // a: edit S0 alone
      case ((round / 2) % 3)
        0: put(DEC, marked(make_push(OL_PUSH, p, layout_rank(p, 0) + 8, late, 0)));
        1: put(DEC, marked(make_request(OL_EXTRACT, p, id_at(p, 1), 0)));
        default: put(DEC, marked(make_request(OL_DEQ, p, 0, early + 5)));
      endcase
      mark_a = last_mark;

      // b: remove w, as a decision's winner, by EXTRACT, or by the EXTRACT
      // option of a decision that takes the first entry of S0
      case ((round / 6) % 5)
        0: put(DEC, marked(make_request(OL_DEQ, p, 0, early + 15)));
        1: begin
          put(DEC, marked(make_push(OL_PUSH_DEQ, p, layout_rank(p, count + tail) + 8, late,
                                    early + 15)));
        end
        2: put(DEC, marked(extract(make_request(OL_DEQ, p, 0, early + 15), id_at(p, keep + 1))));
        3: put(DEC, marked(make_request(OL_EXTRACT, p, w, 0)));
        default: put(DEC, marked(extract(make_request(OL_DEQ, p, 0, late + 200), w)));
      endcase
      mark_b = last_mark;

      // c: one slot later
      case (round % 4)
        0: put(DEC, marked(make_request(OL_DEQ, p, 0, early + 25)));
        1: put(DEC, marked(make_request(OL_EXTRACT, p, (nb >= 0) ? nb : w2, 0)));
        2: put(DEC, marked(make_request(OL_DEQ_HEAD, p, 0, 0)));
        default: put(DEC, marked(make_push(OL_PUSH, p, layout_rank(p, w_at) + 8, late, 0)));
      endcase
      after = 1;

      // Moved entries are found, and the list drains in order
      if (nb >= 0 && round % 4 != 1) begin
        put(DEC, make_request(OL_EXTRACT, p, nb, 0));
        after++;
      end
      put(DEC, make_request(OL_EXTRACT, p, w2, 0));
      put(DEC, make_request(OL_DEQ_HEAD, p, 0, 0));
      put(DEC, make_request(OL_DEQ, p, 0, late + 200));
      after += 3;
      wait_quiet();
      expect_slot($sformatf("fix-up, round %0d, a to b", round), mark_a, mark_b);
      expect_slot($sformatf("fix-up, round %0d, b to c", round), mark_b, last_mark);
      if ((round / 6) % 5 != 4) begin
        expect_back("removal whose borrow needs an unread neighbour", p, after, OLS_OK, w);
      end
      if (olm_find(w) >= 0) fail($sformatf("round %0d: w %0d still listed", round, w));
      empty_parent(p);
    end
  endtask

  // --------------------------------------------------------------------------
  // EXTRACT of an entry moved one slot earlier
  // --------------------------------------------------------------------------
  // A split, a one-pass tail move, a borrow from either side or a merge moves
  // entry m into another sublist, and the next request on the parent, one
  // slot later, extracts m by id, plainly or as a decision's option.
  task automatic test_moved_extract(input int rounds);
    int p;
    int kind;
    int tail;
    int count;
    int late;
    int early;
    int m;
    int x;
    int w;
    int other;
    int keys[$];
    int first;
    int after;
    back_to_back();
    if (!LOC_EN) $fatal(1, "the moved-entry test extracts by id");
    for (int round = 0; round < rounds; round++) begin
      p = round % int'(PARENTS);
      kind = round % 9;
      late = base[p] + 1000;
      early = base[p] + 10;
      tail = 1 + int'(rnd(ENTRIES - 2));
      case (kind)
        1: count = 2 * ENTRIES;
        2: begin
          if (tail > int'(MAX_KIDS) - 3 * ENTRIES - 1) tail = MAX_KIDS - 3 * ENTRIES - 1;
          count = 3 * ENTRIES + tail;
        end
        5: count = 2 * ENTRIES + ((tail < 2) ? 2 : tail);
        6: count = 3 * ENTRIES;
        7: count = 2 * ENTRIES + 1;
        default: count = 2 * ENTRIES + tail;
      endcase

      // The one-pass tail move also with a full winner's sublist
      if (kind == 4 && (round / 9) % 3 == 2) begin
        if (tail > int'(MAX_KIDS) - 3 * ENTRIES - 1) tail = MAX_KIDS - 3 * ENTRIES - 1;
        count = 3 * ENTRIES + tail;
      end
      keys.delete();
      for (int i = 0; i < count; i++) keys.push_back(late);
      if (kind == 4) keys[2*ENTRIES] = early;
      if (kind == 8) begin
        w = ENTRIES + int'(rnd(ENTRIES));
        keys[w] = early;
      end
      fill_ascending(DEC, p, count, keys);
      wait_quiet();

      // Layout B of the left borrow: S0 partly full before two full sublists
      if (kind == 6) begin
        keys.delete();
        for (int i = 0; i < int'(ENTRIES) / 2; i++) keys.push_back(id_at(p, i));
        foreach (keys[i]) put(DEC, make_request(OL_EXTRACT, p, keys[i], 0));
        wait_quiet();
      end

      other = -1;
      case (kind)
        0, 1, 2: begin
          // Split of S1 into S2 or into a new sublist, m the tail of S1
          m = id_at(p, 2 * ENTRIES - 1);
          put(DEC, marked(make_push(OL_PUSH, p, rank_inside(p, 1), late, 0)));
          first = last_mark;
          put(DEC, marked(make_request(OL_EXTRACT, p, m, 0)));
        end
        3: begin
          // The pushed entry lands at the end of full S1
          m = id_at(p, 2 * ENTRIES - 1);
          put(DEC, marked(make_push(OL_PUSH, p, layout_rank(p, 2 * ENTRIES - 1) + 8, late, 0)));
          x = last_id(DEC);
          first = last_mark;
          put(DEC, marked(make_request(OL_EXTRACT, p, x, 0)));
          other = m;
        end
        4: begin
          // Push into full S1 and take w from S2 in one pass, the pushed
          // entry inside S1 or after its last entry
          m = id_at(p, 2 * ENTRIES - 1);
          put(DEC, marked(make_push(OL_PUSH_DEQ, p,
                                    ((round / 9) % 3 == 1) ?
                                        layout_rank(p, 2 * ENTRIES - 1) + 8 : rank_inside(p, 1),
                                    late, early + 5)));
          x = last_id(DEC);
          first = last_mark;
          put(DEC, marked(make_request(OL_EXTRACT, p, m, 0)));
          other = x;
        end
        5, 7: begin
          // Borrow of the first entry of S2, which S2 may not survive
          m = id_at(p, 2 * ENTRIES);
          put(DEC, marked(make_request(OL_EXTRACT, p, id_at(p, ENTRIES + int'(rnd(ENTRIES))), 0)));
          first = last_mark;
          put(DEC, marked(make_request(OL_EXTRACT, p, m, 0)));
        end
        6: begin
          // Borrow of the last entry of the partly full S0
          m = id_at(p, ENTRIES / 2 - 1);
          put(DEC, marked(make_request(OL_EXTRACT, p, id_at(p, ENTRIES / 2 + int'(rnd(ENTRIES))),
                                       0)));
          first = last_mark;
          put(DEC, marked(make_request(OL_EXTRACT, p, m, 0)));
        end
        default: begin
          // A decision takes w from full S1 and borrows from S2, and the next
          // decision extracts the borrowed entry through its option
          m = id_at(p, 2 * ENTRIES);
          put(DEC, marked(make_request(OL_DEQ, p, 0, early + 5)));
          first = last_mark;
          put(DEC, marked(extract(make_push(OL_PUSH_DEQ, p, rank_inside(p, 0), late, early + 5),
                                  m)));
        end
      endcase

      // The other moved entry, then the rest in order
      after = 4;
      if (other >= 0) begin
        put(DEC, make_request(OL_EXTRACT, p, other, 0));
        after++;
      end
      put(DEC, make_request(OL_EXTRACT, p, id_at(p, ENTRIES - 1), 0));
      put(DEC, make_request(OL_EXTRACT, p, id_at(p, ENTRIES), 0));
      put(DEC, make_request(OL_DEQ_HEAD, p, 0, 0));
      put(DEC, make_request(OL_DEQ, p, 0, late + 200));
      wait_quiet();
      expect_slot($sformatf("moved entry, kind %0d, round %0d", kind, round), first, last_mark);
      if (kind != 8) begin
        expect_back("EXTRACT one slot after the move", p, after, OLS_OK, (kind == 3) ? x : m);
      end
      if (olm_find(m) >= 0) fail($sformatf("moved entry %0d still listed", m));
      empty_parent(p);
    end
  endtask

  // --------------------------------------------------------------------------
  // Sublist freed by a decision and pushed into by the next one
  // --------------------------------------------------------------------------
  // Parent P holds S0 and S1 full and y alone in S2, and parent Q two full
  // sublists. A decision on P empties S2 (y is its winner, or its EXTRACT
  // option), Q splits into a sublist from the pool in the next cycle, and
  // the next request on P pushes past S1, where the emptied S2 stood. Q
  // splits again behind it.
  task automatic test_freed_decision(input int rounds);
    int p;
    int q;
    int y;
    int e;
    int late;
    int early;
    int keys[$];
    int first;
    int second;
    back_to_back();
    for (int round = 0; round < rounds; round++) begin
      p = (2 * round) % int'(PARENTS);
      q = (p + 1) % int'(PARENTS);
      late = base[p] + 1000;
      early = base[p] + 10;
      keys.delete();
      for (int i = 0; i < 2 * int'(ENTRIES) + 1; i++) keys.push_back(late + int'(rnd(100)));
      keys[2*ENTRIES] = early;
      fill_ascending(DEC, p, 2 * ENTRIES + 1, keys);
      fill_ascending(DEC, q, 2 * ENTRIES, '{});
      wait_quiet();
      y = id_at(p, 2 * ENTRIES);

      // P empties S2
      case (round % 3)
        0: put(DEC, marked(make_request(OL_DEQ, p, 0, early + 5)));
        1: put(DEC, marked(extract(make_request(OL_DEQ, p, 0, late + 200), y)));
        default: put(DEC, marked(make_push(OL_PUSH_DEQ, p, rank_inside(p, 0), late, early + 5)));
      endcase
      first = last_mark;
      put_push(DEC, OL_PUSH, q, rank_inside(q, 0), base[q], 0);

      // P pushes where S2 stood
      if (round % 2 == 0) begin
        put(DEC, marked(make_push(OL_PUSH_DEQ, p, layout_rank(p, 2 * ENTRIES) + 8 * (round % 3),
                                  late, early)));
      end else begin
        put(DEC, marked(make_push(OL_PUSH, p, layout_rank(p, 2 * ENTRIES) + 8 * (round % 3),
                                  late, 0)));
      end
      e = last_id(DEC);
      second = last_mark;
      put_push(DEC, OL_PUSH, q, rank_inside(q, 1), base[q], 0);
      put_push(DEC, OL_PUSH, p, layout_rank(p, 2 * ENTRIES + 4), late, 0);
      if (LOC_EN) put(DEC, make_request(OL_EXTRACT, p, e, 0));
      put(DEC, make_request(OL_DEQ_HEAD, q, 0, 0));
      put(DEC, make_request(OL_DEQ, p, 0, late + 200));
      wait_quiet();
      expect_slot($sformatf("freed sublist pushed into, round %0d", round), first, second);
      if (olm_find(y) >= 0) fail($sformatf("round %0d: y %0d still listed", round, y));
      empty_parent(q);
      empty_parent(p);
    end
  endtask

  // --------------------------------------------------------------------------
  // Bound entry one slot behind an edit
  // --------------------------------------------------------------------------
  // Full sublists S0 to S2 and a partly full S3, all late. Request a makes w
  // the only early entry one slot before decision b: it pushes w (a split
  // where w's sublist is full), pushes w and takes an earlier v, or takes v
  // with w already listed. Decision b carries a bound that wins, ties or
  // loses against w, with no pushed entry or with a pushed entry e beside w
  // or two sublists away. Decision c, one slot later, must see what b left.
  task automatic test_bound_slot(input int rounds);
    int p;
    int tail;
    int count;
    int late;
    int early;
    int kind_a;
    int kind_b;
    int block;
    int far_block;
    int w_at;
    int v_at;
    int w;
    int w_rank;
    int v;
    int e;
    int e_rank;
    int b;
    int b_rank;
    int first_rank;
    int expect_a;
    int expect_b;
    int expect_c;
    int won;
    int mark_a;
    int mark_b;
    int keys[$];
    string what;
    back_to_back();
    for (int round = 0; round < rounds; round++) begin
      p = round % int'(PARENTS);
      tail = 1 + int'(rnd(ENTRIES - 2));
      count = 3 * ENTRIES + tail;
      late = base[p] + 1000;
      early = base[p] + 10;
      kind_a = round % 3;
      kind_b = (round / 3) % 9;
      block = rnd(4);
      far_block = (block <= 1) ? block + 2 : block - 2;

      // Layout, with w listed for the third kind of request a
      keys.delete();
      for (int i = 0; i < count; i++) keys.push_back(late + int'(rnd(100)));
      w_at = block * ENTRIES + int'(rnd((block == 3) ? tail : ENTRIES));
      v_at = int'(rnd(count));
      if (v_at == w_at) v_at = (w_at == 0) ? 1 : w_at - 1;
      if (kind_a != 0) keys[v_at] = early - 5;
      if (kind_a == 2) keys[w_at] = early;
      fill_ascending(DEC, p, count, keys);
      wait_quiet();
      v = (kind_a != 0) ? id_at(p, v_at) : -1;

      // Request a
      case (kind_a)
        0: begin
          w_rank = rank_inside(p, block);
          put(DEC, marked(make_push(OL_PUSH, p, w_rank, early, 0)));
          w = last_id(DEC);
          expect_a = w;
        end
        1: begin
          w_rank = rank_inside(p, block);
          put(DEC, marked(make_push(OL_PUSH_DEQ, p, w_rank, early, early - 3)));
          w = last_id(DEC);
          expect_a = v;
        end
        default: begin
          w = id_at(p, w_at);
          w_rank = rank_at(p, w_at);
          put(DEC, marked(make_request(OL_DEQ, p, 0, early - 3)));
          expect_a = v;
        end
      endcase
      mark_a = last_mark;

      // Decision b: pushed entry, bound rank and the expected winners
      e = -1;
      e_rank = 0;
      case (kind_b)
        3: e_rank = w_rank + 2;
        4, 8: e_rank = rank_inside(p, far_block);
        5, 7: e_rank = w_rank - 2;
        6: e_rank = w_rank;
        default: e_rank = 0;
      endcase
      first_rank = (kind_b >= 3 && key_le(24'(e_rank), 24'(w_rank)) && e_rank != w_rank) ?
          e_rank : w_rank;
      case (kind_b)
        0, 3: b_rank = w_rank - 1;
        1, 6: b_rank = w_rank;
        2: b_rank = w_rank + 1;
        4: b_rank = first_rank;
        5: b_rank = e_rank;
        7: b_rank = w_rank - 3;
        default: b_rank = ((far_block > block) ? e_rank : w_rank) + 1;
      endcase
      if (kind_b < 3) begin
        put(DEC, marked(bound(make_request(OL_DEQ, p, 0, early + 5), b_rank, early)));
      end else begin
        put(DEC, marked(bound(make_push(OL_PUSH_DEQ, p, e_rank, early, early + 5), b_rank,
                              early)));
        e = last_id(DEC);
      end
      b = bound_id;
      mark_b = last_mark;

      // Winner of b and of c. A bound loses every rank tie, and a pushed
      // entry loses a tie against a listed one.
      won = 0;
      expect_c = -1;
      case (kind_b)
        0, 3, 7: begin
          won = 1;
          expect_b = b;
          expect_c = (kind_b == 7) ? e : w;
        end
        1, 2: expect_b = w;
        5: begin
          expect_b = e;
          expect_c = w;
        end
        6: begin
          expect_b = w;
          expect_c = e;
        end
        default: begin
          expect_b = (first_rank == w_rank) ? w : e;
          expect_c = (first_rank == w_rank) ? e : w;
        end
      endcase
      put(DEC, marked(make_request(OL_DEQ, p, 0, early + 5)));
      wait_quiet();

      what = $sformatf("bound one slot behind, round %0d (request %0d, decision %0d)", round,
                       kind_a, kind_b);
      expect_slot({what, ", a to b"}, mark_a, mark_b);
      expect_slot({what, ", b to c"}, mark_b, last_mark);
      expect_back(what, p, 2, OLS_OK, expect_a);
      expect_back(what, p, 1, OLS_OK, expect_b);
      if (expect_c >= 0) expect_back(what, p, 0, OLS_OK, expect_c);
      expect_bound(what, p, '{won, 0});
      empty_parent(p);
    end
  endtask

  // --------------------------------------------------------------------------
  // One sublist, one request per slot
  // --------------------------------------------------------------------------
  // PUSH, EXTRACT and DEQ_HEAD back to back on one parent whose entries fit
  // in one partly full sublist. Each request has one lane, no neighbour, no
  // clamp and no new sublist, so the only wait that the specification
  // allows is the cycle after an acceptance on the same parent.
  localparam int STREAM_SLOT = 4;

  int slot_ids  [$];
  int slot_ranks[$];

  function request_t slot_request();
    int id;
    int at;
    int rank;
    int low;
    int high;
    low  = (ENTRIES >= 8) ? ENTRIES / 4 : 1;
    high = ENTRIES - 1;
    if (slot_ids.size() < high && (slot_ids.size() <= low || chance(50))) begin
      id = id_take();
      if (id < 0) $fatal(1, "id pool exhausted");
      rank = window_value(0);
      at = 0;
      while (at < slot_ids.size() && key_le(24'(slot_ranks[at]), 24'(rank))) at++;
      slot_ids.insert(at, id);
      slot_ranks.insert(at, rank);
      return stream_entry(OL_PUSH, 0, id, rank, window_value(0), 0);
    end
    at = chance(20) ? 0 : int'(rnd(slot_ids.size()));
    id = slot_ids[at];
    slot_ids.delete(at);
    slot_ranks.delete(at);
    if (at == 0 && chance(50)) return stream_entry(OL_DEQ_HEAD, 0, 0, 0, 0, 0);
    return stream_entry(OL_EXTRACT, 0, id, 0, 0, 0);
  endfunction

  task automatic test_slot_stream(input int count);
    int rank;
    back_to_back();
    if (!LOC_EN) $fatal(1, "the slot stream extracts by id");
    stream_reset(STREAM_SLOT, 1, 0);
    slot_ids.delete();
    slot_ranks.delete();
    for (int i = 0; i < ((ENTRIES >= 8) ? ENTRIES / 2 : 2); i++) begin
      put(DEC, slot_request());
    end
    wait_quiet();
    slot_check = 1'b1;
    run_stream(count);
    slot_check = 1'b0;
    $display("slot stream: %0d entries at the end, %0d waits one cycle after an acceptance",
             slot_ids.size(), wait_same_parent);
    empty_parent(0);
  endtask

  // --------------------------------------------------------------------------
  // Removals in flight that empty a sublist
  // --------------------------------------------------------------------------
  // A shadow of the parent's ids in rank order picks the targets when the
  // requests are queued, ahead of their acceptance. Every key is eligible to
  // every decision, so each removal takes the first entry or the named id.
  int    shadow_ids  [$];
  int    shadow_ranks[$];
  int    pair_first  [$];
  int    pair_second [$];
  string pair_text   [$];

  function void shadow_insert(input int id, input int rank);
    int at;
    at = 0;
    while (at < shadow_ids.size() && key_le(24'(shadow_ranks[at]), 24'(rank))) at++;
    shadow_ids.insert(at, id);
    shadow_ranks.insert(at, rank);
  endfunction

  function void shadow_remove(input int at);
    shadow_ids.delete(at);
    shadow_ranks.delete(at);
  endfunction

  function request_t shadow_push(input int parent);
    request_t r;
    r = make_push(OL_PUSH, parent, window_value(parent), base[parent], 0);
    shadow_insert(int'(r.id), int'(r.rank));
    return r;
  endfunction

  // A removal of kind 0 to 3: DEQ_HEAD, EXTRACT of a listed id, DEQ with an
  // open key, PUSH_DEQ of an entry ranked after every listed one. On an
  // empty parent kind 1 names an id that is not listed.
  function request_t shadow_removal(input int parent, input int kind);
    request_t r;
    int       at;
    int       rank;
    if (kind == 1 && !LOC_EN) kind = 0;
    case (kind)
      0: begin
        r = make_request(OL_DEQ_HEAD, parent, 0, 0);
        if (shadow_ids.size() > 0) shadow_remove(0);
      end
      1: begin
        if (shadow_ids.size() == 0) return make_request(OL_EXTRACT, parent, absent_id(), 0);
        at = int'(rnd(shadow_ids.size()));
        r  = make_request(OL_EXTRACT, parent, shadow_ids[at], 0);
        shadow_remove(at);
      end
      2: begin
        r = make_request(OL_DEQ, parent, 0, base[parent] + span);
        if (shadow_ids.size() > 0) shadow_remove(0);
      end
      default: begin
        rank = (shadow_ids.size() > 0) ? shadow_ranks[shadow_ids.size()-1] + 1 + int'(rnd(16)) :
            window_value(parent);
        r = make_push(OL_PUSH_DEQ, parent, rank & KEY_MASK, base[parent], base[parent] + span);
        shadow_insert(int'(r.id), int'(rank & KEY_MASK));
        shadow_remove(0);
      end
    endcase
    return r;
  endfunction

  // The request after the burst, one slot behind its last request: an
  // EXTRACT of the entry pushed last when one is listed, else a DEQ_HEAD.
  function request_t shadow_follow(input int parent, input int pushed);
    int at;
    at = -1;
    foreach (shadow_ids[i]) if (shadow_ids[i] == pushed) at = i;
    if (LOC_EN && at >= 0) begin
      shadow_remove(at);
      return make_request(OL_EXTRACT, parent, pushed, 0);
    end
    if (shadow_ids.size() > 0) shadow_remove(0);
    return make_request(OL_DEQ_HEAD, parent, 0, 0);
  endfunction

  task automatic shadow_empty(input int parent);
    empty_parent(parent);
    shadow_ids.delete();
    shadow_ranks.delete();
  endtask

  // Directed case. A one-sublist parent holds count entries. count removals
  // (DEQ_HEAD, EXTRACT, DEQ) empty it back to back, then a PUSH, an EXTRACT of the
  // pushed entry and a DEQ_HEAD follow one slot apart. Marked pairs are the
  // last removal and the PUSH, and the PUSH and the EXTRACT.
  task automatic test_emptied(input int rounds);
    int       p;
    int       count;
    int       pushed;
    int       first;
    int       second;
    int       third;
    request_t r;
    back_to_back();
    for (int round = 0; round < rounds; round++) begin
      p = round % int'(PARENTS);
      count = 1 + (round / 4) % int'(ENTRIES);
      shadow_ids.delete();
      shadow_ranks.delete();
      for (int i = 0; i < count; i++) put(DEC, shadow_push(p));
      wait_quiet();

      for (int i = 0; i < count; i++) begin
        r = shadow_removal(p, (round + i) % 3);
        if (i == count - 1) r = marked(r);
        put(DEC, r);
      end
      first = last_mark;
      r = marked(shadow_push(p));
      pushed = int'(r.id);
      put(DEC, r);
      second = last_mark;
      put(DEC, marked(shadow_follow(p, pushed)));
      third = last_mark;
      put(DEC, make_request(OL_DEQ_HEAD, p, 0, 0));
      if (shadow_ids.size() > 0) shadow_remove(0);
      wait_quiet();
      expect_slot($sformatf("round %0d, %0d entries: last removal and push", round, count), first,
                  second);
      expect_slot($sformatf("round %0d, %0d entries: push and extract", round, count), second,
                  third);
      if (olm_count(p) != 0) begin
        fail($sformatf("round %0d: parent %0d holds %0d entries at the end", round, p,
                       olm_count(p)));
      end
      shadow_empty(p);
    end
  endtask

  // Every order of pushes (P) and removals (R) over three and four requests
  // on a one-sublist parent that starts with one or two entries, each
  // followed by the EXTRACT or DEQ_HEAD of shadow_follow, all one slot
  // apart. Order bits are read from the first request, 1 for a push.
  task automatic test_emptied_orders(input int rounds);
    int       p;
    int       start;
    int       length;
    int       order;
    int       kind;
    int       pushed;
    int       previous;
    int       orders;
    string    text;
    request_t r;
    back_to_back();
    orders = 0;
    for (int round = 0; round < rounds; round++) begin
      for (length = 3; length <= 4; length++) begin
        for (start = 1; start <= 2; start++) begin
          for (order = 0; order < (1 << length); order++) begin
            p = orders % int'(PARENTS);
            orders++;
            shadow_ids.delete();
            shadow_ranks.delete();
            for (int i = 0; i < start; i++) put(DEC, shadow_push(p));
            wait_quiet();

            text = "";
            pushed = -1;
            previous = 0;
            for (int i = 0; i < length; i++) begin
              if ((order >> (length - 1 - i)) & 1) begin
                r = shadow_push(p);
                pushed = int'(r.id);
                text = {text, "P"};
              end else begin
                kind = (round + i + order) % 4;
                r = shadow_removal(p, kind);
                if (kind == 3) pushed = int'(r.id);
                text = {text, "R"};
              end
              r = marked(r);
              put(DEC, r);
              if (i > 0) begin
                pair_first.push_back(previous);
                pair_second.push_back(last_mark);
                pair_text.push_back($sformatf("order %s from %0d entries, requests %0d and %0d",
                                              text, start, i - 1, i));
              end
              previous = last_mark;
            end
            put(DEC, marked(shadow_follow(p, pushed)));
            pair_first.push_back(previous);
            pair_second.push_back(last_mark);
            pair_text.push_back($sformatf("order %s from %0d entries, last request and follower",
                                          text, start));
            wait_quiet();
            while (pair_first.size() > 0) begin
              expect_slot(pair_text.pop_front(), pair_first.pop_front(), pair_second.pop_front());
            end
            shadow_empty(p);
          end
        end
      end
    end
    $display("emptied orders: %0d orders of three and four requests", orders);
  endtask

  // Random stream on parent 0 with at most 2 x ENTRIES entries, which the
  // adjacent-partial rule keeps within three sublists. Requests are queued
  // in runs of one to eight and offered back to back, and the stream leans
  // toward emptying the parent, so removals in flight often free a sublist
  // that a later request of the run pushes into.
  task automatic test_emptied_stream(input int count);
    int       high;
    int       made;
    int       run;
    int       pushed;
    int       empties;
    int       previous;
    request_t r;
    back_to_back();
    high = 2 * int'(ENTRIES);
    if (high > int'(MAX_KIDS)) high = MAX_KIDS;
    shadow_ids.delete();
    shadow_ranks.delete();
    made = 0;
    empties = 0;
    pushed = -1;
    while (made < count) begin
      run = 1 + int'(rnd(8));
      for (int i = 0; i < run; i++) begin
        if (shadow_ids.size() == 0 || (shadow_ids.size() < high && chance(45))) begin
          r = shadow_push(0);
          pushed = int'(r.id);
        end else if (chance(20)) begin
          r = shadow_follow(0, pushed);
        end else begin
          r = shadow_removal(0, int'(rnd(4)));
          if (r.op == OL_PUSH_DEQ) pushed = int'(r.id);
        end
        r = marked(r);
        if (i > 0) begin
          pair_first.push_back(previous);
          pair_second.push_back(last_mark);
        end
        previous = last_mark;
        put(DEC, r);
        if (shadow_ids.size() == 0) empties++;
        made++;
      end
      wait_quiet();
      while (pair_first.size() > 0) begin
        expect_slot("emptied stream pair", pair_first.pop_front(), pair_second.pop_front());
      end
    end
    $display("emptied stream: %0d requests, parent emptied %0d times in a run, %0d entries at the end",
             made, empties, olm_count(0));
    shadow_empty(0);
  endtask

  // --------------------------------------------------------------------------
  // Dirty-sublist stream
  // --------------------------------------------------------------------------
  // One parent holds DIRTY_GROUPS groups of entries, each group a rank range
  // of group_size entries, at least ENTRIES + 1, so that the first entries of
  // two groups are always in different sublists. Decision d has key
  // 100 d + 50 over the base, and exactly one listed entry has key 100 d, the
  // first entry of the group that decision d takes. Every other key is later.
  // Decisions walk the groups forward or backward one per slot, so each one
  // meets the sublists that the two before it are still editing. Each
  // PUSH_DEQ pushes the entry of a later decision into its own group, the
  // group after or before it, or the one two further on. A DEQ followed by a
  // PUSH, and an EXTRACT of a late entry followed by its replacement, come
  // in between.
  localparam int DIRTY_STEP = 100;
  localparam int DIRTY_GROUP_SPAN = 1 << 18;
  localparam int DIRTY_LATE_RANK = 1 << 16;
  localparam int DIRTY_LATE_KEY = 1 << 21;

  int        dirty_groups;
  int        group_size;
  int        dirty_depth;
  int        dirty_decision;
  int        dirty_op;
  int        dirty_group_of     [$];
  int        dirty_plan         [8] [$];
  int        dirty_next_rank    [8];
  int        dirty_late         [8] [$];
  int        dirty_late_made    [8];
  request_t  dirty_queue        [$];
  int        dirty_queue_group  [$];
  int        dirty_last_position;
  int unsigned dirty_far;
  int unsigned dirty_near;
  int        dirty_edits        [4];
  int unsigned dirty_met        [5];

  function int dirty_key(input int decision);
    return (base[0] + 4096 + DIRTY_STEP * decision) & KEY_MASK;
  endfunction

  function int dirty_low(input int group);
    return (base[0] + group * DIRTY_GROUP_SPAN) & KEY_MASK;
  endfunction

  // Entry that decision plan[group][0] will take, placed after the entries
  // already waiting in the group
  function request_t dirty_tier(input int op, input int group, input int req_key);
    int id;
    int decision;
    if (dirty_plan[group].size() == 0) return dirty_filler(op, group, req_key);
    id = id_take();
    if (id < 0) $fatal(1, "id pool exhausted");
    decision = dirty_plan[group].pop_front();
    dirty_next_rank[group]++;
    return stream_entry(op, 0, id, dirty_low(group) + dirty_next_rank[group],
                        dirty_key(decision), req_key);
  endfunction

  function request_t dirty_filler(input int op, input int group, input int req_key);
    int id;
    id = id_take();
    if (id < 0) $fatal(1, "id pool exhausted");
    dirty_late[group].push_back(id);
    dirty_late_made[group]++;
    return stream_entry(op, 0, id, dirty_low(group) + DIRTY_LATE_RANK + dirty_late_made[group],
                        dirty_key(0) + DIRTY_LATE_KEY, req_key);
  endfunction

  // Group order: forward and backward walks, and the distance from the
  // decision's group to the group that its push goes into
  function int dirty_phase(input int decision);
    return decision / (4 * dirty_groups);
  endfunction

  function int dirty_shift(input int decision);
    int shifts[4] = '{1, 0, -1, 2};
    return shifts[(dirty_phase(decision) / 2) % 4];
  endfunction

  task automatic dirty_setup(input int decisions);
    int group;
    int count;
    group_size = (ENTRIES >= 16) ? ENTRIES + ENTRIES / 2 : ENTRIES + 1;
    dirty_groups = (int'(MAX_KIDS) - 1) / group_size;
    if (dirty_groups > 6) dirty_groups = 6;
    if (dirty_groups < 2) $fatal(1, "dirty stream needs two groups of %0d entries", group_size);
    dirty_depth = (group_size - 2 < 8) ? group_size - 2 : 8;
    stream_reset(STREAM_DIRTY, 1, 0);
    dirty_decision = 0;
    dirty_op = 0;
    dirty_queue.delete();
    dirty_queue_group.delete();
    dirty_group_of.delete();
    dirty_edits = '{-1, -1, -1, -1};
    dirty_met = '{0, 0, 0, 0, 0};
    dirty_last_position = -1;
    dirty_far = 0;
    dirty_near = 0;
    for (int g = 0; g < 8; g++) begin
      dirty_plan[g].delete();
      dirty_late[g].delete();
      dirty_next_rank[g] = 0;
      dirty_late_made[g] = 0;
    end

    // Decisions past the run keep the plans of the last pushes filled
    count = decisions + 4 * dirty_groups * (dirty_depth + 2);
    for (int d = 0; d < count; d++) begin
      group = d % dirty_groups;
      if (dirty_phase(d) % 2 == 1) group = dirty_groups - 1 - group;
      dirty_group_of.push_back(group);
      dirty_plan[group].push_back(d);
    end

    for (int g = 0; g < dirty_groups; g++) begin
      for (int i = 0; i < dirty_depth; i++) put(DEC, dirty_tier(OL_PUSH, g, 0));
      for (int i = dirty_depth; i < group_size; i++) put(DEC, dirty_filler(OL_PUSH, g, 0));
    end
    wait_quiet();
  endtask

  // Counts the distinct groups that the two requests before this one edit,
  // each by its winner, its push or its extract, then adds this one's
  function void dirty_meet(input int first_group, input int second_group);
    int met;
    bit seen;
    met = 0;
    for (int i = 0; i < 4; i++) begin
      seen = dirty_edits[i] < 0;
      for (int j = 0; j < i; j++) if (dirty_edits[j] == dirty_edits[i]) seen = 1'b1;
      if (!seen) met++;
    end
    dirty_met[met]++;
    dirty_edits[2] = dirty_edits[0];
    dirty_edits[3] = dirty_edits[1];
    dirty_edits[0] = first_group;
    dirty_edits[1] = second_group;
  endfunction

  function request_t dirty_request();
    int       group;
    int       target;
    int       at;
    int       id;
    request_t r;
    if (dirty_queue.size() > 0) begin
      dirty_meet(dirty_queue_group.pop_front(), -1);
      return dirty_queue.pop_front();
    end
    dirty_op++;
    group  = dirty_group_of[dirty_decision];
    target = (group + dirty_shift(dirty_decision) + dirty_groups) % dirty_groups;

    // EXTRACT of a late entry two groups on, then its replacement
    if (dirty_op % 11 == 0 && dirty_late[(group+2)%dirty_groups].size() > 1) begin
      target = (group + 2) % dirty_groups;
      at = rnd(dirty_late[target].size());
      id = dirty_late[target][at];
      dirty_late[target].delete(at);
      dirty_queue.push_back(dirty_filler(OL_PUSH, target, 0));
      dirty_queue_group.push_back(target);
      dirty_meet(target, -1);
      return stream_entry(OL_EXTRACT, 0, id, 0, 0, 0);
    end

    // DEQ, then the PUSH that the decision would have carried
    if (dirty_op % 7 == 0) begin
      dirty_queue.push_back(dirty_tier(OL_PUSH, target, 0));
      dirty_queue_group.push_back(target);
      dirty_meet(group, -1);
      r = stream_entry(OL_DEQ, 0, 0, 0, 0, dirty_key(dirty_decision) + DIRTY_STEP / 2);
    end else begin
      dirty_meet(group, target);
      r = dirty_tier(OL_PUSH_DEQ, target, dirty_key(dirty_decision) + DIRTY_STEP / 2);
    end
    dirty_decision++;
    return r;
  endfunction

  function void dirty_note(input int position);
    if (dirty_last_position >= 0) begin
      if (position >= dirty_last_position + int'(ENTRIES) ||
          position + int'(ENTRIES) <= dirty_last_position) begin
        dirty_far++;
      end else begin
        dirty_near++;
      end
    end
    dirty_last_position = position;
  endfunction

  task automatic test_dirty_stream(input int count);
    int first;
    back_to_back();
    dirty_setup(count);
    first = mark_next + 1;
    run_stream(count);
    stream_summary("dirty-sublist stream");
    $display("  %0d groups of %0d entries, %0d winners at least %0d entries from the one before,",
             dirty_groups, group_size, dirty_far, ENTRIES);
    $display("  %0d nearer", dirty_near);
    $display("  requests meeting 0 to 4 groups edited by the two before: %0d %0d %0d %0d %0d",
             dirty_met[0], dirty_met[1], dirty_met[2], dirty_met[3], dirty_met[4]);
    if (stream_clamps != 0) fail($sformatf("%0d decisions clamped", stream_clamps));
    if (dirty_far * 4 < (dirty_far + dirty_near) * 3) begin
      fail($sformatf("only %0d of %0d winners a sublist or more from the one before", dirty_far,
                     dirty_far + dirty_near));
    end
    if (dirty_met[2] == 0 || dirty_met[3] == 0) fail("no request met two or three edited groups");
    expect_stream_slots("dirty-sublist stream", first, last_mark);
    while (dirty_queue.size() > 0) begin
      void'(dirty_queue_group.pop_front());
      put(DEC, dirty_queue.pop_front());
    end
    wait_quiet();
    stream_end();
  endtask

  // --------------------------------------------------------------------------
  // Rate
  // --------------------------------------------------------------------------
  // Operations per cycle count every accepted request from the first cycle
  // of the stream to the last acceptance.
  task automatic measure_stream(input string name, input int count);
    int unsigned start_cycle;
    int unsigned start_accepted;
    int unsigned start_replays;
    int unsigned start_bank;
    int unsigned start_hazard;
    start_cycle = cycle;
    start_accepted = accepted;
    start_replays = perf_replays;
    start_bank = perf_bank_stalls;
    start_hazard = perf_hazard_stalls;
    stream_statistics_reset();
    run_stream(count);

    // A stream that accepted nothing gives no figure, and that fails
    if (accepted - start_accepted < count || last_accept <= start_cycle) begin
      fail($sformatf("%s: %0d of %0d operations accepted, no figure", name,
                     accepted - start_accepted, count));
      return;
    end
    $display("RATE %-18s %0.3f operations per cycle, %s", name,
             real'(accepted - start_accepted) / real'(last_accept - start_cycle),
             $sformatf("perf_hazard_stall %0d perf_bank_stall %0d perf_replay %0d",
                       perf_hazard_stalls - start_hazard, perf_bank_stalls - start_bank,
                       perf_replays - start_replays));
    $display("  %s: %0d operations in %0d cycles, %0d decisions, %0d clamped,", name,
             accepted - start_accepted, last_accept - start_cycle, stream_decisions, stream_clamps);
    $display("  %0d changed block, %0d took the previous push,", stream_switches,
             stream_took_pushed);
    $display("  %0d bound wins, %0d extracted by the option, %0d flows brought back",
             stream_bound_wins, stream_extracts, stream_rekeys);
  endtask

  task automatic test_rate(input int count);
    int per_parent;
    back_to_back();

    // One parent, mixed weights, winners alternating between sublists
    alternate_setup();
    measure_stream("one-parent-mixed", count);
    stream_end();

    // One parent, 64 equal weights, virtual time at a quarter of its speed so
    // that most decisions are clamped
    stream_reset(STREAM_WFQ, 1, 4);
    stream_slow = 4;
    stream_flows(1, 64, '{4});
    measure_stream("one-parent-clamp", count);
    stream_end();

    // Every parent, mixed weights, parent drawn at random per decision
    per_parent = int'(POOL_CAP) * 3 / 4 / int'(PARENTS);
    if (per_parent > 3 * int'(ENTRIES)) per_parent = 3 * ENTRIES;
    stream_reset(STREAM_WFQ, PARENTS, 4);
    stream_flows(PARENTS, per_parent, '{1, 2, 8, 32, 64});
    measure_stream($sformatf("%0d-parents", PARENTS), count);
    stream_end();

    // One parent, back-to-back refills: mixed weights, the last winner as
    // bound on every decision and an EXTRACT option on one in eight
    stream_reset(STREAM_WFQ, 1, 4);
    stream_bound_percent = 100;
    stream_ext_percent = 12;
    stream_current_key = 1'b1;
    stream_flows(1, 3 * ENTRIES + ENTRIES / 2, '{1, 2, 8, 32, 64});
    measure_stream("one-parent-options", count);
    stream_end();
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  task automatic run_scenario(input string name, input int count);
    int parents;
    int options;
    if ($value$plusargs("parents=%d", parents)) active_parents = parents;
    if ($value$plusargs("options=%d", options)) opt_percent = options;
    case (name)
      "mixed": begin
        fill_target = int'(POOL_CAP) / active_parents / 2;
        if (fill_target > 200) fill_target = 200;
        run_random(count);
      end
      "wrap": begin
        span = 1 << 14;
        drift = 1 << 6;
        for (int p = 0; p < int'(PARENTS); p++) base[p] = 24'hff_8000 + 24'h100 * p;
        fill_target = 48;
        run_random(count);
        if (keys_high == 0 || keys_low == 0) fail("keys did not cross the wrap");
      end
      "split":        test_split();
      "equal":        test_equal();
      "full":         test_full();
      "clamp":        test_clamp();
      "race":         test_race();
      "reset":        test_reset(count);
      "release":      test_release(count);
      "rate":         test_rate(count);
      "alternate":    test_alternate(count);
      "split-borrow": test_split_borrow(count);
      "pushed-split": test_pushed_split(count);
      "freed":        test_freed(count);
      "side-push":    test_side_push(count);
      "behind":       test_behind(count);
      "clamp-round":  test_clamp_round(count);
      "clamp-dirty":  test_clamp_dirty(count);
      "small":        test_small(count);
      "bound":        test_bound(count);
      "bound-listed": test_bound_listed(count);
      "extract-option": test_extract_option(count);
      "two-winners":  test_two_winners(count);
      "pushed-split-options": test_pushed_split_options(count);
      "deq-entry":    test_deq_entry(count);
      "dirty-stream": test_dirty_stream(count);
      "fixup":        test_fixup(count);
      "moved-extract": test_moved_extract(count);
      "freed-decision": test_freed_decision(count);
      "slot-stream":  test_slot_stream(count);
      "bound-slot":   test_bound_slot(count);
      "emptied":      test_emptied(count);
      "emptied-orders": test_emptied_orders(count);
      "emptied-stream": test_emptied_stream(count);
      "directed": begin
        test_split_borrow(count / 10);
        test_pushed_split(count / 10);
        test_freed(count / 10);
        test_behind(count / 10);
        test_alternate(count);
        test_clamp_round(count);
        test_clamp_dirty(count);
      end
      default:        $fatal(1, "unknown scenario %s", name);
    endcase
  endtask

  task automatic report();
    $display("olist %s: %0d requests, %0d responses, %0d head reports, %0d resets", scenario,
             accepted, responses, head_reports, resets_done);
    $display("  peak %0d entries of %0d, %0d parents", peak_total, POOL_CAP, PARENTS);
    $display("  ops PUSH %0d DEQ %0d PUSH_DEQ %0d EXTRACT %0d DEQ_HEAD %0d other %0d",
             op_seen[0], op_seen[1], op_seen[2], op_seen[3], op_seen[4],
             op_seen[5] + op_seen[6] + op_seen[7]);
    $display("  status OK %0d EMPTY %0d ABSENT %0d FULL %0d BADOP %0d", status_seen[0],
             status_seen[1], status_seen[2], status_seen[3], status_seen[4]);
    $display("  perf_op %0d perf_replay %0d perf_bank_stall %0d perf_hazard_stall %0d", perf_ops,
             perf_replays, perf_bank_stalls, perf_hazard_stalls);
    report_waits();
    report_reach();
    if (resets_done == 0 && perf_ops != accepted) begin
      fail($sformatf("perf_op pulsed %0d times for %0d accepted requests", perf_ops, accepted));
    end
    foreach (kind_errors[kind]) $display("  errors %-8s %0d", kind, kind_errors[kind]);
    if (errors != 0) $fatal(1, "olist %s seed %s: FAIL, %0d errors", scenario, seed_name, errors);
    $display("olist %s seed %s: PASS", scenario, seed_name);
  endtask
