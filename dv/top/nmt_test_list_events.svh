// ============================================================================
// nmt_test_list_events.svh : event check, flush and alarm tests
// ============================================================================

function automatic nmt_test_base nmt_test_create_events(string name, nmt_tb_env env);
  case (name)
    default: return null;
  endcase
endfunction
