// ============================================================================
// nmt_sched_chk.sv : scheduler sequencer assertions
// ============================================================================
module nmt_sched_chk
  import nmt_pkg::*;
  import nmt_shaper_pkg::*;
  import nmt_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Sequencer
    input logic        idle,
    input logic        take_decision,
    input logic        take_command,
    input logic        caught_up,
    input logic        apply_soon,
    input logic        apply_valid,
    input logic        apply_hold,
    input cycle_t      now,
    input logic        configure_same_class,
    input logic        deferral_taken,
    input logic        event_lookup,
    input event_kind_e event_kind,
    input logic        event_added,
    input flow_state_e event_state,

    // Outcome queue
    input logic       outcome_push,
    input logic       outcome_in_ready,
    input logic       outcome_full,
    input logic       outcome_empty,
    input logic       outcome_valid,
    input logic       command_full,
    input logic [2:0] command_level,
    input logic       command_empty,

    // Units
    input logic          tenants_dec_valid,
    input logic          tenants_dec_ready,
    input logic          class_result,
    input olist_status_e tenants_rsp_status,
    input entry_id_t     tenants_rsp_id,
    input logic          flows_rsp_valid,
    input olist_op_e     flows_rsp_op,
    input olist_status_e flows_rsp_status,
    input logic          vt_req_valid,
    input logic          vt_req_ready,
    input logic          sh_req_valid,
    input logic          sh_req_ready,
    input logic          grant_push,
    input logic          grant_room,
    input logic          phase_evt,
    input logic          phase_sched,
    input logic          phase_cmd,
    input logic          ft_sched_init_done,
    input logic          ft_cmd_init_done,
    input logic          refill_rsp_valid,
    input tenant_id_t    refill_rsp_tenant,
    input tenant_id_t    tenant,
    input logic          lookup_rsp_valid,
    input logic          rekey_rsp_valid,
    input logic          rekey_advanced,

    // Refills in flight
    input logic                                       refill_post,
    input tenant_id_t                                 refill_post_tenant,
    input logic                                       refill_room,
    input logic                                       refill_valid       [REFILL_DEPTH],
    input logic                                       refill_filled      [REFILL_DEPTH],
    input logic                                       refill_fill,
    input logic                                       refill_void        [REFILL_DEPTH],
    input logic                                       hold_take,
    input logic                                       hold_fill,
    input logic            [$clog2(REFILL_DEPTH)-1:0] held,
    input logic            [$clog2(REFILL_DEPTH)-1:0] refill_head,
    input refill_request_t                            refill_entry       [REFILL_DEPTH],
    input logic                                       result_done,
    input tenant_id_t                                 record_tenant,
    input tenant_id_t                                 result_tenant,
    input logic                                       decision_wait,
    input logic                                       refill_port_wait,
    input logic                                       refill_key_request,
    input logic                                       refill_key_answer,
    input logic                                       refill_list_request,
    input logic                                       refill_list_answer,
    input logic                                       refill_bound_won,

    // Cycle profile
    input seq_state_e  state,
    input logic        take_result,
    input logic        take_continue,
    input logic        take_outcome,
    input logic        take_release,
    input logic        take_event,
    input event_kind_e take_event_kind,
    input logic        answer_wait,
    input logic        interlock_wait,
    input logic        lane_wait,
    input logic        charge_wait,
    input logic        refill_late,
    input logic        class_offered,
    input logic        tenants_quiet,

    // Event lane
    input event_state_e lane_state,
    input lane_wait_e   lane_wait_reason,
    input logic         lane_busy,
    input logic         lane_light,
    input logic         lane_tag_pending,
    input logic         lane_push_pending,
    input logic         refill_vt_take,
    input tenant_id_t   refill_vt_tenant,
    input tenant_id_t   refill_list_tenant,
    input tenant_id_t   lane_tenant,
    input logic         lane_hold,
    input logic         lane_table_read,
    input logic         lane_push,
    input logic         lane_order_hold,
    input logic         seq_job,
    input tenant_id_t   seq_tenant,
    input logic         take_job,

    // Class pending set
    input logic decision_carry,
    input logic carry_valid,
    input logic carry_tied,
    input logic drain_found,
    input logic drain_hold,
    input logic pending_empty
);

  typedef logic [$clog2(REFILL_DEPTH)-1:0] refill_ptr_t;

  function automatic logic in_flight(input tenant_id_t probe);
    logic found;
    found = 1'b0;
    for (int unsigned index = 0; index < REFILL_DEPTH; index++) begin
      if (refill_valid[index] && refill_filled[index] && !refill_void[index] &&
          (refill_entry[index].tenant == probe)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // --------------------------------------------------------------------------
  // Class pending set
  // --------------------------------------------------------------------------
  a_pending_carry_valid :
  assert property (@(posedge clk) disable iff (!rst_n) take_decision && decision_carry |->
                   carry_valid)
  else $error("SCHED: decision carries a pending tenant that the set does not offer");

  a_pending_carry_untied :
  assert property (@(posedge clk) disable iff (!rst_n) take_decision |-> !carry_tied)
  else $error("SCHED: decision carries a tenant past an older pending tenant of equal rank");

  a_pending_drain_held :
  assert property (@(posedge clk) disable iff (!rst_n) drain_found |-> !drain_hold &&
                   !take_decision)
  else $error("SCHED: pending drain while a drained tenant waits or a decision issues");

  a_pending_command :
  assert property (@(posedge clk) disable iff (!rst_n) take_command |-> pending_empty)
  else $error("SCHED: command taken with tenants in the pending set");

  // --------------------------------------------------------------------------
  // Logical order
  // --------------------------------------------------------------------------
  a_decision_caught_up :
  assert property (@(posedge clk) disable iff (!rst_n) take_decision |-> idle && caught_up)
  else $error("decision issued with an input still waiting");

  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) !(take_decision && take_command))
  else $error("command and decision started in one cycle");

  // The command of an effect cycle is applied ahead of that cycle's decision,
  // so no decision issues in the cycle in which a command is queued.
  a_command_warned :
  assert property (@(posedge clk) disable iff (!rst_n) apply_valid |-> $past(apply_soon))
  else $error("command effect offered without its warning");

  a_decision_after_command :
  assert property (@(posedge clk) disable iff (!rst_n) take_decision |-> !(apply_valid &&
      !apply_hold))
  else $error("decision issued in the effect cycle of a command");

  a_hold_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> apply_hold)
  else $error("command effect offered a slot during the walk");

  a_command_room :
  assert property (@(posedge clk) disable iff (!rst_n) command_full |-> apply_hold)
  else $error("command effect taken with the effect queue full");

  // The class DEQ of a decision is issued in its decision cycle and must be
  // taken there, because the root has already charged that cycle.
  a_class_request_taken :
  assert property (@(posedge clk) disable iff (!rst_n) take_decision |-> tenants_dec_valid &&
      tenants_dec_ready)
  else $error("tenant list did not take the class request in the decision cycle");

  a_class_result :
  assert property (@(posedge clk) disable iff (!rst_n) class_result |-> tenants_rsp_status == OLS_OK)
  else
    $error(
        "class request on a listed class found no tenant (status %0d, id %0d)",
        tenants_rsp_status,
        tenants_rsp_id
    );

  a_list_room :
  assert property (@(posedge clk) disable iff (!rst_n) flows_rsp_valid && flows_rsp_op == OL_PUSH |->
      flows_rsp_status == OLS_OK)
  else $error("flow list refused a push (status %0d)", flows_rsp_status);

  // --------------------------------------------------------------------------
  // Event lane interlocks
  // --------------------------------------------------------------------------
  // No sequencer job and no decision starts while a lane job is heavy, and a
  // decision never starts beside a light job on a listed tenant of its class.
  a_lane_heavy :
  assert property (@(posedge clk) disable iff (!rst_n) take_job && lane_busy |-> lane_light)
  else $error("sequencer job started beside a heavy event lane job");

  // A refill of the tenant of an older light lane job charges V_t only after
  // the job's flow tag, and chooses only after the job's flow push.
  a_lane_refill_tag :
  assert property (@(posedge clk) disable iff (!rst_n) lane_tag_pending && refill_vt_take |->
      refill_vt_tenant != lane_tenant)
  else $error("refill of tenant %0d charged V_t ahead of an older event tag", lane_tenant);

  a_lane_refill_list :
  assert property (@(posedge clk) disable iff (!rst_n) lane_push_pending && refill_list_request |->
      refill_list_tenant != lane_tenant)
  else $error("refill of tenant %0d chose ahead of an older event push", lane_tenant);

  a_lane_command :
  assert property (@(posedge clk) disable iff (!rst_n) take_command |-> !lane_busy)
  else $error("command started beside an event lane job");

  // The lane reads a tenant record only when no refill, decision or
  // sequencer job holds the tenant.
  a_lane_tenant :
  assert property (@(posedge clk) disable iff (!rst_n) lane_table_read |-> !lane_hold && !in_flight(
      lane_tenant
  ) && !(seq_job && (seq_tenant == lane_tenant)))
  else $error("event lane read tenant %0d while it was held", lane_tenant);

  // Pushes into the tenant and release lists follow logical order.
  a_lane_order :
  assert property (@(posedge clk) disable iff (!rst_n) lane_push |-> !lane_order_hold)
  else $error("event lane pushed ahead of an older sequencer job");

  // --------------------------------------------------------------------------
  // Refills beside the sequencer
  // --------------------------------------------------------------------------
  a_refill_room :
  assert property (@(posedge clk) disable iff (!rst_n) refill_post && !refill_fill |-> refill_room)
  else $error("refill started with no free entry");

  a_refill_per_tenant :
  assert property (@(posedge clk) disable iff (!rst_n) refill_post |-> !in_flight(
      refill_post_tenant
  ))
  else $error("second refill of tenant %0d in flight", refill_post_tenant);

  // An entry held by the event lane is filled once, after it was taken.
  logic hold_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_open <= 1'b0;
    end else if (hold_take) begin
      hold_open <= 1'b1;
    end else if (hold_fill) begin
      hold_open <= 1'b0;
    end
  end

  a_hold_fill :
  assert property (@(posedge clk) disable iff (!rst_n) hold_fill |-> hold_open &&
      refill_valid[held] && !refill_filled[held])
  else $error("event lane filled a refill entry that it does not hold");

  a_hold_single :
  assert property (@(posedge clk) disable iff (!rst_n) hold_take |-> !hold_open)
  else $error("event lane held a second refill entry");

  // Open entry whose outcome cycle has come
  function automatic logic entry_owes(input refill_ptr_t index);
    return refill_valid[index] && !(refill_filled[index] && refill_void[index]) &&
        cycle_le(refill_entry[index].start + cycle_t'(N_REF), now);
  endfunction

  // No refill outcome due at or before a decision's cycle is still unformed.
  function automatic logic outcome_owed();
    logic found;
    found = 1'b0;
    for (int unsigned index = 0; index < REFILL_DEPTH; index++) begin
      if (entry_owes(refill_ptr_t'(index))) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  a_decision_after_outcomes :
  assert property (@(posedge clk) disable iff (!rst_n) take_decision |-> !outcome_owed())
  else $error("decision issued ahead of a refill outcome due at or before its cycle");

  a_decision_tenant_settled :
  assert property (@(posedge clk) disable iff (!rst_n) class_result |-> !in_flight(
      tenant_id_t'(tenants_rsp_id)
  ))
  else $error("class decision chose tenant %0d while its refill is in flight", tenants_rsp_id);

  // V_t answers return in entry order, and one list request is outstanding
  localparam int unsigned OUTSTANDING_W = $clog2(REFILL_DEPTH + 2);

  logic [OUTSTANDING_W-1:0] keys_outstanding;
  logic [OUTSTANDING_W-1:0] lists_outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      keys_outstanding  <= '0;
      lists_outstanding <= '0;
    end else begin
      keys_outstanding <= keys_outstanding + OUTSTANDING_W'(refill_key_request) -
          OUTSTANDING_W'(refill_key_answer);
      lists_outstanding <= lists_outstanding + OUTSTANDING_W'(refill_list_request) -
          OUTSTANDING_W'(refill_list_answer);
    end
  end

  a_refill_key_answer :
  assert property (@(posedge clk) disable iff (!rst_n) refill_key_answer |->
      keys_outstanding != '0 || refill_key_request)
  else $error("refill V_t answer with no request outstanding");

  a_refill_keys_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) keys_outstanding <=
      OUTSTANDING_W'(REFILL_DEPTH))
  else $error("more refill V_t requests outstanding than refills in flight");

  a_refill_list_answer :
  assert property (@(posedge clk) disable iff (!rst_n) refill_list_answer |->
      lists_outstanding == OUTSTANDING_W'(1))
  else $error("flow list answer with no refill request outstanding");

  a_refill_list_single :
  assert property (@(posedge clk) disable iff (!rst_n) refill_list_request |->
      lists_outstanding == '0)
  else $error("second refill list request outstanding");

  a_refill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) refill_list_answer && refill_bound_won |->
      deferral_taken)
  else $error("bound entry won a refill request that did not carry it");

  a_result_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) result_done |->
      record_tenant == tenant && result_tenant == tenant)
  else $error("refill result of tenant %0d written to tenant %0d", tenant, record_tenant);

  // --------------------------------------------------------------------------
  // Queues and unit handshakes
  // --------------------------------------------------------------------------
  a_outcome_room :
  assert property (@(posedge clk) disable iff (!rst_n) outcome_push |-> outcome_in_ready)
  else $error("refill outcome queue overflow");

  a_command_flags :
  assert property (@(posedge clk) disable iff (!rst_n) command_empty == (command_level == '0))
  else $error("command effect queue flags disagree");

  a_outcome_flags :
  assert property (@(posedge clk) disable iff (!rst_n) !(outcome_full && outcome_empty) &&
      (outcome_valid == !outcome_empty))
  else $error("refill outcome queue flags disagree");

  a_vtime_ready :
  assert property (@(posedge clk) disable iff (!rst_n) vt_req_valid |-> vt_req_ready)
  else $error("tag unit request not taken");

  a_shaper_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sh_req_valid |-> sh_req_ready)
  else $error("shaper request not taken");

  a_grant_room :
  assert property (@(posedge clk) disable iff (!rst_n) grant_push |-> grant_room)
  else $error("grant written with the grant FIFO full");

  a_phases :
  assert property (@(posedge clk) disable iff (!rst_n) phase_evt == phase_sched &&
      phase_evt == phase_cmd)
  else $error("flow table ports disagree on the slot phase");

  a_flowtab_walk :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> ft_sched_init_done &&
      ft_cmd_init_done)
  else $error("scheduler walk ended before the flow table walk");

  a_refill_tenant :
  assert property (@(posedge clk) disable iff (!rst_n) refill_rsp_valid |-> refill_rsp_tenant == tenant)
  else $error("refill head of tenant %0d belongs to tenant %0d", tenant, refill_rsp_tenant);

  a_event_reads :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_rsp_valid |-> rekey_rsp_valid)
  else $error("event lookup returned without its tags");

  // Only a rate command on a flow in service sets the advance flag, and the
  // post-grant event that ends the service clears it.
  a_advance_in_service :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_rsp_valid && rekey_advanced |->
      event_state == FS_IN_SERVICE)
  else $error("advance flag set on a flow in state %s", event_state.name());

  // nmt_evt classifies each event in its visibility cycle from its own
  // table, so the flow table must agree when the job is applied.
  a_event_kind :
  assert property (@(posedge clk) disable iff (!rst_n) event_lookup |-> event_added &&
      (event_state == ((event_kind == EVENT_NEW) ? FS_IDLE : FS_IN_SERVICE)))
  else $error("event job kind %s against flow state %s", event_kind.name(), event_state.name());

  // --------------------------------------------------------------------------
  // Features outside this build
  // --------------------------------------------------------------------------
  // A configured tenant keeps its class until the rebase is built.
  a_same_class :
  assert property (@(posedge clk) disable iff (!rst_n) configure_same_class)
  else $error("configured tenant moved to another class; the class rebase is not built");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_deferral :
  cover property (@(posedge clk) disable iff (!rst_n) deferral_taken);

  c_decision_held :
  cover property (@(posedge clk) disable iff (!rst_n) idle && !caught_up);

  c_decision_refill_wait :
  cover property (@(posedge clk) disable iff (!rst_n) decision_wait);

  c_refill_port_wait :
  cover property (@(posedge clk) disable iff (!rst_n) refill_port_wait);

  // An entry behind the head owes its outcome while the head owes none, as
  // when a refill restarted behind an entry held by the event lane comes due
  // and that entry is then filled void.
  c_outcome_owed_behind_head :
  cover property (@(posedge clk) disable iff (!rst_n) outcome_owed() && !entry_owes(refill_head));


  // --------------------------------------------------------------------------
  // Cycle profile
  // --------------------------------------------------------------------------
  // With +sched_profile, the sequencer's cycles are counted by state and, in
  // idle cycles, by what holds the next job, and printed every
  // PROFILE_INTERVAL cycles.
  localparam int unsigned PROFILE_INTERVAL = 10000;
  localparam int unsigned STATES = 1 << $bits(seq_state_e);
  localparam int unsigned LANE_STATES = 1 << $bits(event_state_e);
  localparam int unsigned LANE_WAITS = 1 << $bits(lane_wait_e);

  typedef enum int unsigned {
    IDLE_START,
    IDLE_ANSWER,
    IDLE_INTERLOCK,
    IDLE_LANE,
    IDLE_CHARGE,
    IDLE_LATE,
    IDLE_NO_CLASS,
    IDLE_LIST_BUSY,
    IDLE_INPUT,
    IDLE_REASONS
  } idle_reason_e;

  typedef enum int unsigned {
    JOB_COUNT_DECISION,
    JOB_COUNT_RESULT,
    JOB_COUNT_OUTCOME,
    JOB_COUNT_RELEASE,
    JOB_COUNT_NEW,
    JOB_COUNT_CONTINUED,
    JOB_COUNT_EMPTY,
    JOB_COUNT_COMMAND,
    JOB_COUNTS
  } job_count_e;

  bit              profile_on;
  longint unsigned profile_cycle;
  longint unsigned state_cycles  [      STATES];
  longint unsigned idle_cycles   [IDLE_REASONS];
  longint unsigned job_counts    [  JOB_COUNTS];
  longint unsigned grants_seen;
  longint unsigned lane_cycles   [ LANE_STATES];
  longint unsigned lane_waits    [  LANE_WAITS];

  initial profile_on = $test$plusargs("sched_profile");

  function automatic idle_reason_e idle_reason();
    if (take_decision || take_command || take_result || take_continue || take_outcome ||
        take_release || take_event) begin
      return IDLE_START;
    end
    if (answer_wait) return IDLE_ANSWER;
    if (interlock_wait) return IDLE_INTERLOCK;
    if (lane_wait) return IDLE_LANE;
    if (!caught_up) return IDLE_INPUT;
    if (refill_late) return IDLE_LATE;
    if (!class_offered) return IDLE_NO_CLASS;
    if (charge_wait) return IDLE_CHARGE;
    if (!tenants_quiet) return IDLE_LIST_BUSY;
    return IDLE_INPUT;
  endfunction

  task automatic profile_print();
    string line;
    line = $sformatf("SCHED PROFILE cycle %0d grants %0d jobs", profile_cycle, grants_seen);
    for (int unsigned index = 0; index < JOB_COUNTS; index++) begin
      line = {line, $sformatf(" %s=%0d", job_count_e'(index), job_counts[index])};
    end
    line = {line, " idle"};
    for (int unsigned index = 0; index < IDLE_REASONS; index++) begin
      line = {line, $sformatf(" %s=%0d", idle_reason_e'(index), idle_cycles[index])};
    end
    line = {line, " states"};
    for (int unsigned index = 1; index < STATES; index++) begin
      if (state_cycles[index] != 0) begin
        line = {line, $sformatf(" %s=%0d", seq_state_e'(index), state_cycles[index])};
      end
    end
    line = {line, " lane"};
    for (int unsigned index = 0; index < LANE_STATES; index++) begin
      if (lane_cycles[index] != 0) begin
        line = {line, $sformatf(" %s=%0d", event_state_e'(index), lane_cycles[index])};
      end
    end
    line = {line, " lane_waits"};
    for (int unsigned index = 1; index < LANE_WAITS; index++) begin
      if (lane_waits[index] != 0) begin
        line = {line, $sformatf(" %s=%0d", lane_wait_e'(index), lane_waits[index])};
      end
    end
    $display("%s", line);
  endtask

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      profile_cycle <= 0;
    end else if (profile_on && init_done) begin
      profile_cycle <= profile_cycle + 1;
      if (state == SQ_IDLE) begin
        idle_cycles[idle_reason()] <= idle_cycles[idle_reason()] + 1;
      end else begin
        state_cycles[state] <= state_cycles[state] + 1;
      end
      if (take_continue) job_counts[JOB_COUNT_DECISION] <= job_counts[JOB_COUNT_DECISION] + 1;
      if (take_result) job_counts[JOB_COUNT_RESULT] <= job_counts[JOB_COUNT_RESULT] + 1;
      if (take_outcome) job_counts[JOB_COUNT_OUTCOME] <= job_counts[JOB_COUNT_OUTCOME] + 1;
      if (take_release) job_counts[JOB_COUNT_RELEASE] <= job_counts[JOB_COUNT_RELEASE] + 1;
      if (take_command) job_counts[JOB_COUNT_COMMAND] <= job_counts[JOB_COUNT_COMMAND] + 1;
      lane_cycles[lane_state] <= lane_cycles[lane_state] + 1;
      if (lane_busy) lane_waits[lane_wait_reason] <= lane_waits[lane_wait_reason] + 1;
      if (take_event) begin
        unique case (take_event_kind)
          EVENT_NEW:       job_counts[JOB_COUNT_NEW] <= job_counts[JOB_COUNT_NEW] + 1;
          EVENT_CONTINUED: job_counts[JOB_COUNT_CONTINUED] <= job_counts[JOB_COUNT_CONTINUED] + 1;
          default:         job_counts[JOB_COUNT_EMPTY] <= job_counts[JOB_COUNT_EMPTY] + 1;
        endcase
      end
      if (grant_push) grants_seen <= grants_seen + 1;
      if ((profile_cycle + 1) % longint'(PROFILE_INTERVAL) == 0) begin
        profile_print();
        foreach (state_cycles[index]) state_cycles[index] <= 0;
        foreach (idle_cycles[index]) idle_cycles[index] <= 0;
        foreach (job_counts[index]) job_counts[index] <= 0;
        foreach (lane_cycles[index]) lane_cycles[index] <= 0;
        foreach (lane_waits[index]) lane_waits[index] <= 0;
        grants_seen <= 0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Refill wait counts
  // --------------------------------------------------------------------------
  longint unsigned decision_wait_cycles;
  longint unsigned refill_port_wait_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decision_wait_cycles    <= 0;
      refill_port_wait_cycles <= 0;
    end else begin
      decision_wait_cycles    <= decision_wait_cycles + longint'(decision_wait);
      refill_port_wait_cycles <= refill_port_wait_cycles + longint'(refill_port_wait);
    end
  end

  final
    $display(
        "SCHED: %0d cycles of decisions held by refills, %0d cycles of refill requests waiting for a port",
        decision_wait_cycles,
        refill_port_wait_cycles
    );

endmodule

`ifndef SYNTHESIS
bind nmt_sched nmt_sched_chk u_sched_chk (
    .decision_carry      (decision_carry),
    .carry_valid         (best_valid[root.take_class]),
    .carry_tied          (best_tied[root.take_class]),
    .drain_found         (drain_found),
    .drain_hold          (drain_hold_q),
    .pending_empty       (pending_empty),
    .clk                 (clk),
    .rst_n               (rst_n),
    .init_done           (init_done),
    .idle                (idle),
    .take_decision       (take_decision),
    .take_command        (take_command),
    .caught_up           (caught_up),
    .apply_soon          (ctl.apply_soon),
    .apply_valid         (ctl.apply_valid),
    .apply_hold          (ctl.apply_hold),
    .now                 (now_q),
    .configure_same_class(configure_same_class),
    .deferral_taken      (deferral_taken),
    .event_lookup        (lane_lookup),
    .event_kind          (lane_kind),
    .event_added         (ft_evt.lookup_rsp_status.added),
    .event_state         (ft_evt.lookup_rsp_status.state),
    .outcome_push        (outcome_push),
    .outcome_in_ready    (outcome_in_ready),
    .outcome_full        (outcome_full),
    .outcome_empty       (outcome_empty),
    .outcome_valid       (outcome_valid),
    .command_full        (command_full),
    .command_level       (command_level),
    .command_empty       (command_empty),
    .tenants_dec_valid   (tenants.dec_valid),
    .tenants_dec_ready   (tenants.dec_ready),
    .class_result        (class_result),
    .tenants_rsp_status  (tenants.rsp_status),
    .tenants_rsp_id      (tenants.rsp_entry.id),
    .flows_rsp_valid     (flows.rsp_valid),
    .flows_rsp_op        (flows.rsp_op),
    .flows_rsp_status    (flows.rsp_status),
    .vt_req_valid        (vt.req_valid),
    .vt_req_ready        (vt.req_ready),
    .sh_req_valid        (sh.req_valid),
    .sh_req_ready        (sh.req_ready),
    .grant_push          (evq.grant_push),
    .grant_room          (evq.grant_room),
    .phase_evt           (ft_evt.phase),
    .phase_sched         (ft_sched.phase),
    .phase_cmd           (ft_cmd.phase),
    .ft_sched_init_done  (ft_sched.init_done),
    .ft_cmd_init_done    (ft_cmd.init_done),
    .refill_rsp_valid    (ft_sched.refill_rsp_valid),
    .refill_rsp_tenant   (ft_sched.refill_rsp_tenant),
    .tenant              (refill_tenant),
    .lookup_rsp_valid    (ft_evt.lookup_rsp_valid),
    .rekey_rsp_valid     (ft_evt.rekey_rsp_valid),
    .rekey_advanced      (ft_evt.rekey_rsp_tags.release_advanced),
    .refill_post         (refill_post),
    .refill_post_tenant  (refill_request.tenant),
    .refill_room         (refill_room),
    .refill_valid        (u_refill.valid_q),
    .refill_filled       (u_refill.filled_q),
    .refill_void         (u_refill.void_q),
    .refill_fill         (state_q == SQ_DC_TENANT),
    .hold_take           (lane_hold_valid && lane_hold_ready),
    .hold_fill           (lane_hold_fill),
    .held                (u_refill.held_q),
    .refill_head         (u_refill.head_q),
    .refill_entry        (u_refill.entry_q),
    .result_done         (result_done),
    .record_tenant       (tenant_q),
    .result_tenant       (result_q.tenant),
    .decision_wait       (decision_wait),
    .refill_port_wait    (refill_port_wait),
    .refill_key_request  (refill_vt_valid && refill_vt_ready && refill_vt_wait),
    .refill_key_answer   (vt.rsp_valid && (vt.rsp_ctx == CTX_W'(CTX_REFILL))),
    .refill_list_request (refill_list_valid && refill_list_ready),
    .refill_list_answer  (flows.rsp_valid && (flows.rsp_op == OL_DEQ) && (flows.rsp_tag == '0)),
    .refill_bound_won    (flows.rsp_bound),
    .state               (state_q),
    .take_result         (take_result),
    .take_continue       (take_continue),
    .take_outcome        (take_outcome),
    .take_release        (take_release),
    .take_event          (take_event),
    .take_event_kind     (evq.event_head.kind),
    .answer_wait         (dc_pending_q && !dc_answered_q && !tenants_done),
    .interlock_wait      (interlock_wait),
    .lane_wait           (lane_wait),
    .charge_wait         (charge_wait_q != '0),
    .refill_late         (refill_late),
    .class_offered       (root.take_valid && evq.grant_room),
    .tenants_quiet       (tenants_quiet),
    .lane_state          (lane_state),
    .lane_wait_reason    (lane_wait_reason),
    .lane_busy           (lane_busy),
    .lane_light          (lane_light),
    .lane_tag_pending    (lane_tag_pending),
    .lane_push_pending   (lane_push_pending),
    .refill_vt_take      (refill_vt_valid && refill_vt_ready),
    .refill_vt_tenant    (refill_vt_parent),
    .refill_list_tenant  (refill_list_parent),
    .lane_tenant         (lane_tenant),
    .lane_hold           (lane_hold),
    .lane_table_read     (lane_table_rd_valid && lane_table_rd_ready),
    .lane_push           (lane_ordered_push),
    .lane_order_hold     (lane_order_hold),
    .seq_job             (seq_job_q),
    .seq_tenant          (tenant_q),
    .take_job            (take_outcome || take_release_seq || take_decision)
);
`endif
