// ============================================================================
// nmt_top.sv : Normanton-TM egress scheduler top level
// ============================================================================
module nmt_top
  import nmt_pkg::*;
#(
    parameter int unsigned NUM_FLOWS   = nmt_pkg::FLOWS,
    parameter int unsigned NUM_TENANTS = nmt_pkg::TENANTS
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite registers and command queue
    input  logic                    s_axil_awvalid,
    output logic                    s_axil_awready,
    input  logic [  AXI_ADDR_W-1:0] s_axil_awaddr,
    input  logic [             2:0] s_axil_awprot,
    input  logic                    s_axil_wvalid,
    output logic                    s_axil_wready,
    input  logic [  AXI_DATA_W-1:0] s_axil_wdata,
    input  logic [AXI_DATA_W/8-1:0] s_axil_wstrb,
    output logic                    s_axil_bvalid,
    input  logic                    s_axil_bready,
    output logic [             1:0] s_axil_bresp,
    input  logic                    s_axil_arvalid,
    output logic                    s_axil_arready,
    input  logic [  AXI_ADDR_W-1:0] s_axil_araddr,
    input  logic [             2:0] s_axil_arprot,
    output logic                    s_axil_rvalid,
    input  logic                    s_axil_rready,
    output logic [  AXI_DATA_W-1:0] s_axil_rdata,
    output logic [             1:0] s_axil_rresp,

    // Backlog events
    input  logic                   evt_valid,
    output logic                   evt_ready,
    input  logic [  FLOW_ID_W-1:0] evt_flow,
    input  logic [      LEN_W-1:0] evt_len,
    input  logic [EVT_FLAGS_W-1:0] evt_flags,

    // Grants
    output logic                  gnt_valid,
    input  logic                  gnt_ready,
    output logic [ FLOW_ID_W-1:0] gnt_flow,
    output logic [CLASS_ID_W-1:0] gnt_class,
    output logic [     LEN_W-1:0] gnt_len,
    output logic [ TIME_NS_W-1:0] gnt_time,

    // Completions
    input  logic                   cpl_valid,
    output logic                   cpl_ready,
    input  logic [ CLASS_ID_W-1:0] cpl_class,
    input  logic [CPL_BYTES_W-1:0] cpl_bytes,

    // Per-class pause, asynchronous
    input logic [CLASSES-1:0] xoff,

    // Interrupt
    output logic irq
);

  // --------------------------------------------------------------------------
  // Initialization walk
  // --------------------------------------------------------------------------
  // The walk ends when every unit has cleared its state.
  logic sched_init_done;
  logic flowtab_init_done;
  logic ctl_init_done;
  logic evt_init_done;
  logic init_done;

  assign init_done = sched_init_done && flowtab_init_done && ctl_init_done && evt_init_done;

  // --------------------------------------------------------------------------
  // Register port
  // --------------------------------------------------------------------------
  nmt_axil_if axil ();
  nmt_csr_if csr_bus ();

  assign axil.awvalid   = s_axil_awvalid;
  assign s_axil_awready = axil.awready;
  assign axil.awaddr    = s_axil_awaddr;
  assign axil.awprot    = s_axil_awprot;
  assign axil.wvalid    = s_axil_wvalid;
  assign s_axil_wready  = axil.wready;
  assign axil.wdata     = s_axil_wdata;
  assign axil.wstrb     = s_axil_wstrb;
  assign s_axil_bvalid  = axil.bvalid;
  assign axil.bready    = s_axil_bready;
  assign s_axil_bresp   = axil.bresp;
  assign axil.arvalid   = s_axil_arvalid;
  assign s_axil_arready = axil.arready;
  assign axil.araddr    = s_axil_araddr;
  assign axil.arprot    = s_axil_arprot;
  assign s_axil_rvalid  = axil.rvalid;
  assign axil.rready    = s_axil_rready;
  assign s_axil_rdata   = axil.rdata;
  assign s_axil_rresp   = axil.rresp;

  nmt_csr #(
      .NUM_FLOWS  (NUM_FLOWS),
      .NUM_TENANTS(NUM_TENANTS)
  ) u_csr (
      .clk  (clk),
      .rst_n(rst_n),
      .axil (axil.slave),
      .csr  (csr_bus.csr),
      .irq  (irq)
  );

  // --------------------------------------------------------------------------
  // Pause and root
  // --------------------------------------------------------------------------
  nmt_root_if root_bus ();

  nmt_sync #(
      .WIDTH(CLASSES)
  ) u_xoff_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(xoff),
      .sync_out(root_bus.xoff_sync)
  );

  nmt_root u_root (
      .clk  (clk),
      .rst_n(rst_n),
      .root (root_bus.root)
  );

  assign root_bus.enable       = csr_bus.enable;
  assign root_bus.class_enable = csr_bus.class_enable;
  assign root_bus.class_shape  = csr_bus.class_shape;
  assign root_bus.class_rate   = csr_bus.class_rate;
  assign root_bus.class_burst  = csr_bus.class_burst;
  assign root_bus.time_inc     = csr_bus.time_inc;
  assign csr_bus.class_xoff    = root_bus.xoff_seen;

  for (genvar class_index = 0; class_index < CLASSES; class_index++) begin : g_class_limit
    assign root_bus.class_inflight_limit[class_index] = csr_bus.class_inflight_limit[class_index];
  end

  // --------------------------------------------------------------------------
  // Unit interfaces
  // --------------------------------------------------------------------------
  localparam int unsigned FLOW_POOL = 2 * NUM_FLOWS / SUBLIST_ENTRIES + NUM_TENANTS;
  localparam int unsigned TENANT_POOL = 2 * NUM_TENANTS / SUBLIST_ENTRIES + CLASSES;
  localparam int unsigned LIST_TAG_W = 1;
  localparam int unsigned LIST_HEAD_N = 1;

  nmt_evt_if evt_bus ();
  nmt_ctl_if ctl_bus ();
  nmt_flowtab_evt_if ft_evt_bus ();
  nmt_flowtab_sched_if ft_sched_bus ();
  nmt_flowtab_rel_if ft_rel_bus ();
  nmt_flowtab_cmd_if ft_cmd_bus ();

  // The scheduler drives port 0 of the tag unit and the shaper.
  localparam int unsigned VT_TOP_PORTS = 1;
  localparam int unsigned SH_TOP_PORTS = 1;

  nmt_vtime_if #(
      .CTX_W(nmt_sched_pkg::CTX_W)
  ) vtime_bus[VT_TOP_PORTS] (
      .clk  (clk),
      .rst_n(rst_n)
  );

  nmt_shaper_if #(
      .CTX_W(nmt_sched_pkg::CTX_W)
  ) shaper_bus[SH_TOP_PORTS] (
      .clk  (clk),
      .rst_n(rst_n)
  );

  nmt_olist_if #(
      .PARENT_W(TENANT_ID_W),
      .TAG_W   (LIST_TAG_W),
      .HEAD_N  (LIST_HEAD_N)
  ) flow_list (
      .clk  (clk),
      .rst_n(rst_n)
  );

  nmt_olist_if #(
      .PARENT_W(CLASS_ID_W),
      .TAG_W   (LIST_TAG_W),
      .HEAD_N  (LIST_HEAD_N)
  ) tenant_list (
      .clk  (clk),
      .rst_n(rst_n)
  );

  nmt_release_if release_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // --------------------------------------------------------------------------
  // Events, grants and completions
  // --------------------------------------------------------------------------
  logic [ERR_W-1:0] evt_errors;

  nmt_evt #(
      .NUM_FLOWS(NUM_FLOWS)
  ) u_evt (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .walk_done    (evt_init_done),
      .evt_valid    (evt_valid),
      .evt_ready    (evt_ready),
      .evt_flow     (evt_flow),
      .evt_len      (evt_len),
      .evt_flags    (evt_flags),
      .gnt_valid    (gnt_valid),
      .gnt_ready    (gnt_ready),
      .gnt_flow     (gnt_flow),
      .gnt_class    (gnt_class),
      .gnt_len      (gnt_len),
      .gnt_time     (gnt_time),
      .cpl_valid    (cpl_valid),
      .cpl_ready    (cpl_ready),
      .cpl_class    (cpl_class),
      .cpl_bytes    (cpl_bytes),
      .time_now     (csr_bus.time_now),
      .sched        (evt_bus.evt),
      .ctl          (ctl_bus.monitor),
      .root         (root_bus.evt),
      .error_event  (evt_errors),
      .event_dropped(csr_bus.event_dropped)
  );

  // --------------------------------------------------------------------------
  // Scheduler
  // --------------------------------------------------------------------------
  nmt_sched #(
      .NUM_FLOWS  (NUM_FLOWS),
      .NUM_TENANTS(NUM_TENANTS)
  ) u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .evq              (evt_bus.sched),
      .root             (root_bus.sched),
      .ctl              (ctl_bus.sched),
      .regs             (csr_bus.monitor),
      .ft_evt           (ft_evt_bus.client),
      .ft_sched         (ft_sched_bus.client),
      .ft_cmd           (ft_cmd_bus.client),
      .vt               (vtime_bus[0].client),
      .sh               (shaper_bus[0].client),
      .flows            (flow_list.client),
      .tenants          (tenant_list.client),
      .rel              (release_bus.client),
      .init_done        (sched_init_done),
      .grant            (csr_bus.grant),
      .grant_class      (csr_bus.grant_class),
      .grant_len        (csr_bus.grant_len),
      .decision_held    (csr_bus.decision_wait),
      .pending_full_slot(csr_bus.pending_full),
      .command_slot     (csr_bus.command_slot),
      .time_inc_room    (csr_bus.time_inc_room)
  );

  // --------------------------------------------------------------------------
  // Flow table, tags, shaper and lists
  // --------------------------------------------------------------------------
  nmt_flowtab #(
      .NUM_FLOWS  (NUM_FLOWS),
      .NUM_TENANTS(NUM_TENANTS)
  ) u_flowtab (
      .clk      (clk),
      .rst_n    (rst_n),
      .evt      (ft_evt_bus.store),
      .sched    (ft_sched_bus.store),
      .rel      (ft_rel_bus.store),
      .cmd      (ft_cmd_bus.store),
      .init_done(flowtab_init_done)
  );

  // The scheduler writes the state of released flows through its event port,
  // so the release port of the flow table stays idle.
  assign ft_rel_bus.release_valid  = 1'b0;
  assign ft_rel_bus.release_flow   = '0;
  assign ft_rel_bus.release_status = '0;

  nmt_vtime #(
      .NUM_TENANTS(NUM_TENANTS),
      .CTX_W      (nmt_sched_pkg::CTX_W),
      .PORTS      (VT_TOP_PORTS)
  ) u_vtime (
      .vt(vtime_bus)
  );

  nmt_shaper #(
      .NUM_TENANTS(NUM_TENANTS),
      .CTX_W      (nmt_sched_pkg::CTX_W),
      .PORTS      (SH_TOP_PORTS)
  ) u_shaper (
      .sh(shaper_bus)
  );

  nmt_olist #(
      .PARENTS  (NUM_TENANTS),
      .POOL_SIZE(FLOW_POOL),
      .LOC_DEPTH(NUM_FLOWS),
      .PARENT_W (TENANT_ID_W),
      .TAG_W    (LIST_TAG_W),
      .HEAD_N   (LIST_HEAD_N)
  ) u_flow_list (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (flow_list.engine)
  );

  nmt_olist #(
      .PARENTS   (CLASSES),
      .POOL_SIZE (TENANT_POOL),
      .LOC_DEPTH (NUM_TENANTS),
      .DESC_FLOPS(1'b1),
      .PARENT_W  (CLASS_ID_W),
      .TAG_W     (LIST_TAG_W),
      .HEAD_N    (LIST_HEAD_N)
  ) u_tenant_list (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (tenant_list.engine)
  );

  nmt_release #(
      .NUM_FLOWS  (NUM_FLOWS),
      .NUM_TENANTS(NUM_TENANTS)
  ) u_release (
      .bus(release_bus.unit)
  );

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  logic [ERR_W-1:0] ctl_errors;

  nmt_ctl #(
      .NUM_FLOWS  (NUM_FLOWS),
      .NUM_TENANTS(NUM_TENANTS)
  ) u_ctl (
      .clk        (clk),
      .rst_n      (rst_n),
      .csr        (csr_bus.ctl),
      .ctl        (ctl_bus.ctl),
      .root       (root_bus.ctl),
      .init_done  (ctl_init_done),
      .error_event(ctl_errors)
  );

  // --------------------------------------------------------------------------
  // Status, errors and performance events
  // --------------------------------------------------------------------------
  assign csr_bus.init_done = init_done;
  assign csr_bus.replay = {release_bus.perf_replay, tenant_list.perf_replay, flow_list.perf_replay};
  assign csr_bus.bank_stall = {
    release_bus.perf_bank_stall, tenant_list.perf_bank_stall, flow_list.perf_bank_stall
  };

  // The release unit does not yet report its engine's hazard waits apart
  // from its other stalls, so only the flow and tenant lists are counted.
  assign csr_bus.hazard_stall = flow_list.perf_hazard_stall || tenant_list.perf_hazard_stall;

  always_comb begin
    csr_bus.error_event                    = evt_errors | ctl_errors;
    csr_bus.error_event[ERR_CPL_UNDERFLOW] = root_bus.cpl_underflow;
  end

endmodule
