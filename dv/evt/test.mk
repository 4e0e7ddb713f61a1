# ============================================================================
# test.mk : event classification unit test
# ============================================================================
EVT_BUILD  := $(BUILD)/evt
EVT_VFLAGS := --binary --timing --assert --build-jobs 1 -CFLAGS -O2 \
              --x-assign unique --x-initial unique
EVT_FILES  := rtl/nmt_pkg.sv rtl/sched/nmt_sched_pkg.sv -f rtl/common/common.f \
              rtl/sched/nmt_evt_classify.sv dv/evt/nmt_evt_classify_tb.sv

TESTS += test-evt-classify
.PHONY: test-evt-classify

test-evt-classify:
	@mkdir -p $(EVT_BUILD)
	$(VERILATOR) $(EVT_VFLAGS) -Mdir $(EVT_BUILD) -o sim $(EVT_FILES) \
	  --top-module nmt_evt_classify_tb > $(EVT_BUILD)/build.log 2>&1 || \
	  { tail -40 $(EVT_BUILD)/build.log; exit 1; }
	$(EVT_BUILD)/sim +verilator+rand+reset+2 +verilator+seed+31 2>&1 | tee $(EVT_BUILD)/run.log
	@grep -q '^TEST PASSED' $(EVT_BUILD)/run.log
