// ============================================================================
// nmt_csr_if.sv : register file to scheduler units
// ============================================================================
interface nmt_csr_if #(
    parameter int unsigned PERF_SOURCES = 3,
    parameter int unsigned ARG_WORDS    = 6,
    parameter int unsigned WEIGHT_SUM_W = 43
);
  import nmt_pkg::*;

  // Global enable and time base
  logic                           enable;
  time_t                          time_now;
  logic        [  TIME_INC_W-1:0] time_inc;
  logic                           time_inc_room;

  // Class configuration
  logic        [     CLASSES-1:0] class_enable;
  logic        [     CLASSES-1:0] class_shape;
  rate_t                          class_rate          [CLASSES];
  logic        [     BURST_W-1:0] class_burst         [CLASSES];
  logic        [  INFLIGHT_W-1:0] class_inflight_limit[CLASSES];
  logic        [            31:0] class_age_limit     [CLASSES];
  sigma_t                         class_sigma         [CLASSES];

  // Command queue output, and a pulse in each command's acceptance cycle.
  // Only the sequencer reads the pulse, so a register-file build without
  // one leaves it unread.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           cmd_accepted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           cmd_valid;
  logic                           cmd_ready;
  cmd_op_e                        cmd_opcode;
  logic        [ARG_WORDS*32-1:0] cmd_args;

  // Command results, in command order
  logic                           result_valid;
  cmd_result_t                    result;
  logic        [            31:0] result_time;

  // Status and class weight sums
  logic                           init_done;
  logic        [     CLASSES-1:0] class_xoff;
  logic        [WEIGHT_SUM_W-1:0] class_weight_sum    [CLASSES];

  // Alarms and errors, one pulse per occurrence
  logic        [     CLASSES-1:0] class_alarm;
  logic        [       ERR_W-1:0] error_event;

  // Counter events
  logic                           grant;
  class_id_t                      grant_class;
  len_t                           grant_len;
  logic        [PERF_SOURCES-1:0] replay;
  logic        [PERF_SOURCES-1:0] bank_stall;
  logic                           event_dropped;
  logic                           command_refused;
  logic                           hazard_stall;
  logic                           decision_wait;
  logic                           pending_full;
  logic                           command_slot;

  modport csr(
      output enable,
      output time_now,
      output time_inc,
      input time_inc_room,
      output class_enable,
      output class_shape,
      output class_rate,
      output class_burst,
      output class_inflight_limit,
      output class_age_limit,
      output class_sigma,
      output cmd_accepted,
      output cmd_valid,
      input cmd_ready,
      output cmd_opcode,
      output cmd_args,
      input result_valid,
      input result,
      input result_time,
      input init_done,
      input class_xoff,
      input class_alarm,
      input class_weight_sum,
      input error_event,
      input grant,
      input grant_class,
      input grant_len,
      input replay,
      input bank_stall,
      input event_dropped,
      input command_refused,
      input hazard_stall,
      input decision_wait,
      input pending_full,
      input command_slot
  );

  modport unit(
      input enable,
      input time_now,
      input time_inc,
      output time_inc_room,
      input class_enable,
      input class_shape,
      input class_rate,
      input class_burst,
      input class_inflight_limit,
      input class_age_limit,
      input class_sigma,
      input cmd_accepted,
      input cmd_valid,
      output cmd_ready,
      input cmd_opcode,
      input cmd_args,
      output result_valid,
      output result,
      output result_time,
      output init_done,
      output class_xoff,
      output class_alarm,
      output class_weight_sum,
      output error_event,
      output grant,
      output grant_class,
      output grant_len,
      output replay,
      output bank_stall,
      output event_dropped,
      output command_refused,
      output hazard_stall,
      output decision_wait,
      output pending_full,
      output command_slot
  );

  modport ctl(
      input time_now,
      input class_age_limit,
      input class_sigma,
      input cmd_accepted,
      input cmd_valid,
      output cmd_ready,
      input cmd_opcode,
      input cmd_args,
      output result_valid,
      output result,
      output result_time,
      input init_done,
      output class_weight_sum,
      output class_alarm,
      output command_refused
  );

  modport monitor(
      input enable,
      input time_now,
      input time_inc,
      input time_inc_room,
      input class_enable,
      input class_shape,
      input class_rate,
      input class_burst,
      input class_inflight_limit,
      input class_age_limit,
      input class_sigma,
      input cmd_accepted,
      input cmd_valid,
      input cmd_ready,
      input cmd_opcode,
      input cmd_args,
      input result_valid,
      input result,
      input result_time,
      input init_done,
      input class_xoff,
      input class_alarm,
      input class_weight_sum,
      input error_event,
      input grant,
      input grant_class,
      input grant_len,
      input replay,
      input bank_stall,
      input event_dropped,
      input command_refused,
      input hazard_stall,
      input decision_wait,
      input pending_full,
      input command_slot
  );

endinterface
