# ============================================================================
# test.mk : pacing, shaping and release tests of the top level
# ============================================================================
PACING_TOP_TB := $(BUILD)/top/reduced/Vnmt_top_tb

# ----------------------------------------------------------------------------
# Directed tests
# ----------------------------------------------------------------------------
PACING_TESTS := test-top-pace-alone test-top-pace-slew test-top-pace-multi test-top-pace-idle \
                test-top-shape-range test-top-shape-long test-top-release-flows \
                test-top-release-tenants test-top-release-wrap test-top-pace-random
.PHONY: $(PACING_TESTS)
TESTS += $(PACING_TESTS)

test-top-pace-alone: $(PACING_TOP_TB)
	$(call top_run,reduced,pace_alone,agate,301)

# The same flow with the time base slewed to 0x44924, the largest increment
# for which the release bound is given
test-top-pace-slew: TOP_PLUSARGS += +time_inc=44924
test-top-pace-slew: $(PACING_TOP_TB)
	$(call top_run,reduced,pace_alone,amethyst,302)

test-top-pace-multi: $(PACING_TOP_TB)
	$(call top_run,reduced,pace_multi,beryl,311)

test-top-pace-idle: $(PACING_TOP_TB)
	$(call top_run,reduced,pace_idle,calcite,321)

test-top-shape-range: $(PACING_TOP_TB)
	$(call top_run,reduced,shape_range,diorite,331)

# Long-run rate within 0.1% at 400 Gb/s, about 2,000 jumbo grants
test-top-shape-long: $(PACING_TOP_TB)
	$(call top_run,reduced,shape_long,epidote,341)

# 1,024 flows of one tenant due in one ns while their class is paused
test-top-release-flows: $(PACING_TOP_TB)
	$(call top_run,reduced,release_flows,feldspar,351)

test-top-release-tenants: $(PACING_TOP_TB)
	$(call top_run,reduced,release_tenants,gneiss,361)

test-top-release-wrap: $(PACING_TOP_TB)
	$(call top_run,reduced,release_wrap,hornfels,371)

test-top-pace-random: $(PACING_TOP_TB)
	$(call top_run,reduced,pace_random,ilmenite,381)
	$(call top_run,reduced,pace_random,kyanite,382)

# ----------------------------------------------------------------------------
# Release times while the scheduler lags
# ----------------------------------------------------------------------------
LAG_TESTS := test-top-release-lag-burst test-top-release-lag-push test-top-release-lag-slew
.PHONY: $(LAG_TESTS)
TESTS += $(LAG_TESTS)

# 408 paced new backlogs, one a cycle, in a paused class
test-top-release-lag-burst: $(PACING_TOP_TB)
	$(call top_run,reduced,release_lag_burst,marble,401)

# A release list push due a few cycles after its own cycle, behind a burst
test-top-release-lag-push: $(PACING_TOP_TB)
	$(call top_run,reduced,release_lag_push,nephrite,411)

# 24 increment changes while the scheduler is behind the clock
test-top-release-lag-slew: $(PACING_TOP_TB)
	$(call top_run,reduced,release_lag_slew,obsidian,421)

# Releases of four slow flows of class 0 while 4,032 new backlogs of class 1
# are offered one a cycle
.PHONY: test-top-release-event-load
TESTS += test-top-release-event-load

test-top-release-event-load: $(PACING_TOP_TB)
	$(call top_run,reduced,release_event_load,pumice,431)

# ----------------------------------------------------------------------------
# Rate with a paced share of the flows
# ----------------------------------------------------------------------------
# The uniform rate scenario with every fourth flow paced at 10 Gb/s. Like
# rate-top, it prints RATE lines and fails only when the run fails.
.PHONY: rate-top-paced
TESTS += rate-top-paced

rate-top-paced: $(PACING_TOP_TB)
	$(call rate_run,reduced,paced,lapis,391,20000)
