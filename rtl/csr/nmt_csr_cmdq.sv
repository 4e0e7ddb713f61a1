// ============================================================================
// nmt_csr_cmdq.sv : command and result queues
// ============================================================================
module nmt_csr_cmdq
  import nmt_pkg::*;
#(
    parameter int unsigned CMD_DEPTH    = 8,
    parameter int unsigned RESULT_DEPTH = 8,
    parameter int unsigned SEQ_W        = 8,
    parameter int unsigned ARG_WORDS    = 6
) (
    input logic clk,
    input logic rst_n,

    // Software side
    input  logic                                     push,
    input  cmd_op_e                                  push_opcode,
    input  logic        [          ARG_WORDS*32-1:0] push_args,
    output logic                                     overflow,
    input  logic                                     result_pop,
    output cmd_result_t                              result_head,
    output logic        [                 SEQ_W-1:0] result_seq,
    output logic        [                      31:0] result_head_time,
    output logic        [$clog2(RESULT_DEPTH+1)-1:0] result_level,
    output logic        [   $clog2(CMD_DEPTH+1)-1:0] cmd_level,
    output logic        [                 SEQ_W-1:0] next_seq,
    output logic                                     busy,

    // Unit side
    output logic                           accepted,
    input  logic                           init_done,
    output logic                           cmd_valid,
    input  logic                           cmd_ready,
    output cmd_op_e                        cmd_opcode,
    output logic        [ARG_WORDS*32-1:0] cmd_args,
    input  logic                           result_valid,
    input  cmd_result_t                    result,
    input  logic        [            31:0] result_time
);

  localparam int unsigned CMD_W = CMD_OP_W + ARG_WORDS * 32;
  localparam int unsigned RESULT_W = $bits(cmd_result_t) + SEQ_W + 32;
  localparam int unsigned CREDIT_W = $clog2(RESULT_DEPTH + 1);

  typedef struct packed {
    cmd_result_t      result;
    logic [SEQ_W-1:0] seq;
    logic [31:0]      time_ns;
  } result_entry_t;

  // --------------------------------------------------------------------------
  // Command FIFO
  // --------------------------------------------------------------------------
  logic cmd_in_ready;
  logic cmd_out_valid;
  logic cmd_push;
  logic cmd_pop;
  logic cmd_empty;

  // The full flag is covered by in_ready.
  /* verilator lint_off UNUSEDSIGNAL */
  logic cmd_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign overflow = push && !cmd_in_ready;
  assign cmd_push = push && cmd_in_ready;
  assign cmd_pop  = cmd_valid && cmd_ready;

  // A pushed command is at the FIFO output side from the next cycle, its
  // acceptance cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted <= 1'b0;
    end else begin
      accepted <= cmd_push;
    end
  end

  nmt_fifo_flop #(
      .WIDTH(CMD_W),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_push),
      .in_ready (cmd_in_ready),
      .in_data  ({push_opcode, push_args}),
      .out_valid(cmd_out_valid),
      .out_ready(cmd_pop),
      .out_data ({cmd_opcode, cmd_args}),
      .level    (cmd_level),
      .full     (cmd_full),
      .empty    (cmd_empty)
  );

  // --------------------------------------------------------------------------
  // Result credit
  // --------------------------------------------------------------------------
  // A command leaves only while the result FIFO has room for its result and
  // for every result still owed, because results cannot be held back.
  logic [CREDIT_W-1:0] in_flight;
  logic [  CREDIT_W:0] owed;
  logic                result_room;

  assign owed        = {1'b0, in_flight} + {1'b0, result_level};
  assign result_room = owed < (CREDIT_W + 1)'(RESULT_DEPTH);
  assign cmd_valid   = cmd_out_valid && init_done && result_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else if (cmd_pop && !result_valid) begin
      in_flight <= in_flight + CREDIT_W'(1);
    end else if (result_valid && !cmd_pop) begin
      in_flight <= in_flight - CREDIT_W'(1);
    end
  end

  assign busy = !cmd_empty || (in_flight != '0);

  // --------------------------------------------------------------------------
  // Sequence numbers
  // --------------------------------------------------------------------------
  // Commands are executed and answered in order, so the n-th result belongs
  // to the n-th accepted push and both counters can run independently.
  logic [SEQ_W-1:0] arrival_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_seq    <= '0;
      arrival_seq <= '0;
    end else begin
      if (cmd_push) begin
        next_seq <= next_seq + SEQ_W'(1);
      end
      if (result_valid) begin
        arrival_seq <= arrival_seq + SEQ_W'(1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Result FIFO
  // --------------------------------------------------------------------------
  result_entry_t result_in;
  result_entry_t result_out;
  logic          result_empty;
  logic          result_pull;

  assign result_in.result  = result;
  assign result_in.seq     = arrival_seq;
  assign result_in.time_ns = result_time;
  assign result_pull       = result_pop && !result_empty;

  // The credit above keeps the result FIFO from overflowing, so its ready
  // and full flags serve only the FIFO checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic result_in_ready;
  logic result_out_valid;
  logic result_full;
  /* verilator lint_on UNUSEDSIGNAL */

  nmt_fifo_flop #(
      .WIDTH(RESULT_W),
      .DEPTH(RESULT_DEPTH)
  ) u_result_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (result_valid),
      .in_ready (result_in_ready),
      .in_data  (result_in),
      .out_valid(result_out_valid),
      .out_ready(result_pull),
      .out_data (result_out),
      .level    (result_level),
      .full     (result_full),
      .empty    (result_empty)
  );

  assign result_head      = result_out.result;
  assign result_seq       = result_out.seq;
  assign result_head_time = result_out.time_ns;

endmodule
