// ============================================================================
// nmt_test_list_commands.svh : command, register and error tests
// ============================================================================
`include "nmt_test_cmd_base.svh"
`include "nmt_test_cmd_checks.svh"
`include "nmt_test_cmd_states.svh"
`include "nmt_test_cmd_withdraw.svh"
`include "nmt_test_cmd_move.svh"
`include "nmt_test_cmd_move_back.svh"
`include "nmt_test_axil.svh"
`include "nmt_test_errors.svh"
`include "nmt_test_starvation.svh"
`include "nmt_test_alarm_move.svh"
`include "nmt_test_cmd_lag.svh"
`include "nmt_test_pending_end.svh"
`include "nmt_test_rate_service.svh"

function automatic nmt_test_base nmt_test_create_commands(string name, nmt_tb_env env);
  nmt_test_cmd_checks    checks;
  nmt_test_cmd_pacing    pacing;
  nmt_test_cmd_states    states;
  nmt_test_cmd_withdraw  withdraw;
  nmt_test_cmd_move      move;
  nmt_test_cmd_move_back move_back;
  nmt_test_cmd_flush     flush;
  nmt_test_axil          axil;
  nmt_test_errors        errors;
  nmt_test_starvation    starvation;
  nmt_test_alarm_move    alarm_move;
  nmt_test_lag_remove    lag_remove;
  nmt_test_lag_effect    lag_effect;
  nmt_test_pending_end   pending_end;
  nmt_test_rate_in_service rate_in_service;
  nmt_test_rate_paced_service rate_paced;
  case (name)
    "commands": begin
      checks = new(env);
      return checks;
    end
    "cmd_pacing": begin
      pacing = new(env);
      return pacing;
    end
    "cmd_states": begin
      states = new(env);
      return states;
    end
    "withdraw": begin
      withdraw = new(env);
      return withdraw;
    end
    "move": begin
      move = new(env);
      return move;
    end
    "move_back": begin
      move_back = new(env);
      return move_back;
    end
    "flush": begin
      flush = new(env);
      return flush;
    end
    "axil": begin
      axil = new(env);
      return axil;
    end
    "errors": begin
      errors = new(env);
      return errors;
    end
    "starvation": begin
      starvation = new(env);
      return starvation;
    end
    "alarm_move": begin
      alarm_move = new(env);
      return alarm_move;
    end
    "lag_remove": begin
      lag_remove = new(env);
      return lag_remove;
    end
    "lag_effect": begin
      lag_effect = new(env);
      return lag_effect;
    end
    "pending_end": begin
      pending_end = new(env);
      return pending_end;
    end
    "rate_in_service": begin
      rate_in_service = new(env, name, 32'h0080_0000);
      return rate_in_service;
    end
    "rate_in_service_slow": begin
      rate_in_service = new(env, name, 32'h0400_0000);
      return rate_in_service;
    end
    "rate_paced_due": begin
      rate_paced = new(env, name, 1'b0, 1'b0);
      return rate_paced;
    end
    "rate_paced_release": begin
      rate_paced = new(env, name, 1'b1, 1'b1);
      return rate_paced;
    end
    default: return null;
  endcase
endfunction
