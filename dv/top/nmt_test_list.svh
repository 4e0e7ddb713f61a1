// ============================================================================
// nmt_test_list.svh : top-level tests and their names
// ============================================================================
`include "nmt_test_regs.svh"
`include "nmt_test_timebase.svh"
`include "nmt_test_reset.svh"
`include "nmt_test_walk_end.svh"
`include "nmt_test_cmdq.svh"
`include "nmt_test_idle_ports.svh"
`include "nmt_test_list_scenarios.svh"

function automatic nmt_test_base nmt_test_create(string name, nmt_tb_env env);
  nmt_test_regs       regs;
  nmt_test_timebase   timebase;
  nmt_test_reset      reset;
  nmt_test_walk_end   walk_end;
  nmt_test_cmdq       cmdq;
  nmt_test_idle_ports idle_ports;
  case (name)
    "regs": begin
      regs = new(env);
      return regs;
    end
    "timebase": begin
      timebase = new(env);
      return timebase;
    end
    "reset": begin
      reset = new(env);
      return reset;
    end
    "walk_end": begin
      walk_end = new(env);
      return walk_end;
    end
    "cmdq": begin
      cmdq = new(env);
      return cmdq;
    end
    "idle_ports": begin
      idle_ports = new(env);
      return idle_ports;
    end
    default: return nmt_test_create_scenario(name, env);
  endcase
endfunction
