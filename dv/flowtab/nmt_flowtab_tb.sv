// ============================================================================
// nmt_flowtab_tb.sv : flow table random port test against an array model
// ============================================================================
module nmt_flowtab_tb;
  import nmt_pkg::*;
  import nmt_flowtab_pkg::*;

  parameter int unsigned NUM_FLOWS = 4096;
  parameter int unsigned NUM_TENANTS = 64;

  localparam int unsigned HOT_FLOWS = 4;
  localparam int unsigned HOT_TENANTS = 3;
  localparam int unsigned READ_LATENCY = 2;
  localparam int unsigned TAG_WORDS = (TAGS_W + 31) / 32;
  localparam int unsigned MAX_ERRORS = 20;

  typedef struct {
    int unsigned    due;
    flow_id_t flow;
    flow_status_t   status;
    tenant_id_t     tenant;
    len_t           len;
    flow_tags_t     tags;
  } expect_t;

  typedef struct {
    int unsigned due;
    link_op_e    op;
    flow_link_t  head;
    flow_count_t count;
    flow_link_t  next;
  } link_expect_t;

  // --------------------------------------------------------------------------
  // Harness signals
  // --------------------------------------------------------------------------
  logic               clk;
  logic               rst_n;
  logic               init_done;
  logic         [3:0] client_phase;
  logic         [3:0] client_init_done;

  logic               evt_lookup_valid;
  flow_id_t           evt_lookup_flow;
  logic               evt_lookup_rsp_valid;
  flow_status_t       evt_lookup_rsp_status;
  tenant_id_t         evt_lookup_rsp_tenant;
  len_t               evt_lookup_rsp_len;
  logic               evt_status_rd_valid;
  flow_id_t           evt_status_rd_flow;
  logic               evt_status_rsp_valid;
  flow_status_t       evt_status_rsp_status;
  logic               evt_write_valid;
  flow_id_t           evt_write_flow;
  flow_status_t       evt_write_status;
  logic               evt_write_len_en;
  len_t               evt_write_len;
  logic               evt_rekey_rd_valid;
  flow_id_t           evt_rekey_rd_flow;
  logic               evt_rekey_rsp_valid;
  flow_tags_t         evt_rekey_rsp_tags;
  logic               evt_rekey_wr_valid;
  flow_id_t           evt_rekey_wr_flow;
  flow_tags_t         evt_rekey_wr_tags;

  logic               sched_grant_valid;
  flow_id_t           sched_grant_flow;
  flow_status_t       sched_grant_status;
  logic               sched_refill_rd_valid;
  flow_id_t           sched_refill_rd_flow;
  logic               sched_refill_rsp_valid;
  flow_status_t       sched_refill_rsp_status;
  tenant_id_t         sched_refill_rsp_tenant;
  len_t               sched_refill_rsp_len;
  flow_tags_t         sched_refill_rsp_tags;
  logic               sched_refill_wr_valid;
  flow_id_t           sched_refill_wr_flow;
  flow_status_t       sched_refill_wr_status;
  logic               sched_push_valid;
  flow_id_t           sched_push_flow;
  flow_status_t       sched_push_status;

  logic               rel_release_valid;
  flow_id_t           rel_release_flow;
  flow_status_t       rel_release_status;

  logic               cmd_read_valid;
  flow_id_t           cmd_read_flow;
  logic               cmd_read_rsp_valid;
  flow_status_t       cmd_read_rsp_status;
  tenant_id_t         cmd_read_rsp_tenant;
  len_t               cmd_read_rsp_len;
  flow_tags_t         cmd_read_rsp_tags;
  logic               cmd_write_valid;
  flow_id_t           cmd_write_flow;
  logic               cmd_write_status_en;
  flow_status_t       cmd_write_status;
  logic               cmd_write_tenant_en;
  tenant_id_t         cmd_write_tenant;
  logic               cmd_write_tags_en;
  flow_tags_t         cmd_write_tags;
  logic               cmd_link_valid;
  logic               cmd_link_ready;
  link_op_e           cmd_link_op;
  flow_id_t           cmd_link_flow;
  tenant_id_t         cmd_link_tenant;
  logic               cmd_link_rsp_valid;
  link_op_e           cmd_link_rsp_op;
  flow_link_t         cmd_link_rsp_head;
  flow_count_t        cmd_link_rsp_count;
  flow_link_t         cmd_link_rsp_next;

  nmt_flowtab_harness #(
      .NUM_FLOWS  (NUM_FLOWS),
      .NUM_TENANTS(NUM_TENANTS)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (init_done),
      .client_phase           (client_phase),
      .client_init_done       (client_init_done),
      .evt_lookup_valid       (evt_lookup_valid),
      .evt_lookup_flow        (evt_lookup_flow),
      .evt_lookup_rsp_valid   (evt_lookup_rsp_valid),
      .evt_lookup_rsp_status  (evt_lookup_rsp_status),
      .evt_lookup_rsp_tenant  (evt_lookup_rsp_tenant),
      .evt_lookup_rsp_len     (evt_lookup_rsp_len),
      .evt_status_rd_valid    (evt_status_rd_valid),
      .evt_status_rd_flow     (evt_status_rd_flow),
      .evt_status_rsp_valid   (evt_status_rsp_valid),
      .evt_status_rsp_status  (evt_status_rsp_status),
      .evt_write_valid        (evt_write_valid),
      .evt_write_flow         (evt_write_flow),
      .evt_write_status       (evt_write_status),
      .evt_write_len_en       (evt_write_len_en),
      .evt_write_len          (evt_write_len),
      .evt_rekey_rd_valid     (evt_rekey_rd_valid),
      .evt_rekey_rd_flow      (evt_rekey_rd_flow),
      .evt_rekey_rsp_valid    (evt_rekey_rsp_valid),
      .evt_rekey_rsp_tags     (evt_rekey_rsp_tags),
      .evt_rekey_wr_valid     (evt_rekey_wr_valid),
      .evt_rekey_wr_flow      (evt_rekey_wr_flow),
      .evt_rekey_wr_tags      (evt_rekey_wr_tags),
      .sched_grant_valid      (sched_grant_valid),
      .sched_grant_flow       (sched_grant_flow),
      .sched_grant_status     (sched_grant_status),
      .sched_refill_rd_valid  (sched_refill_rd_valid),
      .sched_refill_rd_flow   (sched_refill_rd_flow),
      .sched_refill_rsp_valid (sched_refill_rsp_valid),
      .sched_refill_rsp_status(sched_refill_rsp_status),
      .sched_refill_rsp_tenant(sched_refill_rsp_tenant),
      .sched_refill_rsp_len   (sched_refill_rsp_len),
      .sched_refill_rsp_tags  (sched_refill_rsp_tags),
      .sched_refill_wr_valid  (sched_refill_wr_valid),
      .sched_refill_wr_flow   (sched_refill_wr_flow),
      .sched_refill_wr_status (sched_refill_wr_status),
      .sched_push_valid       (sched_push_valid),
      .sched_push_flow        (sched_push_flow),
      .sched_push_status      (sched_push_status),
      .rel_release_valid      (rel_release_valid),
      .rel_release_flow       (rel_release_flow),
      .rel_release_status     (rel_release_status),
      .cmd_read_valid         (cmd_read_valid),
      .cmd_read_flow          (cmd_read_flow),
      .cmd_read_rsp_valid     (cmd_read_rsp_valid),
      .cmd_read_rsp_status    (cmd_read_rsp_status),
      .cmd_read_rsp_tenant    (cmd_read_rsp_tenant),
      .cmd_read_rsp_len       (cmd_read_rsp_len),
      .cmd_read_rsp_tags      (cmd_read_rsp_tags),
      .cmd_write_valid        (cmd_write_valid),
      .cmd_write_flow         (cmd_write_flow),
      .cmd_write_status_en    (cmd_write_status_en),
      .cmd_write_status       (cmd_write_status),
      .cmd_write_tenant_en    (cmd_write_tenant_en),
      .cmd_write_tenant       (cmd_write_tenant),
      .cmd_write_tags_en      (cmd_write_tags_en),
      .cmd_write_tags         (cmd_write_tags),
      .cmd_link_valid         (cmd_link_valid),
      .cmd_link_ready         (cmd_link_ready),
      .cmd_link_op            (cmd_link_op),
      .cmd_link_flow          (cmd_link_flow),
      .cmd_link_tenant        (cmd_link_tenant),
      .cmd_link_rsp_valid     (cmd_link_rsp_valid),
      .cmd_link_rsp_op        (cmd_link_rsp_op),
      .cmd_link_rsp_head      (cmd_link_rsp_head),
      .cmd_link_rsp_count     (cmd_link_rsp_count),
      .cmd_link_rsp_next      (cmd_link_rsp_next)
  );

  // --------------------------------------------------------------------------
  // Array model
  // --------------------------------------------------------------------------
  flow_status_t model_status   [  NUM_FLOWS];
  tenant_id_t   model_tenant   [  NUM_FLOWS];
  len_t         model_len      [  NUM_FLOWS];
  flow_tags_t   model_tags     [  NUM_FLOWS];
  int           linked_to      [  NUM_FLOWS];
  flow_id_t     tenant_list    [NUM_TENANTS] [$];

  expect_t      lookup_expect  [          $];
  expect_t      refill_expect  [          $];
  expect_t      cmd_expect     [          $];
  expect_t      rekey_expect   [          $];
  expect_t      status_expect  [          $];
  link_expect_t link_expect    [          $];

  flow_id_t     hot_flow       [  HOT_FLOWS];
  int unsigned  cycle;
  int unsigned  errors;
  int unsigned  checked_reads;
  int unsigned  checked_links;
  int unsigned  writes_applied;
  int unsigned  back_to_back;
  int unsigned  collisions;
  int unsigned  resets_done;

  // Ports of the real-time paths: event writes, re-key and refill reads in
  // both phases, the status read every cycle, and commands only in quiet
  // cycles
  logic         paths;
  int unsigned  phase_1_events;
  int unsigned  phase_1_refills;
  int unsigned  same_cycle_reads;
  int unsigned  quiet_commands;

  function automatic void model_clear();
    for (int unsigned flow = 0; flow < NUM_FLOWS; flow ++) begin
      model_status[flow] = '0;
      model_tenant[flow] = '0;
      model_len[flow]    = '0;
      model_tags[flow]   = '0;
      linked_to[flow]    = -1;
    end
    for (int unsigned tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      tenant_list[tenant].delete();
    end
    lookup_expect.delete();
    refill_expect.delete();
    cmd_expect.delete();
    rekey_expect.delete();
    status_expect.delete();
    link_expect.delete();
  endfunction

  function automatic void fail(input string message);
    errors++;
    if (errors <= MAX_ERRORS) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus helpers
  // --------------------------------------------------------------------------
  function automatic logic chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic flow_id_t pick_flow();
    if (chance(50)) begin
      return hot_flow[$urandom_range(HOT_FLOWS-1)];
    end
    return flow_id_t'($urandom_range(NUM_FLOWS - 1));
  endfunction

  function automatic tenant_id_t pick_tenant();
    if (chance(50)) begin
      return tenant_id_t'($urandom_range(HOT_TENANTS - 1));
    end
    return tenant_id_t'($urandom_range(NUM_TENANTS - 1));
  endfunction

  function automatic flow_status_t random_status();
    return flow_status_t'($urandom);
  endfunction

  function automatic flow_tags_t random_tags();
    logic [TAG_WORDS*32-1:0] bits;
    for (int unsigned word = 0; word < TAG_WORDS; word++) begin
      bits[word*32+:32] = $urandom;
    end
    return flow_tags_t'(bits[TAGS_W-1:0]);
  endfunction

  task automatic drive_idle();
    drive_idle_ports();
    cmd_link_valid = 1'b0;
  endtask

  task automatic drive_idle_ports();
    evt_lookup_valid      = 1'b0;
    evt_status_rd_valid   = 1'b0;
    evt_write_valid       = 1'b0;
    evt_rekey_rd_valid    = 1'b0;
    evt_rekey_wr_valid    = 1'b0;
    sched_grant_valid     = 1'b0;
    sched_refill_rd_valid = 1'b0;
    sched_refill_wr_valid = 1'b0;
    sched_push_valid      = 1'b0;
    rel_release_valid     = 1'b0;
    cmd_read_valid        = 1'b0;
    cmd_write_valid       = 1'b0;
  endtask

  // Every port is offered on each of its cycles with high probability, so
  // the table runs at its full rate.
  task automatic drive_ports(input logic phase);
    logic phase_0;
    phase_0                = (phase == PHASE_0);

    evt_lookup_valid       = chance(90);
    evt_lookup_flow        = pick_flow();

    evt_write_valid        = phase_0 && chance(85);
    evt_write_flow         = pick_flow();
    evt_write_status       = random_status();
    evt_write_len_en       = chance(70);
    evt_write_len          = len_t'($urandom);
    evt_rekey_rd_valid     = phase_0 && chance(85);
    evt_rekey_rd_flow      = pick_flow();
    evt_rekey_wr_valid     = phase_0 && chance(85);
    evt_rekey_wr_flow      = pick_flow();
    evt_rekey_wr_tags      = random_tags();

    sched_grant_valid      = phase_0 && chance(85);
    sched_grant_flow       = pick_flow();
    sched_grant_status     = random_status();
    sched_refill_rd_valid  = phase_0 && chance(85);
    sched_refill_rd_flow   = pick_flow();
    sched_refill_wr_valid  = phase_0 && chance(85);
    sched_refill_wr_flow   = pick_flow();
    sched_refill_wr_status = random_status();
    sched_push_valid       = !phase_0 && chance(85);
    sched_push_flow        = pick_flow();
    sched_push_status      = random_status();

    rel_release_valid      = !phase_0 && chance(85);
    rel_release_flow       = pick_flow();
    rel_release_status     = random_status();

    cmd_read_valid         = !phase_0 && chance(85);
    cmd_read_flow          = pick_flow();
    cmd_write_valid        = !phase_0 && chance(85);
    cmd_write_flow         = pick_flow();
    cmd_write_status_en    = chance(60);
    cmd_write_status       = random_status();
    cmd_write_tenant_en    = chance(60);
    cmd_write_tenant       = tenant_id_t'($urandom_range(NUM_TENANTS - 1));
    cmd_write_tags_en      = chance(60);
    cmd_write_tags         = random_tags();

    evt_status_rd_valid    = chance(85);
    evt_status_rd_flow     = pick_flow();

    if (paths) begin
      evt_write_valid       = chance(85);
      evt_rekey_rd_valid    = chance(85);
      evt_rekey_wr_valid    = chance(85);
      sched_refill_rd_valid = chance(60);
      cmd_read_valid        = 1'b0;
      cmd_write_valid       = 1'b0;

      // A command takes a phase 1 cycle in which the paths leave its ports
      if (!phase_0 && chance(15)) begin
        evt_write_valid       = 1'b0;
        evt_rekey_wr_valid    = 1'b0;
        sched_refill_rd_valid = 1'b0;
        cmd_read_valid        = chance(70);
        cmd_write_valid       = chance(70);
        quiet_commands++;
      end
      if (!phase_0 && evt_write_valid) phase_1_events++;
      if (!phase_0 && sched_refill_rd_valid) phase_1_refills++;

      // Reads of a flow that a path writes in the same cycle
      if (chance(20)) begin
        evt_status_rd_flow = sched_grant_valid ? sched_grant_flow : evt_write_flow;
      end
      if (chance(20)) sched_refill_rd_flow = evt_write_flow;
      if (chance(20)) evt_rekey_rd_flow = evt_rekey_wr_flow;
    end
  endtask

  // --------------------------------------------------------------------------
  // Model update for the requests just driven
  // --------------------------------------------------------------------------
  // Status writes of one cycle apply from the lowest priority up, so that on
  // one flow the event or command write wins over grant or release, and
  // those win over refill or push.
  flow_id_t previous_written[$];

  function automatic void note_write(input flow_id_t flow, ref flow_id_t written[$]);
    written.push_back(flow);
    writes_applied++;
  endfunction

  function automatic void apply_requests();
    flow_id_t written     [$];
    flow_id_t status_flows[$];
    expect_t  item;

    if (sched_refill_wr_valid) begin
      model_status[sched_refill_wr_flow] = sched_refill_wr_status;
      note_write(sched_refill_wr_flow, written);
      status_flows.push_back(sched_refill_wr_flow);
    end
    if (sched_push_valid) begin
      model_status[sched_push_flow] = sched_push_status;
      note_write(sched_push_flow, written);
      status_flows.push_back(sched_push_flow);
    end
    if (sched_grant_valid) begin
      model_status[sched_grant_flow] = sched_grant_status;
      note_write(sched_grant_flow, written);
      status_flows.push_back(sched_grant_flow);
    end
    if (rel_release_valid) begin
      model_status[rel_release_flow] = rel_release_status;
      note_write(rel_release_flow, written);
      status_flows.push_back(rel_release_flow);
    end
    if (evt_write_valid) begin
      model_status[evt_write_flow] = evt_write_status;
      if (evt_write_len_en) begin
        model_len[evt_write_flow] = evt_write_len;
      end
      note_write(evt_write_flow, written);
      status_flows.push_back(evt_write_flow);
    end
    if (cmd_write_valid) begin
      if (cmd_write_status_en) begin
        model_status[cmd_write_flow] = cmd_write_status;
        status_flows.push_back(cmd_write_flow);
      end
      if (cmd_write_tenant_en) begin
        model_tenant[cmd_write_flow] = cmd_write_tenant;
      end
      if (cmd_write_tags_en) begin
        model_tags[cmd_write_flow] = cmd_write_tags;
      end
      note_write(cmd_write_flow, written);
    end
    if (evt_rekey_wr_valid) begin
      model_tags[evt_rekey_wr_flow] = evt_rekey_wr_tags;
      note_write(evt_rekey_wr_flow, written);
    end

    for (int index = 0; index < status_flows.size(); index++) begin
      for (int other = index + 1; other < status_flows.size(); other++) begin
        if (status_flows[index] == status_flows[other]) begin
          collisions++;
        end
      end
    end

    // Reads see every write of their own cycle.
    item.due = cycle + READ_LATENCY;
    if (evt_lookup_valid) begin
      item.flow   = evt_lookup_flow;
      item.status = model_status[evt_lookup_flow];
      item.tenant = model_tenant[evt_lookup_flow];
      item.len    = model_len[evt_lookup_flow];
      lookup_expect.push_back(item);
    end
    if (sched_refill_rd_valid) begin
      item.flow   = sched_refill_rd_flow;
      item.status = model_status[sched_refill_rd_flow];
      item.tenant = model_tenant[sched_refill_rd_flow];
      item.len    = model_len[sched_refill_rd_flow];
      item.tags   = model_tags[sched_refill_rd_flow];
      refill_expect.push_back(item);
    end
    if (cmd_read_valid) begin
      item.flow   = cmd_read_flow;
      item.status = model_status[cmd_read_flow];
      item.tenant = model_tenant[cmd_read_flow];
      item.len    = model_len[cmd_read_flow];
      item.tags   = model_tags[cmd_read_flow];
      cmd_expect.push_back(item);
    end
    if (evt_rekey_rd_valid) begin
      item.flow = evt_rekey_rd_flow;
      item.tags = model_tags[evt_rekey_rd_flow];
      rekey_expect.push_back(item);
    end
    if (evt_status_rd_valid) begin
      item.flow   = evt_status_rd_flow;
      item.status = model_status[evt_status_rd_flow];
      status_expect.push_back(item);
    end
    foreach (written[index]) begin
      if ((evt_status_rd_valid && evt_status_rd_flow == written[index])
          || (sched_refill_rd_valid && sched_refill_rd_flow == written[index])
          || (evt_rekey_rd_valid && evt_rekey_rd_flow == written[index])) begin
        same_cycle_reads++;
        break;
      end
    end

    // Reads of a flow written in the cycle before
    foreach (previous_written[index]) begin
      if ((evt_lookup_valid && evt_lookup_flow == previous_written[index])
          || (sched_refill_rd_valid && sched_refill_rd_flow == previous_written[index])
          || (cmd_read_valid && cmd_read_flow == previous_written[index])
          || (evt_rekey_rd_valid && evt_rekey_rd_flow == previous_written[index])
          || (evt_status_rd_valid && evt_status_rd_flow == previous_written[index])) begin
        back_to_back++;
        break;
      end
    end
    previous_written = written;
  endfunction

  // --------------------------------------------------------------------------
  // Response checks
  // --------------------------------------------------------------------------
  function automatic void check_record(input string port, input logic valid, ref expect_t queue[$],
                                       input flow_status_t status, input tenant_id_t tenant,
                                       input len_t len, input flow_tags_t tags,
                                       input logic with_record, input logic with_tags);
    expect_t item;
    if (queue.size() != 0 && queue[0].due < cycle) begin
      fail($sformatf("%s response for flow %0d missing", port, queue[0].flow));
      void'(queue.pop_front());
    end
    if (!valid) begin
      return;
    end
    if (queue.size() == 0 || queue[0].due != cycle) begin
      fail($sformatf("%s response without a read", port));
      return;
    end
    item = queue.pop_front();
    checked_reads++;
    if (with_record && (status != item.status || tenant != item.tenant || len != item.len)) begin
      fail($sformatf(
           "%s flow %0d: status %h tenant %0d len %0d, expected %h %0d %0d",
           port,
           item.flow,
           status,
           tenant,
           len,
           item.status,
           item.tenant,
           item.len
           ));
    end
    if (with_tags && tags != item.tags) begin
      fail($sformatf("%s flow %0d: tags differ", port, item.flow));
    end
  endfunction

  // Record read 2 returns the status alone
  function automatic void check_status();
    expect_t item;
    if (status_expect.size() != 0 && status_expect[0].due < cycle) begin
      fail($sformatf("status response for flow %0d missing", status_expect[0].flow));
      void'(status_expect.pop_front());
    end
    if (!evt_status_rsp_valid) begin
      return;
    end
    if (status_expect.size() == 0 || status_expect[0].due != cycle) begin
      fail("status response without a read");
      return;
    end
    item = status_expect.pop_front();
    checked_reads++;
    if (evt_status_rsp_status != item.status) begin
      fail($sformatf("status flow %0d: %h, expected %h", item.flow, evt_status_rsp_status,
                     item.status));
    end
  endfunction

  function automatic void check_responses();
    check_record("lookup", evt_lookup_rsp_valid, lookup_expect, evt_lookup_rsp_status,
                 evt_lookup_rsp_tenant, evt_lookup_rsp_len, '0, 1'b1, 1'b0);
    check_record("refill", sched_refill_rsp_valid, refill_expect, sched_refill_rsp_status,
                 sched_refill_rsp_tenant, sched_refill_rsp_len, sched_refill_rsp_tags, 1'b1, 1'b1);
    check_record("command", cmd_read_rsp_valid, cmd_expect, cmd_read_rsp_status,
                 cmd_read_rsp_tenant, cmd_read_rsp_len, cmd_read_rsp_tags, 1'b1, 1'b1);
    check_record("re-key", evt_rekey_rsp_valid, rekey_expect, '0, '0, '0, evt_rekey_rsp_tags, 1'b0,
                 1'b1);
    check_status();
  endfunction

  // --------------------------------------------------------------------------
  // Tenant flow lists
  // --------------------------------------------------------------------------
  function automatic flow_link_t list_head(input tenant_id_t tenant);
    flow_link_t head;
    head = '0;
    if (tenant_list[tenant].size() != 0) begin
      head.valid = 1'b1;
      head.flow  = tenant_list[tenant][0];
    end
    return head;
  endfunction

  function automatic flow_link_t list_next(input flow_id_t flow);
    flow_link_t next;
    int         tenant;
    next   = '0;
    tenant = linked_to[flow];
    foreach (tenant_list[tenant][index]) begin
      if (tenant_list[tenant][index] == flow && index + 1 < tenant_list[tenant].size()) begin
        next.valid = 1'b1;
        next.flow  = tenant_list[tenant][index+1];
      end
    end
    return next;
  endfunction

  task automatic drive_link();
    flow_id_t    flow;
    tenant_id_t  tenant;
    int unsigned pick;
    cmd_link_valid = 1'b0;
    if (!chance(60)) begin
      return;
    end
    flow   = pick_flow();
    tenant = pick_tenant();
    pick   = $urandom_range(99);

    // Fill tenant 0 to the flow limit first when asked to
    if (fill_first && tenant_list[0].size() < MAX_CHILDREN) begin
      while (linked_to[fill_flow] >= 0) begin
        fill_flow = flow_id_t'((32'(fill_flow) + 1) % NUM_FLOWS);
      end
      cmd_link_valid  = 1'b1;
      cmd_link_op     = LINK_ADD;
      cmd_link_flow   = fill_flow;
      cmd_link_tenant = '0;
      return;
    end

    cmd_link_valid  = 1'b1;
    cmd_link_flow   = flow;
    cmd_link_tenant = tenant;
    if (pick < 2) begin
      cmd_link_op = LINK_CLEAR;
    end else if (pick < 15) begin
      cmd_link_op = LINK_READ_TENANT;
    end else if (linked_to[flow] < 0) begin
      cmd_link_op = (tenant_list[tenant].size() < MAX_CHILDREN) ? LINK_ADD : LINK_READ_TENANT;
    end else begin
      cmd_link_op     = (pick < 55) ? LINK_REMOVE : LINK_READ_NEXT;
      cmd_link_tenant = tenant_id_t'(linked_to[flow]);
    end
  endtask

  logic        link_taken;
  logic        fill_first;
  flow_id_t    fill_flow;
  int unsigned largest_count;

  // The list request is taken in this cycle when ready is high, because ready
  // does not depend on valid.
  function automatic void apply_link();
    link_expect_t item;
    link_taken = cmd_link_valid && cmd_link_ready;
    if (!link_taken) begin
      return;
    end
    item.due   = cycle + 1;
    item.op    = cmd_link_op;
    item.head  = list_head(cmd_link_tenant);
    item.count = flow_count_t'(tenant_list[cmd_link_tenant].size());
    item.next  = '0;
    case (cmd_link_op)
      LINK_ADD: begin
        tenant_list[cmd_link_tenant].push_front(cmd_link_flow);
        linked_to[cmd_link_flow] = int'(cmd_link_tenant);
      end
      LINK_REMOVE: begin
        foreach (tenant_list[cmd_link_tenant][index]) begin
          if (tenant_list[cmd_link_tenant][index] == cmd_link_flow) begin
            tenant_list[cmd_link_tenant].delete(index);
            break;
          end
        end
        linked_to[cmd_link_flow] = -1;
      end
      LINK_READ_NEXT: item.next = list_next(cmd_link_flow);
      LINK_CLEAR: begin
        foreach (tenant_list[cmd_link_tenant][index]) begin
          linked_to[tenant_list[cmd_link_tenant][index]] = -1;
        end
        tenant_list[cmd_link_tenant].delete();
      end
      default: begin
      end
    endcase
    link_expect.push_back(item);
  endfunction

  function automatic void check_link();
    link_expect_t item;
    if (link_expect.size() != 0 && link_expect[0].due < cycle) begin
      fail("list response missing");
      void'(link_expect.pop_front());
    end
    if (!cmd_link_rsp_valid) begin
      return;
    end
    if (link_expect.size() == 0 || link_expect[0].due != cycle) begin
      fail("list response without a request");
      return;
    end
    item = link_expect.pop_front();
    checked_links++;
    if (32'(cmd_link_rsp_count) > largest_count) begin
      largest_count = 32'(cmd_link_rsp_count);
    end
    if (cmd_link_rsp_op != item.op) begin
      fail($sformatf("list response op %s, expected %s", cmd_link_rsp_op.name(), item.op.name()));
    end else if (item.op == LINK_READ_NEXT) begin
      if (cmd_link_rsp_next != item.next) begin
        fail($sformatf("next link %h, expected %h", cmd_link_rsp_next, item.next));
      end
    end else if (cmd_link_rsp_head != item.head || cmd_link_rsp_count != item.count) begin
      fail($sformatf(
           "%s: head %h count %0d, expected %h %0d",
           item.op.name(),
           cmd_link_rsp_head,
           cmd_link_rsp_count,
           item.head,
           item.count
           ));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Clock, reset and run
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Phases seen by the clients
  logic phase_seen;
  logic phase_last;
  logic phase_known;

  task automatic check_outputs_quiet();
    if (evt_lookup_rsp_valid || sched_refill_rsp_valid || cmd_read_rsp_valid
        || evt_rekey_rsp_valid || evt_status_rsp_valid || cmd_link_rsp_valid) begin
      fail("response during reset or the walk");
    end
    if (cmd_link_ready) begin
      fail("list port ready during reset or the walk");
    end
  endtask

  initial begin
    int unsigned seed;
    int unsigned cycles;
    int unsigned resets;
    int unsigned reset_at    [$];
    int unsigned walk_limit;
    int unsigned walk_cycles;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    if (!$value$plusargs("resets=%d", resets)) resets = 3;
    fill_first = $test$plusargs("fill");
    paths = $test$plusargs("paths");
    void'($urandom(seed));
    for (int unsigned index = 0; index < HOT_FLOWS; index++) begin
      hot_flow[index] = flow_id_t'($urandom_range(NUM_FLOWS - 1));
    end
    for (int unsigned index = 0; index < resets; index++) begin
      reset_at.push_back($urandom_range(cycles - 1, 1));
    end
    reset_at.sort();

    errors        = 0;
    checked_reads = 0;
    checked_links = 0;
    back_to_back  = 0;
    collisions    = 0;
    resets_done   = 0;
    phase_1_events   = 0;
    phase_1_refills  = 0;
    same_cycle_reads = 0;
    quiet_commands   = 0;
    walk_limit    = NUM_FLOWS + 16;
    phase_known   = 1'b0;
    link_taken    = 1'b0;
    fill_flow     = '0;
    largest_count = 0;
    drive_idle();
    model_clear();

    cycle = 0;
    while (cycle < cycles) begin
      // Reset, then the walk
      rst_n = 1'b0;
      drive_idle();
      phase_known = 1'b0;
      for (int unsigned hold = 0; hold < 2 + $urandom_range(3); hold++) begin
        @(negedge clk);
        check_outputs_quiet();
      end
      model_clear();
      previous_written.delete();
      rst_n       = 1'b1;
      walk_cycles = 0;
      do begin
        @(negedge clk);
        walk_cycles++;
        if (!init_done) begin
          check_outputs_quiet();
        end
        if (walk_cycles > walk_limit) begin
          $fatal(1, "initialization walk still running after %0d cycles", walk_cycles);
        end
      end while (!init_done);
      $display("cycle %0d: walk done in %0d cycles", cycle, walk_cycles);

      // Traffic from the first cycle after the walk until the next reset
      while (cycle < cycles && !(reset_at.size() != 0 && reset_at[0] <= cycle)) begin
        phase_seen = client_phase[0];
        if (client_phase != {4{phase_seen}} || client_init_done != 4'hf) begin
          fail($sformatf("client phase %b or walk status %b differ", client_phase, client_init_done
               ));
        end
        if (phase_known && phase_seen == phase_last) begin
          fail("slot phase did not toggle");
        end
        phase_last  = phase_seen;
        phase_known = 1'b1;

        check_responses();
        check_link();
        if (!cmd_link_valid || link_taken) begin
          drive_link();
        end
        drive_ports(phase_seen);
        apply_requests();
        apply_link();
        @(negedge clk);
        cycle++;
      end
      if (reset_at.size() != 0 && reset_at[0] <= cycle) begin
        void'(reset_at.pop_front());
        resets_done++;
      end else begin
        break;
      end
    end

    // Drain the reads still in flight, holding a list request until taken
    for (int unsigned drain = 0; drain < 8; drain++) begin
      check_responses();
      check_link();
      drive_idle_ports();
      if (link_taken) begin
        cmd_link_valid = 1'b0;
      end
      apply_requests();
      apply_link();
      @(negedge clk);
      cycle++;
    end
    if (lookup_expect.size() + refill_expect.size() + cmd_expect.size() + rekey_expect.size()
        + status_expect.size() + link_expect.size() != 0) begin
      fail("responses still outstanding at the end");
    end

    $display("flows %0d tenants %0d seed %0d: %0d cycles, %0d resets, %0d reads checked",
             NUM_FLOWS, NUM_TENANTS, seed, cycle, resets_done, checked_reads);
    $display(
        "  %0d writes, %0d reads of a flow written the cycle before, %0d same-cycle collisions",
        writes_applied, back_to_back, collisions);
    $display("  %0d list operations checked, largest tenant %0d flows", checked_links,
             largest_count);
    $display("  %0d reads of a flow written in the same cycle", same_cycle_reads);
    if (paths) begin
      $display("  paths: %0d phase 1 event writes, %0d phase 1 refill reads, %0d command cycles",
               phase_1_events, phase_1_refills, quiet_commands);
    end
    if (errors != 0 || checked_reads == 0 || back_to_back == 0 || same_cycle_reads == 0
        || (paths && (phase_1_events == 0 || phase_1_refills == 0 || quiet_commands == 0))
        || (fill_first && largest_count != MAX_CHILDREN)) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "flow table test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
