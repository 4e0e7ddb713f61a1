# ============================================================================
# test.mk : shaper unit tests
# ============================================================================
SHAPER_DV    := dv/shaper
SHAPER_BUILD := $(BUILD)/shaper
SHAPER_SRC   := $(wildcard rtl/nmt_pkg.sv rtl/if/nmt_shaper_if.sv rtl/shaper/*.sv rtl/shaper/*.f rtl/vtime/nmt_vtime_mul.sv rtl/vtime/nmt_ram_lvt.sv \
                 rtl/common/*.sv rtl/chk/nmt_shaper_chk.sv rtl/chk/nmt_fixed_latency_chk.sv rtl/chk/nmt_ram_chk.sv \
                 $(SHAPER_DV)/*.sv $(SHAPER_DV)/*.c $(SHAPER_DV)/*.f)

SHAPER_VFLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
                --top-module nmt_shaper_tb \
                -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2" -CFLAGS -O2

# Builds: reduced and full tenant count with two ports, and one port
SHAPER_PARAMS_reduced := -GNUM_TENANTS=64 -GPORTS=2
SHAPER_PARAMS_full    := -GNUM_TENANTS=1024 -GPORTS=2
SHAPER_PARAMS_single  := -GNUM_TENANTS=64 -GPORTS=1

# name : build : scenario : seed : operations
SHAPER_TESTS := random-1:reduced:random:1:20000 \
               random-2:reduced:random:2:20000 \
               hazard:reduced:hazard:3:40000 \
               reset:reduced:reset:4:20000 \
               full:full:random:5:10000 \
               ports:reduced:ports:6:40000 \
               paths:reduced:paths:9:40000 \
               paths-full:full:paths:10:10000 \
               single:single:random:7:20000 \
               single-hazard:single:hazard:8:40000

SHAPER_TARGETS := $(foreach t,$(SHAPER_TESTS),test-shaper-$(word 1,$(subst :, ,$(t))))
TESTS += $(SHAPER_TARGETS)
.PHONY: $(SHAPER_TARGETS)

$(SHAPER_BUILD)/%/Vnmt_shaper_tb: $(SHAPER_SRC)
	@for f in rtl/shaper/shaper.f $(SHAPER_DV)/lint.f $(SHAPER_DV)/tb.f $(SHAPER_DV)/shaper_ref.c; do \
	  test -f $$f || { echo "missing $$f"; exit 1; }; done
	@mkdir -p $(@D)
	$(VERILATOR) $(SHAPER_VFLAGS) $(SHAPER_PARAMS_$*) --Mdir $(@D) -f $(SHAPER_DV)/tb.f \
	  $(CURDIR)/$(SHAPER_DV)/shaper_ref.c \
	  >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

define SHAPER_TEST_RULE
test-shaper-$(word 1,$(subst :, ,$(1))): $(SHAPER_BUILD)/$(word 2,$(subst :, ,$(1)))/Vnmt_shaper_tb
	@mkdir -p $(SHAPER_BUILD)/run
	$$< +scenario=$(word 3,$(subst :, ,$(1))) +seed=$(word 4,$(subst :, ,$(1))) \
	  +ops=$(word 5,$(subst :, ,$(1))) >$(SHAPER_BUILD)/run/$(word 1,$(subst :, ,$(1))).log 2>&1 \
	  || { tail -n 30 $(SHAPER_BUILD)/run/$(word 1,$(subst :, ,$(1))).log; exit 1; }
	@grep -q ": PASS" $(SHAPER_BUILD)/run/$(word 1,$(subst :, ,$(1))).log
	@grep -h ": PASS" $(SHAPER_BUILD)/run/$(word 1,$(subst :, ,$(1))).log
endef

$(foreach t,$(SHAPER_TESTS),$(eval $(call SHAPER_TEST_RULE,$(t))))
