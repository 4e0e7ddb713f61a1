// ============================================================================
// nmt_root_if.sv : class root to scheduler, events, control and registers
// ============================================================================
interface nmt_root_if;
  import nmt_pkg::*;

  // Register values as written, before the visibility delay
  logic                        enable;
  logic      [    CLASSES-1:0] class_enable;
  logic      [    CLASSES-1:0] class_shape;
  rate_t                       class_rate          [CLASSES];
  logic      [    BURST_W-1:0] class_burst         [CLASSES];
  logic      [ INFLIGHT_W-1:0] class_inflight_limit[CLASSES];
  logic      [ TIME_INC_W-1:0] time_inc;

  // Pause after the synchronizer
  logic      [    CLASSES-1:0] xoff_sync;

  // Class status and completion error
  logic      [    CLASSES-1:0] xoff_seen;
  logic                        cpl_underflow;

  // Class offer, decision and its charge
  logic      [    CLASSES-1:0] class_listed;
  logic      [    CLASSES-1:0] class_open;
  logic      [    CLASSES-1:0] class_ready;
  logic                        take_valid;
  class_id_t                   take_class;
  logic                        dec_valid;
  logic                        charge_valid;
  len_t                        charge_len;

  // Accepted completions
  logic                        cpl_valid;
  class_id_t                   cpl_class;
  logic      [CPL_BYTES_W-1:0] cpl_bytes;

  modport root(
      input enable,
      input class_enable,
      input class_shape,
      input class_rate,
      input class_burst,
      input class_inflight_limit,
      input time_inc,
      input xoff_sync,
      output xoff_seen,
      output cpl_underflow,
      input class_listed,
      output class_open,
      output class_ready,
      output take_valid,
      output take_class,
      input dec_valid,
      input charge_valid,
      input charge_len,
      input cpl_valid,
      input cpl_class,
      input cpl_bytes
  );

  modport sched(
      output class_listed,
      input take_valid,
      input take_class,
      output dec_valid,
      output charge_valid,
      output charge_len
  );

  modport evt(output cpl_valid, output cpl_class, output cpl_bytes);

  modport ctl(input class_open, input take_class, input dec_valid);

  modport regs(
      output enable,
      output class_enable,
      output class_shape,
      output class_rate,
      output class_burst,
      output class_inflight_limit,
      output time_inc,
      output xoff_sync,
      input xoff_seen,
      input cpl_underflow
  );

  modport monitor(
      input enable,
      input class_enable,
      input class_shape,
      input class_rate,
      input class_burst,
      input class_inflight_limit,
      input time_inc,
      input xoff_sync,
      input xoff_seen,
      input cpl_underflow,
      input class_listed,
      input class_open,
      input class_ready,
      input take_valid,
      input take_class,
      input dec_valid,
      input charge_valid,
      input charge_len,
      input cpl_valid,
      input cpl_class,
      input cpl_bytes
  );

endinterface
