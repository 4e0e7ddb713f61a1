# ============================================================================
# test.mk : pipeline stress and in-flight command tests of the top level
# ============================================================================
PIPELINE_TOP_TB := $(BUILD)/top/reduced/Vnmt_top_tb

PIPELINE_TESTS := test-top-stress test-top-stress-cmd test-top-stress-cmd-lag \
                  test-top-inflight-cmd test-top-defer-paced test-top-refill-exact \
                  test-top-meet-cycle test-top-refill-restart
.PHONY: $(PIPELINE_TESTS)
TESTS += $(PIPELINE_TESTS)

# ----------------------------------------------------------------------------
# Random stress
# ----------------------------------------------------------------------------
# Configure, add and refused commands only
test-top-stress: $(PIPELINE_TOP_TB)
	$(call top_run,reduced,stress,anvil,401)
	$(call top_run,reduced,stress,bellows,402)

# The same with remove, move, reweight, re-rate and flush in the mix
test-top-stress-cmd: $(PIPELINE_TOP_TB)
	$(call top_run,reduced,stress_cmd,crucible,403)

# A seed on which the sequencer applies a remove more than 256 cycles after
# its effect cycle
test-top-stress-cmd-lag: $(PIPELINE_TOP_TB)
	$(call top_run,reduced,stress_cmd,moraine,1003)

# ----------------------------------------------------------------------------
# Directed
# ----------------------------------------------------------------------------
test-top-inflight-cmd: $(PIPELINE_TOP_TB)
	$(call top_run,reduced,inflight,dross,411)

test-top-defer-paced: $(PIPELINE_TOP_TB)
	$(call top_run,reduced,defer_paced,ember,421)

test-top-refill-exact: $(PIPELINE_TOP_TB)
	$(call top_run,reduced,refill_exact,forge,431)

test-top-meet-cycle: $(PIPELINE_TOP_TB)
	$(call top_run,reduced,meet_cycle,gangue,441)

test-top-refill-restart: $(PIPELINE_TOP_TB)
	$(call top_run,reduced,refill_restart,hearth,451)
