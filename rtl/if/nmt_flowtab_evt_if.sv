// ============================================================================
// nmt_flowtab_evt_if.sv : flow table ports of the event intake
// ============================================================================
interface nmt_flowtab_evt_if;
  import nmt_pkg::*;
  import nmt_flowtab_pkg::*;

  // Slot phase and walk status
  logic         phase;
  logic         init_done;

  // Lookup, every cycle
  logic         lookup_valid;
  flow_id_t     lookup_flow;
  logic         lookup_rsp_valid;
  flow_status_t lookup_rsp_status;
  tenant_id_t   lookup_rsp_tenant;
  len_t         lookup_rsp_len;

  // Status read of a flow of an active tenant, every cycle. It is served
  // only by a table built with RECORD_READ_2, and a client without it
  // leaves these signals unconnected.
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off UNUSEDSIGNAL */
  logic         status_rd_valid;
  flow_id_t     status_rd_flow;
  logic         status_rsp_valid;
  flow_status_t status_rsp_status;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNDRIVEN */

  // Status and head length write, every cycle
  logic         write_valid;
  flow_id_t     write_flow;
  flow_status_t write_status;
  logic         write_len_en;
  len_t         write_len;

  // Re-key read and write, every cycle
  logic         rekey_rd_valid;
  flow_id_t     rekey_rd_flow;
  logic         rekey_rsp_valid;
  flow_tags_t   rekey_rsp_tags;
  logic         rekey_wr_valid;
  flow_id_t     rekey_wr_flow;
  flow_tags_t   rekey_wr_tags;

  modport store(
      output phase,
      output init_done,
      input lookup_valid,
      input lookup_flow,
      output lookup_rsp_valid,
      output lookup_rsp_status,
      output lookup_rsp_tenant,
      output lookup_rsp_len,
      input status_rd_valid,
      input status_rd_flow,
      output status_rsp_valid,
      output status_rsp_status,
      input write_valid,
      input write_flow,
      input write_status,
      input write_len_en,
      input write_len,
      input rekey_rd_valid,
      input rekey_rd_flow,
      output rekey_rsp_valid,
      output rekey_rsp_tags,
      input rekey_wr_valid,
      input rekey_wr_flow,
      input rekey_wr_tags
  );

  modport client(
      input phase,
      input init_done,
      output lookup_valid,
      output lookup_flow,
      input lookup_rsp_valid,
      input lookup_rsp_status,
      input lookup_rsp_tenant,
      input lookup_rsp_len,
      output status_rd_valid,
      output status_rd_flow,
      input status_rsp_valid,
      input status_rsp_status,
      output write_valid,
      output write_flow,
      output write_status,
      output write_len_en,
      output write_len,
      output rekey_rd_valid,
      output rekey_rd_flow,
      input rekey_rsp_valid,
      input rekey_rsp_tags,
      output rekey_wr_valid,
      output rekey_wr_flow,
      output rekey_wr_tags
  );

  modport monitor(
      input phase,
      input init_done,
      input lookup_valid,
      input lookup_flow,
      input lookup_rsp_valid,
      input lookup_rsp_status,
      input lookup_rsp_tenant,
      input lookup_rsp_len,
      input status_rd_valid,
      input status_rd_flow,
      input status_rsp_valid,
      input status_rsp_status,
      input write_valid,
      input write_flow,
      input write_status,
      input write_len_en,
      input write_len,
      input rekey_rd_valid,
      input rekey_rd_flow,
      input rekey_rsp_valid,
      input rekey_rsp_tags,
      input rekey_wr_valid,
      input rekey_wr_flow,
      input rekey_wr_tags
  );

endinterface
