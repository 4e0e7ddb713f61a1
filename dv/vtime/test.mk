# ============================================================================
# test.mk : virtual-time unit tests
# ============================================================================
VTIME_DV    := dv/vtime
VTIME_BUILD := $(BUILD)/vtime
VTIME_SRC   := $(wildcard rtl/nmt_pkg.sv rtl/if/nmt_vtime_if.sv rtl/vtime/*.sv rtl/vtime/*.f \
                 rtl/common/*.sv rtl/chk/nmt_vtime_chk.sv rtl/chk/nmt_fixed_latency_chk.sv rtl/chk/nmt_ram_chk.sv \
                 $(VTIME_DV)/*.sv $(VTIME_DV)/*.c $(VTIME_DV)/*.f)

VTIME_VFLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
                --top-module nmt_vtime_tb \
                -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2" -CFLAGS -O2

# Builds: reduced and full tenant count with three ports, two ports and one
VTIME_PARAMS_reduced := -GNUM_TENANTS=64 -GPORTS=3
VTIME_PARAMS_full    := -GNUM_TENANTS=1024 -GPORTS=3
VTIME_PARAMS_dual    := -GNUM_TENANTS=64 -GPORTS=2
VTIME_PARAMS_single  := -GNUM_TENANTS=64 -GPORTS=1

# name : build : scenario : seed : operations
VTIME_TESTS := random-1:reduced:random:1:20000 \
               random-2:reduced:random:2:20000 \
               hazard:reduced:hazard:3:40000 \
               reset:reduced:reset:4:20000 \
               full:full:random:5:10000 \
               ports:reduced:ports:6:40000 \
               class:reduced:class:9:20000 \
               dual-ports:dual:ports:10:20000 \
               single:single:random:7:20000 \
               single-hazard:single:hazard:8:40000

VTIME_TARGETS := $(foreach t,$(VTIME_TESTS),test-vtime-$(word 1,$(subst :, ,$(t))))
TESTS += $(VTIME_TARGETS)
.PHONY: $(VTIME_TARGETS)

$(VTIME_BUILD)/%/Vnmt_vtime_tb: $(VTIME_SRC)
	@for f in rtl/vtime/vtime.f $(VTIME_DV)/lint.f $(VTIME_DV)/tb.f $(VTIME_DV)/vtime_ref.c; do \
	  test -f $$f || { echo "missing $$f"; exit 1; }; done
	@mkdir -p $(@D)
	$(VERILATOR) $(VTIME_VFLAGS) $(VTIME_PARAMS_$*) --Mdir $(@D) -f $(VTIME_DV)/tb.f \
	  $(CURDIR)/$(VTIME_DV)/vtime_ref.c \
	  >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

define VTIME_TEST_RULE
test-vtime-$(word 1,$(subst :, ,$(1))): $(VTIME_BUILD)/$(word 2,$(subst :, ,$(1)))/Vnmt_vtime_tb
	@mkdir -p $(VTIME_BUILD)/run
	$$< +scenario=$(word 3,$(subst :, ,$(1))) +seed=$(word 4,$(subst :, ,$(1))) \
	  +ops=$(word 5,$(subst :, ,$(1))) >$(VTIME_BUILD)/run/$(word 1,$(subst :, ,$(1))).log 2>&1 \
	  || { tail -n 30 $(VTIME_BUILD)/run/$(word 1,$(subst :, ,$(1))).log; exit 1; }
	@grep -q ": PASS" $(VTIME_BUILD)/run/$(word 1,$(subst :, ,$(1))).log
	@grep -h ": PASS" $(VTIME_BUILD)/run/$(word 1,$(subst :, ,$(1))).log
endef

$(foreach t,$(VTIME_TESTS),$(eval $(call VTIME_TEST_RULE,$(t))))
