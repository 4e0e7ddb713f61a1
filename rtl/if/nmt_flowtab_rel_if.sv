// ============================================================================
// nmt_flowtab_rel_if.sv : flow table port of the release list
// ============================================================================
interface nmt_flowtab_rel_if;
  import nmt_pkg::*;
  import nmt_flowtab_pkg::*;

  // Slot phase and walk status
  logic         phase;
  logic         init_done;

  // Release status write, phase 1
  logic         release_valid;
  flow_id_t     release_flow;
  flow_status_t release_status;

  modport store(
      output phase,
      output init_done,
      input release_valid,
      input release_flow,
      input release_status
  );

  modport client(
      input phase,
      input init_done,
      output release_valid,
      output release_flow,
      output release_status
  );

  modport monitor(
      input phase,
      input init_done,
      input release_valid,
      input release_flow,
      input release_status
  );

endinterface
