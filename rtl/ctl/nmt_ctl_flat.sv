// ============================================================================
// nmt_ctl_flat.sv : command sequencer with flat ports
// ============================================================================
module nmt_ctl_flat
  import nmt_pkg::*;
#(
    parameter int unsigned NUM_FLOWS    = nmt_pkg::FLOWS,
    parameter int unsigned NUM_TENANTS  = nmt_pkg::TENANTS,
    parameter int unsigned WEIGHT_SUM_W = 43
) (
    input logic clk,
    input logic rst_n,

    // Register file side
    input  time_t                          time_now,
    input  logic        [            31:0] class_age_limit [CLASSES],
    input  sigma_t                         class_sigma     [CLASSES],
    input  logic                           cmd_accepted,
    input  logic                           cmd_valid,
    output logic                           cmd_ready,
    input  cmd_op_e                        cmd_opcode,
    input  logic        [ CMD_ARGS*32-1:0] cmd_args,
    output logic                           result_valid,
    output cmd_result_t                    result,
    output logic        [            31:0] result_time,
    input  logic                           top_init_done,
    output logic        [WEIGHT_SUM_W-1:0] class_weight_sum[CLASSES],
    output logic        [     CLASSES-1:0] class_alarm,
    output logic                           command_refused,

    // Command effects
    output logic                      apply_soon,
    output logic                      apply_valid,
    input  logic                      apply_hold,
    output cmd_op_e                   apply_op,
    output flow_id_t                  apply_flow,
    output tenant_id_t                apply_tenant,
    output tenant_id_t                apply_tenant_new,
    output class_id_t                 apply_class,
    output inv_weight_t               apply_inv_weight,
    output sigma_t                    apply_sigma,
    output rate_t                     apply_rate,
    output inv_rate_t                 apply_inv_rate,
    output logic        [BURST_W-1:0] apply_burst,
    output inv_rate_t                 apply_pace_inv_rate,
    input  logic                      note_valid,
    output logic                      note_ready,
    input  flow_id_t                  note_flow,
    input  logic                      note_free,
    input  logic                      flush_busy,
    input  logic                      sched_init_done,

    // Root and late class listings
    input logic      [CLASSES-1:0] class_open,
    input class_id_t               take_class,
    input logic                    dec_valid,
    input logic                    listing_valid,
    input class_id_t               listing_class,
    input logic      [       31:0] listing_lag,
    input logic      [CLASSES-1:0] alarm_listed,

    output logic             init_done,
    output logic [ERR_W-1:0] error_event
);

  nmt_csr_if #(.WEIGHT_SUM_W(WEIGHT_SUM_W)) csr_bus ();
  nmt_ctl_if ctl_bus ();
  nmt_root_if root_bus ();

  // Register file side
  assign csr_bus.time_now     = time_now;
  assign csr_bus.cmd_accepted = cmd_accepted;
  assign csr_bus.cmd_valid    = cmd_valid;
  assign cmd_ready            = csr_bus.cmd_ready;
  assign csr_bus.cmd_opcode   = cmd_opcode;
  assign csr_bus.cmd_args     = cmd_args;
  assign result_valid         = csr_bus.result_valid;
  assign result               = csr_bus.result;
  assign result_time          = csr_bus.result_time;
  assign csr_bus.init_done    = top_init_done;
  assign class_alarm          = csr_bus.class_alarm;
  assign command_refused      = csr_bus.command_refused;

  for (genvar c = 0; c < CLASSES; c++) begin : g_class
    assign csr_bus.class_age_limit[c] = class_age_limit[c];
    assign csr_bus.class_sigma[c]     = class_sigma[c];
    assign class_weight_sum[c]        = csr_bus.class_weight_sum[c];
  end

  // Command effects
  assign apply_soon              = ctl_bus.apply_soon;
  assign apply_valid             = ctl_bus.apply_valid;
  assign ctl_bus.apply_hold      = apply_hold;
  assign apply_op                = ctl_bus.apply_op;
  assign apply_flow              = ctl_bus.apply_flow;
  assign apply_tenant            = ctl_bus.apply_tenant;
  assign apply_tenant_new        = ctl_bus.apply_tenant_new;
  assign apply_class             = ctl_bus.apply_class;
  assign apply_inv_weight        = ctl_bus.apply_inv_weight;
  assign apply_sigma             = ctl_bus.apply_sigma;
  assign apply_rate              = ctl_bus.apply_rate;
  assign apply_inv_rate          = ctl_bus.apply_inv_rate;
  assign apply_burst             = ctl_bus.apply_burst;
  assign apply_pace_inv_rate     = ctl_bus.apply_pace_inv_rate;
  assign ctl_bus.note_valid      = note_valid;
  assign note_ready              = ctl_bus.note_ready;
  assign ctl_bus.note_flow       = note_flow;
  assign ctl_bus.note_free       = note_free;
  assign ctl_bus.flush_busy      = flush_busy;
  assign ctl_bus.sched_init_done = sched_init_done;
  assign ctl_bus.listing_valid   = listing_valid;
  assign ctl_bus.listing_class   = listing_class;
  assign ctl_bus.listing_lag     = listing_lag;
  assign ctl_bus.alarm_listed    = alarm_listed;

  // Root
  assign root_bus.class_open     = class_open;
  assign root_bus.take_class     = take_class;
  assign root_bus.dec_valid      = dec_valid;

  // --------------------------------------------------------------------------
  // Interface members outside the sequencer's modports
  // --------------------------------------------------------------------------
  // The top drives and reads these. Here they are tied off and gathered in
  // one unused net, so that lint sees every member of the buses driven and
  // read.
  assign csr_bus.enable          = 1'b0;
  assign csr_bus.time_inc        = '0;
  assign csr_bus.time_inc_room   = 1'b0;
  assign csr_bus.class_enable    = '0;
  assign csr_bus.class_shape     = '0;
  assign csr_bus.class_xoff      = '0;
  assign csr_bus.error_event     = '0;
  assign csr_bus.grant           = 1'b0;
  assign csr_bus.grant_class     = '0;
  assign csr_bus.grant_len       = '0;
  assign csr_bus.replay          = '0;
  assign csr_bus.bank_stall      = '0;
  assign csr_bus.event_dropped   = 1'b0;
  assign csr_bus.hazard_stall    = 1'b0;
  assign csr_bus.decision_wait   = 1'b0;
  assign csr_bus.pending_full    = 1'b0;
  assign csr_bus.command_slot    = 1'b0;

  assign root_bus.enable         = 1'b0;
  assign root_bus.class_enable   = '0;
  assign root_bus.class_shape    = '0;
  assign root_bus.time_inc       = '0;
  assign root_bus.xoff_sync      = '0;
  assign root_bus.xoff_seen      = '0;
  assign root_bus.cpl_underflow  = 1'b0;
  assign root_bus.class_listed   = '0;
  assign root_bus.class_ready    = '0;
  assign root_bus.take_valid     = 1'b0;
  assign root_bus.charge_valid   = 1'b0;
  assign root_bus.charge_len     = '0;
  assign root_bus.cpl_valid      = 1'b0;
  assign root_bus.cpl_class      = '0;
  assign root_bus.cpl_bytes      = '0;

  logic [CLASSES-1:0] unused_class;

  for (genvar c = 0; c < CLASSES; c++) begin : g_unused_class
    assign csr_bus.class_rate[c] = '0;
    assign csr_bus.class_burst[c] = '0;
    assign csr_bus.class_inflight_limit[c] = '0;
    assign root_bus.class_rate[c] = '0;
    assign root_bus.class_burst[c] = '0;
    assign root_bus.class_inflight_limit[c] = '0;
    assign unused_class[c] = ^{csr_bus.class_rate[c], csr_bus.class_burst[c],
        csr_bus.class_inflight_limit[c], root_bus.class_rate[c], root_bus.class_burst[c],
        root_bus.class_inflight_limit[c]};
  end

  logic unused_members;

  assign unused_members = ^{csr_bus.time_now, csr_bus.enable, csr_bus.time_inc,
      csr_bus.time_inc_room, csr_bus.class_enable,
      csr_bus.class_shape, csr_bus.class_xoff, csr_bus.error_event, csr_bus.grant,
      csr_bus.grant_class, csr_bus.grant_len, csr_bus.replay, csr_bus.bank_stall,
      csr_bus.event_dropped, csr_bus.hazard_stall, csr_bus.decision_wait, csr_bus.pending_full,
      csr_bus.command_slot, root_bus.enable, root_bus.class_enable, root_bus.class_shape,
      root_bus.time_inc, root_bus.xoff_sync, root_bus.xoff_seen, root_bus.cpl_underflow,
      root_bus.class_listed, root_bus.class_ready, root_bus.take_valid, root_bus.charge_valid,
      root_bus.charge_len, root_bus.cpl_valid, root_bus.cpl_class, root_bus.cpl_bytes,
      unused_class};

  nmt_ctl #(
      .NUM_FLOWS   (NUM_FLOWS),
      .NUM_TENANTS (NUM_TENANTS),
      .WEIGHT_SUM_W(WEIGHT_SUM_W)
  ) u_ctl (
      .clk        (clk),
      .rst_n      (rst_n),
      .csr        (csr_bus.ctl),
      .ctl        (ctl_bus.ctl),
      .root       (root_bus.ctl),
      .init_done  (init_done),
      .error_event(error_event)
  );

endmodule
