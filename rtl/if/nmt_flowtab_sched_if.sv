// ============================================================================
// nmt_flowtab_sched_if.sv : flow table ports of decisions and refills
// ============================================================================
interface nmt_flowtab_sched_if;
  import nmt_pkg::*;
  import nmt_flowtab_pkg::*;

  // Slot phase and walk status
  logic         phase;
  logic         init_done;

  // Grant status write, phase 0
  logic         grant_valid;
  flow_id_t     grant_flow;
  flow_status_t grant_status;

  // Refill read in either phase, status write in phase 0
  logic         refill_rd_valid;
  flow_id_t     refill_rd_flow;
  logic         refill_rsp_valid;
  flow_status_t refill_rsp_status;
  tenant_id_t   refill_rsp_tenant;
  len_t         refill_rsp_len;

  // Tags of the refilled head, read with its record
  /* verilator lint_off UNUSEDSIGNAL */
  flow_tags_t   refill_rsp_tags;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         refill_wr_valid;
  flow_id_t     refill_wr_flow;
  flow_status_t refill_wr_status;

  // Push status write, phase 1
  logic         push_valid;
  flow_id_t     push_flow;
  flow_status_t push_status;

  modport store(
      output phase,
      output init_done,
      input grant_valid,
      input grant_flow,
      input grant_status,
      input refill_rd_valid,
      input refill_rd_flow,
      output refill_rsp_valid,
      output refill_rsp_status,
      output refill_rsp_tenant,
      output refill_rsp_len,
      output refill_rsp_tags,
      input refill_wr_valid,
      input refill_wr_flow,
      input refill_wr_status,
      input push_valid,
      input push_flow,
      input push_status
  );

  modport client(
      input phase,
      input init_done,
      output grant_valid,
      output grant_flow,
      output grant_status,
      output refill_rd_valid,
      output refill_rd_flow,
      input refill_rsp_valid,
      input refill_rsp_status,
      input refill_rsp_tenant,
      input refill_rsp_len,
      input refill_rsp_tags,
      output refill_wr_valid,
      output refill_wr_flow,
      output refill_wr_status,
      output push_valid,
      output push_flow,
      output push_status
  );

  modport monitor(
      input phase,
      input init_done,
      input grant_valid,
      input grant_flow,
      input grant_status,
      input refill_rd_valid,
      input refill_rd_flow,
      input refill_rsp_valid,
      input refill_rsp_status,
      input refill_rsp_tenant,
      input refill_rsp_len,
      input refill_rsp_tags,
      input refill_wr_valid,
      input refill_wr_flow,
      input refill_wr_status,
      input push_valid,
      input push_flow,
      input push_status
  );

endinterface
