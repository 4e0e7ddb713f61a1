// ============================================================================
// nmt_flowtab_mem.sv : multi-port XOR memory over 1R1W RAMs
// ============================================================================
module nmt_flowtab_mem #(
    parameter int unsigned WIDTH       = 8,
    parameter int unsigned DEPTH       = 64,
    parameter int unsigned READ_PORTS  = 2,
    parameter int unsigned WRITE_PORTS = 3
) (
    input logic clk,
    input logic rst_n,

    // Initialization walk, clears every copy
    input logic                     init_en,
    input logic [$clog2(DEPTH)-1:0] init_addr,

    // Writes, lower port wins on one address in one cycle
    input logic [  WRITE_PORTS-1:0] wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr[WRITE_PORTS],
    input logic [        WIDTH-1:0] wr_data[WRITE_PORTS],

    // Reads, data two cycles after rd_en
    input  logic [   READ_PORTS-1:0] rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr[READ_PORTS],
    output logic [        WIDTH-1:0] rd_data[READ_PORTS]
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned BANKS = WRITE_PORTS;
  localparam int unsigned ENCODE_COPIES = BANKS - 1;
  localparam int unsigned COPIES = READ_PORTS + ENCODE_COPIES;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [WIDTH-1:0] word_t;

  // Copy of bank `bank` that serves the encode read of writer `writer`
  function automatic int unsigned encode_copy(input int unsigned bank, input int unsigned writer);
    return READ_PORTS + ((writer < bank) ? writer : writer - 1);
  endfunction

  // RAM ports, one set per bank and copy
  logic                    ram_rd_en   [BANKS] [COPIES];
  addr_t                   ram_rd_addr [BANKS] [COPIES];
  word_t                   ram_rd_data [BANKS] [COPIES];
  logic                    bank_wr_en  [BANKS];
  addr_t                   bank_wr_addr[BANKS];
  word_t                   bank_wr_data[BANKS];

  // --------------------------------------------------------------------------
  // Write arbitration
  // --------------------------------------------------------------------------
  logic  [WRITE_PORTS-1:0] write_win;

  always_comb begin
    for (int unsigned port = 0; port < WRITE_PORTS; port++) begin
      write_win[port] = wr_en[port] && !init_en;
      for (int unsigned other = 0; other < port; other++) begin
        if (wr_en[other] && (wr_addr[other] == wr_addr[port])) begin
          write_win[port] = 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Write pipeline
  // --------------------------------------------------------------------------
  // Stage 1 holds the writes accepted in the previous cycle, stage 2 those of
  // the cycle before. Both feed read forwarding with raw data.
  logic  [WRITE_PORTS-1:0] stage1_valid;
  addr_t                   stage1_addr  [WRITE_PORTS];
  word_t                   stage1_data  [WRITE_PORTS];
  logic  [WRITE_PORTS-1:0] stage2_valid;
  addr_t                   stage2_addr  [WRITE_PORTS];
  word_t                   stage2_data  [WRITE_PORTS];

  // Last bank word written, for encodes that read the bank in that cycle
  logic  [      BANKS-1:0] last_valid;
  addr_t                   last_addr    [      BANKS];
  word_t                   last_word    [      BANKS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= '0;
      stage2_valid <= '0;
      last_valid   <= '0;
    end else begin
      stage1_valid <= write_win;
      stage2_valid <= stage1_valid;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        last_valid[bank] <= bank_wr_en[bank] && !init_en;
      end
    end
  end

  always_ff @(posedge clk) begin
    stage1_addr <= wr_addr;
    stage1_data <= wr_data;
    stage2_addr <= stage1_addr;
    stage2_data <= stage1_data;
    last_addr   <= bank_wr_addr;
    last_word   <= bank_wr_data;
  end

  // Encode reads of the other banks
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_encode_read
    for (genvar writer = 0; writer < WRITE_PORTS; writer++) begin : g_writer
      if (writer != bank) begin : g_other
        assign ram_rd_en[bank][encode_copy(bank, writer)]   = write_win[writer];
        assign ram_rd_addr[bank][encode_copy(bank, writer)] = wr_addr[writer];
      end
    end
  end

  // Encode and bank write
  //
  // A bank stores its writer's data XORed with the other banks' words at the
  // address, so the XOR of all banks reads back the last write. A bank
  // written in the cycle before has not reached the copy read for the encode
  // yet, so its word is taken from the last-write register instead.
  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      bank_wr_data[bank] = stage1_data[bank];
      for (int unsigned other = 0; other < BANKS; other++) begin
        if (other != bank) begin
          if (last_valid[other] && (last_addr[other] == stage1_addr[bank])) begin
            bank_wr_data[bank] ^= last_word[other];
          end else begin
            bank_wr_data[bank] ^= ram_rd_data[other][encode_copy(other, bank)];
          end
        end
      end
      bank_wr_en[bank]   = stage1_valid[bank];
      bank_wr_addr[bank] = stage1_addr[bank];
      if (init_en) begin
        bank_wr_en[bank]   = 1'b1;
        bank_wr_addr[bank] = init_addr;
        bank_wr_data[bank] = '0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reads
  // --------------------------------------------------------------------------
  logic  [READ_PORTS-1:0] read_valid;
  addr_t                  read_addr  [READ_PORTS];
  word_t                  read_word  [READ_PORTS];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_read
    for (genvar port = 0; port < READ_PORTS; port++) begin : g_port
      assign ram_rd_en[bank][port]   = rd_en[port];
      assign ram_rd_addr[bank][port] = rd_addr[port];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= '0;
    end else begin
      read_valid <= rd_en;
    end
  end

  always_ff @(posedge clk) begin
    read_addr <= rd_addr;
  end

  // Writes of the read's own cycle and of the cycle before have not reached
  // the RAMs yet, so they are forwarded, the younger first.
  always_comb begin
    for (int unsigned port = 0; port < READ_PORTS; port++) begin
      read_word[port] = '0;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        read_word[port] ^= ram_rd_data[bank][port];
      end
      for (int unsigned writer = 0; writer < WRITE_PORTS; writer++) begin
        if (stage2_valid[writer] && (stage2_addr[writer] == read_addr[port])) begin
          read_word[port] = stage2_data[writer];
        end
      end
      for (int unsigned writer = 0; writer < WRITE_PORTS; writer++) begin
        if (stage1_valid[writer] && (stage1_addr[writer] == read_addr[port])) begin
          read_word[port] = stage1_data[writer];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < READ_PORTS; port++) begin
      if (read_valid[port]) begin
        rd_data[port] <= read_word[port];
      end
    end
  end

  // --------------------------------------------------------------------------
  // RAM copies
  // --------------------------------------------------------------------------
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
      nmt_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk    (clk),
          .rd_en  (ram_rd_en[bank][copy]),
          .rd_addr(ram_rd_addr[bank][copy]),
          .rd_data(ram_rd_data[bank][copy]),
          .wr_en  (bank_wr_en[bank]),
          .wr_addr(bank_wr_addr[bank]),
          .wr_data(bank_wr_data[bank])
      );
    end
  end

endmodule
