// ============================================================================
// nmt_tb_axil_master.svh : AXI4-Lite master with random timing
// ============================================================================
typedef enum int {
  AXIL_ORDER_RANDOM,
  AXIL_ORDER_TOGETHER,
  AXIL_ORDER_AW_FIRST,
  AXIL_ORDER_W_FIRST
} axil_order_e;

// Edges are tb_cycle() values of the clock edges at which each step was
// sampled. The rise edge is the first edge that saw BVALID or RVALID high.
typedef struct {
  bit                    done;
  logic [1:0]            resp;
  logic [AXI_DATA_W-1:0] data;
  longint unsigned       addr_edge;
  longint unsigned       data_edge;
  longint unsigned       rise_edge;
  longint unsigned       resp_edge;
} axil_result_t;

class nmt_tb_axil_master;

  virtual nmt_tb_axil_if axil;
  virtual nmt_tb_sys_if  sys;
  nmt_tb_rng             rng;
  nmt_tb_watchdog        watchdog;
  nmt_tb_scoreboard      scoreboard;

  // Timing knobs
  int unsigned           bready_percent = 70;
  int unsigned           rready_percent = 70;
  int unsigned           max_gap = 3;
  int unsigned           handshake_limit = 2000;

  int unsigned           writes_done = 0;
  int unsigned           reads_done = 0;
  int unsigned           aborted = 0;
  // Set from the address transfer to the response
  bit                    write_waiting = 1'b0;
  bit                    read_waiting = 1'b0;

  local semaphore        write_lock;
  local semaphore        read_lock;

  function new(virtual nmt_tb_axil_if axil, virtual nmt_tb_sys_if sys, nmt_tb_rng rng,
               nmt_tb_watchdog watchdog, nmt_tb_scoreboard scoreboard);
    this.axil       = axil;
    this.sys        = sys;
    this.rng        = rng;
    this.watchdog   = watchdog;
    this.scoreboard = scoreboard;
    write_lock    = new(1);
    read_lock     = new(1);
  endfunction

  function void idle();
    axil.awvalid = 1'b0;
    axil.awaddr  = '0;
    axil.awprot  = '0;
    axil.wvalid  = 1'b0;
    axil.wdata   = '0;
    axil.wstrb   = '0;
    axil.bready  = 1'b0;
    axil.arvalid = 1'b0;
    axil.araddr  = '0;
    axil.arprot  = '0;
    axil.rready  = 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Write
  // --------------------------------------------------------------------------
  // AW and W are raised together or one up to max_gap cycles after the
  // other, never waiting for the first one's ready. The transfer is dropped
  // when reset is sampled before the response.
  task automatic write(input logic [AXI_ADDR_W-1:0] addr, input logic [AXI_DATA_W-1:0] data,
                       input logic [AXI_DATA_W/8-1:0] strb, output axil_result_t result,
                       input axil_order_e order = AXIL_ORDER_RANDOM);
    int unsigned aw_start;
    int unsigned w_start;
    bit aw_pending;
    bit w_pending;
    bit aw_on;
    bit w_on;
    bit b_on;
    bit b_seen;
    int unsigned step;

    write_lock.get(1);
    if (order == AXIL_ORDER_RANDOM) order = axil_order_e'(rng.range(1, 3));
    aw_start = 0;
    w_start  = 0;
    case (order)
      AXIL_ORDER_AW_FIRST: w_start = rng.range(1, max_gap);
      AXIL_ORDER_W_FIRST:  aw_start = rng.range(1, max_gap);
      default:             ;
    endcase

    result     = '{default: '0};
    aw_pending = 1'b1;
    w_pending  = 1'b1;
    b_seen     = 1'b0;
    step       = 0;
    forever begin
      aw_on = aw_pending && step >= aw_start;
      w_on  = w_pending && step >= w_start;
      b_on  = rng.chance(bready_percent);
      axil.awvalid <= aw_on;
      axil.awaddr  <= addr;
      axil.awprot  <= 3'(rng.below(8));
      axil.wvalid  <= w_on;
      axil.wdata   <= data;
      axil.wstrb   <= strb;
      axil.bready  <= b_on;
      @(axil.cb);
      step++;

      if (!axil.cb.rst_n) begin
        aborted++;
        break;
      end
      if (aw_on && axil.cb.awready) begin
        aw_pending       = 1'b0;
        result.addr_edge = tb_cycle();
      end
      if (w_on && axil.cb.wready) begin
        w_pending        = 1'b0;
        result.data_edge = tb_cycle();
      end
      write_waiting = !aw_pending && !w_pending;
      if (axil.cb.bvalid && !b_seen) begin
        b_seen           = 1'b1;
        result.rise_edge = tb_cycle();
      end
      if (b_on && axil.cb.bvalid) begin
        nmt_tb_log::check(!aw_pending && !w_pending, $sformatf(
                          "AXI write 0x%03h: B handshake before AW and W were both accepted", addr));
        result.done      = 1'b1;
        result.resp      = axil.cb.bresp;
        result.resp_edge = tb_cycle();
        writes_done++;
        if (result.resp == AXI_RESP_OKAY)
          scoreboard.on_reg_write(result.rise_edge, 32'(addr), data, strb);
        watchdog.progress();
        break;
      end
      if (step > handshake_limit) begin
        nmt_tb_log::error($sformatf("AXI write 0x%03h: no response in %0d cycles", addr,
                                    handshake_limit));
        break;
      end
    end

    axil.awvalid <= 1'b0;
    axil.wvalid  <= 1'b0;
    axil.bready  <= 1'b0;
    write_waiting = 1'b0;
    write_lock.put(1);
  endtask

  // --------------------------------------------------------------------------
  // Read
  // --------------------------------------------------------------------------
  task automatic read(input logic [AXI_ADDR_W-1:0] addr, output axil_result_t result);
    bit ar_pending;
    bit ar_on;
    bit r_on;
    bit r_seen;
    int unsigned step;

    read_lock.get(1);
    result     = '{default: '0};
    ar_pending = 1'b1;
    r_seen     = 1'b0;
    step       = 0;
    forever begin
      ar_on = ar_pending;
      r_on  = rng.chance(rready_percent);
      axil.arvalid <= ar_on;
      axil.araddr  <= addr;
      axil.arprot  <= 3'(rng.below(8));
      axil.rready  <= r_on;
      @(axil.cb);
      step++;

      if (!axil.cb.rst_n) begin
        aborted++;
        break;
      end
      if (ar_on && axil.cb.arready) begin
        ar_pending       = 1'b0;
        result.addr_edge = tb_cycle();
      end
      read_waiting = !ar_pending;
      if (axil.cb.rvalid && !r_seen) begin
        r_seen           = 1'b1;
        result.rise_edge = tb_cycle();
      end
      if (r_on && axil.cb.rvalid) begin
        nmt_tb_log::check(!ar_pending, $sformatf(
                          "AXI read 0x%03h: R handshake before AR was accepted", addr));
        result.done      = 1'b1;
        result.resp      = axil.cb.rresp;
        result.data      = axil.cb.rdata;
        result.resp_edge = tb_cycle();
        reads_done++;
        watchdog.progress();
        break;
      end
      if (step > handshake_limit) begin
        nmt_tb_log::error($sformatf("AXI read 0x%03h: no response in %0d cycles", addr,
                                    handshake_limit));
        break;
      end
    end

    axil.arvalid <= 1'b0;
    axil.rready  <= 1'b0;
    read_waiting = 1'b0;
    read_lock.put(1);
  endtask

  // --------------------------------------------------------------------------
  // Checked helpers
  // --------------------------------------------------------------------------
  task automatic write_ok(input logic [AXI_ADDR_W-1:0] addr, input logic [AXI_DATA_W-1:0] data,
                          input logic [AXI_DATA_W/8-1:0] strb = '1);
    axil_result_t result;
    write(addr, data, strb, result);
    nmt_tb_log::check(result.done, $sformatf("AXI write 0x%03h did not complete", addr));
    if (result.done)
      nmt_tb_log::check_eq(64'(result.resp), 64'(AXI_RESP_OKAY), $sformatf(
                           "BRESP of write to 0x%03h", addr));
  endtask

  task automatic read_ok(input logic [AXI_ADDR_W-1:0] addr, output logic [AXI_DATA_W-1:0] data);
    axil_result_t result;
    read(addr, result);
    data = result.data;
    nmt_tb_log::check(result.done, $sformatf("AXI read 0x%03h did not complete", addr));
    if (result.done)
      nmt_tb_log::check_eq(64'(result.resp), 64'(AXI_RESP_OKAY), $sformatf(
                           "RRESP of read from 0x%03h", addr));
  endtask

  task automatic read_check(input logic [AXI_ADDR_W-1:0] addr,
                            input logic [AXI_DATA_W-1:0] expected,
                            input logic [AXI_DATA_W-1:0] mask, input string what);
    logic [AXI_DATA_W-1:0] data;
    read_ok(addr, data);
    nmt_tb_log::check_eq(64'(data & mask), 64'(expected & mask), what);
  endtask

endclass
