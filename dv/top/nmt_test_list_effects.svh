// ============================================================================
// nmt_test_list_effects.svh : command effect-cycle, refill and release-time tests
// ============================================================================
`include "nmt_test_effect_decision.svh"

function automatic nmt_test_base nmt_test_create_effects(string name, nmt_tb_env env);
  nmt_test_effect_decision effect_decision;
  case (name)
    "effect_decision": begin
      effect_decision = new(env);
      return effect_decision;
    end
    default: return null;
  endcase
endfunction
