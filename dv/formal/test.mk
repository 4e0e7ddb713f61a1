# ============================================================================
# test.mk : list engine and pool proofs, and their SVA run
# ============================================================================
SBY             ?= sby
FORMAL_DIR      := dv/formal
FORMAL_BUILD    := $(BUILD)/formal
FORMAL_TIMEOUT  := 1800
FORMAL_RTL      := $(wildcard rtl/olist/*.sv rtl/olist/*.svh rtl/common/*.sv rtl/if/*.sv) \
                   rtl/nmt_pkg.sv
FORMAL_SIM_SEEDS := 1 2 3
FORMAL_SIM_FILES := $(FORMAL_DIR)/nmt_olist_fv_model.sv $(FORMAL_DIR)/nmt_olist_fv_harness.sv \
                    $(FORMAL_DIR)/nmt_olist_fv_sva.sv $(FORMAL_DIR)/nmt_olist_fv_sim_tb.sv

.PHONY: formal formal-pool formal-olist formal-olist-dec formal-sim formal-sim-push-early

# The proofs take about half an hour and run outside make test, while their
# SVA run on a random stream is part of it.
TESTS += formal-sim

formal: formal-pool formal-olist-dec formal-olist

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------
# sby resolves its file list from the folder it runs in. A proof passes only
# when sby reports PASS; a time-out, an error or an unknown result fails.
define formal_run
	@mkdir -p $(FORMAL_BUILD)
	@cd $(FORMAL_DIR) && timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(abspath $(FORMAL_BUILD))/$(1) \
	  $(2) $(3) > $(abspath $(FORMAL_BUILD))/$(1).log 2>&1; \
	  status=$$?; tail -n 4 $(abspath $(FORMAL_BUILD))/$(1).log; \
	  [ $$status -eq 0 ] || { echo "$(1): sby exit status $$status"; exit 1; }
	@grep -q 'DONE (PASS, rc=0)' $(FORMAL_BUILD)/$(1).log || { echo "$(1): no PASS"; exit 1; }
endef

formal-pool: $(FORMAL_RTL) $(FORMAL_DIR)/nmt_pool.sby $(FORMAL_DIR)/nmt_pool_fv_harness.sv
	$(call formal_run,pool_prove,nmt_pool.sby,prove)

formal-olist: $(FORMAL_RTL) $(FORMAL_DIR)/nmt_olist.sby $(FORMAL_SIM_FILES)
	$(call formal_run,olist_both,nmt_olist.sby,both)

formal-olist-dec: $(FORMAL_RTL) $(FORMAL_DIR)/nmt_olist.sby $(FORMAL_SIM_FILES)
	$(call formal_run,olist_dec,nmt_olist.sby,dec)

# ----------------------------------------------------------------------------
# The same properties as concurrent SVA, on a random stream
# ----------------------------------------------------------------------------
# sim        callers push an id again after the response that removed it
# push_early callers push it again once its removal is accepted
FORMAL_SIM_PARAMS_sim        := -GPUSH_EARLY=0
FORMAL_SIM_PARAMS_push_early := -GPUSH_EARLY=1

$(FORMAL_BUILD)/%/Vnmt_olist_fv_sim_tb: $(FORMAL_RTL) $(FORMAL_SIM_FILES)
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert --build-jobs 1 -Wno-fatal -Wno-lint -Wno-style \
	  -CFLAGS -O1 --top-module nmt_olist_fv_sim_tb $(FORMAL_SIM_PARAMS_$*) --Mdir $(@D) \
	  -f rtl/olist/olist.f $(FORMAL_SIM_FILES) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

define formal_sim_run
	@for seed in $(FORMAL_SIM_SEEDS); do \
	  $(FORMAL_BUILD)/$(1)/Vnmt_olist_fv_sim_tb +verilator+seed+$$seed \
	    > $(FORMAL_BUILD)/$(1)/seed_$$seed.log 2>&1 \
	    || { tail -n 20 $(FORMAL_BUILD)/$(1)/seed_$$seed.log; exit 1; }; \
	  grep -q '^PASS' $(FORMAL_BUILD)/$(1)/seed_$$seed.log \
	    || { echo "seed $$seed: no PASS line"; exit 1; }; \
	  echo "$(1) seed $$seed: $$(grep '^PASS' $(FORMAL_BUILD)/$(1)/seed_$$seed.log)"; \
	done
endef

formal-sim: $(FORMAL_BUILD)/sim/Vnmt_olist_fv_sim_tb
	$(call formal_sim_run,sim)

formal-sim-push-early: $(FORMAL_BUILD)/push_early/Vnmt_olist_fv_sim_tb
	$(call formal_sim_run,push_early)
