// ============================================================================
// nmt_flowtab_harness.sv : nmt_flowtab with flat ports for unit lint and test
// ============================================================================
module nmt_flowtab_harness
  import nmt_pkg::*;
  import nmt_flowtab_pkg::*;
#(
    parameter int unsigned NUM_FLOWS     = FLOWS,
    parameter int unsigned NUM_TENANTS   = TENANTS,
    parameter bit          RECORD_READ_2 = 1'b1
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Slot phase and walk status seen by each client
    output logic [3:0] client_phase,
    output logic [3:0] client_init_done,

    // Event intake
    input  logic         evt_lookup_valid,
    input  flow_id_t     evt_lookup_flow,
    output logic         evt_lookup_rsp_valid,
    output flow_status_t evt_lookup_rsp_status,
    output tenant_id_t   evt_lookup_rsp_tenant,
    output len_t         evt_lookup_rsp_len,
    input  logic         evt_status_rd_valid,
    input  flow_id_t     evt_status_rd_flow,
    output logic         evt_status_rsp_valid,
    output flow_status_t evt_status_rsp_status,
    input  logic         evt_write_valid,
    input  flow_id_t     evt_write_flow,
    input  flow_status_t evt_write_status,
    input  logic         evt_write_len_en,
    input  len_t         evt_write_len,
    input  logic         evt_rekey_rd_valid,
    input  flow_id_t     evt_rekey_rd_flow,
    output logic         evt_rekey_rsp_valid,
    output flow_tags_t   evt_rekey_rsp_tags,
    input  logic         evt_rekey_wr_valid,
    input  flow_id_t     evt_rekey_wr_flow,
    input  flow_tags_t   evt_rekey_wr_tags,

    // Decisions and refills
    input  logic         sched_grant_valid,
    input  flow_id_t     sched_grant_flow,
    input  flow_status_t sched_grant_status,
    input  logic         sched_refill_rd_valid,
    input  flow_id_t     sched_refill_rd_flow,
    output logic         sched_refill_rsp_valid,
    output flow_status_t sched_refill_rsp_status,
    output tenant_id_t   sched_refill_rsp_tenant,
    output len_t         sched_refill_rsp_len,
    output flow_tags_t   sched_refill_rsp_tags,
    input  logic         sched_refill_wr_valid,
    input  flow_id_t     sched_refill_wr_flow,
    input  flow_status_t sched_refill_wr_status,
    input  logic         sched_push_valid,
    input  flow_id_t     sched_push_flow,
    input  flow_status_t sched_push_status,

    // Releases
    input logic         rel_release_valid,
    input flow_id_t     rel_release_flow,
    input flow_status_t rel_release_status,

    // Commands
    input  logic         cmd_read_valid,
    input  flow_id_t     cmd_read_flow,
    output logic         cmd_read_rsp_valid,
    output flow_status_t cmd_read_rsp_status,
    output tenant_id_t   cmd_read_rsp_tenant,
    output len_t         cmd_read_rsp_len,
    output flow_tags_t   cmd_read_rsp_tags,
    input  logic         cmd_write_valid,
    input  flow_id_t     cmd_write_flow,
    input  logic         cmd_write_status_en,
    input  flow_status_t cmd_write_status,
    input  logic         cmd_write_tenant_en,
    input  tenant_id_t   cmd_write_tenant,
    input  logic         cmd_write_tags_en,
    input  flow_tags_t   cmd_write_tags,
    input  logic         cmd_link_valid,
    output logic         cmd_link_ready,
    input  link_op_e     cmd_link_op,
    input  flow_id_t     cmd_link_flow,
    input  tenant_id_t   cmd_link_tenant,
    output logic         cmd_link_rsp_valid,
    output link_op_e     cmd_link_rsp_op,
    output flow_link_t   cmd_link_rsp_head,
    output flow_count_t  cmd_link_rsp_count,
    output flow_link_t   cmd_link_rsp_next
);

  nmt_flowtab_evt_if evt ();

  nmt_flowtab_sched_if sched ();

  nmt_flowtab_rel_if rel ();

  nmt_flowtab_cmd_if cmd ();

  // --------------------------------------------------------------------------
  // Event intake
  // --------------------------------------------------------------------------
  assign evt.lookup_valid        = evt_lookup_valid;
  assign evt.lookup_flow         = evt_lookup_flow;
  assign evt_lookup_rsp_valid    = evt.lookup_rsp_valid;
  assign evt_lookup_rsp_status   = evt.lookup_rsp_status;
  assign evt_lookup_rsp_tenant   = evt.lookup_rsp_tenant;
  assign evt_lookup_rsp_len      = evt.lookup_rsp_len;
  assign evt.status_rd_valid     = evt_status_rd_valid;
  assign evt.status_rd_flow      = evt_status_rd_flow;
  assign evt_status_rsp_valid    = evt.status_rsp_valid;
  assign evt_status_rsp_status   = evt.status_rsp_status;
  assign evt.write_valid         = evt_write_valid;
  assign evt.write_flow          = evt_write_flow;
  assign evt.write_status        = evt_write_status;
  assign evt.write_len_en        = evt_write_len_en;
  assign evt.write_len           = evt_write_len;
  assign evt.rekey_rd_valid      = evt_rekey_rd_valid;
  assign evt.rekey_rd_flow       = evt_rekey_rd_flow;
  assign evt_rekey_rsp_valid     = evt.rekey_rsp_valid;
  assign evt_rekey_rsp_tags      = evt.rekey_rsp_tags;
  assign evt.rekey_wr_valid      = evt_rekey_wr_valid;
  assign evt.rekey_wr_flow       = evt_rekey_wr_flow;
  assign evt.rekey_wr_tags       = evt_rekey_wr_tags;

  // --------------------------------------------------------------------------
  // Decisions and refills
  // --------------------------------------------------------------------------
  assign sched.grant_valid       = sched_grant_valid;
  assign sched.grant_flow        = sched_grant_flow;
  assign sched.grant_status      = sched_grant_status;
  assign sched.refill_rd_valid   = sched_refill_rd_valid;
  assign sched.refill_rd_flow    = sched_refill_rd_flow;
  assign sched_refill_rsp_valid  = sched.refill_rsp_valid;
  assign sched_refill_rsp_status = sched.refill_rsp_status;
  assign sched_refill_rsp_tenant = sched.refill_rsp_tenant;
  assign sched_refill_rsp_len    = sched.refill_rsp_len;
  assign sched_refill_rsp_tags   = sched.refill_rsp_tags;
  assign sched.refill_wr_valid   = sched_refill_wr_valid;
  assign sched.refill_wr_flow    = sched_refill_wr_flow;
  assign sched.refill_wr_status  = sched_refill_wr_status;
  assign sched.push_valid        = sched_push_valid;
  assign sched.push_flow         = sched_push_flow;
  assign sched.push_status       = sched_push_status;

  // --------------------------------------------------------------------------
  // Releases and commands
  // --------------------------------------------------------------------------
  assign rel.release_valid       = rel_release_valid;
  assign rel.release_flow        = rel_release_flow;
  assign rel.release_status      = rel_release_status;

  assign cmd.read_valid          = cmd_read_valid;
  assign cmd.read_flow           = cmd_read_flow;
  assign cmd_read_rsp_valid      = cmd.read_rsp_valid;
  assign cmd_read_rsp_status     = cmd.read_rsp_status;
  assign cmd_read_rsp_tenant     = cmd.read_rsp_tenant;
  assign cmd_read_rsp_len        = cmd.read_rsp_len;
  assign cmd_read_rsp_tags       = cmd.read_rsp_tags;
  assign cmd.write_valid         = cmd_write_valid;
  assign cmd.write_flow          = cmd_write_flow;
  assign cmd.write_status_en     = cmd_write_status_en;
  assign cmd.write_status        = cmd_write_status;
  assign cmd.write_tenant_en     = cmd_write_tenant_en;
  assign cmd.write_tenant        = cmd_write_tenant;
  assign cmd.write_tags_en       = cmd_write_tags_en;
  assign cmd.write_tags          = cmd_write_tags;
  assign cmd.link_valid          = cmd_link_valid;
  assign cmd_link_ready          = cmd.link_ready;
  assign cmd.link_op             = cmd_link_op;
  assign cmd.link_flow           = cmd_link_flow;
  assign cmd.link_tenant         = cmd_link_tenant;
  assign cmd_link_rsp_valid      = cmd.link_rsp_valid;
  assign cmd_link_rsp_op         = cmd.link_rsp_op;
  assign cmd_link_rsp_head       = cmd.link_rsp_head;
  assign cmd_link_rsp_count      = cmd.link_rsp_count;
  assign cmd_link_rsp_next       = cmd.link_rsp_next;

  assign client_phase            = {cmd.phase, rel.phase, sched.phase, evt.phase};
  assign client_init_done        = {cmd.init_done, rel.init_done, sched.init_done, evt.init_done};

  nmt_flowtab #(
      .NUM_FLOWS    (NUM_FLOWS),
      .NUM_TENANTS  (NUM_TENANTS),
      .RECORD_READ_2(RECORD_READ_2)
  ) u_flowtab (
      .clk      (clk),
      .rst_n    (rst_n),
      .evt      (evt.store),
      .sched    (sched.store),
      .rel      (rel.store),
      .cmd      (cmd.store),
      .init_done(init_done)
  );

endmodule
