# ============================================================================
# test.mk : reset under traffic and visibility tests at the top
# ============================================================================
RESET_TESTS := test-top-reset-traffic test-top-visibility
.PHONY: $(RESET_TESTS)
TESTS += $(RESET_TESTS)

test-top-reset-traffic: $(BUILD)/top/reduced/Vnmt_top_tb
	$(call top_run,reduced,reset_traffic,slate,91)
	$(call top_run,reduced,reset_traffic,shale,92)

test-top-visibility: $(BUILD)/top/reduced/Vnmt_top_tb
	$(call top_run,reduced,visibility,chert,93)
