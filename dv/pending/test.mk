# ============================================================================
# test.mk : class pending set unit tests
# ============================================================================
PENDING_DV    := dv/pending
PENDING_BUILD := $(BUILD)/pending
PENDING_SRC   := $(wildcard rtl/nmt_pkg.sv rtl/sched/nmt_sched_pending.sv \
                   rtl/chk/nmt_sched_pending_chk.sv $(PENDING_DV)/*.sv $(PENDING_DV)/*.f)

# The testbench's initial block becomes one coroutine of about 650,000 lines
# of C++, which takes over 20 minutes to compile at -O2 and about 4 at -O0,
# so the unit is compiled at -O0.
PENDING_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                  --x-assign unique --x-initial unique --top-module nmt_sched_pending_tb \
                  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -CFLAGS -O0 --build-jobs 2

# Runs of each target, as scenario:seed:plusargs
PENDING_RUNS_random   := random:101:+cycles=40000 random:202:+cycles=40000
PENDING_RUNS_directed := directed:303:

PENDING_TARGETS := test-pending-random test-pending-directed
TESTS += $(PENDING_TARGETS)
.PHONY: $(PENDING_TARGETS)

$(PENDING_BUILD)/tb/Vnmt_sched_pending_tb: $(PENDING_SRC)
	@for f in $(PENDING_DV)/lint.f $(PENDING_DV)/tb.f; do \
	  test -f $$f || { echo "missing $$f"; exit 1; }; done
	@mkdir -p $(@D)
	$(VERILATOR) $(PENDING_VFLAGS) --Mdir $(@D) -f $(PENDING_DV)/tb.f \
	  >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

$(PENDING_TARGETS): test-pending-%: $(PENDING_BUILD)/tb/Vnmt_sched_pending_tb
	@mkdir -p $(PENDING_BUILD)/run
	@test -n "$(PENDING_RUNS_$*)" || { echo "no runs for $@"; exit 1; }
	@for run in $(PENDING_RUNS_$*); do \
	  set -- $${run//:/ }; log=$(PENDING_BUILD)/run/$$1-$$2.log; \
	  $< +verilator+rand+reset+2 +verilator+seed+$$2 +scenario=$$1 +seed=$$2 $${3:-} \
	    >$$log 2>&1 || { tail -n 30 $$log; exit 1; }; \
	  ! grep -q '%Error\|%Warning\|^ERROR' $$log || { grep -m 20 '%Error\|%Warning\|^ERROR' $$log; exit 1; }; \
	  grep -h "^seed \|^  \|^TEST PASSED" $$log; \
	  grep -q "^TEST PASSED" $$log || exit 1; \
	done
