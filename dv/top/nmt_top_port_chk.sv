// ============================================================================
// nmt_top_port_chk.sv : protocol assertions on the nmt_top ports
// ============================================================================
module nmt_top_port_chk
  import nmt_pkg::*;
  import nmt_tb_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    s_axil_awvalid,
    input logic                    s_axil_awready,
    input logic [  AXI_ADDR_W-1:0] s_axil_awaddr,
    input logic                    s_axil_wvalid,
    input logic                    s_axil_wready,
    input logic [AXI_DATA_W/8-1:0] s_axil_wstrb,
    input logic                    s_axil_bvalid,
    input logic                    s_axil_bready,
    input logic [             1:0] s_axil_bresp,
    input logic                    s_axil_arvalid,
    input logic                    s_axil_arready,
    input logic [  AXI_ADDR_W-1:0] s_axil_araddr,
    input logic                    s_axil_rvalid,
    input logic                    s_axil_rready,
    input logic [  AXI_DATA_W-1:0] s_axil_rdata,
    input logic [             1:0] s_axil_rresp,
    input logic                    evt_valid,
    input logic                    evt_ready,
    input logic [   FLOW_ID_W-1:0] evt_flow,
    input logic [       LEN_W-1:0] evt_len,
    input logic [ EVT_FLAGS_W-1:0] evt_flags,
    input logic                    gnt_valid,
    input logic                    gnt_ready,
    input logic [   FLOW_ID_W-1:0] gnt_flow,
    input logic [  CLASS_ID_W-1:0] gnt_class,
    input logic [       LEN_W-1:0] gnt_len,
    input logic [   TIME_NS_W-1:0] gnt_time,
    input logic                    cpl_valid,
    input logic                    cpl_ready,
    input logic [  CLASS_ID_W-1:0] cpl_class,
    input logic [ CPL_BYTES_W-1:0] cpl_bytes,
    input logic                    irq
);

  localparam int unsigned COUNT_W = 4;

  // --------------------------------------------------------------------------
  // Write addresses and data held, reads outstanding
  // --------------------------------------------------------------------------
  // The slave holds a write address and its data from their transfer until
  // the response for them appears. A response appears in the first cycle of
  // BVALID for it, which follows either an idle B channel or a B transfer.
  logic               aw_fire;
  logic               w_fire;
  logic               b_fire;
  logic               ar_fire;
  logic               r_fire;
  logic               bvalid_q;
  logic               b_fire_q;
  logic               b_new;
  logic [COUNT_W-1:0] aw_held;
  logic [COUNT_W-1:0] w_held;
  logic [COUNT_W-1:0] ar_count;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire  = s_axil_wvalid && s_axil_wready;
  assign b_fire  = s_axil_bvalid && s_axil_bready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign r_fire  = s_axil_rvalid && s_axil_rready;
  assign b_new   = s_axil_bvalid && (!bvalid_q || b_fire_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
      b_fire_q <= 1'b0;
      aw_held  <= '0;
      w_held   <= '0;
      ar_count <= '0;
    end else begin
      bvalid_q <= s_axil_bvalid;
      b_fire_q <= b_fire;
      aw_held  <= aw_held + COUNT_W'(aw_fire) - COUNT_W'(b_new);
      w_held   <= w_held + COUNT_W'(w_fire) - COUNT_W'(b_new);
      ar_count <= ar_count + COUNT_W'(ar_fire) - COUNT_W'(r_fire);
    end
  end

  // --------------------------------------------------------------------------
  // Responses follow requests
  // --------------------------------------------------------------------------
  a_b_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) b_new |-> aw_held != 0 && w_held != 0)
  else $error("write response without a held write address and data");

  a_r_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_count != 0)
  else $error("RVALID without an accepted read address");

  // --------------------------------------------------------------------------
  // Valid held until ready
  // --------------------------------------------------------------------------
  // The formatter breaks system calls inside a property across lines, so
  // these are laid out by hand.
  // verilog_format: off
  property p_b_held;
    @(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp);
  endproperty

  property p_r_held;
    @(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable({s_axil_rdata, s_axil_rresp});
  endproperty

  property p_gnt_held;
    @(posedge clk) disable iff (!rst_n)
    gnt_valid && !gnt_ready |=> gnt_valid && $stable({gnt_flow, gnt_class, gnt_len, gnt_time});
  endproperty

  property p_evt_held;
    @(posedge clk) disable iff (!rst_n)
    evt_valid && !evt_ready |=> evt_valid && $stable({evt_flow, evt_len, evt_flags});
  endproperty

  property p_cpl_held;
    @(posedge clk) disable iff (!rst_n)
    cpl_valid && !cpl_ready |=> cpl_valid && $stable({cpl_class, cpl_bytes});
  endproperty
  // verilog_format: on

  a_b_held :
  assert property (p_b_held)
  else $error("BVALID or BRESP changed before BREADY");

  a_r_held :
  assert property (p_r_held)
  else $error("RVALID, RDATA or RRESP changed before RREADY");

  a_gnt_held :
  assert property (p_gnt_held)
  else $error("grant withdrawn or changed before gnt_ready");

  // The two below check the testbench's own sources
  a_evt_held :
  assert property (p_evt_held)
  else $error("event withdrawn or changed before evt_ready");

  a_cpl_held :
  assert property (p_cpl_held)
  else $error("completion withdrawn or changed before cpl_ready");

  // --------------------------------------------------------------------------
  // One write address, one write data word and one read at a time
  // --------------------------------------------------------------------------
  a_one_write_address :
  assert property (@(posedge clk) disable iff (!rst_n) aw_held <= 1)
  else $error("second write address taken before the first one's response");

  a_one_write_data :
  assert property (@(posedge clk) disable iff (!rst_n) w_held <= 1)
  else $error("second write data word taken before the first one's response");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_count != 0 && !r_fire |-> !s_axil_arready)
  else $error("ARREADY high while a read waits for its data");

  // --------------------------------------------------------------------------
  // Quiet in reset and in cycle 0
  // --------------------------------------------------------------------------
  logic reset_q;
  logic quiet;

  always_ff @(posedge clk) reset_q <= !rst_n;

  assign quiet = !rst_n || reset_q;

  a_quiet_axil :
  assert property (@(posedge clk) quiet |->
      !s_axil_awready && !s_axil_wready && !s_axil_bvalid && !s_axil_arready && !s_axil_rvalid)
  else $error("AXI4-Lite ready or valid high in reset or cycle 0");

  a_quiet_evt :
  assert property (@(posedge clk) quiet |-> !evt_ready)
  else $error("evt_ready high in reset or cycle 0");

  a_quiet_gnt :
  assert property (@(posedge clk) quiet |-> !gnt_valid)
  else $error("gnt_valid high in reset or cycle 0");

  a_quiet_cpl :
  assert property (@(posedge clk) quiet |-> !cpl_ready)
  else $error("cpl_ready high in reset or cycle 0");

  a_quiet_irq :
  assert property (@(posedge clk) quiet |-> !irq)
  else $error("irq high in reset or cycle 0");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  // The address of the one write in progress is kept until its response
  // appears, so that a refused class sigma can be told from an unmapped
  // address.
  logic [AXI_ADDR_W-1:0] write_addr_q;
  logic                  write_sigma;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_addr_q <= '0;
    end else if (aw_fire) begin
      write_addr_q <= s_axil_awaddr;
    end
  end

  assign write_sigma = (write_addr_q >= REG_CLASS_BASE)
      && (write_addr_q < REG_CLASS_BASE + AXI_ADDR_W'(CLASSES) * REG_CLASS_STRIDE)
      && ((write_addr_q - REG_CLASS_BASE) % REG_CLASS_STRIDE == CLASS_SIGMA);

  // The read address is kept in the same way, for the counter reads below.
  logic [AXI_ADDR_W-1:0] read_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_addr_q <= '0;
    end else if (ar_fire) begin
      read_addr_q <= s_axil_araddr;
    end
  end

  // SLVERR causes
  c_slverr_write_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n)
      b_new && (s_axil_bresp == AXI_RESP_SLVERR) && !write_sigma);

  c_slverr_write_sigma :
  cover property (@(posedge clk) disable iff (!rst_n)
      b_new && (s_axil_bresp == AXI_RESP_SLVERR) && write_sigma);

  c_slverr_read_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n) r_fire && (s_axil_rresp == AXI_RESP_SLVERR));

  // Back-pressure at the ports
  c_b_held :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready);

  c_r_held :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready);

  c_evt_ready_low :
  cover property (@(posedge clk) disable iff (!rst_n) !quiet && evt_valid && !evt_ready);

  c_gnt_held :
  cover property (@(posedge clk) disable iff (!rst_n) gnt_valid && !gnt_ready);

  // List engine replays and bank stalls, seen as counters read non-zero
  c_replay_counted :
  cover property (@(posedge clk) disable iff (!rst_n)
      r_fire && (read_addr_q == REG_CNT_REPLAYS) && (s_axil_rdata != '0));

  c_bank_stall_counted :
  cover property (@(posedge clk) disable iff (!rst_n)
      r_fire && (read_addr_q == REG_CNT_BANK_STALLS) && (s_axil_rdata != '0));

  // Reset entered with a grant waiting at the port
  c_reset_grant_waiting :
  cover property (@(posedge clk) rst_n && gnt_valid && !gnt_ready ##1 !rst_n);

  // Byte strobes of accepted write data, and event flag forms
  covergroup cg_axil_strobe @(posedge clk);
    option.per_instance = 1;
    cp_strobe: coverpoint s_axil_wstrb iff (rst_n && w_fire) {bins pattern[] = {[0 : 15]};}
  endgroup

  covergroup cg_event_flags @(posedge clk);
    option.per_instance = 1;
    cp_flags: coverpoint evt_flags iff (rst_n && evt_valid && evt_ready) {
      bins unflagged = {2'b00};
      bins post_grant = {2'b01};
      bins post_grant_empty = {2'b11};
      bins empty_alone = {2'b10};
    }
  endgroup

  cg_axil_strobe axil_strobe = new();
  cg_event_flags event_flags = new();

endmodule
