// ============================================================================
// nmt_test_list.svh : top-level tests and their names
// ============================================================================
`include "nmt_test_regs.svh"
`include "nmt_test_timebase.svh"
`include "nmt_test_reset.svh"
`include "nmt_test_walk_end.svh"
`include "nmt_test_cmdq.svh"
`include "nmt_test_random.svh"
`include "nmt_test_list_scenarios.svh"
`include "nmt_test_list_resets.svh"
`include "nmt_test_list_pacing.svh"
`include "nmt_test_list_commands.svh"
`include "nmt_test_list_pipeline.svh"
`include "nmt_test_list_realtime.svh"
`include "nmt_test_list_effects.svh"
`include "nmt_test_list_events.svh"

function automatic nmt_test_base nmt_test_create(string name, nmt_tb_env env);
  nmt_test_regs       regs;
  nmt_test_timebase   timebase;
  nmt_test_reset      reset;
  nmt_test_walk_end   walk_end;
  nmt_test_cmdq       cmdq;
  nmt_test_random     random;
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
    "random_mixed", "random_bursts", "random_full": begin
      random = new(env, name, name.substr(7, name.len() - 1));
      return random;
    end
    default: begin
      nmt_test_base scenario;
      scenario = nmt_test_create_scenario(name, env);
      if (scenario == null) scenario = nmt_test_create_reset(name, env);
      if (scenario == null) scenario = nmt_test_create_pacing(name, env);
      if (scenario == null) scenario = nmt_test_create_pipeline(name, env);
      if (scenario == null) scenario = nmt_test_create_realtime(name, env);
      if (scenario == null) scenario = nmt_test_create_effects(name, env);
      if (scenario == null) scenario = nmt_test_create_events(name, env);
      return (scenario != null) ? scenario : nmt_test_create_commands(name, env);
    end
  endcase
endfunction
