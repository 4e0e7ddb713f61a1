# ============================================================================
# test.mk : flow table unit tests
# ============================================================================
FLOWTAB_DV    := dv/flowtab
FLOWTAB_BUILD := $(BUILD)/flowtab
FLOWTAB_LISTS := rtl/flowtab/flowtab.f $(FLOWTAB_DV)/lint.f $(FLOWTAB_DV)/tb.f
FLOWTAB_SRC   := $(wildcard rtl/nmt_pkg.sv rtl/common/*.sv rtl/common/common.f rtl/flowtab/*.sv \
                   rtl/if/nmt_flowtab_*_if.sv rtl/chk/nmt_flowtab_chk.sv rtl/chk/nmt_ram_chk.sv \
                   rtl/chk/nmt_fifo_chk.sv $(FLOWTAB_DV)/*.sv $(FLOWTAB_DV)/*.f)

FLOWTAB_VFLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
                  --top-module nmt_flowtab_tb -CFLAGS -O2 --build-jobs 2 \
                  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2"

# Build sizes
FLOWTAB_PARAMS_reduced := -GNUM_FLOWS=4096 -GNUM_TENANTS=64
FLOWTAB_PARAMS_full    := -GNUM_FLOWS=65536 -GNUM_TENANTS=1024

# name : build : seed : cycles : resets : plusarg
FLOWTAB_TESTS := \
  random-1:reduced:1:200000:4: \
  random-2:reduced:2:200000:4: \
  resets:reduced:3:100000:16: \
  limit:reduced:5:60000:1:+fill \
  full:full:4:150000:1:+fill \
  paths-1:reduced:6:200000:4:+paths \
  paths-resets:reduced:7:100000:16:+paths \
  paths-full:full:8:150000:1:+paths

FLOWTAB_TARGETS := $(foreach t,$(FLOWTAB_TESTS),test-flowtab-$(word 1,$(subst :, ,$(t))))
TESTS += $(FLOWTAB_TARGETS)
.PHONY: $(FLOWTAB_TARGETS)

$(FLOWTAB_BUILD)/%/Vnmt_flowtab_tb: $(FLOWTAB_SRC)
	@for f in $(FLOWTAB_LISTS); do test -f $$f || { echo "missing $$f"; exit 1; }; done
	@mkdir -p $(@D)
	$(VERILATOR) $(FLOWTAB_VFLAGS) $(FLOWTAB_PARAMS_$*) --Mdir $(@D) -f $(FLOWTAB_DV)/tb.f \
	  >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

define FLOWTAB_TEST_RULE
test-flowtab-$(word 1,$(subst :, ,$(1))): $(FLOWTAB_BUILD)/$(word 2,$(subst :, ,$(1)))/Vnmt_flowtab_tb
	@mkdir -p $(FLOWTAB_BUILD)/run
	$$< +seed=$(word 3,$(subst :, ,$(1))) +cycles=$(word 4,$(subst :, ,$(1))) \
	  +resets=$(word 5,$(subst :, ,$(1))) +verilator+seed+$(word 3,$(subst :, ,$(1))) \
	  $(word 6,$(subst :, ,$(1))) \
	  >$(FLOWTAB_BUILD)/run/$(word 1,$(subst :, ,$(1))).log 2>&1 \
	  || { tail -n 30 $(FLOWTAB_BUILD)/run/$(word 1,$(subst :, ,$(1))).log; exit 1; }
	@grep -q "^TEST PASSED" $(FLOWTAB_BUILD)/run/$(word 1,$(subst :, ,$(1))).log
	@grep -h -A4 "reads checked" $(FLOWTAB_BUILD)/run/$(word 1,$(subst :, ,$(1))).log
endef

$(foreach t,$(FLOWTAB_TESTS),$(eval $(call FLOWTAB_TEST_RULE,$(t))))
