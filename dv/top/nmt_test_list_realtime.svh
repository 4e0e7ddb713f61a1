// ============================================================================
// nmt_test_list_realtime.svh : real-time decision tests and their names
// ============================================================================
`include "nmt_tb_rt_util.svh"
`include "nmt_test_rt_slots.svh"
`include "nmt_test_rt_review.svh"
`include "nmt_test_rt_grants.svh"
`include "nmt_test_rt_busy.svh"
`include "nmt_test_rt_rebase.svh"

function automatic nmt_test_base nmt_test_create_realtime(string name, nmt_tb_env env);
  nmt_test_rt_one_slot           one_slot;
  nmt_test_rt_pending_twice      pending_twice;
  nmt_test_rt_read_before_charge read_before_charge;
  nmt_test_rt_defer_bound        defer_bound;
  nmt_test_rt_grant_time         grant_time;
  nmt_test_rt_early_event        early_event;
  nmt_test_rt_tenant_cmd         tenant_cmd;
  nmt_test_rt_busy_events        busy_events;
  nmt_test_rt_move_rebase        move_rebase;
  case (name)
    "rate_one_slot_class": begin
      one_slot = new(env, name, RATE_ONE_SLOT_CLASS, "one-slot-class");
      return one_slot;
    end
    "rate_one_slot_spread": begin
      one_slot = new(env, name, RATE_ONE_SLOT_SPREAD, "one-slot-spread");
      return one_slot;
    end
    "rate_slow_engine": begin
      one_slot = new(env, name, RATE_ONE_SLOT_CLASS, "slow-engine", 1'b1);
      return one_slot;
    end
    "pending_twice": begin
      pending_twice = new(env);
      return pending_twice;
    end
    "read_before_charge": begin
      read_before_charge = new(env);
      return read_before_charge;
    end
    "defer_bound": begin
      defer_bound = new(env);
      return defer_bound;
    end
    "grant_time": begin
      grant_time = new(env);
      return grant_time;
    end
    "early_event": begin
      early_event = new(env);
      return early_event;
    end
    "tenant_cmd": begin
      tenant_cmd = new(env, name, 1'b0);
      return tenant_cmd;
    end
    "tenant_cmd_slots": begin
      tenant_cmd = new(env, name, 1'b1);
      return tenant_cmd;
    end
    "busy_events": begin
      busy_events = new(env);
      return busy_events;
    end
    "move_rebase": begin
      move_rebase = new(env);
      return move_rebase;
    end
    default: return null;
  endcase
endfunction
