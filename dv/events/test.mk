# ============================================================================
# test.mk : event check, flush and alarm tests of the top
# ============================================================================
EVENT_TOP_TB := $(BUILD)/top/reduced/Vnmt_top_tb

EVENT_TESTS := test-top-readd-listed test-top-readd-head test-top-readd-pending \
               test-top-flush-readd test-top-flush-event-sweep \
               test-top-waiting-removal-events test-top-alarm-passed-over \
               test-top-alarm-alone test-top-release-idle-gap
.PHONY: $(EVENT_TESTS)
TESTS += $(EVENT_TESTS)

# ----------------------------------------------------------------------------
# Event checks after removes and flushes
# ----------------------------------------------------------------------------
test-top-readd-listed: $(EVENT_TOP_TB)
	$(call top_run,reduced,readd_listed,obsidian,801)

test-top-readd-head: $(EVENT_TOP_TB)
	$(call top_run,reduced,readd_head,opal,805)

test-top-readd-pending: $(EVENT_TOP_TB)
	$(call top_run,reduced,readd_pending,onyx,806)

test-top-flush-readd: $(EVENT_TOP_TB)
	$(call top_run,reduced,flush_readd,peridot,802)

test-top-flush-event-sweep: $(EVENT_TOP_TB)
	$(call top_run,reduced,flush_event_sweep,rhodonite,803)

test-top-waiting-removal-events: $(EVENT_TOP_TB)
	$(call top_run,reduced,waiting_removal_events,sodalite,804)

# ----------------------------------------------------------------------------
# Starvation alarm cycle and the release order across an idle gap
# ----------------------------------------------------------------------------
test-top-alarm-passed-over: $(EVENT_TOP_TB)
	$(call top_run,reduced,alarm_passed_over,tourmaline,811)

test-top-alarm-alone: $(EVENT_TOP_TB)
	$(call top_run,reduced,alarm_alone,unakite,812)

test-top-release-idle-gap: $(EVENT_TOP_TB)
	$(call top_run,reduced,release_idle_gap,variscite,821)

# ----------------------------------------------------------------------------
# Event checks for paced flows freed while listed or committed head, and the
# alarm of a class listed by a new backlog
# ----------------------------------------------------------------------------
EVENT_LAG_TESTS := test-top-paced-removed-listed test-top-paced-removed-head \
                   test-top-paced-flushed test-top-alarm-new-backlog
.PHONY: $(EVENT_LAG_TESTS)
TESTS += $(EVENT_LAG_TESTS)

test-top-paced-removed-listed: $(EVENT_TOP_TB)
	$(call top_run,reduced,paced_removed_listed,wulfenite,831)

test-top-paced-removed-head: $(EVENT_TOP_TB)
	$(call top_run,reduced,paced_removed_head,xenotime,832)

test-top-paced-flushed: $(EVENT_TOP_TB)
	$(call top_run,reduced,paced_flushed,zircon,833)

test-top-alarm-new-backlog: $(EVENT_TOP_TB)
	$(call top_run,reduced,alarm_new_backlog,aragonite,813)
