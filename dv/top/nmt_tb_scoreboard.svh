// ============================================================================
// nmt_tb_scoreboard.svh : reference model hook over DPI-C
// ============================================================================
localparam int NMT_MODEL_OK = 0;
localparam int NMT_MODEL_MISMATCH = 1;
localparam int NMT_MODEL_ABSENT = -1;

import "DPI-C" function int nmt_model_open(
  input string seed_name,
  input int    flows,
  input int    tenants
);
import "DPI-C" function void nmt_model_reset(input longint cycle);
import "DPI-C" function void nmt_model_wait_bound(input int cycles);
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
import "DPI-C" function int nmt_model_cmd_result(
  input longint cycle,
  input int     result,
  input int     time_lo
);
import "DPI-C" function int nmt_model_grant_held(
  input longint cycle,
  input int     flow,
  input int     cls,
  input int     len,
  input longint time_ns,
  input longint hold_edge
);
import "DPI-C" function int nmt_model_check();
import "DPI-C" function int nmt_model_final(input longint cycle);
import "DPI-C" function longint nmt_model_grants_checked();
import "DPI-C" function longint nmt_model_commands_checked();
import "DPI-C" function int nmt_model_error_bits();
import "DPI-C" function int nmt_model_dropped();
import "DPI-C" function longint nmt_model_fluid_grants();
import "DPI-C" function void nmt_model_fluid_report(input int worst_count);
import "DPI-C" function string nmt_model_message();

// Shaping, pacing and the release bound
import "DPI-C" function int nmt_model_rate_mark(input int tenant);
import "DPI-C" function int nmt_model_rate_check(
  input int tenant,
  input int tolerance_ppm
);
import "DPI-C" function longint nmt_model_bound_checked();
import "DPI-C" function longint nmt_model_bound_late();
import "DPI-C" function void nmt_model_bound_measure(input int on);
import "DPI-C" function void nmt_model_bound_report();
import "DPI-C" function longint nmt_model_paced_grants();
import "DPI-C" function longint nmt_model_tenant_bytes(input int tenant);
import "DPI-C" function longint nmt_model_time_raw(input longint edge_count);
import "DPI-C" function longint nmt_model_meets(input int kind);

