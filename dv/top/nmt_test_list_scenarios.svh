// ============================================================================
// nmt_test_list_scenarios.svh : directed scenario and rate tests
// ============================================================================
function automatic nmt_test_base nmt_test_create_scenario(string name, nmt_tb_env env);
  case (name)
    default: return null;
  endcase
endfunction
