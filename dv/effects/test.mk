# ============================================================================
# test.mk : command effect-cycle, refill and release-time tests of the top
# ============================================================================
EFFECT_TOP_TB := $(BUILD)/top/reduced/Vnmt_top_tb

EFFECT_TESTS := test-top-effect-decision test-top-pending-readd \
                test-top-release-slew
.PHONY: $(EFFECT_TESTS)
TESTS += $(EFFECT_TESTS)

# ----------------------------------------------------------------------------
# Command effect cycle and the decision of the same cycle
# ----------------------------------------------------------------------------
test-top-effect-decision: $(EFFECT_TOP_TB)
	$(call top_run,reduced,effect_decision,olivine,511)

# ----------------------------------------------------------------------------
# Release time across a slew of the time increment
# ----------------------------------------------------------------------------
test-top-release-slew: $(EFFECT_TOP_TB)
	$(call top_run,reduced,release_slew,rutile,514)

# ----------------------------------------------------------------------------
# Commands after a pending removal
# ----------------------------------------------------------------------------
test-top-pending-readd: $(EFFECT_TOP_TB)
	$(call top_run,reduced,effect_readd,sphene,513)
