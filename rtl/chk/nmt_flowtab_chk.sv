// ============================================================================
// nmt_flowtab_chk.sv : flow table port, phase and walk checks
// ============================================================================
module nmt_flowtab_chk
  import nmt_pkg::*;
  import nmt_flowtab_pkg::*;
#(
    parameter int unsigned NUM_FLOWS     = FLOWS,
    parameter int unsigned NUM_TENANTS   = TENANTS,
    parameter bit          RECORD_READ_2 = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic phase,
    input logic init_done,

    // Event intake
    input logic     evt_lookup_valid,
    input flow_id_t evt_lookup_flow,
    input logic     evt_lookup_rsp_valid,
    input logic     evt_status_rd_valid,
    input flow_id_t evt_status_rd_flow,
    input logic     evt_status_rsp_valid,
    input logic     evt_write_valid,
    input flow_id_t evt_write_flow,
    input logic     evt_rekey_rd_valid,
    input flow_id_t evt_rekey_rd_flow,
    input logic     evt_rekey_rsp_valid,
    input logic     evt_rekey_wr_valid,
    input flow_id_t evt_rekey_wr_flow,

    // Decisions and refills
    input logic     sched_grant_valid,
    input flow_id_t sched_grant_flow,
    input logic     sched_refill_rd_valid,
    input flow_id_t sched_refill_rd_flow,
    input logic     sched_refill_rsp_valid,
    input logic     sched_refill_wr_valid,
    input flow_id_t sched_refill_wr_flow,
    input logic     sched_push_valid,
    input flow_id_t sched_push_flow,

    // Releases
    input logic     rel_release_valid,
    input flow_id_t rel_release_flow,

    // Commands
    input logic        cmd_read_valid,
    input flow_id_t    cmd_read_flow,
    input logic        cmd_read_rsp_valid,
    input logic        cmd_write_valid,
    input flow_id_t    cmd_write_flow,
    input logic        cmd_write_status_en,
    input logic        cmd_write_tenant_en,
    input tenant_id_t  cmd_write_tenant,
    input logic        cmd_write_tags_en,
    input logic        cmd_link_valid,
    input logic        cmd_link_ready,
    input link_op_e    cmd_link_op,
    input flow_id_t    cmd_link_flow,
    input tenant_id_t  cmd_link_tenant,
    input logic        cmd_link_rsp_valid,
    input link_op_e    cmd_link_rsp_op,
    input flow_count_t cmd_link_rsp_count
);

  logic any_request;
  logic status_read;
  logic cmd_status_write;
  logic cmd_tags_write;
  logic link_accept;

  assign cmd_status_write = cmd_write_valid && cmd_write_status_en;
  assign cmd_tags_write = cmd_write_valid && cmd_write_tags_en;
  assign link_accept = cmd_link_valid && cmd_link_ready;

  // Record read 2 inputs are unconnected in a table built without it
  assign status_read = RECORD_READ_2 && evt_status_rd_valid;

  assign any_request      = evt_lookup_valid || status_read || evt_write_valid || evt_rekey_rd_valid
      || evt_rekey_wr_valid || sched_grant_valid || sched_refill_rd_valid
      || sched_refill_wr_valid || sched_push_valid || rel_release_valid || cmd_read_valid
      || cmd_write_valid || cmd_link_valid;

  // --------------------------------------------------------------------------
  // Slot phase and walk
  // --------------------------------------------------------------------------
  a_phase_toggles :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) |-> phase != $past(
      phase
  ))
  else $error("slot phase did not toggle");

  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done)
  else $error("init_done fell outside reset");

  a_done_in_reset :
  assert property (@(posedge clk) !rst_n |=> !init_done)
  else $error("init_done high after reset");

  a_idle_before_walk_end :
  assert property (@(posedge clk) !init_done |-> !any_request)
  else $error("flow table request before the end of the initialization walk");

  // --------------------------------------------------------------------------
  // Client phases
  // --------------------------------------------------------------------------
  // Event writes, re-key reads and writes and refill reads may come in
  // either phase, and the other clients keep to their own.
  a_grant_phase :
  assert property (@(posedge clk) disable iff (!rst_n) sched_grant_valid |-> phase == PHASE_0)
  else $error("grant write in phase 1");

  a_refill_write_phase :
  assert property (@(posedge clk) disable iff (!rst_n) sched_refill_wr_valid |-> phase == PHASE_0)
  else $error("refill write in phase 1");

  a_push_phase :
  assert property (@(posedge clk) disable iff (!rst_n) sched_push_valid |-> phase == PHASE_1)
  else $error("push write in phase 0");

  a_release_phase :
  assert property (@(posedge clk) disable iff (!rst_n) rel_release_valid |-> phase == PHASE_1)
  else $error("release write in phase 0");

  a_command_read_phase :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_read_valid |-> phase == PHASE_1)
  else $error("command read in phase 0");

  a_command_write_phase :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_write_valid |-> phase == PHASE_1)
  else $error("command write in phase 0");

  // --------------------------------------------------------------------------
  // RAM ports
  // --------------------------------------------------------------------------
  // Each shared RAM port serves at most one client per cycle.
  a_status_write0_once :
  assert property (@(posedge clk) $countones({evt_write_valid, cmd_status_write}) <= 1)
  else $error("status write port 0 used twice");

  a_status_write1_once :
  assert property (@(posedge clk) $countones({sched_grant_valid, rel_release_valid}) <= 1)
  else $error("status write port 1 used twice");

  a_status_write2_once :
  assert property (@(posedge clk) $countones({sched_refill_wr_valid, sched_push_valid}) <= 1)
  else $error("status write port 2 used twice");

  a_record_read1_once :
  assert property (@(posedge clk) $countones({sched_refill_rd_valid, cmd_read_valid}) <= 1)
  else $error("record read port 1 used twice");

  a_tags_write_once :
  assert property (@(posedge clk) $countones({evt_rekey_wr_valid, cmd_tags_write}) <= 1)
  else $error("tags write port used twice");

  a_tags_read_once :
  assert property (@(posedge clk) $countones({sched_refill_rd_valid, cmd_read_valid}) <= 1)
  else $error("tags read port 1 used twice");

  // --------------------------------------------------------------------------
  // Flow and tenant ranges
  // --------------------------------------------------------------------------
  function automatic logic flow_ok(input logic valid, input flow_id_t flow);
    return !valid || (32'(flow) < NUM_FLOWS);
  endfunction

  a_flow_range :
  assert property (@(posedge clk) disable iff (!rst_n) flow_ok(
      evt_lookup_valid, evt_lookup_flow
  ) && flow_ok(
      status_read, evt_status_rd_flow
  ) && flow_ok(
      evt_write_valid, evt_write_flow
  ) && flow_ok(
      evt_rekey_rd_valid, evt_rekey_rd_flow
  ) && flow_ok(
      evt_rekey_wr_valid, evt_rekey_wr_flow
  ) && flow_ok(
      sched_grant_valid, sched_grant_flow
  ) && flow_ok(
      sched_refill_rd_valid, sched_refill_rd_flow
  ) && flow_ok(
      sched_refill_wr_valid, sched_refill_wr_flow
  ) && flow_ok(
      sched_push_valid, sched_push_flow
  ) && flow_ok(
      rel_release_valid, rel_release_flow
  ) && flow_ok(
      cmd_read_valid, cmd_read_flow
  ) && flow_ok(
      cmd_write_valid, cmd_write_flow
  ) && flow_ok(
      cmd_link_valid, cmd_link_flow
  ))
  else $error("flow id beyond NUM_FLOWS");

  a_tenant_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!cmd_link_valid || (32'(cmd_link_tenant) < NUM_TENANTS))
      && (!(cmd_write_valid && cmd_write_tenant_en) || (32'(cmd_write_tenant) < NUM_TENANTS)))
  else $error("tenant id beyond NUM_TENANTS");

  // --------------------------------------------------------------------------
  // Read latency
  // --------------------------------------------------------------------------
  a_lookup_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_lookup_valid |-> ##2 evt_lookup_rsp_valid)
  else $error("lookup response missing");

  a_status_latency :
  assert property (@(posedge clk) disable iff (!rst_n) status_read |-> ##2 evt_status_rsp_valid)
  else $error("status read response missing");

  a_status_response_only :
  assert property (@(posedge clk) disable iff (!rst_n) evt_status_rsp_valid |-> $past(
      status_read, 2
  ))
  else $error("status response without a read");

  a_refill_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_refill_rd_valid |-> ##2 sched_refill_rsp_valid)
  else $error("refill response missing");

  a_rekey_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_rekey_rd_valid |-> ##2 evt_rekey_rsp_valid)
  else $error("re-key response missing");

  a_command_latency :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_read_valid |-> ##2 cmd_read_rsp_valid)
  else $error("command read response missing");

  // --------------------------------------------------------------------------
  // Tenant flow lists
  // --------------------------------------------------------------------------
  // verilog_format: off
  property p_link_held;
    @(posedge clk) disable iff (!rst_n) cmd_link_valid && !cmd_link_ready |=>
        cmd_link_valid && $stable(cmd_link_op) && $stable(cmd_link_flow) && $stable(cmd_link_tenant);
  endproperty
  // verilog_format: on

  a_link_held :
  assert property (p_link_held)
  else $error("link request changed before it was taken");

  a_link_response :
  assert property (@(posedge clk) disable iff (!rst_n) link_accept |=> cmd_link_rsp_valid)
  else $error("link response missing");

  a_link_response_only :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_link_rsp_valid |-> $past(link_accept))
  else $error("link response without a request");

  a_link_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_link_rsp_valid && (cmd_link_rsp_op == LINK_READ_TENANT)
      |-> 32'(cmd_link_rsp_count) <= MAX_CHILDREN)
  else $error("tenant holds %0d flows", cmd_link_rsp_count);

  a_link_add_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_link_rsp_valid && (cmd_link_rsp_op == LINK_ADD) |-> 32'(cmd_link_rsp_count) < MAX_CHILDREN)
  else $error("flow added to a tenant that holds %0d flows", cmd_link_rsp_count);

  a_link_remove_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_link_rsp_valid && (cmd_link_rsp_op == LINK_REMOVE) |-> cmd_link_rsp_count != '0)
  else $error("flow removed from a tenant that holds none");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_write_collision :
  cover property (@(posedge clk) disable iff (!rst_n)
      evt_write_valid && sched_grant_valid && (evt_write_flow == sched_grant_flow));

  c_lookup_after_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      sched_grant_valid ##1 evt_lookup_valid && (evt_lookup_flow == $past(
      sched_grant_flow
  )));

  c_link_busy :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_link_valid && !cmd_link_ready);

  c_event_write_phase_1 :
  cover property (@(posedge clk) disable iff (!rst_n) evt_write_valid && (phase == PHASE_1));

  c_refill_read_phase_1 :
  cover property (@(posedge clk) disable iff (!rst_n) sched_refill_rd_valid && (phase == PHASE_1));

  c_status_read_after_grant :
  cover property (@(posedge clk) disable iff (!rst_n)
      sched_grant_valid ##1 status_read && (evt_status_rd_flow == $past(
      sched_grant_flow
  )));

