// ============================================================================
// nmt_test_list_pacing.svh : pacing, shaping and release tests
// ============================================================================
`include "nmt_test_pace_base.svh"
`include "nmt_test_pace_flows.svh"
`include "nmt_test_shape_tenants.svh"
`include "nmt_test_pace_release.svh"
`include "nmt_test_pace_random.svh"
`include "nmt_test_release_lag.svh"
`include "nmt_test_release_load.svh"

function automatic nmt_test_base nmt_test_create_pacing(string name, nmt_tb_env env);
  nmt_test_pace_alone      alone;
  nmt_test_pace_multi      multi;
  nmt_test_pace_idle       idle;
  nmt_test_shape_range     range;
  nmt_test_shape_long      long_run;
  nmt_test_release_flows   flows;
  nmt_test_release_tenants tenants;
  nmt_test_release_wrap    wrap;
  nmt_test_pace_random     random;
  nmt_test_pace_rate       rate;
  nmt_test_release_lag_burst lag_burst;
  nmt_test_release_lag_push  lag_push;
  nmt_test_release_lag_slew  lag_slew;
  nmt_test_release_event_load event_load;
  case (name)
    "pace_alone": begin
      alone = new(env);
      return alone;
    end
    "pace_multi": begin
      multi = new(env);
      return multi;
    end
    "pace_idle": begin
      idle = new(env);
      return idle;
    end
    "shape_range": begin
      range = new(env);
      return range;
    end
    "shape_long": begin
      long_run = new(env);
      return long_run;
    end
    "release_flows": begin
      flows = new(env);
      return flows;
    end
    "release_tenants": begin
      tenants = new(env);
      return tenants;
    end
    "release_wrap": begin
      wrap = new(env);
      return wrap;
    end
    "pace_random": begin
      random = new(env, name);
      return random;
    end
    "rate_paced": begin
      rate = new(env, name);
      return rate;
    end
    "release_lag_burst": begin
      lag_burst = new(env);
      return lag_burst;
    end
    "release_lag_push": begin
      lag_push = new(env);
      return lag_push;
    end
    "release_lag_slew": begin
      lag_slew = new(env);
      return lag_slew;
    end
    "release_event_load": begin
      event_load = new(env);
      return event_load;
    end
    default: return null;
  endcase
endfunction
