// ============================================================================
// nmt_model_dpi_tb.sv : DPI-C import check for the model and checkers
// ============================================================================
module nmt_model_dpi_tb;

  // --------------------------------------------------------------------------
  // Fluid-share checker
  // --------------------------------------------------------------------------
  import "DPI-C" function int nmt_fluid_init(
    input int unsigned flows,
    input int unsigned tenants
  );
  import "DPI-C" function int nmt_fluid_flow(
    input int unsigned flow,
    input int unsigned tenant,
    input int unsigned inv_weight
  );
  import "DPI-C" function int nmt_fluid_flow_weight(
    input int unsigned flow,
    input int unsigned tenant,
    input int unsigned weight
  );
  import "DPI-C" function int nmt_fluid_backlog(
    input int unsigned flow,
    input int          on
  );
  import "DPI-C" function int nmt_fluid_arrive(
    input int unsigned flow,
    input int unsigned len
  );
  import "DPI-C" function int nmt_fluid_grant(
    input int unsigned flow,
    input int unsigned len
  );
  import "DPI-C" function longint unsigned nmt_fluid_violations();
  import "DPI-C" function int nmt_fluid_final(input int unsigned worst_count);

  // --------------------------------------------------------------------------
  // Token-bucket and pacing checker
  // --------------------------------------------------------------------------
  import "DPI-C" function int nmt_bucket_init(
    input int unsigned flows,
    input int unsigned tenants
  );
  import "DPI-C" function int nmt_bucket_tenant(
    input int unsigned tenant,
    input int unsigned class_id,
    input int unsigned rate,
    input int unsigned burst
  );
  import "DPI-C" function int nmt_bucket_class(
    input int unsigned class_id,
    input int unsigned rate,
    input int unsigned burst,
    input int unsigned frames
  );
  import "DPI-C" function int nmt_bucket_add_flow(
    input int unsigned flow,
    input int unsigned tenant,
    input int unsigned inv_rate
  );
  import "DPI-C" function int nmt_bucket_move_flow(
    input int unsigned flow,
    input int unsigned tenant
  );
  import "DPI-C" function int nmt_bucket_pacing(
    input int unsigned flow,
    input int unsigned inv_rate
  );
  import "DPI-C" function int nmt_bucket_backlog(
    input int unsigned     flow,
    input int              on,
    input longint unsigned time_ns,
    input int unsigned     time_frac
  );
  import "DPI-C" function int nmt_bucket_grant(
    input int unsigned     flow,
    input int unsigned     class_id,
    input int unsigned     len,
    input longint unsigned time_ns
  );
  import "DPI-C" function int nmt_bucket_rate_mark(
    input int          meter,
    input int unsigned id
  );
  import "DPI-C" function int nmt_bucket_rate_check(
    input int          meter,
    input int unsigned id,
    input int unsigned tolerance_ppm
  );
  import "DPI-C" function longint unsigned nmt_bucket_violations();
  import "DPI-C" function int nmt_bucket_final();

  // --------------------------------------------------------------------------
  // Reference model, as the top-level scoreboard imports it
  // --------------------------------------------------------------------------
  import "DPI-C" function int nmt_model_open(
    input string seed_name,
    input int    flows,
    input int    tenants
  );
  import "DPI-C" function void nmt_model_reset(input longint cycle);
  import "DPI-C" function void nmt_model_reg_write(
    input longint cycle,
    input int     addr,
    input int     data,
    input int     strb
  );
  import "DPI-C" function void nmt_model_event(
    input longint cycle,
    input int     flow,
    input int     len,
    input int     flags
  );
  import "DPI-C" function void nmt_model_completion(
    input longint cycle,
    input int     cls,
    input int     bytes
  );
  import "DPI-C" function void nmt_model_xoff(
    input longint cycle,
    input int     xoff
  );
  import "DPI-C" function int nmt_model_grant(
    input longint cycle,
    input int     flow,
    input int     cls,
    input int     len,
    input longint time_ns
  );
  import "DPI-C" function int nmt_model_grant_held(
    input longint cycle,
    input int     flow,
    input int     cls,
    input int     len,
    input longint time_ns,
    input longint hold_edge
  );
  import "DPI-C" function int nmt_model_cmd_result(
    input longint cycle,
    input int     result,
    input int     time_lo
  );
  import "DPI-C" function int nmt_model_check();
  import "DPI-C" function int nmt_model_final(input longint cycle);
  import "DPI-C" function void nmt_model_wait_bound(input int cycles);
  import "DPI-C" function longint nmt_model_grants_checked();
  import "DPI-C" function longint nmt_model_commands_checked();
  import "DPI-C" function int nmt_model_error_bits();
  import "DPI-C" function int nmt_model_dropped();
  import "DPI-C" function longint nmt_model_fluid_grants();
  import "DPI-C" function void nmt_model_fluid_report(input int worst_count);
  import "DPI-C" function string nmt_model_message();
  import "DPI-C" function longint nmt_model_set_class(
    input longint unsigned cycle,
    input int unsigned     class_id,
    input int unsigned     sigma,
    input int unsigned     shaping,
    input int unsigned     rate,
    input int unsigned     burst,
    input int unsigned     inflight_limit
  );
  import "DPI-C" function longint nmt_model_post_command(
    input longint unsigned effect_cycle,
    input int unsigned     opcode,
    input int unsigned     a0,
    input int unsigned     a1,
    input int unsigned     a2,
    input int unsigned     a3,
    input int unsigned     a4,
    input int unsigned     a5,
    input int unsigned     a6
  );
  import "DPI-C" function int nmt_model_run(input longint unsigned cycle);
  import "DPI-C" function int nmt_model_result(input longint ticket);
  import "DPI-C" function int nmt_model_decide(
    input  longint unsigned cycle,
    output int unsigned     flow,
    output int unsigned     class_id,
    output int unsigned     len,
    output longint unsigned time_ns
  );

  localparam int unsigned InvOne = 32'h0001_0000;
  localparam int unsigned SigmaOne = 32'h0100_0000;
  localparam int unsigned RateOne = 32'h0400_0000;
  localparam int unsigned InvRateOne = 32'h0040_0000;
  localparam int unsigned InflightMax = 32'h00ff_ffff;

  int failures = 0;

  task automatic expect_int(string what, int got, int want);
    if (got != want) begin
      $display("FAIL %s: got %0d, expected %0d", what, got, want);
      failures++;
    end
  endtask

  task automatic expect_long(string what, longint unsigned got, longint unsigned want);
    if (got != want) begin
      $display("FAIL %s: got %0d, expected %0d", what, got, want);
      failures++;
    end
  endtask

  initial begin
    int unsigned     flow;
    int unsigned     class_id;
    int unsigned     len;
    longint unsigned time_ns;
    longint          ticket;

    // Fluid: two equal flows, three jumbo frames to one of them
    expect_int("fluid init", nmt_fluid_init(16, 2), 0);
    expect_int("fluid flow", nmt_fluid_flow(0, 0, InvOne), 0);
    expect_int("fluid flow", nmt_fluid_flow(1, 0, InvOne), 0);
    expect_int("fluid flow weight", nmt_fluid_flow_weight(2, 1, 1), 0);
    expect_int("fluid backlog", nmt_fluid_backlog(0, 1), 0);
    expect_int("fluid arrive", nmt_fluid_arrive(1, 9216), 0);
    expect_int("fluid arrive", nmt_fluid_arrive(1, 9216), 0);
    expect_int("fluid grant 1", nmt_fluid_grant(0, 9216), 0);
    expect_int("fluid grant 2", nmt_fluid_grant(0, 9216), 0);
    expect_int("fluid grant 3", nmt_fluid_grant(0, 9216), 1);
    expect_long("fluid violations", nmt_fluid_violations(), 2);
    expect_int("fluid final", nmt_fluid_final(2), 1);

    // Bucket: 1 byte per ns, burst 1,000, paced at 1 ns per byte
    expect_int("bucket init", nmt_bucket_init(16, 2), 0);
    expect_int("bucket class", nmt_bucket_class(0, 0, 0, 12), 0);
    expect_int("bucket tenant", nmt_bucket_tenant(0, 0, RateOne, 1000), 0);
    expect_int("bucket add", nmt_bucket_add_flow(3, 0, InvRateOne), 0);
    expect_int("bucket move", nmt_bucket_move_flow(3, 0), 0);
    expect_int("bucket pacing", nmt_bucket_pacing(3, InvRateOne), 0);
    expect_int("bucket backlog", nmt_bucket_backlog(3, 1, 100, 0), 0);
    expect_int("bucket grant 1", nmt_bucket_grant(3, 0, 1000, 100), 0);
    expect_int("bucket grant 2", nmt_bucket_grant(3, 0, 1000, 1099), 1);
    expect_int("bucket mark", nmt_bucket_rate_mark(0, 0), 0);
    expect_int("bucket rate check", nmt_bucket_rate_check(0, 0, 1000), -2);
    expect_long("bucket violations", nmt_bucket_violations(), 1);
    expect_int("bucket final", nmt_bucket_final(), -2);

    // Model, direct calls: one flow, granted at cycle 200. The tenant defers
    // and is listed again 64 cycles after its post-grant event is seen.
    expect_int("model open", nmt_model_open("dpi", 64, 8), 0);
    nmt_model_reset(1000);
    nmt_model_reg_write(1005, 'h010, 1, 'hf);
    ticket = nmt_model_set_class(1, 0, SigmaOne, 0, 0, 0, InflightMax);
    ticket = nmt_model_post_command(30, 1, 0, 0, InvOne, SigmaOne, 0, 0, 0);
    expect_int("model run", nmt_model_run(30), 0);
    expect_int("model configure", nmt_model_result(ticket), 0);
    ticket = nmt_model_post_command(31, 2, 0, 0, InvOne, 0, 0, 0, 0);
    nmt_model_event(1100, 0, 1000, 0);
    expect_int("model decide", nmt_model_decide(200, flow, class_id, len, time_ns), 0);
    expect_int("model flow", int'(flow), 0);
    expect_int("model length", int'(len), 1000);
    expect_long("model time", time_ns, 468);
    nmt_model_event(1201, 0, 1000, 1);
    nmt_model_completion(1210, 0, 1000);
    nmt_model_xoff(1280, 1);
    expect_int("model decide", nmt_model_decide(289, flow, class_id, len, time_ns), 1);
    nmt_model_xoff(1290, 0);
    expect_int("model decide", nmt_model_decide(293, flow, class_id, len, time_ns), 0);
    expect_int("model class", int'(class_id), 0);

    // Model, scoreboard calls: a grant held for a command result, then a
    // wrong flow and a result that belongs to no doorbell
    nmt_model_reset(1000);
    nmt_model_wait_bound(0);
    nmt_model_reg_write(1005, 'h010, 1, 'hf);
    nmt_model_reg_write(1006, 'h040, 0, 'hf);
    nmt_model_reg_write(1007, 'h044, int'(InvOne), 'hf);
    nmt_model_reg_write(1008, 'h048, int'(SigmaOne), 'hf);
    nmt_model_reg_write(1009, 'h058, 1, 'hf);
    nmt_model_reg_write(1010, 'h058, 2, 'hf);
    nmt_model_event(1100, 0, 1000, 0);
    expect_int("held grant", nmt_model_grant_held(1205, 1, 0, 1000, 468, -1), 0);
    expect_long("held grant", nmt_model_grants_checked(), 0);
    expect_int("result", nmt_model_cmd_result(1040, 32'h8001_0001, 75), 0);
    expect_int("result", nmt_model_cmd_result(1041, 32'h8001_0102, 77), 0);
    expect_int("mismatch", nmt_model_check(), 1);
    $display("model message: %s", nmt_model_message());
    expect_long("checked", nmt_model_grants_checked(), 1);
    expect_long("commands", nmt_model_commands_checked(), 2);
    expect_int("stray result", nmt_model_cmd_result(1300, 32'h8001_0500, 0), 1);
    expect_int("final", nmt_model_final(1400), 1);
    expect_int("errors", nmt_model_error_bits(), 0);
    expect_int("dropped", nmt_model_dropped(), 0);
    expect_long("fluid grants", nmt_model_fluid_grants(), 1);
    nmt_model_fluid_report(1);

    if (failures != 0) $fatal(1, "test-model-dpi: FAIL (%0d)", failures);
    $display("test-model-dpi: PASS");
    $finish;
  end

endmodule
