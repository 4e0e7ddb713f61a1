// ============================================================================
// nmt_test_rt_busy.svh : small traffic with an event offered every cycle
// ============================================================================

import "DPI-C" function int nmt_model_flow_state(input int unsigned flow);
import "DPI-C" function int nmt_model_tenant_state(input int unsigned tenant);

// ----------------------------------------------------------------------------
// test-top-busy-events
// ----------------------------------------------------------------------------
// The traffic of test-top-grant-time cut down to a few flows, with the queue
// manager offering an event in every free cycle. Every frame must be granted
// and every grant must match the model. When the drain runs out, the flows
// still backlogged are listed with their model state, and the status and
// counter registers are printed. The size of the traffic is set by plusargs,
// so that the smallest stimulus that stops the block can be searched for.
class nmt_test_rt_busy_events extends nmt_scenario_base;

  int unsigned classes_used;
  int unsigned tenants_per_class;
  int unsigned flows_per_tenant;
  int unsigned frames_per_flow;
  int unsigned unflagged;
  int unsigned reply_min;
  int unsigned reply_max;
  int unsigned len_fixed;
  int unsigned drain_limit;

  function new(nmt_tb_env env, string name = "busy_events");
    super.new(env, name);
  endfunction

  function void read_knobs();
    if (!$value$plusargs("busy_classes=%d", classes_used)) classes_used = 1;
    if (!$value$plusargs("busy_tenants=%d", tenants_per_class)) tenants_per_class = 1;
    if (!$value$plusargs("busy_flows=%d", flows_per_tenant)) flows_per_tenant = 2;
    if (!$value$plusargs("busy_frames=%d", frames_per_flow)) frames_per_flow = 2;
    if (!$value$plusargs("busy_unflagged=%d", unflagged)) unflagged = 100;
    if (!$value$plusargs("busy_reply_min=%d", reply_min)) reply_min = 1;
    if (!$value$plusargs("busy_reply_max=%d", reply_max)) reply_max = 8;
    if (!$value$plusargs("busy_len=%d", len_fixed)) len_fixed = 0;
    if (!$value$plusargs("busy_drain=%d", drain_limit)) drain_limit = 20_000;
  endfunction

  // State names of the model, as in the block specification, section 1.5
  function string flow_state_name(int state);
    case (state)
      0:       return "free";
      1:       return "idle";
      2:       return "listed";
      3:       return "committed head";
      4:       return "in service";
      5:       return "waiting";
      default: return $sformatf("state %0d", state);
    endcase
  endfunction

  function string tenant_state_name(int state);
    case (state)
      0:       return "unconfigured";
      1:       return "inactive";
      2:       return "listed";
      3:       return "refilling";
      4:       return "deferred";
      5:       return "waiting";
      default: return $sformatf("state %0d", state);
    endcase
  endfunction

  // Registers that show what the block holds
  task automatic report_registers();
    reg_data_t value;
    env.master.read_ok(REG_STATUS, value);
    nmt_tb_log::info($sformatf("STATUS 0x%08x", value));
    env.master.read_ok(REG_ERR_STATUS, value);
    nmt_tb_log::info($sformatf("ERR_STATUS 0x%08x", value));
    env.master.read_ok(REG_CNT_GRANTS, value);
    nmt_tb_log::info($sformatf("CNT_GRANTS %0d, grants seen %0d", value, grants_seen()));
    env.master.read_ok(REG_CNT_DROPPED, value);
    nmt_tb_log::info($sformatf("CNT_DROPPED %0d", value));
    for (int unsigned i = 0; i < PERF_COUNTERS; i++) begin
      env.master.read_ok(perf_addr(i), value);
      nmt_tb_log::info($sformatf("%s %0d", perf_name(i), value));
    end
  endtask

  virtual task body();
    int unsigned flows[$];
    int unsigned flow_inv[$];
    int unsigned next_flow;
    int unsigned tenant;
    int unsigned left;
    longint      last_decision;

    read_knobs();
    nmt_tb_log::info($sformatf(
                     "%0d classes, %0d tenants each, %0d flows each, %0d frames each, unflagged %0d%%, replies %0d to %0d cycles",
                     classes_used, tenants_per_class, flows_per_tenant, frames_per_flow,
                     unflagged, reply_min, reply_max));
    bring_up();
    for (int c = 0; c < classes_used; c++)
      set_class_sigma(c, scenario_sigma(tenants_per_class * scenario_weight(INV_WEIGHT_ONE / 2)));
    start_collector();
    next_flow = 0;
    for (int c = 0; c < classes_used; c++)
      for (int t = 0; t < tenants_per_class; t++) begin
        tenant = c * tenants_per_class + t;
        flows.delete();
        flow_inv.delete();
        for (int f = 0; f < flows_per_tenant; f++) begin
          flows.push_back(next_flow);
          flow_inv.push_back(INV_WEIGHT_ONE << env.rng.below(3));
          next_flow++;
        end
        setup_tenant(tenant, c, INV_WEIGHT_ONE << env.rng.below(2), flows, flow_inv);
      end
    stop_collector();

    foreach (flow_tenant[flow])
      if (len_fixed != 0) frames(flow, frames_per_flow, len_fixed, len_fixed);
      else frames(flow, frames_per_flow, LEN_MIN, LEN_MAX);
    env.qm.unflagged_percent = unflagged;
    env.qm.reply_delay_min   = reply_min;
    env.qm.reply_delay_max   = reply_max;
    env.dma.pattern          = READY_ALWAYS;
    enable(1'b1);
    drain(drain_limit, "all frames");
    report_registers();
    enable(1'b0);
    close_checks(1'b1);

    // What is left, as the model holds it
    left = 0;
    foreach (flow_tenant[flow])
      if (env.qm.frames.exists(flow) && env.qm.frames[flow].size() != 0) begin
        left++;
        nmt_tb_log::info($sformatf(
                         "flow %0d of tenant %0d (class %0d): %0d frames left, model flow %s, tenant %s",
                         flow, flow_tenant[flow], tenant_class[flow_tenant[flow]],
                         env.qm.frames[flow].size(), flow_state_name(nmt_model_flow_state(flow)),
                         tenant_state_name(nmt_model_tenant_state(flow_tenant[flow]))));
      end
    last_decision = (grants_seen() == 0) ? -1 : decision_of(env.monitor.grants[grants_seen()-1]);
    nmt_tb_log::info($sformatf("%0d flows left, last decision in cycle %0d, %0d events accepted",
                               left, last_decision, env.qm.accepted));
  endtask

endclass
