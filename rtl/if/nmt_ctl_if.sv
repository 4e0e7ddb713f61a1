// ============================================================================
// nmt_ctl_if.sv : command effects from the sequencer to the scheduler
// ============================================================================
interface nmt_ctl_if;
  import nmt_pkg::*;

  // Command effect, in its effect cycle, announced one cycle ahead
  logic                      apply_soon;
  logic                      apply_valid;
  logic                      apply_hold;
  cmd_op_e                   apply_op;
  flow_id_t                  apply_flow;
  tenant_id_t                apply_tenant;
  tenant_id_t                apply_tenant_new;
  class_id_t                 apply_class;
  inv_weight_t               apply_inv_weight;
  sigma_t                    apply_sigma;
  rate_t                     apply_rate;
  inv_rate_t                 apply_inv_rate;
  logic        [BURST_W-1:0] apply_burst;
  inv_rate_t                 apply_pace_inv_rate;

  // Flow made free, or left with its removal pending, after the effect
  logic                      note_valid;
  logic                      note_ready;
  flow_id_t                  note_flow;
  logic                      note_free;

  // Flush walk in progress, and its end
  logic                      flush_busy;

  // Class listed by the sequencer after its logical listing cycle, with the
  // cycles since that one
  logic                      listing_valid;
  class_id_t                 listing_class;
  logic        [       31:0] listing_lag;

  // Classes with a listed tenant once the tenant of a decision in flight
  // has left its class
  logic        [CLASSES-1:0] alarm_listed;

  // Scheduler walk finished
  logic                      sched_init_done;

  modport ctl(
      output apply_soon,
      output apply_valid,
      input apply_hold,
      output apply_op,
      output apply_flow,
      output apply_tenant,
      output apply_tenant_new,
      output apply_class,
      output apply_inv_weight,
      output apply_sigma,
      output apply_rate,
      output apply_inv_rate,
      output apply_burst,
      output apply_pace_inv_rate,
      input note_valid,
      output note_ready,
      input note_flow,
      input note_free,
      input flush_busy,
      input listing_valid,
      input listing_class,
      input listing_lag,
      input alarm_listed,
      input sched_init_done
  );

  modport sched(
      input apply_soon,
      input apply_valid,
      output apply_hold,
      input apply_op,
      input apply_flow,
      input apply_tenant,
      input apply_tenant_new,
      input apply_class,
      input apply_inv_weight,
      input apply_sigma,
      input apply_rate,
      input apply_inv_rate,
      input apply_burst,
      input apply_pace_inv_rate,
      output note_valid,
      input note_ready,
      output note_flow,
      output note_free,
      output flush_busy,
      output listing_valid,
      output listing_class,
      output listing_lag,
      output alarm_listed,
      output sched_init_done
  );

  modport monitor(
      input apply_soon,
      input apply_valid,
      input apply_hold,
      input apply_op,
      input apply_flow,
      input apply_tenant,
      input apply_tenant_new,
      input apply_class,
      input apply_inv_weight,
      input apply_sigma,
      input apply_rate,
      input apply_inv_rate,
      input apply_burst,
      input apply_pace_inv_rate,
      input note_valid,
      input note_ready,
      input note_flow,
      input note_free,
      input flush_busy,
      input listing_valid,
      input listing_class,
      input listing_lag,
      input alarm_listed,
      input sched_init_done
  );

endinterface
