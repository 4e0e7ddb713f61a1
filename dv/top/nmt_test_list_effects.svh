// ============================================================================
// nmt_test_list_effects.svh : command effect-cycle, refill and release-time tests
// ============================================================================

function automatic nmt_test_base nmt_test_create_effects(string name, nmt_tb_env env);
  case (name)
    default: return null;
  endcase
endfunction
