// ============================================================================
// nmt_csr.sv : registers, command queue, time base and errors
// ============================================================================
module nmt_csr
  import nmt_pkg::*;
#(
    parameter int unsigned NUM_FLOWS    = nmt_pkg::FLOWS,
    parameter int unsigned NUM_TENANTS  = nmt_pkg::TENANTS,
    parameter int unsigned PERF_SOURCES = 3,
    parameter int unsigned ARG_WORDS    = 6,
    parameter int unsigned WEIGHT_SUM_W = 43
) (
    input logic clk,
    input logic rst_n,

    nmt_axil_if.slave axil,
    nmt_csr_if.csr    csr,

    output logic irq
);

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam logic [AXI_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [AXI_ADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam logic [AXI_ADDR_W-1:0] ADDR_BUILD = 12'h008;
  localparam logic [AXI_ADDR_W-1:0] ADDR_CTRL = 12'h010;
  localparam logic [AXI_ADDR_W-1:0] ADDR_STATUS = 12'h014;
  localparam logic [AXI_ADDR_W-1:0] ADDR_TIME_INC = 12'h020;
  localparam logic [AXI_ADDR_W-1:0] ADDR_TIME_LO = 12'h024;
  localparam logic [AXI_ADDR_W-1:0] ADDR_TIME_MID = 12'h028;
  localparam logic [AXI_ADDR_W-1:0] ADDR_TIME_HI = 12'h02C;
  localparam logic [AXI_ADDR_W-1:0] ADDR_ERR_STATUS = 12'h030;
  localparam logic [AXI_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h034;
  localparam logic [AXI_ADDR_W-1:0] ADDR_CMD_ARG0 = 12'h040;
  localparam logic [AXI_ADDR_W-1:0] ADDR_CMD_DOORBELL = 12'h058;
  localparam logic [AXI_ADDR_W-1:0] ADDR_CMD_RESULT = 12'h05C;
  localparam logic [AXI_ADDR_W-1:0] ADDR_CMD_RESULT_TIME = 12'h060;
  localparam logic [AXI_ADDR_W-1:0] ADDR_CNT_GRANTS = 12'h200;
  localparam logic [AXI_ADDR_W-1:0] ADDR_CNT_REPLAYS = 12'h204;
  localparam logic [AXI_ADDR_W-1:0] ADDR_CNT_BANK_STALLS = 12'h208;
  localparam logic [AXI_ADDR_W-1:0] ADDR_CNT_DROPPED = 12'h20C;
  localparam logic [AXI_ADDR_W-1:0] ADDR_CNT_REFUSED = 12'h210;
  localparam logic [AXI_ADDR_W-1:0] ADDR_CNT_HAZARD_STALLS = 12'h214;
  localparam logic [AXI_ADDR_W-1:0] ADDR_CNT_DECISION_WAITS = 12'h218;
  localparam logic [AXI_ADDR_W-1:0] ADDR_CNT_PENDING_FULL = 12'h21C;
  localparam logic [AXI_ADDR_W-1:0] ADDR_CNT_COMMAND_SLOTS = 12'h240;

  // Class blocks of eight words at 0x100 + 0x20 x class, granted bytes of
  // each class at 0x220 + 4 x class
  localparam logic [3:0] PAGE_CLASS = 4'h1;
  localparam logic [3:0] PAGE_COUNTERS = 4'h2;
  localparam logic [2:0] CLASS_CTRL = 3'd0;
  localparam logic [2:0] CLASS_RATE = 3'd1;
  localparam logic [2:0] CLASS_BURST = 3'd2;
  localparam logic [2:0] CLASS_INFLIGHT = 3'd3;
  localparam logic [2:0] CLASS_AGE = 3'd4;
  localparam logic [2:0] CLASS_SIGMA = 3'd5;
  localparam logic [2:0] CLASS_STATUS = 3'd6;
  localparam logic [2:0] COUNTER_BYTES_BLOCK = 3'd1;

  // Identification
  localparam logic [31:0] ID_VALUE = 32'h4E4D_5400;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [7:0] FLOW_BITS = 8'($clog2(NUM_FLOWS));
  localparam logic [7:0] TENANT_BITS = 8'($clog2(NUM_TENANTS));
  localparam logic [7:0] CLASS_COUNT = 8'(CLASSES);
  localparam logic [31:0] BUILD_VALUE = {8'h00, CLASS_COUNT, TENANT_BITS, FLOW_BITS};

  // Reset values
  localparam logic [TIME_INC_W-1:0] TIME_INC_RESET = 32'h0002_5A5A;
  localparam logic [INFLIGHT_W-1:0] INFLIGHT_RESET = '1;
  localparam sigma_t SIGMA_RESET = sigma_t'(1) << SIGMA_FRAC_W;

  // Error bits with a source in this design
  localparam logic [ERR_W-1:0] ERR_IMPLEMENTED = (ERR_W'(1) << ERR_EVT_FLOW) |
      (ERR_W'(1) << ERR_EVT_LEN) | (ERR_W'(1) << ERR_EVT_UNEXPECTED) |
      (ERR_W'(1) << ERR_CPL_UNDERFLOW) | (ERR_W'(1) << ERR_CMD_REFUSED) |
      (ERR_W'(1) << ERR_CMD_OVERFLOW) | (ERR_W'(1) << ERR_STARVATION);

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned STRB_W = AXI_DATA_W / 8;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned ARG_INDEX_W = $clog2(ARG_WORDS);

  typedef logic [AXI_DATA_W-1:0] word_t;

  typedef enum logic [5:0] {
    REG_NONE,
    REG_ID,
    REG_VERSION,
    REG_BUILD,
    REG_CTRL,
    REG_STATUS,
    REG_TIME_INC,
    REG_TIME_LO,
    REG_TIME_MID,
    REG_TIME_HI,
    REG_ERR_STATUS,
    REG_IRQ_ENABLE,
    REG_CMD_ARG,
    REG_CMD_DOORBELL,
    REG_CMD_RESULT,
    REG_CMD_RESULT_TIME,
    REG_CLASS_CTRL,
    REG_CLASS_RATE,
    REG_CLASS_BURST,
    REG_CLASS_INFLIGHT,
    REG_CLASS_AGE,
    REG_CLASS_SIGMA,
    REG_CLASS_STATUS,
    REG_CNT_GRANTS,
    REG_CNT_REPLAYS,
    REG_CNT_BANK_STALLS,
    REG_CNT_DROPPED,
    REG_CNT_REFUSED,
    REG_CNT_HAZARD_STALLS,
    REG_CNT_DECISION_WAITS,
    REG_CNT_PENDING_FULL,
    REG_CNT_COMMAND_SLOTS,
    REG_CNT_BYTES
  } register_e;

  typedef struct packed {
    register_e kind;
    class_id_t index;
  } register_t;

  // The low two address bits are ignored, so every access is to a word.
  function automatic register_t decode(input logic [AXI_ADDR_W-1:2] word);
    logic      [AXI_ADDR_W-1:2] arg_offset;
    register_t                  found;
    found.kind  = REG_NONE;
    found.index = word[4:2];
    unique case (word)
      ADDR_ID[AXI_ADDR_W-1:2]:                 found.kind = REG_ID;
      ADDR_VERSION[AXI_ADDR_W-1:2]:            found.kind = REG_VERSION;
      ADDR_BUILD[AXI_ADDR_W-1:2]:              found.kind = REG_BUILD;
      ADDR_CTRL[AXI_ADDR_W-1:2]:               found.kind = REG_CTRL;
      ADDR_STATUS[AXI_ADDR_W-1:2]:             found.kind = REG_STATUS;
      ADDR_TIME_INC[AXI_ADDR_W-1:2]:           found.kind = REG_TIME_INC;
      ADDR_TIME_LO[AXI_ADDR_W-1:2]:            found.kind = REG_TIME_LO;
      ADDR_TIME_MID[AXI_ADDR_W-1:2]:           found.kind = REG_TIME_MID;
      ADDR_TIME_HI[AXI_ADDR_W-1:2]:            found.kind = REG_TIME_HI;
      ADDR_ERR_STATUS[AXI_ADDR_W-1:2]:         found.kind = REG_ERR_STATUS;
      ADDR_IRQ_ENABLE[AXI_ADDR_W-1:2]:         found.kind = REG_IRQ_ENABLE;
      ADDR_CMD_DOORBELL[AXI_ADDR_W-1:2]:       found.kind = REG_CMD_DOORBELL;
      ADDR_CMD_RESULT[AXI_ADDR_W-1:2]:         found.kind = REG_CMD_RESULT;
      ADDR_CMD_RESULT_TIME[AXI_ADDR_W-1:2]:    found.kind = REG_CMD_RESULT_TIME;
      ADDR_CNT_GRANTS[AXI_ADDR_W-1:2]:         found.kind = REG_CNT_GRANTS;
      ADDR_CNT_REPLAYS[AXI_ADDR_W-1:2]:        found.kind = REG_CNT_REPLAYS;
      ADDR_CNT_BANK_STALLS[AXI_ADDR_W-1:2]:    found.kind = REG_CNT_BANK_STALLS;
      ADDR_CNT_DROPPED[AXI_ADDR_W-1:2]:        found.kind = REG_CNT_DROPPED;
      ADDR_CNT_REFUSED[AXI_ADDR_W-1:2]:        found.kind = REG_CNT_REFUSED;
      ADDR_CNT_HAZARD_STALLS[AXI_ADDR_W-1:2]:  found.kind = REG_CNT_HAZARD_STALLS;
      ADDR_CNT_DECISION_WAITS[AXI_ADDR_W-1:2]: found.kind = REG_CNT_DECISION_WAITS;
      ADDR_CNT_PENDING_FULL[AXI_ADDR_W-1:2]:   found.kind = REG_CNT_PENDING_FULL;
      ADDR_CNT_COMMAND_SLOTS[AXI_ADDR_W-1:2]:  found.kind = REG_CNT_COMMAND_SLOTS;
      default:                                 found.kind = REG_NONE;
    endcase

    arg_offset = word - ADDR_CMD_ARG0[AXI_ADDR_W-1:2];
    if (word >= ADDR_CMD_ARG0[AXI_ADDR_W-1:2] && arg_offset < (AXI_ADDR_W - 2)'(ARG_WORDS)) begin
      found.kind = REG_CMD_ARG;
    end

    if (word[11:8] == PAGE_CLASS) begin
      found.index = word[7:5];
      unique case (word[4:2])
        CLASS_CTRL:     found.kind = REG_CLASS_CTRL;
        CLASS_RATE:     found.kind = REG_CLASS_RATE;
        CLASS_BURST:    found.kind = REG_CLASS_BURST;
        CLASS_INFLIGHT: found.kind = REG_CLASS_INFLIGHT;
        CLASS_AGE:      found.kind = REG_CLASS_AGE;
        CLASS_SIGMA:    found.kind = REG_CLASS_SIGMA;
        CLASS_STATUS:   found.kind = REG_CLASS_STATUS;
        default:        found.kind = REG_NONE;
      endcase
    end

    if ((word[11:8] == PAGE_COUNTERS) && (word[7:5] == COUNTER_BYTES_BLOCK)) begin
      found.kind = REG_CNT_BYTES;
    end
    return found;
  endfunction

  function automatic word_t merge(input word_t old, input word_t data,
                                  input logic [STRB_W-1:0] strb);
    word_t merged;
    for (int lane = 0; lane < STRB_W; lane++) begin
      merged[lane*8+:8] = strb[lane] ? data[lane*8+:8] : old[lane*8+:8];
    end
    return merged;
  endfunction

  // --------------------------------------------------------------------------
  // AXI4-Lite front end
  // --------------------------------------------------------------------------
  logic                       write_valid;
  logic                       write_ready;
  logic      [AXI_ADDR_W-1:2] write_addr;
  word_t                      write_data;
  logic      [    STRB_W-1:0] write_strb;
  logic                       write_error;
  logic                       read_valid;
  logic      [AXI_ADDR_W-1:2] read_addr;
  word_t                      read_data;
  logic                       read_error;
  register_t                  write_target;
  register_t                  read_target;

  nmt_csr_axil u_axil (
      .clk        (clk),
      .rst_n      (rst_n),
      .axil       (axil),
      .write_valid(write_valid),
      .write_ready(write_ready),
      .write_addr (write_addr),
      .write_data (write_data),
      .write_strb (write_strb),
      .write_error(write_error),
      .read_valid (read_valid),
      .read_addr  (read_addr),
      .read_data  (read_data),
      .read_error (read_error)
  );

  assign write_target = decode(write_addr);
  assign read_target  = decode(read_addr);
  assign read_error   = (read_target.kind == REG_NONE);

  // --------------------------------------------------------------------------
  // Class sigma check
  // --------------------------------------------------------------------------
  // A class sigma write waits in the front end until the rule has been
  // checked against the class weight sum of the first cycle that holds both
  // its address and its data.
  logic   sigma_write;
  logic   sigma_busy;
  logic   sigma_start;
  logic   sigma_done;
  logic   sigma_violation;
  sigma_t sigma_new;

  assign sigma_write = write_valid && (write_target.kind == REG_CLASS_SIGMA);
  assign sigma_start = sigma_write && !sigma_busy;
  assign sigma_new   = merge(csr.class_sigma[write_target.index], write_data, write_strb);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sigma_busy <= 1'b0;
    end else if (sigma_start) begin
      sigma_busy <= 1'b1;
    end else if (sigma_done) begin
      sigma_busy <= 1'b0;
    end
  end

  nmt_csr_sigma_check #(
      .WEIGHT_SUM_W(WEIGHT_SUM_W)
  ) u_sigma_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (sigma_start),
      .sigma     (sigma_new),
      .weight_sum(csr.class_weight_sum[write_target.index]),
      .done      (sigma_done),
      .violation (sigma_violation)
  );

  // --------------------------------------------------------------------------
  // Time increment hold
  // --------------------------------------------------------------------------
  // A TIME_INC write waits in the front end while the scheduler keeps as many
  // increment changes as it can, until the release list has passed one.
  logic time_inc_wait;

  assign time_inc_wait = write_valid && (write_target.kind == REG_TIME_INC) && !csr.time_inc_room;

  assign write_ready   = (!sigma_write || sigma_done) && !time_inc_wait;
  assign write_error   = (write_target.kind == REG_NONE) || (sigma_write && sigma_violation);

  // Write strobes per register, in the cycle the write takes effect
  logic write_commit;
  logic write_ctrl;
  logic write_time_inc;
  logic write_err_status;
  logic write_irq_enable;
  logic write_cmd_arg;
  logic write_doorbell;
  logic write_class;

  assign write_commit = write_valid && write_ready && !write_error;
  assign write_ctrl = write_commit && (write_target.kind == REG_CTRL);
  assign write_time_inc = write_commit && (write_target.kind == REG_TIME_INC);
  assign write_err_status = write_commit && (write_target.kind == REG_ERR_STATUS);
  assign write_irq_enable = write_commit && (write_target.kind == REG_IRQ_ENABLE);
  assign write_cmd_arg = write_commit && (write_target.kind == REG_CMD_ARG);
  assign write_doorbell = write_commit && (write_target.kind == REG_CMD_DOORBELL) && write_strb[0];
  assign write_class = write_commit && (write_addr[11:8] == PAGE_CLASS);

  // --------------------------------------------------------------------------
  // Control and time increment
  // --------------------------------------------------------------------------
  logic [TIME_INC_W-1:0] time_inc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.enable <= 1'b0;
      time_inc   <= TIME_INC_RESET;
    end else begin
      if (write_ctrl && write_strb[0]) begin
        csr.enable <= write_data[0];
      end
      if (write_time_inc) begin
        time_inc <= merge(time_inc, write_data, write_strb);
      end
    end
  end

  assign csr.time_inc = time_inc;

  // --------------------------------------------------------------------------
  // Time base and coherent read
  // --------------------------------------------------------------------------
  time_t                         time_now;
  logic  [TIME_W-AXI_DATA_W-1:0] time_shadow;
  logic                          read_time_lo;

  nmt_csr_timebase u_timebase (
      .clk      (clk),
      .rst_n    (rst_n),
      .increment(time_inc),
      .time_now (time_now)
  );

  assign csr.time_now = time_now;
  assign read_time_lo = read_valid && (read_target.kind == REG_TIME_LO);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_shadow <= '0;
    end else if (read_time_lo) begin
      time_shadow <= time_now[TIME_W-1:AXI_DATA_W];
    end
  end

  // --------------------------------------------------------------------------
  // Errors, class alarms and interrupt
  // --------------------------------------------------------------------------
  logic [  ERR_W-1:0] err_status;
  logic [  ERR_W-1:0] err_stored;
  logic [  ERR_W-1:0] err_alarm;
  logic [  ERR_W-1:0] irq_enable;
  logic [  ERR_W-1:0] err_set;
  logic [  ERR_W-1:0] err_clear;
  logic [CLASSES-1:0] alarm_status;
  logic [CLASSES-1:0] alarm_stored;
  logic [CLASSES-1:0] alarm_clear;
  logic               cmd_overflow;
  logic               cmd_overflow_q;
  logic               irq_pending;

  // The doorbell's write commits one cycle before it takes effect, so its
  // overflow is held back a cycle to set the error bit in the cycle after.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_overflow_q <= 1'b0;
    end else begin
      cmd_overflow_q <= cmd_overflow;
    end
  end

  // The unit registers its alarm pulse, so the pulse shows in the status
  // here as it arrives and is stored from the next cycle on. Every read and
  // the interrupt see the bits in the cycle after the rise.
  always_comb begin
    err_alarm                 = '0;
    err_alarm[ERR_STARVATION] = |csr.class_alarm;
    err_alarm                 = err_alarm & ERR_IMPLEMENTED;
    err_status                = err_stored | err_alarm;
    alarm_status              = alarm_stored | csr.class_alarm;
  end

  always_comb begin
    err_set                   = csr.error_event;
    err_set[ERR_CMD_OVERFLOW] = err_set[ERR_CMD_OVERFLOW] | cmd_overflow_q;
    err_set                   = err_set & ERR_IMPLEMENTED;
    err_clear                 = '0;
    if (write_err_status) begin
      err_clear = write_data[ERR_W-1:0] & {ERR_W{write_strb[0]}};
    end
    alarm_clear = '0;
    if (write_class && (write_target.kind == REG_CLASS_STATUS) && write_strb[0] &&
        write_data[1]) begin
      alarm_clear[write_target.index] = 1'b1;
    end
  end

  // A new error or alarm wins over a clear of the same bit in the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_stored   <= '0;
      alarm_stored <= '0;
      irq_enable   <= '0;
      irq_pending  <= 1'b0;
    end else begin
      err_stored   <= (err_status & ~err_clear) | err_set;
      alarm_stored <= alarm_status & ~alarm_clear;
      if (write_irq_enable && write_strb[0]) begin
        irq_enable <= write_data[ERR_W-1:0] & ERR_IMPLEMENTED;
      end
      irq_pending <= |(err_status & irq_enable);
    end
  end

  assign irq = irq_pending && rst_n;

  // --------------------------------------------------------------------------
  // Command arguments and queue
  // --------------------------------------------------------------------------
  word_t                          cmd_args         [ARG_WORDS];
  logic        [ARG_WORDS*32-1:0] push_args;
  cmd_result_t                    result_head;
  logic        [       SEQ_W-1:0] result_seq;
  logic        [            31:0] result_head_time;
  logic        [            31:0] result_time;
  logic        [     LEVEL_W-1:0] result_level;
  logic        [     LEVEL_W-1:0] cmd_level;
  logic        [       SEQ_W-1:0] next_seq;
  logic                           cmd_busy;
  logic                           read_result;
  logic        [ ARG_INDEX_W-1:0] write_arg_index;
  logic        [ ARG_INDEX_W-1:0] read_arg_index;

  assign write_arg_index = ARG_INDEX_W'(write_addr - ADDR_CMD_ARG0[AXI_ADDR_W-1:2]);
  assign read_arg_index  = ARG_INDEX_W'(read_addr - ADDR_CMD_ARG0[AXI_ADDR_W-1:2]);

  // Reserved argument bits
  localparam word_t ARG_MASK[ARG_WORDS] = '{
      32'hF3FF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h00FF_FFFF
  };

  for (genvar a = 0; a < ARG_WORDS; a++) begin : g_cmd_arg
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cmd_args[a] <= '0;
      end else if (write_cmd_arg && (write_arg_index == ARG_INDEX_W'(a))) begin
        cmd_args[a] <= merge(cmd_args[a], write_data, write_strb) & ARG_MASK[a];
      end
    end
    assign push_args[a*AXI_DATA_W+:AXI_DATA_W] = cmd_args[a];
  end

  assign read_result = read_valid && (read_target.kind == REG_CMD_RESULT);

  nmt_csr_cmdq #(
      .CMD_DEPTH   (QUEUE_DEPTH),
      .RESULT_DEPTH(QUEUE_DEPTH),
      .SEQ_W       (SEQ_W),
      .ARG_WORDS   (ARG_WORDS)
  ) u_cmdq (
      .clk             (clk),
      .rst_n           (rst_n),
      .push            (write_doorbell),
      .push_opcode     (cmd_op_e'(write_data[CMD_OP_W-1:0])),
      .push_args       (push_args),
      .overflow        (cmd_overflow),
      .result_pop      (read_result),
      .result_head     (result_head),
      .result_seq      (result_seq),
      .result_head_time(result_head_time),
      .result_level    (result_level),
      .cmd_level       (cmd_level),
      .next_seq        (next_seq),
      .busy            (cmd_busy),
      .accepted        (csr.cmd_accepted),
      .init_done       (csr.init_done),
      .cmd_valid       (csr.cmd_valid),
      .cmd_ready       (csr.cmd_ready),
      .cmd_opcode      (csr.cmd_opcode),
      .cmd_args        (csr.cmd_args),
      .result_valid    (csr.result_valid),
      .result          (csr.result),
      .result_time     (csr.result_time)
  );

  // The time of a result is held for software when the result is read.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_time <= '0;
    end else if (read_result && (result_level != '0)) begin
      result_time <= result_head_time;
    end
  end

  // --------------------------------------------------------------------------
  // Class configuration
  // --------------------------------------------------------------------------
  for (genvar c = 0; c < CLASSES; c++) begin : g_class
    logic selected;

    assign selected = write_class && (write_target.index == CLASS_ID_W'(c));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        csr.class_enable[c]         <= 1'b1;
        csr.class_shape[c]          <= 1'b0;
        csr.class_rate[c]           <= '0;
        csr.class_burst[c]          <= '0;
        csr.class_inflight_limit[c] <= INFLIGHT_RESET;
        csr.class_age_limit[c]      <= '0;
        csr.class_sigma[c]          <= SIGMA_RESET;
      end else if (selected) begin
        case (write_target.kind)
          REG_CLASS_CTRL: begin
            if (write_strb[0]) begin
              csr.class_enable[c] <= write_data[0];
              csr.class_shape[c]  <= write_data[1];
            end
          end
          REG_CLASS_RATE: begin
            csr.class_rate[c] <= merge(csr.class_rate[c], write_data, write_strb);
          end
          REG_CLASS_BURST: begin
            csr.class_burst[c] <=
                BURST_W'(merge(AXI_DATA_W'(csr.class_burst[c]), write_data, write_strb));
          end
          REG_CLASS_INFLIGHT: begin
            csr.class_inflight_limit[c] <= INFLIGHT_W
                '(merge(AXI_DATA_W'(csr.class_inflight_limit[c]), write_data, write_strb));
          end
          REG_CLASS_AGE: begin
            csr.class_age_limit[c] <= merge(csr.class_age_limit[c], write_data, write_strb);
          end
          REG_CLASS_SIGMA: begin
            csr.class_sigma[c] <= sigma_new;
          end
          default: ;
        endcase
      end
    end
  end

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  logic [COUNT_W-1:0] grants;
  logic [COUNT_W-1:0] replays;
  logic [COUNT_W-1:0] bank_stalls;
  logic [COUNT_W-1:0] dropped_events;
  logic [COUNT_W-1:0] refused_commands;
  logic [COUNT_W-1:0] hazard_stalls;
  logic [COUNT_W-1:0] decision_waits;
  logic [COUNT_W-1:0] pending_full_slots;
  logic [COUNT_W-1:0] command_slots;
  logic [COUNT_W-1:0] class_bytes        [CLASSES];

  nmt_csr_counters #(
      .PERF_SOURCES(PERF_SOURCES),
      .COUNT_W     (COUNT_W)
  ) u_counters (
      .clk               (clk),
      .rst_n             (rst_n),
      .grant             (csr.grant),
      .grant_class       (csr.grant_class),
      .grant_len         (csr.grant_len),
      .replay            (csr.replay),
      .bank_stall        (csr.bank_stall),
      .event_dropped     (csr.event_dropped),
      .command_refused   (csr.command_refused),
      .hazard_stall      (csr.hazard_stall),
      .decision_wait     (csr.decision_wait),
      .pending_full      (csr.pending_full),
      .command_slot      (csr.command_slot),
      .grants            (grants),
      .replays           (replays),
      .bank_stalls       (bank_stalls),
      .dropped_events    (dropped_events),
      .refused_commands  (refused_commands),
      .hazard_stalls     (hazard_stalls),
      .decision_waits    (decision_waits),
      .pending_full_slots(pending_full_slots),
      .command_slots     (command_slots),
      .class_bytes       (class_bytes)
  );

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  word_t status_word;
  word_t result_word;

  assign status_word = {
    next_seq, 4'b0, 4'(result_level), 4'b0, 4'(cmd_level), 6'b0, cmd_busy, csr.init_done
  };

  always_comb begin
    result_word = '0;
    if (result_level != '0) begin
      result_word[31]    = 1'b1;
      result_word[19:16] = 4'(result_level);
      result_word[15:8]  = result_seq;
      result_word[7:4]   = result_head.status;
      result_word[3:0]   = result_head.opcode;
    end
  end

  always_comb begin
    unique case (read_target.kind)
      REG_ID:                 read_data = ID_VALUE;
      REG_VERSION:            read_data = VERSION_VALUE;
      REG_BUILD:              read_data = BUILD_VALUE;
      REG_CTRL:               read_data = AXI_DATA_W'(csr.enable);
      REG_STATUS:             read_data = status_word;
      REG_TIME_INC:           read_data = time_inc;
      REG_TIME_LO:            read_data = time_now[AXI_DATA_W-1:0];
      REG_TIME_MID:           read_data = time_shadow[AXI_DATA_W-1:0];
      REG_TIME_HI:            read_data = AXI_DATA_W'(time_shadow[TIME_W-AXI_DATA_W-1:AXI_DATA_W]);
      REG_ERR_STATUS:         read_data = AXI_DATA_W'(err_status);
      REG_IRQ_ENABLE:         read_data = AXI_DATA_W'(irq_enable);
      REG_CMD_ARG:            read_data = cmd_args[read_arg_index];
      REG_CMD_RESULT:         read_data = result_word;
      REG_CMD_RESULT_TIME:    read_data = result_time;
      REG_CLASS_CTRL: begin
        read_data = {
          30'b0, csr.class_shape[read_target.index], csr.class_enable[read_target.index]
        };
      end
      REG_CLASS_RATE:         read_data = csr.class_rate[read_target.index];
      REG_CLASS_BURST:        read_data = AXI_DATA_W'(csr.class_burst[read_target.index]);
      REG_CLASS_INFLIGHT:     read_data = AXI_DATA_W'(csr.class_inflight_limit[read_target.index]);
      REG_CLASS_AGE:          read_data = csr.class_age_limit[read_target.index];
      REG_CLASS_SIGMA:        read_data = csr.class_sigma[read_target.index];
      REG_CLASS_STATUS: begin
        read_data = {30'b0, alarm_status[read_target.index], csr.class_xoff[read_target.index]};
      end
      REG_CNT_GRANTS:         read_data = grants;
      REG_CNT_REPLAYS:        read_data = replays;
      REG_CNT_BANK_STALLS:    read_data = bank_stalls;
      REG_CNT_DROPPED:        read_data = dropped_events;
      REG_CNT_REFUSED:        read_data = refused_commands;
      REG_CNT_HAZARD_STALLS:  read_data = hazard_stalls;
      REG_CNT_DECISION_WAITS: read_data = decision_waits;
      REG_CNT_PENDING_FULL:   read_data = pending_full_slots;
      REG_CNT_COMMAND_SLOTS:  read_data = command_slots;
      REG_CNT_BYTES:          read_data = class_bytes[read_target.index];
      default:                read_data = '0;
    endcase
  end

endmodule
