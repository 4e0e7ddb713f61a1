// ============================================================================
// nmt_test_list_pipeline.svh : pipeline stress and in-flight command tests
// ============================================================================
`include "nmt_test_stress.svh"
`include "nmt_test_inflight.svh"
`include "nmt_test_pipeline.svh"
`include "nmt_test_refill_restart.svh"

function automatic nmt_test_base nmt_test_create_pipeline(string name, nmt_tb_env env);
  nmt_test_stress         stress;
  nmt_test_inflight       inflight;
  nmt_test_defer_paced    defer_paced;
  nmt_test_pipeline_meet  meet;
  nmt_test_refill_restart restart;
  case (name)
    "stress": begin
      stress = new(env, name, 1'b0);
      return stress;
    end
    "stress_cmd": begin
      stress = new(env, name, 1'b1);
      return stress;
    end
    "inflight": begin
      inflight = new(env);
      return inflight;
    end
    "defer_paced": begin
      defer_paced = new(env);
      return defer_paced;
    end
    "refill_exact": begin
      meet = new(env, name, 1'b0);
      return meet;
    end
    "meet_cycle": begin
      meet = new(env, name, 1'b1);
      return meet;
    end
    "refill_restart": begin
      restart = new(env);
      return restart;
    end
    default: return null;
  endcase
endfunction
