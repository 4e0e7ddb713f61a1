# ============================================================================
# test.mk : event classification unit test
# ============================================================================
EVT_BUILD  := $(BUILD)/evt
EVT_VFLAGS := --binary --timing --assert --build-jobs 1 -CFLAGS -O2 \
              --x-assign unique --x-initial unique
EVT_FILES  := rtl/nmt_pkg.sv rtl/vtime/nmt_vtime_pkg.sv rtl/shaper/nmt_shaper_pkg.sv \
              rtl/sched/nmt_sched_pkg.sv -f rtl/common/common.f \
              rtl/sched/nmt_evt_bits.sv rtl/sched/nmt_evt_classify.sv \
              dv/evt/nmt_evt_classify_tb.sv

TESTS += test-evt-classify
.PHONY: test-evt-classify

test-evt-classify:
	@mkdir -p $(EVT_BUILD)
	$(VERILATOR) $(EVT_VFLAGS) -Mdir $(EVT_BUILD) -o sim $(EVT_FILES) \
	  --top-module nmt_evt_classify_tb > $(EVT_BUILD)/build.log 2>&1 || \
	  { tail -40 $(EVT_BUILD)/build.log; exit 1; }
	$(EVT_BUILD)/sim +verilator+rand+reset+2 +verilator+seed+31 2>&1 | tee $(EVT_BUILD)/run.log
	@grep -q '^TEST PASSED' $(EVT_BUILD)/run.log

# ----------------------------------------------------------------------------
# Coalesced events at the top
# ----------------------------------------------------------------------------
# The rate scenario with 64 flows, one per tenant, so that every event after
# a flow's first is coalesced. Before classification moved to the visibility
# cycle these events held every decision, and the window held no grant.
TESTS += rate-evt-coalesced
.PHONY: rate-evt-coalesced

rate-evt-coalesced: $(BUILD)/top/reduced/Vnmt_top_tb
	@mkdir -p $(BUILD)/top/logs
	@log=$(BUILD)/top/logs/rate_coalesced-reduced-umber.log; rc=0; \
	  $(BUILD)/top/reduced/Vnmt_top_tb +test=rate_uniform +seed=umber +rate_window=20000 \
	    +rate_flows=64 +verilator+seed+251 +verilator+rand+reset+2 > $$log 2>&1 || rc=$$?; \
	  grep '^RATE' $$log || true; \
	  if [ $$rc -ne 0 ] || ! grep -q '^TEST PASSED' $$log || grep -q '%Error\|ERROR:' $$log; then \
	    grep -m 20 '%Error\|ERROR:\|TEST' $$log || tail -20 $$log; \
	    echo "FAIL: rate_coalesced reduced seed umber, log in $$log"; exit 1; \
	  fi; \
	  echo "PASS: rate_coalesced reduced seed umber"
