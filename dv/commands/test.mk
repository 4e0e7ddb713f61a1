# ============================================================================
# test.mk : command, register, error and starvation tests of the top
# ============================================================================
COMMAND_TOP_TB := $(BUILD)/top/reduced/Vnmt_top_tb

COMMAND_TESTS := test-top-commands test-top-cmd-pacing test-top-cmd-states \
                 test-top-withdraw test-top-move test-top-move-back test-top-flush \
                 test-top-axil test-top-errors test-top-starvation \
                 test-top-alarm-class-change
.PHONY: $(COMMAND_TESTS)
TESTS += $(COMMAND_TESTS)

# ----------------------------------------------------------------------------
# Commands
# ----------------------------------------------------------------------------
test-top-commands: $(COMMAND_TOP_TB)
	$(call top_run,reduced,commands,agate,301)
	$(call top_run,reduced,commands,beryl,302)

test-top-cmd-pacing: $(COMMAND_TOP_TB)
	$(call top_run,reduced,cmd_pacing,chalk,303)

test-top-cmd-states: $(COMMAND_TOP_TB)
	$(call top_run,reduced,cmd_states,diorite,311)

test-top-withdraw: $(COMMAND_TOP_TB)
	$(call top_run,reduced,withdraw,epidote,321)

test-top-move: $(COMMAND_TOP_TB)
	$(call top_run,reduced,move,feldspar,331)

test-top-move-back: $(COMMAND_TOP_TB)
	$(call top_run,reduced,move_back,lazurite,332)

test-top-flush: $(COMMAND_TOP_TB)
	$(call top_run,reduced,flush,gypsum,341)

# ----------------------------------------------------------------------------
# Registers, errors and the starvation alarm
# ----------------------------------------------------------------------------
test-top-axil: $(COMMAND_TOP_TB)
	$(call top_run,reduced,axil,halite,351)
	$(call top_run,reduced,axil,ilmenite,352)

test-top-errors: $(COMMAND_TOP_TB)
	$(call top_run,reduced,errors,jadeite,361)

test-top-starvation: $(COMMAND_TOP_TB)
	$(call top_run,reduced,starvation,kyanite,371)

test-top-alarm-class-change: $(COMMAND_TOP_TB)
	$(call top_run,reduced,alarm_move,labradorite,372)

# ----------------------------------------------------------------------------
# Commands against a burst of paced backlogs, and around a post-grant event
# ----------------------------------------------------------------------------
COMMAND_TIMING_TESTS := test-top-lag-remove test-top-lag-effect test-top-pending-end \
                        test-top-rate-in-service test-top-rate-in-service-slow
COMMAND_TIMING_TESTS += test-top-rate-paced-in-service test-top-rate-paced-release
.PHONY: $(COMMAND_TIMING_TESTS)
TESTS += $(COMMAND_TIMING_TESTS)

test-top-lag-remove: $(COMMAND_TOP_TB)
	$(call top_run,reduced,lag_remove,malachite,391)

test-top-lag-effect: $(COMMAND_TOP_TB)
	$(call top_run,reduced,lag_effect,nephrite,392)

test-top-pending-end: $(COMMAND_TOP_TB)
	$(call top_run,reduced,pending_end,orpiment,393)

test-top-rate-in-service: $(COMMAND_TOP_TB)
	$(call top_run,reduced,rate_in_service,prehnite,394)

test-top-rate-in-service-slow: $(COMMAND_TOP_TB)
	$(call top_run,reduced,rate_in_service_slow,rhyolite,395)

test-top-rate-paced-in-service: $(COMMAND_TOP_TB)
	$(call top_run,reduced,rate_paced_due,sardonyx,396)

test-top-rate-paced-release: $(COMMAND_TOP_TB)
	$(call top_run,reduced,rate_paced_release,scapolite,397)
