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
import "DPI-C" function string nmt_model_message();

class nmt_tb_scoreboard;

  bit          model_present;
  int unsigned grants_checked = 0;

  function new(string seed_name);
    model_present = nmt_model_open(seed_name, FLOWS, TENANTS) == NMT_MODEL_OK;
  endfunction

  // A test whose verdict rests on the grant order calls this first, so that
  // it fails outright while the model is a placeholder.
  function void require_model(string why);
    nmt_tb_log::check(model_present, $sformatf("%s needs the reference model: %s", why,
                                               nmt_model_message()));
  endfunction

  function void on_reset(longint unsigned cycle);
    nmt_model_reset(longint'(cycle));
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

  function void on_grant(grant_rec_t rec);
    int status;
    status = nmt_model_grant(longint'(rec.cycle), int'(rec.flow), int'(rec.cls), int'(rec.len),
                             longint'(rec.time_ns));
    grants_checked++;
    nmt_tb_log::check(status == NMT_MODEL_OK, $sformatf(
                      "grant %0d (flow %0d, class %0d, length %0d, time %0d) not confirmed: %s",
                      grants_checked, rec.flow, rec.cls, rec.len, rec.time_ns,
                      nmt_model_message()));
  endfunction

endclass
