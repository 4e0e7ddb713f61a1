// ============================================================================
// nmt_ctl_chk.sv : command sequencer timing, result and alarm checks
// ============================================================================
module nmt_ctl_chk
  import nmt_pkg::*;
#(
    parameter int unsigned AGE_W      = 5,
    parameter int unsigned AGE_STATUS = N_VIS - 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         walk_done,
    input logic                         sched_init_done,
    input logic                         top_init_done,
    input logic                         cmd_accepted,
    input logic                         cmd_valid,
    input logic                         cmd_ready,
    input logic        [     AGE_W-1:0] age,
    input logic                         fast,
    input logic                         restart,
    input logic                         result_valid,
    input cmd_result_t                  result,
    input logic        [          31:0] result_time,
    input logic        [          31:0] time_ns,
    input logic                         command_refused,
    input logic        [     ERR_W-1:0] error_event,
    input logic                         apply_valid,
    input logic                         apply_hold,
    input cmd_op_e                      apply_op,
    input inv_weight_t                  inv_weight,
    input logic                         recip_done,
    input logic        [INV_WEIGHT_W:0] recip_weight,
    input logic                         sigma_done,
    input logic                         rate_done,
    input logic        [   CLASSES-1:0] class_alarm,
    input logic        [   CLASSES-1:0] age_limit_change,
    input logic        [          31:0] class_age_limit [CLASSES]
);

  localparam longint unsigned WEIGHT_ONE = 64'd1 << 32;
  localparam int unsigned PENDING = 16;
  localparam int unsigned PENDING_W = $clog2(PENDING);

  logic take;
  logic owed;
  logic sigma_seen;
  logic rate_seen;

  assign take = cmd_valid && cmd_ready;

  // One command in flight, and the check results seen since it started
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed       <= 1'b0;
      sigma_seen <= 1'b0;
      rate_seen  <= 1'b0;
    end else begin
      if (take) begin
        owed <= 1'b1;
      end else if (result_valid) begin
        owed <= 1'b0;
      end
      if (take || restart) begin
        sigma_seen <= 1'b0;
        rate_seen  <= 1'b0;
      end else begin
        sigma_seen <= sigma_seen || sigma_done;
        rate_seen  <= rate_seen || rate_done;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Start and effect timing
  // --------------------------------------------------------------------------
  a_start_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_ready |-> walk_done && sched_init_done && top_init_done)
  else $error("command taken before the walk ended");

  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !owed)
  else $error("command taken while another is in flight");

  a_result_owed :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> owed)
  else $error("result without a command");

  // Acceptance cycles of the commands that have not taken effect, oldest
  // first, and the walk end
  longint unsigned                 cycle;
  longint unsigned                 accepted_at[PENDING];
  longint unsigned                 walk_end;
  longint unsigned                 exact_due;
  logic                            walk_seen;
  logic                            exact_owed;
  logic            [PENDING_W-1:0] head;
  logic            [PENDING_W-1:0] tail;
  longint unsigned                 oldest;
  longint unsigned                 earliest;

  assign oldest   = accepted_at[head];
  assign earliest = ((walk_end > oldest) ? walk_end : oldest) + longint'(N_VIS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle      <= '0;
      head       <= '0;
      tail       <= '0;
      walk_seen  <= 1'b0;
      walk_end   <= '0;
      exact_owed <= 1'b0;
      exact_due  <= '0;
    end else begin
      cycle <= cycle + 1;
      if (cmd_accepted) begin
        accepted_at[tail] <= cycle;
        tail              <= tail + PENDING_W'(1);
      end
      if (result_valid) begin
        head <= head + PENDING_W'(1);
      end
      if (!walk_seen && walk_done && sched_init_done && top_init_done) begin
        walk_seen <= 1'b1;
        walk_end  <= cycle;
      end
      if (take && (oldest == cycle) && walk_seen) begin
        exact_owed <= 1'b1;
        exact_due  <= cycle + longint'(N_VIS);
      end else if (result_valid) begin
        exact_owed <= 1'b0;
      end
    end
  end

  a_effect_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> (tail != head) && (cycle >= earliest))
  else $error("command accepted in cycle %0d took effect in cycle %0d", oldest, cycle);

  // A command taken in its acceptance cycle, after the walk, takes effect
  // exactly N_VIS later unless the scheduler holds the effect.
  a_effect_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      exact_owed && (cycle == exact_due) |-> result_valid || apply_valid)
  else $error("command accepted in cycle %0d did not take effect N_VIS later", oldest);

  a_checks_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      (age == AGE_W'(AGE_STATUS)) && !fast |-> sigma_seen && rate_seen)
  else $error("check results late for the status");

  // --------------------------------------------------------------------------
  // Results and effects
  // --------------------------------------------------------------------------
  // A flush posts its result after the scheduler's walk, and a remove after
  // the scheduler's note of the flow, each with the time of its effect cycle.
  localparam int unsigned REMOVE_RESULT_LIMIT = 256;

  logic               held_op;
  logic               held_result;
  logic        [31:0] held_time;
  int unsigned        remove_age;

  assign held_op = (apply_op == CMD_FLUSH_TENANT) || (apply_op == CMD_REMOVE_FLOW);
  assign held_result = (result.status == CMD_OK) &&
      ((result.opcode == CMD_FLUSH_TENANT) || (result.opcode == CMD_REMOVE_FLOW));

  always_ff @(posedge clk) begin
    if (apply_valid && !apply_hold) begin
      held_time <= time_ns;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || result_valid) begin
      remove_age <= 0;
    end else if ((apply_valid && !apply_hold && (apply_op == CMD_REMOVE_FLOW)) ||
                 (remove_age != 0)) begin
      remove_age <= remove_age + 1;
    end
  end

  a_result_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && !held_result |-> result_time == time_ns)
  else $error("result time is not the time of the effect cycle");

  a_held_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && held_result |-> result_time == held_time)
  else $error("flush or remove result time is not the time of its effect cycle");

  a_remove_result_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) remove_age <= REMOVE_RESULT_LIMIT)
  else $error("remove result more than %0d cycles after its effect", REMOVE_RESULT_LIMIT);

  a_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_refused == (result_valid && (result.status != CMD_OK)))
  else $error("refused count disagrees with the result");

  a_refused_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      error_event == (ERR_W'(command_refused) << ERR_CMD_REFUSED))
  else $error("ERR_CMD_REFUSED disagrees with the refused count");

  a_apply_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply_valid |-> (result.status == CMD_OK) && (apply_op != CMD_NOP))
  else $error("effect of a refused command or a NOP");

  a_apply_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply_valid && !apply_hold && !held_op |-> result_valid)
  else $error("effect without its result");

  // The weight is the smallest w with w x w^-1 at least 2^32.
  a_weight_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      recip_done && (inv_weight != '0) |->
      (64'(recip_weight) * 64'(inv_weight) >= WEIGHT_ONE) &&
      (64'(recip_weight - 1'b1) * 64'(inv_weight) < WEIGHT_ONE))
  else $error("weight %0d for inverse weight %0d", recip_weight, inv_weight);

  a_walk_stays_done :
  assert property (@(posedge clk) disable iff (!rst_n) walk_done |=> walk_done)
  else $error("walk end fell");

  // --------------------------------------------------------------------------
  // Starvation alarm
  // --------------------------------------------------------------------------
  // The delay line carries one limit change per cycle.
  a_one_limit_change :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(age_limit_change))
  else $error("two class age limits changed in one cycle: %b", age_limit_change);

  for (genvar c = 0; c < CLASSES; c++) begin : g_class
    a_alarm_enabled :
    assert property (@(posedge clk) disable iff (!rst_n)
        class_alarm[c] |-> (class_age_limit[c] != '0))
    else $error("alarm of class %0d with the alarm disabled", c);

    c_alarm :
    cover property (@(posedge clk) disable iff (!rst_n) class_alarm[c]);
  end

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_hold :
  cover property (@(posedge clk) disable iff (!rst_n) apply_valid && apply_hold);

  c_restart :
  cover property (@(posedge clk) disable iff (!rst_n) restart);

  c_applied_cfg :
  cover property (@(posedge clk) disable iff (!rst_n)
      apply_valid && !apply_hold && (apply_op == CMD_CFG_TENANT));

  c_applied_add :
  cover property (@(posedge clk) disable iff (!rst_n)
      apply_valid && !apply_hold && (apply_op == CMD_ADD_FLOW));

endmodule

`ifndef SYNTHESIS
bind nmt_ctl nmt_ctl_chk #(
    .AGE_W     (AGE_W),
    .AGE_STATUS(AGE_STATUS)
) u_ctl_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .walk_done       (walk_done),
    .sched_init_done (ctl.sched_init_done),
    .top_init_done   (csr.init_done),
    .cmd_accepted    (csr.cmd_accepted),
    .cmd_valid       (csr.cmd_valid),
    .cmd_ready       (csr.cmd_ready),
    .age             (age),
    .fast            (fast),
    .restart         (restart),
    .result_valid    (csr.result_valid),
    .result          (result),
    .result_time     (csr.result_time),
    .time_ns         (csr.time_now[TIME_FRAC_W+:32]),
    .command_refused (csr.command_refused),
    .error_event     (error_event),
    .apply_valid     (ctl.apply_valid),
    .apply_hold      (ctl.apply_hold),
    .apply_op        (ctl.apply_op),
    .inv_weight      (args[1]),
    .recip_done      (recip_done),
    .recip_weight    (recip_weight),
    .sigma_done      (tenant_sigma_done),
    .rate_done       (rate_done),
    .class_alarm     (alarm_rise),
    .age_limit_change(age_limit_change),
    .class_age_limit (age_limit_seen)
);
`endif
