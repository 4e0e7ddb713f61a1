// ============================================================================
// nmt_fifo_tb_port.sv : random traffic and queue model for one FIFO
// ============================================================================
module nmt_fifo_tb_port #(
    parameter int unsigned WIDTH       = 32,
    parameter int unsigned DEPTH       = 4,
    parameter bit          RAM_STORAGE = 1'b0,
    parameter int unsigned LATENCY     = 1
) (
    input  logic clk,
    input  logic rst_n,
    input  logic run,
    output logic done,
    output int   errors
);

  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned PHASE_CYCLES = 400;

  logic               in_valid;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data;
  logic               out_valid;
  logic               out_ready;
  logic [  WIDTH-1:0] out_data;
  logic [LEVEL_W-1:0] level;
  logic               full;
  logic               empty;

  nmt_fifo #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .RAM_STORAGE(RAM_STORAGE)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .level    (level),
      .full     (full),
      .empty    (empty)
  );

  // --------------------------------------------------------------------------
  // Queue model
  // --------------------------------------------------------------------------
  logic   [WIDTH-1:0] queue                                   [$];
  longint             pushed_at                               [$];
  longint             cycle;
  longint             probe_at;
  int                 pushes;
  int                 pops;
  int                 first_pushes;
  int                 stream_pops;
  int                 stream_cycles;
  int                 latency_seen;
  bit                 reset_seen;
  bit                 streaming;
  bit                 accepted;
  string              storage = RAM_STORAGE ? "RAM" : "flops";

  task automatic fail(input string message);
    errors++;
    if (errors <= 5) begin
      $display("ERROR: FIFO %0dx%0d in %s, cycle %0d: %s", DEPTH, WIDTH, storage, cycle, message);
    end
  endtask

  // Values are taken just before each rising edge, when the handshake
  // decides.
  always @(posedge clk) begin
    cycle++;
    accepted = in_valid && in_ready;
    if (!rst_n) begin
      if (in_ready || out_valid) begin
        fail("handshake active in reset");
      end
      queue.delete();
      pushed_at.delete();
      reset_seen = 1'b1;
      if (latency_seen == 0) begin
        probe_at = 0;
      end
    end else begin
      // Flags and level against the model
      if (int'(level) != queue.size()) begin
        fail($sformatf("level %0d, model %0d", level, queue.size()));
      end
      if (full != (queue.size() == DEPTH) || empty != (queue.size() == 0)) begin
        fail($sformatf("flags full %b empty %b at %0d entries", full, empty, queue.size()));
      end
      if (in_ready != (queue.size() < DEPTH)) begin
        fail($sformatf("in_ready %b at %0d entries", in_ready, queue.size()));
      end
      if (out_valid && queue.size() == 0) begin
        fail("valid while empty");
      end
      if (!out_valid && queue.size() != 0 && cycle - pushed_at[0] >= longint'(LATENCY)) begin
        fail($sformatf("entry waiting %0d cycles not presented", cycle - pushed_at[0]));
      end

      // Latency of a word pushed into an empty FIFO
      if (out_valid && probe_at != 0 && latency_seen == 0) begin
        latency_seen = int'(cycle - probe_at);
      end

      // Pop, then push
      if (out_valid && out_ready && queue.size() != 0) begin
        if (out_data !== queue[0]) begin
          fail($sformatf("data %h, expected %h", out_data, queue[0]));
        end
        void'(queue.pop_front());
        void'(pushed_at.pop_front());
        pops++;
        if (streaming) begin
          stream_pops++;
        end
      end
      if (in_valid && in_ready) begin
        if (queue.size() == 0 && probe_at == 0) begin
          probe_at = cycle;
        end
        queue.push_back(in_data);
        pushed_at.push_back(cycle);
        pushes++;
        if (reset_seen) begin
          first_pushes++;
        end
      end
      if (streaming) begin
        stream_cycles++;
      end
      reset_seen = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  // The producer holds its word until it is taken. A word is offered
  // throughout reset, so one is waiting in the first cycle after it.
  int unsigned in_percent;
  int unsigned out_percent;

  initial begin
    errors        = 0;
    done          = 1'b0;
    cycle         = 0;
    probe_at      = 0;
    pushes        = 0;
    pops          = 0;
    first_pushes  = 0;
    stream_pops   = 0;
    stream_cycles = 0;
    latency_seen  = 0;
    reset_seen    = 1'b0;
    streaming     = 1'b0;
    accepted      = 1'b0;
    in_valid      = 1'b0;
    in_data       = '0;
    out_ready     = 1'b0;
    in_percent    = 50;
    out_percent   = 50;

    for (int step = 0; run; step++) begin
      @(negedge clk);

      // Phase: balanced, filling, draining, streaming
      if (step % PHASE_CYCLES == 0) begin
        case ((step / PHASE_CYCLES) % 4)
          0: begin
            in_percent  = 50;
            out_percent = 50;
          end
          1: begin
            in_percent  = 90;
            out_percent = 30;
          end
          2: begin
            in_percent  = 30;
            out_percent = 90;
          end
          default: begin
            in_percent  = 100;
            out_percent = 100;
          end
        endcase
      end
      streaming = rst_n && (in_percent == 100) && (step % PHASE_CYCLES >= 2 * LATENCY + 4);

      if (!rst_n) begin
        in_valid = 1'b1;
      end else if (!in_valid || accepted) begin
        in_valid = ($urandom_range(99) < in_percent);
        in_data  = WIDTH'({$urandom, $urandom, $urandom});
      end
      out_ready = ($urandom_range(99) < out_percent);
    end

    // Summary
    if (latency_seen != LATENCY) begin
      fail($sformatf("latency %0d, expected %0d", latency_seen, LATENCY));
    end
    if (stream_pops < stream_cycles - 8) begin
      fail($sformatf("streamed %0d words in %0d cycles", stream_pops, stream_cycles));
    end
    if (first_pushes == 0) begin
      fail("no push in the first cycle after reset");
    end
    $display(
        "FIFO %0dx%0d in %s: %0d pushes, %0d pops, %0d after reset, stream %0d/%0d, %0d errors",
        DEPTH, WIDTH, storage, pushes, pops, first_pushes, stream_pops, stream_cycles, errors);
    done = 1'b1;
  end

endmodule
