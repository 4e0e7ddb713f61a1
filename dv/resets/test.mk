# ============================================================================
# test.mk : reset under traffic and visibility tests at the top
# ============================================================================
RESET_TESTS := test-top-reset-traffic test-top-reset-traffic-paced test-top-reset-short-release \
               test-top-visibility
.PHONY: $(RESET_TESTS)
TESTS += $(RESET_TESTS)

test-top-reset-traffic: $(BUILD)/top/reduced/Vnmt_top_tb
	$(call top_run,reduced,reset_traffic,slate,91)
	$(call top_run,reduced,reset_traffic,shale,92)

# The same with a paced flow waiting in the release list at each reset
test-top-reset-traffic-paced: $(BUILD)/top/reduced/Vnmt_top_tb
	$(call top_run,reduced,reset_traffic_paced,slate,94)
	$(call top_run,reduced,reset_traffic_paced,shale,95)

# A paced flow released after a one-cycle reset that follows a long run
test-top-reset-short-release: $(BUILD)/top/reduced/Vnmt_top_tb
	$(call top_run,reduced,reset_short_release,tarn,96)

test-top-visibility: $(BUILD)/top/reduced/Vnmt_top_tb
	$(call top_run,reduced,visibility,chert,93)
