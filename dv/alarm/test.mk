# ============================================================================
# test.mk : starvation alarm unit test
# ============================================================================
ALARM_DV    := dv/alarm
ALARM_BUILD := $(BUILD)/alarm
ALARM_SRC   := rtl/nmt_pkg.sv rtl/ctl/nmt_ctl_alarm.sv $(ALARM_DV)/nmt_ctl_alarm_tb.sv

ALARM_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                --x-assign unique --x-initial unique --top-module nmt_ctl_alarm_tb \
                -CFLAGS -O2 --build-jobs 1

.PHONY: test-ctl-alarm
TESTS += test-ctl-alarm

$(ALARM_BUILD)/Vnmt_ctl_alarm_tb: $(ALARM_SRC)
	@mkdir -p $(@D)
	$(VERILATOR) $(ALARM_VFLAGS) --Mdir $(@D) $(ALARM_SRC) >$(@D)/build.log 2>&1 || \
	  { tail -n 40 $(@D)/build.log; exit 1; }

test-ctl-alarm: $(ALARM_BUILD)/Vnmt_ctl_alarm_tb
	@mkdir -p $(ALARM_BUILD)/run
	$< +verilator+rand+reset+2 +verilator+seed+7 +cycles=200000 \
	  >$(ALARM_BUILD)/run/alarm.log 2>&1 || { tail -n 30 $(ALARM_BUILD)/run/alarm.log; exit 1; }
	@! grep -q '%Error\|%Warning\|^ERROR' $(ALARM_BUILD)/run/alarm.log
	@grep -h "pulses\|listings\|^TEST PASSED" $(ALARM_BUILD)/run/alarm.log
