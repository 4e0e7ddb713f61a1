# ============================================================================
# test.mk : ready weight and sigma unit tests
# ============================================================================
WEIGHT_DV    := dv/weight
WEIGHT_BUILD := $(BUILD)/weight
WEIGHT_SRC   := $(wildcard rtl/nmt_pkg.sv rtl/common/nmt_ram_1r1w.sv rtl/chk/nmt_ram_chk.sv \
                  rtl/if/nmt_ready_weight_if.sv rtl/weight/*.sv rtl/weight/*.f \
                  rtl/chk/nmt_ready_weight_chk.sv $(WEIGHT_DV)/*.sv $(WEIGHT_DV)/*.f)

WEIGHT_VFLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
                 --x-assign unique --x-initial unique --top-module nmt_ready_weight_tb \
                 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1" -CFLAGS -O1 --build-jobs 2

# Builds: reduced and full tenant count
WEIGHT_PARAMS_reduced := -GNUM_TENANTS=64
WEIGHT_PARAMS_full    := -GNUM_TENANTS=1024

# name : build : scenario : seed : cycles
WEIGHT_TESTS := random:reduced:random:1:40000 \
                random-full:full:random:2:20000 \
                extremes:reduced:extremes:3:0 \
                ports:reduced:ports:4:20000 \
                long:reduced:long:5:1000000 \
                weights:reduced:weights:6:4000 \
                reset:reduced:reset:7:8000

WEIGHT_TARGETS := $(foreach t,$(WEIGHT_TESTS),test-weight-$(word 1,$(subst :, ,$(t))))
TESTS += $(WEIGHT_TARGETS)
.PHONY: $(WEIGHT_TARGETS)

$(WEIGHT_BUILD)/%/Vnmt_ready_weight_tb: $(WEIGHT_SRC)
	@for f in rtl/weight/weight.f $(WEIGHT_DV)/tb.f; do \
	  test -f $$f || { echo "missing $$f"; exit 1; }; done
	@mkdir -p $(@D)
	$(VERILATOR) $(WEIGHT_VFLAGS) $(WEIGHT_PARAMS_$*) --Mdir $(@D) -f $(WEIGHT_DV)/tb.f \
	  >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

define WEIGHT_TEST_RULE
test-weight-$(word 1,$(subst :, ,$(1))): $(WEIGHT_BUILD)/$(word 2,$(subst :, ,$(1)))/Vnmt_ready_weight_tb
	@mkdir -p $(WEIGHT_BUILD)/run
	$$< +verilator+rand+reset+2 +verilator+seed+$(word 4,$(subst :, ,$(1))) \
	  +scenario=$(word 3,$(subst :, ,$(1))) +seed=$(word 4,$(subst :, ,$(1))) \
	  +cycles=$(word 5,$(subst :, ,$(1))) >$(WEIGHT_BUILD)/run/$(word 1,$(subst :, ,$(1))).log 2>&1 \
	  || { tail -n 30 $(WEIGHT_BUILD)/run/$(word 1,$(subst :, ,$(1))).log; exit 1; }
	@! grep -q '%Error\|%Warning\|^ERROR' $(WEIGHT_BUILD)/run/$(word 1,$(subst :, ,$(1))).log \
	  || { grep -m 20 '%Error\|%Warning\|^ERROR' $(WEIGHT_BUILD)/run/$(word 1,$(subst :, ,$(1))).log; exit 1; }
	@grep -h "^seed \|^  " $(WEIGHT_BUILD)/run/$(word 1,$(subst :, ,$(1))).log
	@grep -q "^TEST PASSED" $(WEIGHT_BUILD)/run/$(word 1,$(subst :, ,$(1))).log
endef

$(foreach t,$(WEIGHT_TESTS),$(eval $(call WEIGHT_TEST_RULE,$(t))))

# Flow weight rounding of the command divider
RECIP_SRC := rtl/nmt_pkg.sv rtl/ctl/nmt_ctl_recip.sv $(WEIGHT_DV)/nmt_ctl_recip_tb.sv

TESTS += test-weight-rounding
.PHONY: test-weight-rounding

$(WEIGHT_BUILD)/rounding/Vnmt_ctl_recip_tb: $(RECIP_SRC)
	@mkdir -p $(@D)
	$(VERILATOR) $(subst nmt_ready_weight_tb,nmt_ctl_recip_tb,$(WEIGHT_VFLAGS)) --Mdir $(@D) \
	  $(RECIP_SRC) >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

test-weight-rounding: $(WEIGHT_BUILD)/rounding/Vnmt_ctl_recip_tb
	@mkdir -p $(WEIGHT_BUILD)/run
	$< +seed=11 >$(WEIGHT_BUILD)/run/rounding.log 2>&1 \
	  || { tail -n 30 $(WEIGHT_BUILD)/run/rounding.log; exit 1; }
	@! grep -q '%Error\|%Warning\|^ERROR' $(WEIGHT_BUILD)/run/rounding.log \
	  || { grep -m 20 '%Error\|%Warning\|^ERROR' $(WEIGHT_BUILD)/run/rounding.log; exit 1; }
	@grep -h "^seed \|^  " $(WEIGHT_BUILD)/run/rounding.log
	@grep -q "^TEST PASSED" $(WEIGHT_BUILD)/run/rounding.log
