// ============================================================================
// nmt_csr_chk.sv : command queue, interrupt and time base checks
// ============================================================================
module nmt_csr_chk
  import nmt_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 8,
    parameter int unsigned ARG_WORDS   = 6
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                push,
    input logic                                overflow,
    input logic    [$clog2(QUEUE_DEPTH+1)-1:0] cmd_level,
    input logic    [$clog2(QUEUE_DEPTH+1)-1:0] result_level,
    input logic    [$clog2(QUEUE_DEPTH+1)-1:0] in_flight,
    input logic                                result_pop,
    input logic                                init_done,
    input logic                                cmd_valid,
    input logic                                cmd_ready,
    input cmd_op_e                             cmd_opcode,
    input logic    [         ARG_WORDS*32-1:0] cmd_args,
    input logic                                result_valid,
    input logic    [                ERR_W-1:0] err_status,
    input logic    [                ERR_W-1:0] irq_enable,
    input logic                                irq,
    input time_t                               time_now,
    input logic    [           TIME_INC_W-1:0] time_inc
);

  localparam int unsigned LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned SETTLE_CYCLES = 3;

  // Cycles since reset, saturating
  logic [1:0] settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= '0;
    end else if (settled != 2'(SETTLE_CYCLES)) begin
      settled <= settled + 2'd1;
    end
  end

  // --------------------------------------------------------------------------
  // Command FIFO
  // --------------------------------------------------------------------------
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_opcode
  ) && $stable(
      cmd_args
  ))
  else $error("command dropped or changed before ready");

  a_cmd_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> init_done)
  else $error("command issued before the initialization walk ended");

  a_cmd_level :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_level <= LEVEL_W'(QUEUE_DEPTH))
  else $error("command level %0d", cmd_level);

  a_cmd_valid_level :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> (cmd_level != '0))
  else $error("command valid with an empty queue");

  a_overflow_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      overflow == (push && (cmd_level == LEVEL_W'(QUEUE_DEPTH))))
  else $error("overflow flag disagrees with the queue level");

  a_overflow_no_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      overflow && !(cmd_valid && cmd_ready) |=> cmd_level == LEVEL_W'(QUEUE_DEPTH))
  else $error("dropped command changed the queue");

  a_overflow_error :
  assert property (@(posedge clk) disable iff (!rst_n) overflow |=> ##1 err_status[ERR_CMD_OVERFLOW])
  else $error("overflow did not set its error bit");

  // --------------------------------------------------------------------------
  // Result FIFO and credit
  // --------------------------------------------------------------------------
  a_result_owed :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> (in_flight != '0))
  else $error("result without a command in flight");

  a_result_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (LEVEL_W + 1)'(in_flight) + (LEVEL_W + 1)'(result_level) <= (LEVEL_W + 1)'(QUEUE_DEPTH))
  else $error("results owed exceed the result FIFO");

  a_result_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) (settled != '0) |-> result_level == $past(
      result_level
  ) + LEVEL_W'($past(
      result_valid
  )) - LEVEL_W'($past(
      result_pop
  )))
  else $error("result level step");

  a_cmd_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) (settled != '0) |-> cmd_level == $past(
      cmd_level
  ) + LEVEL_W'($past(
      push && !overflow
  )) - LEVEL_W'($past(
      cmd_valid && cmd_ready
  )))
  else $error("command level step");

  // --------------------------------------------------------------------------
  // Interrupt and time base
  // --------------------------------------------------------------------------
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) (settled != '0) |-> irq == $past(
      |(err_status & irq_enable)
  ))
  else $error("irq does not follow the enabled error bits");

  a_time_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settled == 2'(SETTLE_CYCLES)) |-> time_now == $past(
      time_now
  ) + TIME_W'($past(
      time_inc, 2
  )))
  else $error("time base step differs from the increment");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) overflow);
  c_cmd_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_ready);
  c_results_full :
  cover property (@(posedge clk) disable iff (!rst_n) result_level == LEVEL_W'(QUEUE_DEPTH));
  c_credit_block :
  cover property (@(posedge clk) disable iff (!rst_n) init_done && (cmd_level != '0) && !cmd_valid);

endmodule

`ifndef SYNTHESIS
bind nmt_csr nmt_csr_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .ARG_WORDS  (ARG_WORDS)
) u_csr_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .push        (write_doorbell),
    .overflow    (cmd_overflow),
    .cmd_level   (cmd_level),
    .result_level(result_level),
    .in_flight   (u_cmdq.in_flight),
    .result_pop  (u_cmdq.result_pull),
    .init_done   (csr.init_done),
    .cmd_valid   (csr.cmd_valid),
    .cmd_ready   (csr.cmd_ready),
    .cmd_opcode  (csr.cmd_opcode),
    .cmd_args    (csr.cmd_args),
    .result_valid(csr.result_valid),
    .err_status  (err_status),
    .irq_enable  (irq_enable),
    .irq         (irq_pending),
    .time_now    (time_now),
    .time_inc    (time_inc)
);
`endif
