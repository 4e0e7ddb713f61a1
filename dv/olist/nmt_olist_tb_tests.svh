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

  function int id_at(input int parent, input int index);
    int id;
    int rank;
    int key;
    void'(olm_head(parent, index, id, rank, key));
    return id;
  endfunction

  function int rank_at(input int parent, input int index);
    int id;
    int rank;
    int key;
    void'(olm_head(parent, index, id, rank, key));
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
  // Rate
  // --------------------------------------------------------------------------
  task automatic measure(input string name, input int count);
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
    run_random(count);
    $display("RATE %-12s %0.3f requests per cycle (%0d in %0d cycles)", name,
             real'(accepted - start_accepted) / real'(last_accept - start_cycle),
             accepted - start_accepted, last_accept - start_cycle);
    $display("RATE %-12s perf_replay %0d perf_bank_stall %0d perf_hazard_stall %0d", name,
             perf_replays - start_replays, perf_bank_stalls - start_bank,
             perf_hazard_stalls - start_hazard);
  endtask

  task automatic test_rate(input int count);
    gap_percent[DEC] = 0;
    gap_percent[MNT] = 0;
    cross_percent = 0;
    clamp_percent = 0;
    badop_percent = 0;
    weight_deq = 0;
    weight_deq_head = 0;
    weight_push_deq = 100;
    weight_push = 50;
    weight_extract = 50;

    fill(MNT, 0, MAX_KIDS / 2, base[0], 1, 1'b1);
    active_parents = 1;
    fill_target = MAX_KIDS / 2;
    measure("one-parent", count);

    for (int p = 1; p < int'(PARENTS); p++) begin
      fill(p % 2, p, (int'(POOL_CAP) * 3 / 4 - olm_total()) / (int'(PARENTS) - p), base[p], 1,
           1'b1);
    end
    active_parents = PARENTS;
    fill_target = POOL_CAP * 3 / 4 / PARENTS;
    measure("many-parent", count);
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  task automatic run_scenario(input string name, input int count);
    int parents;
    if ($value$plusargs("parents=%d", parents)) active_parents = parents;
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
      "split":   test_split();
      "equal":   test_equal();
      "full":    test_full();
      "clamp":   test_clamp();
      "race":    test_race();
      "reset":   test_reset(count);
      "release": test_release(count);
      "rate":    test_rate(count);
      default:   $fatal(1, "unknown scenario %s", name);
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
    if (resets_done == 0 && perf_ops != accepted) begin
      fail($sformatf("perf_op pulsed %0d times for %0d accepted requests", perf_ops, accepted));
    end
    foreach (kind_errors[kind]) $display("  errors %-8s %0d", kind, kind_errors[kind]);
    if (errors != 0) $fatal(1, "olist %s seed %s: FAIL, %0d errors", scenario, seed_name, errors);
    $display("olist %s seed %s: PASS", scenario, seed_name);
  endtask
