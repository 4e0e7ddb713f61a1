# ============================================================================
# test.mk : line, branch and cover-point coverage of make test
# ============================================================================
COVERAGE_DIR   := $(BUILD)/coverage
COVERAGE_DATA  := $(COVERAGE_DIR)/data
COVERAGE_FLAGS := --coverage-line --coverage-user

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# The passing tests of make test at the reduced build. Runs at the full size
# are left out, because a coverage build of the full top testbench would
# double the build time.
COVERAGE_FULL  := %-full test-top-full-% test-release-full-%
COVERAGE_TESTS  = $(filter-out $(COVERAGE_FULL),$(filter test-top-% rate-top rate-evt-% \
                    test-olist-% test-release-% test-flowtab-% test-vtime-% test-shaper-% \
                    test-root-% test-csr-%,$(PASSING_TESTS)))

# Testbench builds of those tests, under the coverage build folder
COVERAGE_BINS := top/reduced/Vnmt_top_tb \
                 $(foreach b,reduced release small narrow,olist/$(b)/Vnmt_olist_tb) \
                 $(foreach b,model engine,release/$(b)/Vnmt_release_tb) \
                 flowtab/reduced/Vnmt_flowtab_tb vtime/reduced/Vnmt_vtime_tb \
                 shaper/reduced/Vnmt_shaper_tb root/tb/Vnmt_root_tb csr/tb/Vnmt_csr_tb

# The test rules are reused unchanged, with the build folder moved and the
# coverage options added to every Verilator build.
COVERAGE_MAKE = $(MAKE) --no-print-directory BUILD=$(COVERAGE_DIR) TOP_JOBS=$(TOP_JOBS) \
  'TOP_VFLAGS=$(TOP_VFLAGS) $(COVERAGE_FLAGS)' \
  'OLIST_VFLAGS=$(OLIST_VFLAGS) $(COVERAGE_FLAGS)' \
  'RELEASE_VFLAGS=$(RELEASE_VFLAGS) $(COVERAGE_FLAGS)' \
  'FLOWTAB_VFLAGS=$(FLOWTAB_VFLAGS) $(COVERAGE_FLAGS)' \
  'VTIME_VFLAGS=$(VTIME_VFLAGS) $(COVERAGE_FLAGS)' \
  'SHAPER_VFLAGS=$(SHAPER_VFLAGS) $(COVERAGE_FLAGS)' \
  'ROOT_VFLAGS=$(ROOT_VFLAGS) $(COVERAGE_FLAGS)' \
  'CSR_VFLAGS=$(CSR_VFLAGS) $(COVERAGE_FLAGS)'

COVERAGE_TOP_BIN   := $(COVERAGE_DIR)/top/reduced/Vnmt_top_tb
COVERAGE_UNIT_BINS := $(addprefix $(COVERAGE_DIR)/,$(filter-out top/%,$(COVERAGE_BINS)))

# Cover points of the test plan, section 9, as cover property labels or
# covergroup names. Every bin of each one must be hit.
COVERAGE_POINTS := c_evt_ready_low c_gnt_held c_b_held c_r_held \
                   c_slverr_write_unmapped c_slverr_write_sigma c_slverr_read_unmapped \
                   cg_axil_strobe cg_event_flags c_reset_grant_waiting c_paused c_shaped_negative \
                   c_replay_counted c_bank_stall_counted

.PHONY: coverage coverage-build coverage-build-top coverage-build-units

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
coverage-build-top:
	@$(COVERAGE_MAKE) $(COVERAGE_TOP_BIN)

coverage-build-units:
	@$(COVERAGE_MAKE) $(COVERAGE_UNIT_BINS)

# Every simulator writes its data to one fixed file name. Each built binary
# is therefore moved aside and replaced by a launcher that gives every run a
# file of its own in the data folder.
coverage-build: coverage-build-top coverage-build-units
	@for bin in $(addprefix $(COVERAGE_DIR)/,$(COVERAGE_BINS)); do \
	  if [ "$$(head -c 2 $$bin)" != '#!' ]; then \
	    mv -f $$bin $$bin.bin; \
	    printf '#!/bin/sh\nexec "$$0.bin" "+verilator+coverage+file+$$(mktemp %s/%s.XXXXXX)" "$$@"\n' \
	      '$(abspath $(COVERAGE_DATA))' "$$(basename $$(dirname $$bin))" > $$bin; \
	    chmod +x $$bin; \
	  fi; \
	done

# ----------------------------------------------------------------------------
# Runs, merge and table
# ----------------------------------------------------------------------------
# A coverage.dat left in the working folder comes from a run that bypassed
# the launcher, whose data would otherwise be lost.
coverage: coverage-build
	@rm -rf $(COVERAGE_DATA) coverage.dat
	@mkdir -p $(COVERAGE_DATA)
	@$(COVERAGE_MAKE) $(COVERAGE_TESTS)
	@if [ -e coverage.dat ]; then echo "FAIL: coverage: a run wrote coverage.dat outside the data folder"; exit 1; fi
	@ls $(COVERAGE_DATA)/* > /dev/null
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DATA)/*
	@rm -rf $(COVERAGE_DIR)/annotated
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 $(COVERAGE_DIR)/merged.dat \
	  > $(COVERAGE_DIR)/annotate.log
	python3 dv/coverage/coverage_table.py --data $(COVERAGE_DATA) --merged $(COVERAGE_DIR)/merged.dat \
	  --exclude dv/coverage/exclusions.txt --points '$(COVERAGE_POINTS)' --limit 90 \
	  --list $(COVERAGE_DIR)/missed.txt
