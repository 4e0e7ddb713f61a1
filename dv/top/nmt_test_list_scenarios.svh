// ============================================================================
// nmt_test_list_scenarios.svh : directed scenario and rate tests
// ============================================================================
`include "nmt_tb_scenario_util.svh"
`include "nmt_test_sc_basic.svh"
`include "nmt_test_sc_review.svh"
`include "nmt_test_sc_sched.svh"
`include "nmt_test_sc_fair.svh"
`include "nmt_test_sc_rate.svh"
`include "nmt_test_sc_fairness.svh"
`include "nmt_test_sc_ties.svh"
`include "nmt_test_sc_tag_wrap.svh"
`include "nmt_test_sc_equal_ranks.svh"

function automatic nmt_test_base nmt_test_create_scenario(string name, nmt_tb_env env);
  nmt_test_sc_smoke        smoke;
  nmt_test_sc_events       events;
  nmt_test_sc_crossing     crossing;
  nmt_test_sc_inservice    inservice;
  nmt_test_sc_pending_race pending_race;
  nmt_test_sc_refill_park  refill_park;
  nmt_test_sc_clamp_park   clamp_park;
  nmt_test_sc_head_clamp   head_clamp;
  nmt_test_sc_heavy_tenant heavy_tenant;
  nmt_test_sc_dv_lag       dv_lag;
  nmt_test_sc_class        class_test;
  nmt_test_sc_xoff         xoff;
  nmt_test_sc_deferral     deferral;
  nmt_test_sc_dominant     dominant;
  nmt_test_sc_rate         rate;
  nmt_test_sc_fairness     fairness;
  nmt_test_sc_ties         ties;
  nmt_test_sc_tag_wrap     tag_wrap;
  nmt_test_sc_equal_ranks  equal_ranks;
  case (name)
    "smoke": begin
      smoke = new(env);
      return smoke;
    end
    "events": begin
      events = new(env);
      return events;
    end
    "crossing": begin
      crossing = new(env);
      return crossing;
    end
    "inservice": begin
      inservice = new(env);
      return inservice;
    end
    "pending_race": begin
      pending_race = new(env);
      return pending_race;
    end
    "refill_park": begin
      refill_park = new(env);
      return refill_park;
    end
    "clamp_park": begin
      clamp_park = new(env);
      return clamp_park;
    end
    "head_clamp": begin
      head_clamp = new(env);
      return head_clamp;
    end
    "heavy_tenant": begin
      heavy_tenant = new(env);
      return heavy_tenant;
    end
    "dv_lag": begin
      dv_lag = new(env);
      return dv_lag;
    end
    "class": begin
      class_test = new(env);
      return class_test;
    end
    "xoff": begin
      xoff = new(env);
      return xoff;
    end
    "deferral": begin
      deferral = new(env);
      return deferral;
    end
    // Two thirds and ten elevenths of the tenant's weight
    "dominant_2of3": begin
      dominant = new(env, name, INV_WEIGHT_ONE / 2, INV_WEIGHT_ONE);
      return dominant;
    end
    "dominant_10of11": begin
      dominant = new(env, name, INV_WEIGHT_ONE, INV_WEIGHT_ONE * 10);
      return dominant;
    end
    "rate_uniform": begin
      rate = new(env, name, RATE_UNIFORM, "uniform");
      return rate;
    end
    "rate_uniform_nop": begin
      rate              = new(env, name, RATE_UNIFORM, "uniform-nop");
      rate.command_kind = RATE_COMMAND_NOP;
      return rate;
    end
    "rate_one_tenant": begin
      rate = new(env, name, RATE_ONE_TENANT, "one-tenant");
      return rate;
    end
    "rate_dominant": begin
      rate = new(env, name, RATE_DOMINANT, "dominant");
      return rate;
    end
    "fairness": begin
      fairness = new(env);
      return fairness;
    end
    "ties": begin
      ties = new(env);
      return ties;
    end
    "tag_wrap": begin
      tag_wrap = new(env);
      return tag_wrap;
    end
    "equal_ranks": begin
      equal_ranks = new(env, name, 1'b0);
      return equal_ranks;
    end
    "equal_ranks_cmd": begin
      equal_ranks = new(env, name, 1'b1);
      return equal_ranks;
    end
    default: return null;
  endcase
endfunction
