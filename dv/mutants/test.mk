# ============================================================================
# test.mk : mutant runs and the engine tests they need
# ============================================================================
MUTANT_JOBS ?= $(shell nproc)

.PHONY: mutants
mutants:
	python3 dv/mutants/mutants.py run --build $(BUILD)/mutants --jobs $(MUTANT_JOBS)

# ----------------------------------------------------------------------------
# List engine on parents of one sublist
# ----------------------------------------------------------------------------
# Parents that never fill a sublist need one row per operation, so the engine
# must never wait for a bank. The second build keeps the descriptor rows in
# flops, as the tenant list does at the top.
ONE_SUBLIST_BUILD  := $(BUILD)/olist_one_sublist
ONE_SUBLIST_FILES  := rtl/chk/nmt_ram_chk.sv rtl/chk/nmt_fifo_chk.sv rtl/chk/nmt_pool_chk.sv \
                      rtl/chk/nmt_olist_chk.sv dv/mutants/nmt_olist_one_sublist_tb.sv
ONE_SUBLIST_PARAMS_ram   := -GFLOPS=0
ONE_SUBLIST_PARAMS_flops := -GFLOPS=1

TESTS += test-olist-one-sublist test-olist-one-sublist-flops
.PHONY: test-olist-one-sublist test-olist-one-sublist-flops

$(ONE_SUBLIST_BUILD)/%/Vnmt_olist_one_sublist_tb: rtl/olist/olist.f $(ONE_SUBLIST_FILES) \
    $(shell grep -v '^+' rtl/olist/olist.f 2>/dev/null) rtl/olist/nmt_olist_types.svh
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert --build-jobs 2 -Wno-fatal -Wno-lint -Wno-style \
	  -CFLAGS -O1 --top-module nmt_olist_one_sublist_tb $(ONE_SUBLIST_PARAMS_$*) --Mdir $(@D) \
	  -f rtl/olist/olist.f $(ONE_SUBLIST_FILES) >$(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

define one_sublist_run
	@for seed in 1 2; do \
	  $(ONE_SUBLIST_BUILD)/$(1)/Vnmt_olist_one_sublist_tb +verilator+seed+$$seed \
	    >$(ONE_SUBLIST_BUILD)/$(1)/seed_$$seed.log 2>&1 \
	    || { tail -n 20 $(ONE_SUBLIST_BUILD)/$(1)/seed_$$seed.log; exit 1; }; \
	  grep -q '^PASS' $(ONE_SUBLIST_BUILD)/$(1)/seed_$$seed.log \
	    || { echo "seed $$seed: no PASS line"; exit 1; }; \
	  echo "olist one sublist $(1) seed $$seed: $$(grep '^PASS' $(ONE_SUBLIST_BUILD)/$(1)/seed_$$seed.log)"; \
	done
endef

test-olist-one-sublist: $(ONE_SUBLIST_BUILD)/ram/Vnmt_olist_one_sublist_tb
	$(call one_sublist_run,ram)

test-olist-one-sublist-flops: $(ONE_SUBLIST_BUILD)/flops/Vnmt_olist_one_sublist_tb
	$(call one_sublist_run,flops)

# ----------------------------------------------------------------------------
# Release list time over cycle jumps with a slewed increment
# ----------------------------------------------------------------------------
# The client's cycles arrive in jumps and ran at an increment that differs
# from the one in force, as when the client lags a slew. The list must stop
# on a kept cycle only with that cycle's own time.
FRONT_SLEW_BUILD := $(BUILD)/release_front_slew
FRONT_SLEW_FILES := rtl/nmt_pkg.sv rtl/release/nmt_release_pkg.sv rtl/release/nmt_release_front.sv \
                    dv/mutants/nmt_release_front_tb.sv

TESTS += test-release-front-slew
.PHONY: test-release-front-slew

$(FRONT_SLEW_BUILD)/Vnmt_release_front_tb: $(FRONT_SLEW_FILES)
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert --build-jobs 2 -Wno-fatal -Wno-lint -Wno-style \
	  -CFLAGS -O1 --top-module nmt_release_front_tb --Mdir $(@D) \
	  $(FRONT_SLEW_FILES) >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

test-release-front-slew: $(FRONT_SLEW_BUILD)/Vnmt_release_front_tb
	@for seed in 1 2; do \
	  $< +verilator+seed+$$seed >$(FRONT_SLEW_BUILD)/seed_$$seed.log 2>&1 \
	    || { tail -n 20 $(FRONT_SLEW_BUILD)/seed_$$seed.log; exit 1; }; \
	  grep -q '^PASS' $(FRONT_SLEW_BUILD)/seed_$$seed.log \
	    || { echo "seed $$seed: no PASS line"; exit 1; }; \
	  echo "release front slew seed $$seed: $$(grep '^PASS' $(FRONT_SLEW_BUILD)/seed_$$seed.log)"; \
	done

# ----------------------------------------------------------------------------
# Flush walk against flow table and list models
# ----------------------------------------------------------------------------
# Every flow of the flushed tenant is visited once, the listed and parked
# ones are extracted, and the tenant's flow list is left empty.
FLUSH_WALK_BUILD := $(BUILD)/sched_flush_walk
FLUSH_WALK_FILES := rtl/nmt_pkg.sv rtl/flowtab/nmt_flowtab_pkg.sv rtl/sched/nmt_sched_cmd_flush.sv \
                    dv/mutants/nmt_sched_flush_tb.sv

TESTS += test-sched-flush-walk
.PHONY: test-sched-flush-walk

$(FLUSH_WALK_BUILD)/Vnmt_sched_flush_tb: $(FLUSH_WALK_FILES)
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert --build-jobs 2 -Wno-fatal -Wno-lint -Wno-style \
	  -CFLAGS -O1 --top-module nmt_sched_flush_tb --Mdir $(@D) \
	  $(FLUSH_WALK_FILES) >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

test-sched-flush-walk: $(FLUSH_WALK_BUILD)/Vnmt_sched_flush_tb
	@for seed in 1 2; do \
	  $< +verilator+seed+$$seed >$(FLUSH_WALK_BUILD)/seed_$$seed.log 2>&1 \
	    || { tail -n 20 $(FLUSH_WALK_BUILD)/seed_$$seed.log; exit 1; }; \
	  grep -q '^PASS' $(FLUSH_WALK_BUILD)/seed_$$seed.log \
	    || { echo "seed $$seed: no PASS line"; exit 1; }; \
	  echo "flush walk seed $$seed: $$(grep '^PASS' $(FLUSH_WALK_BUILD)/seed_$$seed.log)"; \
	done
