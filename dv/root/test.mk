# ============================================================================
# test.mk : class root unit tests
# ============================================================================
ROOT_DV    := dv/root
ROOT_BUILD := $(BUILD)/root
ROOT_SRC   := $(wildcard rtl/nmt_pkg.sv rtl/common/*.sv rtl/if/nmt_root_if.sv rtl/root/*.sv \
                rtl/root/root.f rtl/chk/nmt_root_chk.sv rtl/chk/nmt_fifo_chk.sv \
                $(ROOT_DV)/*.sv $(ROOT_DV)/*.c $(ROOT_DV)/*.h $(ROOT_DV)/*.f)

ROOT_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
               --x-assign unique --x-initial unique --top-module nmt_root_tb \
               -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2" -CFLAGS -O2 --build-jobs 1

# name : mode : seed
ROOT_TESTS := mixed:mixed:1 shaping:shaping:2 inflight:inflight:3 mixed-2:mixed:4 wrap:wrap:5

ROOT_TARGETS := $(foreach t,$(ROOT_TESTS),test-root-$(word 1,$(subst :, ,$(t))))
TESTS += $(ROOT_TARGETS)
.PHONY: $(ROOT_TARGETS)

$(ROOT_BUILD)/tb/Vnmt_root_tb: $(ROOT_SRC)
	@for f in rtl/root/root.f $(ROOT_DV)/tb.f $(ROOT_DV)/root_ref.c; do \
	  test -f $$f || { echo "missing $$f"; exit 1; }; done
	@mkdir -p $(@D)
	$(VERILATOR) $(ROOT_VFLAGS) --Mdir $(@D) -f $(ROOT_DV)/tb.f $(CURDIR)/$(ROOT_DV)/root_ref.c \
	  >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

define ROOT_TEST_RULE
test-root-$(word 1,$(subst :, ,$(1))): $(ROOT_BUILD)/tb/Vnmt_root_tb
	@mkdir -p $(ROOT_BUILD)/run
	$$< +verilator+rand+reset+2 +verilator+seed+$(word 3,$(subst :, ,$(1))) \
	  +mode=$(word 2,$(subst :, ,$(1))) +seed=$(word 3,$(subst :, ,$(1))) \
	  >$(ROOT_BUILD)/run/$(word 1,$(subst :, ,$(1))).log 2>&1 \
	  || { tail -n 30 $(ROOT_BUILD)/run/$(word 1,$(subst :, ,$(1))).log; exit 1; }
	@! grep -q '%Error\|%Warning\|^ERROR' $(ROOT_BUILD)/run/$(word 1,$(subst :, ,$(1))).log
	@grep -h "^TEST PASSED" $(ROOT_BUILD)/run/$(word 1,$(subst :, ,$(1))).log
endef

$(foreach t,$(ROOT_TESTS),$(eval $(call ROOT_TEST_RULE,$(t))))