// Fluid-share checker entry points, for tests that run their own instance.
// The model already feeds every grant to a checker of its own.
`define NMT_TB_FLUID_IMPORTS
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

class nmt_tb_scoreboard;

  bit          model_present;
  int unsigned grants_seen = 0;
  int unsigned failures = 0;
  int unsigned results_seen = 0;

  // Last edge at which a grant was offered and not taken, -1 for none since
  // the reset. Lets the model tell a full grant FIFO from a held decision.
  longint      hold_edge = -1;

  // With +bound_measure the model counts release-bound misses and prints
  // them on a BOUND line instead of failing them, so that a test listed for
  // that miss alone still fails on every other check.
  function new(string seed_name);
    model_present = nmt_model_open(seed_name, FLOWS, TENANTS) == NMT_MODEL_OK;
    nmt_model_bound_measure(int'($test$plusargs("bound_measure")));
  endfunction

  // A test whose verdict rests on the grant order calls this first
  function void require_model(string why);
    nmt_tb_log::check(model_present, $sformatf("%s needs the reference model: %s", why,
                                               nmt_model_message()));
  endfunction

  // No bound is specified on how long a decision may wait with the grant
  // channel ready, so the model only reports the decisions past this one.
  function void set_wait_bound(int unsigned cycles);
    nmt_model_wait_bound(int'(cycles));
  endfunction

  local function void report(int found, string what);
    nmt_tb_log::checks++;
    if (found <= 0) return;
    failures += found;
    nmt_tb_log::error($sformatf("model: %s: %0d failure%s, last: %s", what, found,
                                (found == 1) ? "" : "s", nmt_model_message()));
  endfunction

  // --------------------------------------------------------------------------
  // Inputs
  // --------------------------------------------------------------------------
  function void on_reset(longint unsigned cycle);
    nmt_model_reset(longint'(cycle));
    hold_edge = -1;
  endfunction

  function void on_reg_write(longint unsigned cycle, int unsigned addr, logic [31:0] data,
                             logic [3:0] strb);
    nmt_model_reg_write(longint'(cycle), int'(addr), int'(data), int'(strb));
  endfunction

  function void on_event(event_rec_t rec);
    nmt_model_event(longint'(rec.cycle), int'(rec.flow), int'(rec.len), int'(rec.flags));
  endfunction

  function void on_completion(longint unsigned cycle, int unsigned cls, int unsigned bytes);
    nmt_model_completion(longint'(cycle), int'(cls), int'(bytes));
  endfunction

  function void on_xoff(longint unsigned cycle, logic [CLASSES-1:0] xoff);
    nmt_model_xoff(longint'(cycle), int'(xoff));
  endfunction

  function void on_cmd_result(longint unsigned cycle, logic [31:0] result, logic [31:0] time_lo);
    results_seen++;
    report(nmt_model_cmd_result(longint'(cycle), int'(result), int'(time_lo)), $sformatf(
           "command result 0x%08h", result));
  endfunction

  function void on_hold(longint unsigned cycle);
    hold_edge = longint'(cycle);
  endfunction

  // --------------------------------------------------------------------------
  // Grants
  // --------------------------------------------------------------------------
  // The model holds a grant until every command that could take effect
  // before its decision has posted its result, so a failure may be reported
  // at a later grant or result.
  function void on_grant(grant_rec_t rec);
    grants_seen++;
    report(nmt_model_grant_held(longint'(rec.cycle), int'(rec.flow), int'(rec.cls), int'(rec.len),
                                longint'(rec.time_ns), hold_edge), $sformatf(
           "grant %0d (flow %0d, class %0d, length %0d, time %0d)", grants_seen, rec.flow,
           rec.cls, rec.len, rec.time_ns));
  endfunction

  // Checks what is still held, then that the model has no decision left to
  // make and no backlog, so that a predicted grant that never came fails
  function void final_check(longint unsigned cycle, string when);
    report(nmt_model_final(longint'(cycle)), when);
    nmt_tb_log::check_eq(64'(nmt_model_grants_checked()), 64'(grants_seen), {
                         when, ": grants checked against the model"});
    nmt_tb_log::info($sformatf("%s: %0d grants and %0d commands checked against the model",
                               when, nmt_model_grants_checked(),
                               nmt_model_commands_checked()));
  endfunction

  function int unsigned model_error_bits();
    return int'(nmt_model_error_bits());
  endfunction

  function int unsigned model_dropped();
    return int'(nmt_model_dropped());
  endfunction

  function void fluid_report(int unsigned worst_count);
    nmt_model_fluid_report(int'(worst_count));
  endfunction

  // --------------------------------------------------------------------------
  // Shaping, pacing and the release bound
  // --------------------------------------------------------------------------
  // The model bounds the decision after every release and feeds every
  // confirmed grant to the token-bucket checker. Its failures come back
  // through the grant calls. These calls open and close a long-run rate
  // window and give the counts that a test needs to know its checks ran.
  function void rate_mark(int unsigned tenant);
    report(nmt_model_rate_mark(int'(tenant)), $sformatf("rate window of tenant %0d", tenant));
  endfunction

  function void rate_check(int unsigned tenant, int unsigned tolerance_ppm);
    report(nmt_model_rate_check(int'(tenant), int'(tolerance_ppm)), $sformatf(
           "long-run rate of tenant %0d", tenant));
  endfunction

  function longint bound_checked();
    return nmt_model_bound_checked();
  endfunction

  function longint bound_late();
    return nmt_model_bound_late();
  endfunction

  function void bound_report();
    nmt_model_bound_report();
  endfunction

  // Decisions that met an event, a refill outcome and a release in their
  // own cycle (kind 0), or that took a tenant listed by a refill outcome in
  // that cycle one or two cycles after the class's previous decision (kind 1)
  function longint meets(int kind);
    return nmt_model_meets(kind);
  endfunction

  function longint paced_grants();
    return nmt_model_paced_grants();
  endfunction

  function longint tenant_bytes(int unsigned tenant);
    return nmt_model_tenant_bytes(int'(tenant));
  endfunction

  // Time base of the cycle that ends at the given edge, raw UQ48.16, from
  // the increment writes seen so far, or -1 when the model is past it
  function longint time_raw(longint unsigned edge_count);
    return nmt_model_time_raw(longint'(edge_count));
  endfunction

endclass
