// ============================================================================
// nmt_test_list_events.svh : event check, flush and alarm tests
// ============================================================================
`include "nmt_test_evt_readd.svh"
`include "nmt_test_evt_flush_sweep.svh"
`include "nmt_test_evt_waiting.svh"
`include "nmt_test_evt_alarm.svh"
`include "nmt_test_evt_release_gap.svh"
`include "nmt_test_evt_paced_freed.svh"
`include "nmt_test_evt_alarm_backlog.svh"

function automatic nmt_test_base nmt_test_create_events(string name, nmt_tb_env env);
  nmt_test_readd_backlog          readd_backlog;
  nmt_test_flush_readd            flush_readd;
  nmt_test_flush_event_sweep      flush_event_sweep;
  nmt_test_waiting_removal_events waiting_removal_events;
  nmt_test_alarm_passed_over      alarm_passed_over;
  nmt_test_alarm_alone            alarm_alone;
  nmt_test_release_idle_gap       release_idle_gap;
  nmt_test_paced_freed            paced_freed;
  nmt_test_alarm_backlog          alarm_backlog;
  case (name)
    "readd_listed": begin
      readd_backlog = new(env, name, nmt_test_readd_backlog::FREED_LISTED);
      return readd_backlog;
    end
    "readd_head": begin
      readd_backlog = new(env, name, nmt_test_readd_backlog::FREED_HEAD);
      return readd_backlog;
    end
    "readd_pending": begin
      readd_backlog = new(env, name, nmt_test_readd_backlog::FREED_PENDING);
      return readd_backlog;
    end
    "flush_readd": begin
      flush_readd = new(env);
      return flush_readd;
    end
    "flush_event_sweep": begin
      flush_event_sweep = new(env);
      return flush_event_sweep;
    end
    "waiting_removal_events": begin
      waiting_removal_events = new(env);
      return waiting_removal_events;
    end
    "alarm_passed_over": begin
      alarm_passed_over = new(env);
      return alarm_passed_over;
    end
    "alarm_alone": begin
      alarm_alone = new(env);
      return alarm_alone;
    end
    "release_idle_gap": begin
      release_idle_gap = new(env);
      return release_idle_gap;
    end
    "paced_removed_listed": begin
      paced_freed = new(env, name, nmt_test_paced_freed::FREED_LISTED);
      return paced_freed;
    end
    "paced_removed_head": begin
      paced_freed = new(env, name, nmt_test_paced_freed::FREED_HEAD);
      return paced_freed;
    end
    "paced_flushed": begin
      paced_freed = new(env, name, nmt_test_paced_freed::FREED_FLUSH);
      return paced_freed;
    end
    "alarm_new_backlog": begin
      alarm_backlog = new(env);
      return alarm_backlog;
    end
    default: return null;
  endcase
endfunction
