// ============================================================================
// nmt_evt_if.sv : event jobs and grant FIFO to the scheduler
// ============================================================================
interface nmt_evt_if;
  import nmt_pkg::*;
  import nmt_sched_pkg::*;

  // Cycle count, from the scheduler
  cycle_t     now;

  // Event jobs in visibility order
  logic       event_arriving;
  logic       event_valid;
  event_job_t event_head;
  logic       event_pop;

  // Grant FIFO entry, written in decision order
  logic       grant_push;
  grant_t     grant;
  logic       grant_room;

  modport evt(
      input now,
      output event_arriving,
      output event_valid,
      output event_head,
      input event_pop,
      input grant_push,
      input grant,
      output grant_room
  );

  modport sched(
      output now,
      input event_arriving,
      input event_valid,
      input event_head,
      output event_pop,
      output grant_push,
      output grant,
      input grant_room
  );

  modport monitor(
      input now,
      input event_arriving,
      input event_valid,
      input event_head,
      input event_pop,
      input grant_push,
      input grant,
      input grant_room
  );

endinterface
