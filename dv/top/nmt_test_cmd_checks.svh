// ============================================================================
// nmt_test_cmd_checks.svh : command checks, status codes and their order
// ============================================================================
class nmt_test_cmd_checks extends nmt_cmd_test_base;

  // Tenants, each the only one of its class
  int unsigned tenant_exact;      // class 0, sigma x W exactly 2^40
  int unsigned tenant_odd;        // class 1, sigma 4,278,255,361
  int unsigned tenant_full;       // class 2, 1,024 flows
  int unsigned tenant_rate;       // class 3, rate and pacing cases
  int unsigned tenant_unit;       // class 4, a flow of w^-1 one raw unit
  int unsigned tenant_class_a;    // class 5, class sum at the limit
  int unsigned tenant_class_b;    // class 5, refused
  int unsigned tenant_class_odd;  // class 6, class sigma 4,278,255,361
  int unsigned tenant_heavy;      // class 7, largest w^-1
  int unsigned tenant_bad;        // class 7, refused
  int unsigned tenant_unset;      // never configured

  // Flows
  int unsigned flow_exact;
  int unsigned flow_odd_refused;
  int unsigned flow_odd;
  int unsigned flow_unit;
  int unsigned flow_unit_refused;
  int unsigned flow_heavy;
  int unsigned flow_paced_refused;
  int unsigned flow_free;
  int unsigned flow_full_base;
  int unsigned flow_extra;

  localparam int unsigned SIGMA_ODD = 32'd4_278_255_361;  // x 257 = 2^40 + 1
  localparam int unsigned INV_WEIGHT_257 = 32'd16_711_936;  // w = 257
  localparam int unsigned INV_WEIGHT_256 = 32'd16_777_216;  // w = 256
  localparam int unsigned INV_WEIGHT_BELOW_ONE = 32'd65_535;  // w = 65,538
  localparam int unsigned SIGMA_FULL = 32'h0000_2000;

  function new(nmt_tb_env env);
    super.new(env, "commands");
  endfunction

  // --------------------------------------------------------------------------
  // Identifiers
  // --------------------------------------------------------------------------
  // Distinct tenants and flows in random places. The 1,024 flows of the full
  // tenant take one aligned block, and the other flows sit outside it.
  function void pick_ids();
    int unsigned tenants[$];
    int unsigned pick;
    while (tenants.size() < 11) begin
      pick = env.rng.below(TENANTS);
      if (!(pick inside {tenants})) tenants.push_back(pick);
    end
    tenant_exact     = tenants[0];
    tenant_odd       = tenants[1];
    tenant_full      = tenants[2];
    tenant_rate      = tenants[3];
    tenant_unit      = tenants[4];
    tenant_class_a   = tenants[5];
    tenant_class_b   = tenants[6];
    tenant_class_odd = tenants[7];
    tenant_heavy     = tenants[8];
    tenant_bad       = tenants[9];
    tenant_unset     = tenants[10];

    flow_full_base     = env.rng.below(FLOWS / 1024) * 1024;
    pick               = (flow_full_base + 1024 + env.rng.below(FLOWS - 2048)) % FLOWS;
    flow_exact         = pick;
    flow_odd_refused   = (pick + 1) % FLOWS;
    flow_odd           = (pick + 2) % FLOWS;
    flow_unit          = (pick + 3) % FLOWS;
    flow_unit_refused  = (pick + 4) % FLOWS;
    flow_heavy         = (pick + 5) % FLOWS;
    flow_paced_refused = (pick + 8) % FLOWS;
    flow_free          = (pick + 9) % FLOWS;
    flow_extra         = (pick + 10) % FLOWS;
  endfunction

  // --------------------------------------------------------------------------
  // Sigma rule, exactly at the limit and just above it
  // --------------------------------------------------------------------------
  task automatic sigma_cases();
    // Tenant level: one flow of weight 2^16 under sigma 1.0 is exactly 2^40
    configure(tenant_exact, 0, INV_WEIGHT_ONE, SIGMA_ONE, CMD_OK, "tenant at sigma 1.0");
    add(flow_exact, tenant_exact, INV_WEIGHT_ONE, CMD_OK, "flow making sigma x W exactly 2^40");

    // 257 x 4,278,255,361 is 2^40 + 1, 256 x it is below 2^40
    configure(tenant_odd, 1, INV_WEIGHT_ONE, SIGMA_ODD, CMD_OK, "tenant at sigma 4,278,255,361");
    add(flow_odd_refused, tenant_odd, INV_WEIGHT_257, CMD_ERR_SIGMA, "flow making 2^40 + 1");
    add(flow_odd, tenant_odd, INV_WEIGHT_256, CMD_OK, "flow making 2^40 - 256");

    // w^-1 of one raw unit gives w = 2^32, exactly 2^40 under sigma 256
    configure(tenant_unit, 4, INV_WEIGHT_ONE, SIGMA_SMALL, CMD_OK, "tenant at sigma 256 raw");
    add(flow_unit, tenant_unit, 1, CMD_OK, "flow of w^-1 one raw unit");
    add(flow_unit_refused, tenant_unit, CMD_INV_WEIGHT_MAX, CMD_ERR_SIGMA,
        "smallest weight above the limit");

    // Reconfiguration checks the new sigma against the flows and the new
    // weight against the class
    configure(tenant_exact, 0, INV_WEIGHT_ONE, SIGMA_ONE + 1, CMD_ERR_SIGMA,
              "tenant sigma one above the limit");
    configure(tenant_exact, 0, INV_WEIGHT_BELOW_ONE, SIGMA_ONE, CMD_ERR_SIGMA,
              "tenant weight above the class limit");
    configure(tenant_exact, 0, INV_WEIGHT_ONE, SIGMA_ONE, CMD_OK, "same configuration again");

    // Class level: the class sum at reset sigma 1.0
    configure(tenant_class_a, 5, INV_WEIGHT_ONE, SIGMA_ONE, CMD_OK, "class sum exactly 2^40");
    configure(tenant_class_b, 5, CMD_INV_WEIGHT_MAX, SIGMA_ONE, CMD_ERR_SIGMA,
              "class sum above the limit");

    // Class level with an odd class sigma, written while the class is empty
    collect();
    env.master.write_ok(class_reg(6, CLASS_SIGMA), SIGMA_ODD);
    env.cycles(N_VIS + 2);
    configure(tenant_class_odd, 6, INV_WEIGHT_257, SIGMA_ONE, CMD_ERR_SIGMA,
              "class sum of 257 under sigma 4,278,255,361");
    configure(tenant_class_odd, 6, INV_WEIGHT_256, SIGMA_ONE, CMD_OK,
              "class sum of 256 under sigma 4,278,255,361");

    // Set weight and move: the checks run although the commands are refused
    command(CMD_SET_FLOW_WEIGHT, words(flow_exact, 0, 0, INV_WEIGHT_BELOW_ONE), CMD_ERR_SIGMA,
            "flow weight above its tenant's limit");
    command(CMD_SET_TENANT_WEIGHT, words(0, tenant_exact, 0, INV_WEIGHT_BELOW_ONE), CMD_ERR_SIGMA,
            "tenant weight above its class limit");
    command(CMD_MOVE_FLOW, words(flow_odd, tenant_exact), CMD_ERR_SIGMA,
            "move into a tenant at its limit");
  endtask

  // --------------------------------------------------------------------------
  // Weight limit
  // --------------------------------------------------------------------------
  task automatic weight_cases();
    configure(tenant_heavy, 7, CMD_INV_WEIGHT_MAX, SIGMA_ONE, CMD_OK, "tenant at the largest w^-1");
    configure(tenant_bad, 7, CMD_INV_WEIGHT_MAX + 1, SIGMA_ONE, CMD_ERR_WEIGHT,
              "tenant w^-1 one above the largest");
    configure(tenant_bad, 7, 0, SIGMA_ONE, CMD_ERR_WEIGHT, "tenant w^-1 zero");

    configure(tenant_rate, 3, INV_WEIGHT_ONE, SIGMA_SMALL, CMD_OK, "rate tenant");
    add(flow_heavy, tenant_rate, CMD_INV_WEIGHT_MAX, CMD_OK, "flow at the largest w^-1");
    add(flow_free, tenant_rate, CMD_INV_WEIGHT_MAX + 1, CMD_ERR_WEIGHT,
        "flow w^-1 one above the largest");
    add(flow_free, tenant_rate, 0, CMD_ERR_WEIGHT, "flow w^-1 zero");
    command(CMD_SET_FLOW_WEIGHT, words(flow_exact, 0, 0, 0), CMD_ERR_WEIGHT, "flow w^-1 zero");
    command(CMD_SET_FLOW_WEIGHT, words(flow_exact, 0, 0, CMD_INV_WEIGHT_MAX + 1), CMD_ERR_WEIGHT,
            "flow w^-1 one above the largest");
    command(CMD_SET_TENANT_WEIGHT, words(0, tenant_exact, 0, 0), CMD_ERR_WEIGHT,
            "tenant w^-1 zero");
    command(CMD_SET_TENANT_WEIGHT, words(0, tenant_exact, 0, CMD_INV_WEIGHT_MAX + 1),
            CMD_ERR_WEIGHT, "tenant w^-1 one above the largest");
  endtask

  // --------------------------------------------------------------------------
  // Rate ranges and the rate product
  // --------------------------------------------------------------------------
  task automatic rate_case(int unsigned rate, int unsigned inv_rate, cmd_status_e status,
                           string what, int unsigned burst = 0);
    configure(tenant_rate, 3, INV_WEIGHT_ONE, SIGMA_SMALL, status, what, rate, inv_rate, burst);
  endtask

  task automatic rate_cases();
    // Both zero or both set
    rate_case(32'h0100_0000, 0, CMD_ERR_RATE, "rate without inverse rate");
    rate_case(0, 32'h0100_0000, CMD_ERR_RATE, "inverse rate without rate");

    // Product 2^48 - 1, 2^48, 2^48 + 2^36 and the nearest product above it
    // that two in-range factors reach (2^48 + 2^36 + 5)
    rate_case(32'd86_037, 32'd3_271_557_315, CMD_ERR_RATE, "product 2^48 - 1");
    rate_case(32'h0100_0000, 32'h0100_0000, CMD_OK, "product 2^48");
    rate_case(32'h0100_0000, 32'h0100_1000, CMD_OK, "product 2^48 + 2^36");
    rate_case(32'd944_659, 32'd298_037_383, CMD_ERR_RATE, "product 2^48 + 2^36 + 5");

    // Range ends of the rate and of the inverse rate
    rate_case(CMD_RATE_MAX, 32'd83_887, CMD_OK, "largest rate");
    rate_case(CMD_RATE_MAX + 1, 32'd83_887, CMD_ERR_RATE, "rate one above the largest");
    rate_case(32'd83_887, 32'd3_355_406_401, CMD_OK, "smallest rate with a legal product");
    rate_case(CMD_RATE_MIN - 1, CMD_RATE_MAX, CMD_ERR_RATE, "rate one below the smallest");
    rate_case(CMD_RATE_MIN, CMD_RATE_MAX, CMD_ERR_RATE,
              "smallest rate and largest inverse rate, product below 2^48");
    rate_case(32'd83_887, CMD_RATE_MAX + 1, CMD_ERR_RATE, "inverse rate one above the largest");
    rate_case(CMD_RATE_MAX, CMD_RATE_MIN - 1, CMD_ERR_RATE, "inverse rate one below the smallest");
    rate_case(32'h0100_0000, 32'h0100_0000, CMD_OK, "largest burst, not checked", 32'h00FF_FFFF);
    rate_case(0, 0, CMD_OK, "shaping off again");

    command(CMD_SET_TENANT_RATE, words(0, tenant_rate, 0, 0, 0, 32'h0100_0000, 0), CMD_ERR_RATE,
            "set rate without inverse rate");
    command(CMD_SET_TENANT_RATE, words(0, tenant_rate, 0, 0, 0, 32'd86_037, 32'd3_271_557_315),
            CMD_ERR_RATE, "set rate with product 2^48 - 1");

    // Flow pacing range. The accepted ends add paced flows, which the
    // cmd-pacing test covers.
    add(flow_paced_refused, tenant_rate, INV_WEIGHT_ONE, CMD_ERR_RATE,
        "pacing one below the smallest", CMD_RATE_MIN - 1);
    add(flow_paced_refused, tenant_rate, INV_WEIGHT_ONE, CMD_ERR_RATE,
        "pacing one above the largest", CMD_RATE_MAX + 1);
    command(CMD_SET_FLOW_RATE, words(flow_heavy, 0, 0, 0, 0, 0, CMD_RATE_MIN - 1),
            CMD_ERR_RATE, "set pacing one below the smallest");
    command(CMD_SET_FLOW_RATE, words(flow_heavy, 0, 0, 0, 0, 0, CMD_RATE_MAX + 1),
            CMD_ERR_RATE, "set pacing one above the largest");
  endtask

  // --------------------------------------------------------------------------
  // Opcode and identifier checks
  // --------------------------------------------------------------------------
  task automatic id_cases();
    cmd_op_e flow_ops[5] = '{CMD_ADD_FLOW, CMD_REMOVE_FLOW, CMD_MOVE_FLOW, CMD_SET_FLOW_WEIGHT,
                             CMD_SET_FLOW_RATE};
    cmd_op_e tenant_ops[4] = '{CMD_CFG_TENANT, CMD_SET_TENANT_WEIGHT, CMD_SET_TENANT_RATE,
                               CMD_FLUSH_TENANT};

    // Opcodes above 9 fail first, whatever their words hold
    for (int op = 10; op < 16; op++)
      command(cmd_op_e'(op), words(32'hFFFF, 32'h3FF, 15, 0, '1, '1, '1), CMD_ERR_OPCODE,
              $sformatf("opcode %0d", op));

    // Flow id ahead of the tenant id
    foreach (flow_ops[i]) begin
      if (FLOWS < 65536)
        command(flow_ops[i], words(FLOWS, TENANTS % 1024, 15, 0, '1, '1, '1), CMD_ERR_FLOW_ID,
                "flow id at NUM_FLOWS");
      if (FLOWS < 65536)
        command(flow_ops[i], words(32'hFFFF, tenant_unset, 15, 0), CMD_ERR_FLOW_ID,
                "flow id 0xFFFF");
    end

    // Tenant id ahead of the class and weight
    foreach (tenant_ops[i]) begin
      if (TENANTS < 1024)
        command(tenant_ops[i], words(0, TENANTS, 15, 0, '1, '1, '1), CMD_ERR_TENANT_ID,
                "tenant id at NUM_TENANTS");
      if (TENANTS < 1024)
        command(tenant_ops[i], words(0, 32'h3FF, 15, 0), CMD_ERR_TENANT_ID, "tenant id 1,023");
    end
    if (TENANTS < 1024)
      add(flow_free, TENANTS, 0, CMD_ERR_TENANT_ID, "add into tenant id NUM_TENANTS");

    // Unconfigured tenant
    add(flow_free, tenant_unset, 0, CMD_ERR_TENANT_ID, "add into an unconfigured tenant");
    command(CMD_MOVE_FLOW, words(flow_exact, tenant_unset), CMD_ERR_TENANT_ID,
            "move into an unconfigured tenant");
    command(CMD_MOVE_FLOW, words(flow_free, tenant_unset), CMD_ERR_TENANT_ID,
            "move of a free flow into an unconfigured tenant");
    command(CMD_SET_TENANT_WEIGHT, words(0, tenant_unset, 0, 0), CMD_ERR_TENANT_ID,
            "weight of an unconfigured tenant");
    command(CMD_SET_TENANT_RATE, words(0, tenant_unset, 0, 0, 0, 1, 0), CMD_ERR_TENANT_ID,
            "rate of an unconfigured tenant");
    command(CMD_FLUSH_TENANT, words(0, tenant_unset), CMD_ERR_TENANT_ID,
            "flush of an unconfigured tenant");

    // Class ahead of the weight, and a refused class change
    configure(tenant_bad, 8, 0, SIGMA_ONE, CMD_ERR_CLASS, "class 8");
    configure(tenant_bad, 15, 0, SIGMA_ONE, CMD_ERR_CLASS, "class 15");
    configure(tenant_exact, 9, INV_WEIGHT_ONE, SIGMA_ONE, CMD_ERR_CLASS,
              "configured tenant to class 9");
    configure(tenant_exact, 4, 0, SIGMA_ONE, CMD_ERR_WEIGHT,
              "configured tenant to another class with w^-1 zero");

    // Weight ahead of sigma and rate, sigma ahead of rate
    add(flow_free, tenant_exact, 0, CMD_ERR_WEIGHT, "w^-1 zero, sigma and pacing also bad",
        CMD_RATE_MAX + 1);
    add(flow_free, tenant_exact, INV_WEIGHT_ONE, CMD_ERR_SIGMA, "sigma and pacing both bad",
        CMD_RATE_MAX + 1);
    configure(tenant_bad, 5, INV_WEIGHT_ONE, SIGMA_ONE, CMD_ERR_SIGMA,
              "class sigma and rate pair both bad", 32'h0100_0000, 0);

    // Rate ahead of the flow state
    add(flow_exact, tenant_rate, INV_WEIGHT_ONE, CMD_ERR_RATE, "added flow with bad pacing",
        CMD_RATE_MIN - 1);
    add(flow_exact, tenant_rate, INV_WEIGHT_ONE, CMD_ERR_NOT_IDLE, "add of an idle flow");
    add(flow_odd, tenant_odd, INV_WEIGHT_256, CMD_ERR_NOT_IDLE,
        "add of an idle flow into its own tenant");

    // Free flows
    command(CMD_SET_FLOW_WEIGHT, words(flow_free, 0, 0, 0), CMD_ERR_WEIGHT,
            "free flow with w^-1 zero");
    command(CMD_SET_FLOW_RATE, words(flow_free, 0, 0, 0, 0, 0, CMD_RATE_MIN - 1), CMD_ERR_RATE,
            "free flow with bad pacing");
    command(CMD_REMOVE_FLOW, words(flow_free), CMD_ERR_IDLE, "remove of a free flow");
    command(CMD_MOVE_FLOW, words(flow_free, tenant_rate), CMD_ERR_IDLE, "move of a free flow");
    command(CMD_SET_FLOW_WEIGHT, words(flow_free, 0, 0, INV_WEIGHT_ONE), CMD_ERR_IDLE,
            "weight of a free flow");
    command(CMD_SET_FLOW_RATE, words(flow_free, 0, 0, 0, 0, 0, 0), CMD_ERR_IDLE,
            "pacing of a free flow");
    command(CMD_NOP, words(32'hFFFF, 32'h3FF, 15), CMD_OK, "no operation with every word set");
  endtask

  // --------------------------------------------------------------------------
  // Tenant with 1,024 flows
  // --------------------------------------------------------------------------
  // Its sigma leaves room for 2,048 flows, so only the flow count refuses.
  task automatic full_tenant_cases();
    configure(tenant_full, 2, INV_WEIGHT_ONE, SIGMA_FULL, CMD_OK, "tenant for 1,024 flows");
    start_collector();
    for (int unsigned k = 0; k < 1024; k++)
      add(flow_full_base + k, tenant_full, INV_WEIGHT_ONE, CMD_OK, $sformatf(
          "flow %0d of 1,024", k));
    stop_collector();
    add(flow_extra, tenant_full, INV_WEIGHT_ONE, CMD_ERR_TENANT_ID, "add into a full tenant");
    add(flow_extra, tenant_full, 0, CMD_ERR_TENANT_ID, "add into a full tenant with w^-1 zero");
    command(CMD_MOVE_FLOW, words(flow_odd, tenant_full), CMD_ERR_TENANT_ID,
            "move into a full tenant");
    command(CMD_MOVE_FLOW, words(flow_free, tenant_full), CMD_ERR_TENANT_ID,
            "move of a free flow into a full tenant");
    add(flow_extra, tenant_rate, INV_WEIGHT_ONE, CMD_OK, "the refused flow into another tenant");
  endtask

  // --------------------------------------------------------------------------
  // Refused commands changed nothing
  // --------------------------------------------------------------------------
  task automatic unchanged_cases();
    add(flow_free, tenant_class_b, INV_WEIGHT_ONE, CMD_ERR_TENANT_ID,
        "tenant refused by the class sum is still unconfigured");
    add(flow_free, tenant_bad, INV_WEIGHT_ONE, CMD_ERR_TENANT_ID,
        "tenant refused by its weight is still unconfigured");
    add(flow_odd_refused, tenant_rate, INV_WEIGHT_ONE, CMD_OK,
        "flow refused by sigma is still free");
    add(flow_paced_refused, tenant_rate, INV_WEIGHT_ONE, CMD_OK,
        "flow refused by pacing is still free");
    collect();
    probe_event(flow_unit_refused, 1000, 2'b00, ERR_EVT_FLOW, "event of a flow refused by sigma");
    probe_event(flow_free, 1000, 2'b00, ERR_EVT_FLOW, "event of a flow refused many times");
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  virtual task body();
    reg_data_t value;
    int unsigned traffic[$];

    bring_up();
    pick_ids();
    nmt_tb_log::info($sformatf("tenants %0d %0d %0d %0d %0d, flows from %0d, full block %0d",
                               tenant_exact, tenant_odd, tenant_full, tenant_rate, tenant_unit,
                               flow_exact, flow_full_base));
    sigma_cases();
    weight_cases();
    rate_cases();
    id_cases();
    full_tenant_cases();
    unchanged_cases();
    collect();

    // Traffic through the tenants that the refused commands touched: the
    // classes, weights and order are checked against the model
    traffic = '{flow_exact, flow_odd, flow_unit, flow_heavy, flow_odd_refused,
                flow_full_base + 511, flow_extra};
    foreach (traffic[i]) frames(traffic[i], 3, LEN_MIN, LEN_MAX);
    enable(1'b1);
    drain(200_000, "traffic after the refused commands");

    nmt_tb_log::check_eq(64'(refused_commands), 64'(commands_refused), "refused results");
    read_counter(REG_CNT_REFUSED, commands_refused, "CNT_REFUSED");
    env.master.read_ok(class_reg(6, CLASS_SIGMA), value);
    nmt_tb_log::check_eq(64'(value), 64'(SIGMA_ODD), "class sigma written while empty");
    close_checks(1'b1);
  endtask

endclass

// ----------------------------------------------------------------------------
// Accepted ends of the pacing range
// ----------------------------------------------------------------------------
// Adds a flow at each end of the pacing range and one unpaced flow, then
// checks that a refused set rate leaves the pacing as it was by running
// traffic on the unpaced flow.
class nmt_test_cmd_pacing extends nmt_cmd_test_base;

  function new(nmt_tb_env env);
    super.new(env, "cmd_pacing");
  endfunction

  virtual task body();
    int unsigned tenant;
    int unsigned flow;
    bring_up();
    tenant = env.rng.below(TENANTS);
    flow   = env.rng.below(FLOWS - 3);
    configure(tenant, 3, INV_WEIGHT_ONE, SIGMA_SMALL, CMD_OK, "tenant of the paced flows");
    add(flow, tenant, INV_WEIGHT_ONE, CMD_OK, "unpaced flow", 0);
    add(flow + 1, tenant, INV_WEIGHT_ONE, CMD_OK, "smallest pacing inverse rate", CMD_RATE_MIN);
    add(flow + 2, tenant, INV_WEIGHT_ONE, CMD_OK, "largest pacing inverse rate", CMD_RATE_MAX);
    command(CMD_SET_FLOW_RATE, words(flow + 1, 0, 0, 0, 0, 0, CMD_RATE_MAX + 1), CMD_ERR_RATE,
            "set pacing one above the largest");
    command(CMD_SET_FLOW_RATE, words(flow, 0, 0, 0, 0, 0, CMD_RATE_MIN - 1), CMD_ERR_RATE,
            "set pacing of the unpaced flow one below the smallest");
    collect();
    frames(flow, 4, LEN_MIN, LEN_MAX);
    enable(1'b1);
    drain(20_000, "unpaced flow after refused rate changes");
    read_counter(REG_CNT_REFUSED, commands_refused, "CNT_REFUSED");
    close_checks(1'b1);
  endtask

endclass
