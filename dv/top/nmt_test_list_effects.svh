// ============================================================================
// nmt_test_list_effects.svh : command effect-cycle, refill and release-time tests
// ============================================================================
`include "nmt_test_effect_decision.svh"
`include "nmt_test_effect_readd.svh"
`include "nmt_test_effect_slew.svh"

function automatic nmt_test_base nmt_test_create_effects(string name, nmt_tb_env env);
  nmt_test_effect_decision effect_decision;
  nmt_test_effect_readd    effect_readd;
  nmt_test_effect_slew     release_slew;
  case (name)
    "effect_decision": begin
      effect_decision = new(env);
      return effect_decision;
    end
    "effect_readd": begin
      effect_readd = new(env);
      return effect_readd;
    end
    "release_slew": begin
      release_slew = new(env);
      return release_slew;
    end
    default: return null;
  endcase
endfunction
