// ============================================================================
// nmt_flowtab_cmd_if.sv : flow table ports of the command sequencer
// ============================================================================
interface nmt_flowtab_cmd_if;
  import nmt_pkg::*;
  import nmt_flowtab_pkg::*;

  // Slot phase and walk status
  logic         phase;
  logic         init_done;

  // Record read, phase 1
  logic         read_valid;
  flow_id_t     read_flow;
  logic         read_rsp_valid;
  flow_status_t read_rsp_status;
  tenant_id_t   read_rsp_tenant;
  len_t         read_rsp_len;
  flow_tags_t   read_rsp_tags;

  // Record write with field enables, phase 1
  logic         write_valid;
  flow_id_t     write_flow;
  logic         write_status_en;
  flow_status_t write_status;
  logic         write_tenant_en;
  tenant_id_t   write_tenant;
  logic         write_tags_en;
  flow_tags_t   write_tags;

  // Tenant flow lists
  logic         link_valid;
  logic         link_ready;
  link_op_e     link_op;
  flow_id_t     link_flow;
  tenant_id_t   link_tenant;
  logic         link_rsp_valid;
  link_op_e     link_rsp_op;
  flow_link_t   link_rsp_head;
  flow_count_t  link_rsp_count;
  flow_link_t   link_rsp_next;

  modport store(
      output phase,
      output init_done,
      input read_valid,
      input read_flow,
      output read_rsp_valid,
      output read_rsp_status,
      output read_rsp_tenant,
      output read_rsp_len,
      output read_rsp_tags,
      input write_valid,
      input write_flow,
      input write_status_en,
      input write_status,
      input write_tenant_en,
      input write_tenant,
      input write_tags_en,
      input write_tags,
      input link_valid,
      output link_ready,
      input link_op,
      input link_flow,
      input link_tenant,
      output link_rsp_valid,
      output link_rsp_op,
      output link_rsp_head,
      output link_rsp_count,
      output link_rsp_next
  );

  modport client(
      input phase,
      input init_done,
      output read_valid,
      output read_flow,
      input read_rsp_valid,
      input read_rsp_status,
      input read_rsp_tenant,
      input read_rsp_len,
      input read_rsp_tags,
      output write_valid,
      output write_flow,
      output write_status_en,
      output write_status,
      output write_tenant_en,
      output write_tenant,
      output write_tags_en,
      output write_tags,
      output link_valid,
      input link_ready,
      output link_op,
      output link_flow,
      output link_tenant,
      input link_rsp_valid,
      input link_rsp_op,
      input link_rsp_head,
      input link_rsp_count,
      input link_rsp_next
  );

  modport monitor(
      input phase,
      input init_done,
      input read_valid,
      input read_flow,
      input read_rsp_valid,
      input read_rsp_status,
      input read_rsp_tenant,
      input read_rsp_len,
      input read_rsp_tags,
      input write_valid,
      input write_flow,
      input write_status_en,
      input write_status,
      input write_tenant_en,
      input write_tenant,
      input write_tags_en,
      input write_tags,
      input link_valid,
      input link_ready,
      input link_op,
      input link_flow,
      input link_tenant,
      input link_rsp_valid,
      input link_rsp_op,
      input link_rsp_head,
      input link_rsp_count,
      input link_rsp_next
  );

endinterface