endmodule

`ifndef SYNTHESIS
bind nmt_flowtab nmt_flowtab_chk #(
    .NUM_FLOWS    (NUM_FLOWS),
    .NUM_TENANTS  (NUM_TENANTS),
    .RECORD_READ_2(RECORD_READ_2)
) u_flowtab_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .phase                 (phase),
    .init_done             (init_done),
    .evt_lookup_valid      (evt.lookup_valid),
    .evt_lookup_flow       (evt.lookup_flow),
    .evt_lookup_rsp_valid  (evt.lookup_rsp_valid),
    .evt_status_rd_valid   (evt.status_rd_valid),
    .evt_status_rd_flow    (evt.status_rd_flow),
    .evt_status_rsp_valid  (evt.status_rsp_valid),
    .evt_write_valid       (evt.write_valid),
    .evt_write_flow        (evt.write_flow),
    .evt_rekey_rd_valid    (evt.rekey_rd_valid),
    .evt_rekey_rd_flow     (evt.rekey_rd_flow),
    .evt_rekey_rsp_valid   (evt.rekey_rsp_valid),
    .evt_rekey_wr_valid    (evt.rekey_wr_valid),
    .evt_rekey_wr_flow     (evt.rekey_wr_flow),
    .sched_grant_valid     (sched.grant_valid),
    .sched_grant_flow      (sched.grant_flow),
    .sched_refill_rd_valid (sched.refill_rd_valid),
    .sched_refill_rd_flow  (sched.refill_rd_flow),
    .sched_refill_rsp_valid(sched.refill_rsp_valid),
    .sched_refill_wr_valid (sched.refill_wr_valid),
    .sched_refill_wr_flow  (sched.refill_wr_flow),
    .sched_push_valid      (sched.push_valid),
    .sched_push_flow       (sched.push_flow),
    .rel_release_valid     (rel.release_valid),
    .rel_release_flow      (rel.release_flow),
    .cmd_read_valid        (cmd.read_valid),
    .cmd_read_flow         (cmd.read_flow),
    .cmd_read_rsp_valid    (cmd.read_rsp_valid),
    .cmd_write_valid       (cmd.write_valid),
    .cmd_write_flow        (cmd.write_flow),
    .cmd_write_status_en   (cmd.write_status_en),
    .cmd_write_tenant_en   (cmd.write_tenant_en),
    .cmd_write_tenant      (cmd.write_tenant),
    .cmd_write_tags_en     (cmd.write_tags_en),
    .cmd_link_valid        (cmd.link_valid),
    .cmd_link_ready        (cmd.link_ready),
    .cmd_link_op           (cmd.link_op),
    .cmd_link_flow         (cmd.link_flow),
    .cmd_link_tenant       (cmd.link_tenant),
    .cmd_link_rsp_valid    (cmd.link_rsp_valid),
    .cmd_link_rsp_op       (cmd.link_rsp_op),
    .cmd_link_rsp_count    (cmd.link_rsp_count)
);
`endif
