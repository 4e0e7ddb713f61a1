// ============================================================================
// nmt_test_sc_fair.svh : fluid share of a flow dominating its tenant
// ============================================================================
// One tenant holds a dominant flow and a light one, both always backlogged,
// among three tenants of two equal flows in the same class. Every grant goes
// to the fluid-share checker, which holds each flow within one maximum frame
// of its share of its own tenant's service.
class nmt_test_sc_dominant extends nmt_scenario_base;

  localparam int unsigned TENANT_GRANTS = 200;
  localparam int unsigned DOMINANT_TENANT = 5;

  int unsigned dominant_inv;
  int unsigned light_inv;

  function new(nmt_tb_env env, string name, int unsigned dominant_inv, int unsigned light_inv);
    super.new(env, name);
    this.dominant_inv = dominant_inv;
    this.light_inv    = light_inv;
  endfunction

  virtual task body();
    int unsigned all_flows[$];
    int unsigned dominant_flow;
    int unsigned light_flow;
    int unsigned served[int unsigned];
    int unsigned tenant_grants;
    grant_rec_t grant;
    bit ok;

    bring_up();
    dominant_flow = env.rng.below(FLOWS / 2);
    light_flow    = dominant_flow + FLOWS / 2;
    set_class_sigma(1, scenario_sigma(4 * scenario_weight(INV_WEIGHT_ONE)));
    setup_tenant(DOMINANT_TENANT, 1, INV_WEIGHT_ONE, '{dominant_flow, light_flow}, '{dominant_inv,
                 light_inv});
    for (int t = 0; t < 3; t++)
      setup_tenant(20 + t, 1, INV_WEIGHT_ONE, '{3000 + 2 * t, 3001 + 2 * t}, '{INV_WEIGHT_ONE,
                   INV_WEIGHT_ONE});
    collect();

    // Every flow holds more frames than the run can take, and the block
    // starts only once all of them are visible, so that the fluid and the
    // block see the same backlog from the first grant
    foreach (flow_tenant[flow]) begin
      all_flows.push_back(flow);
      frames(flow, TENANT_GRANTS + 40, LEN_MIN, LEN_MAX);
    end
    env.cycles(N_VIS + 40);
    fluid_start(all_flows);
    enable(1'b1);

    env.watchdog.expect_progress("dominant tenant", 4000);
    tenant_grants = 0;
    while (tenant_grants < TENANT_GRANTS) begin
      next_grant(grant, 4000, "dominant tenant", ok);
      if (!ok) break;
      if (flow_tenant[grant.flow] != DOMINANT_TENANT) continue;
      tenant_grants++;
      if (!served.exists(grant.flow)) served[grant.flow] = 0;
      served[grant.flow] += grant.len;
    end
    enable(1'b0);
    env.cycles(N_VIS + 100);
    fluid_finish();
    nmt_tb_log::info($sformatf("dominant flow %0d: %0d bytes, light flow %0d: %0d bytes",
                               dominant_flow, served.exists(dominant_flow) ? served[dominant_flow] :
                               0, light_flow, served.exists(light_flow) ? served[light_flow] : 0));
    close_checks();
  endtask

endclass
