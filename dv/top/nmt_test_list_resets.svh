// ============================================================================
// nmt_test_list_resets.svh : reset and visibility tests
// ============================================================================
`include "nmt_test_rs_base.svh"
`include "nmt_test_rs_traffic.svh"
`include "nmt_test_rs_release.svh"
`include "nmt_test_rs_visibility.svh"

function automatic nmt_test_base nmt_test_create_reset(string name, nmt_tb_env env);
  nmt_test_rs_traffic    traffic;
  nmt_test_rs_visibility visibility;
  nmt_test_rs_release    short_release;
  case (name)
    "reset_traffic": begin
      traffic = new(env, name, 1'b0);
      return traffic;
    end
    "reset_traffic_paced": begin
      traffic = new(env, name, 1'b1);
      return traffic;
    end
    "reset_short_release": begin
      short_release = new(env);
      return short_release;
    end
    "visibility": begin
      visibility = new(env);
      return visibility;
    end
    default: return null;
  endcase
endfunction
