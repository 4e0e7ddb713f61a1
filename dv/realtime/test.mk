# ============================================================================
# test.mk : real-time decision tests and the engine-model top build
# ============================================================================
REALTIME_TB       := $(BUILD)/top/reduced/Vnmt_top_tb
REALTIME_MODEL_TB := $(BUILD)/top/model/Vnmt_top_tb

# The engine model answers 16 cycles after each request. The root takes a
# decision's length N_VIS - 2 cycles after the decision, so the model's
# default of 24 cycles, which the engine specification allows, trips the
# root checker.
REALTIME_MODEL_ARGS := +engine_latency=16

# ----------------------------------------------------------------------------
# Reduced top with the behavioural list engine
# ----------------------------------------------------------------------------
# The reduced file list, flattened, without the engine's own files and their
# bound checkers, and with the engine model of the engine specification in
# their place. The model is a testbench part, so this build lives here and
# never in an RTL file list.
REALTIME_ENGINE_FILES := $(filter rtl/olist/%,$(shell grep -v '^[+-]' rtl/olist/olist.f)) \
                         rtl/chk/nmt_olist_chk.sv rtl/chk/nmt_pool_chk.sv
REALTIME_ENGINE_MODEL := dv/release/nmt_olist_model.sv
REALTIME_MODEL_FLIST  := $(BUILD)/top/model/nmt_model.f
REALTIME_MODEL_DEPS   := $(wildcard dv/top/*.sv dv/top/*.svh) $(REALTIME_ENGINE_MODEL) \
                         $(shell find rtl -name '*.sv' -o -name '*.f')

.PHONY: tb-top-model
tb-top-model: $(REALTIME_MODEL_TB)

$(REALTIME_MODEL_FLIST): rtl/nmt_reduced.f rtl/nmt_units.f rtl/olist/olist.f $(wildcard rtl/*/*.f)
	@mkdir -p $(@D)
	@flatten() { while read -r line; do \
	    case "$$line" in "-f "*) flatten < "$${line#-f }" ;; *) echo "$$line" ;; esac; \
	  done; }; \
	  flatten < rtl/nmt_reduced.f | grep -vxF $(foreach f,$(REALTIME_ENGINE_FILES),-e $(f)) > $@.tmp
	@echo $(REALTIME_ENGINE_MODEL) >> $@.tmp
	@if grep -q '^rtl/olist/nmt_olist.sv$$' $@.tmp || ! grep -q '^rtl/nmt_top.sv$$' $@.tmp; then \
	  echo "FAIL: engine-model file list ($@.tmp)"; exit 1; fi
	@mv $@.tmp $@

# Same flags and stamps as the reduced and full builds of the top testbench
$(BUILD)/top/model/verilated.ok: $(REALTIME_MODEL_FLIST) $(REALTIME_MODEL_DEPS)
	@mkdir -p $(@D)
	@echo "building top testbench (model)"
	@rm -f $@
	@$(VERILATOR) $(TOP_VFLAGS) --Mdir $(@D) -f $(REALTIME_MODEL_FLIST) +incdir+$(TOP_TB_DIR) \
	  $(TOP_TB_SOURCES) $(TOP_MODEL_C) > $(@D)/build.log 2>&1 || \
	  { tail -40 $(@D)/build.log; echo "FAIL: top testbench build (model)"; exit 1; }
	@touch $@

.SECONDARY: $(BUILD)/top/model/verilated.ok

# ----------------------------------------------------------------------------
# Decision rate
# ----------------------------------------------------------------------------
# One decision per slot with the engine model. Slots without a decision fail
# unless CNT_DECISION_WAITS, CNT_PENDING_FULL and CNT_COMMAND_SLOTS explain
# them.
REALTIME_TESTS := test-top-one-per-slot rate-top-model test-top-pending-twice \
                  test-top-read-before-charge test-top-defer-bound test-top-model-slow-engine
.PHONY: $(REALTIME_TESTS) test-top-one-per-slot-class test-top-one-per-slot-spread \
        test-top-one-per-slot-reduced test-top-pending-twice-model \
        test-top-read-before-charge-model test-top-defer-bound-model \
        rate-top-model-command rate-top-model-nop
TESTS += $(REALTIME_TESTS)

# Both variants run under make -k, so that each gives its figure
test-top-one-per-slot: test-top-one-per-slot-class test-top-one-per-slot-spread

test-top-one-per-slot-class: $(REALTIME_MODEL_TB)
	$(call rate_run,model,one-slot-class,hornbeam,501,20000,+rate_flows=1024 +engine_stall=0 $(REALTIME_MODEL_ARGS))

test-top-one-per-slot-spread: $(REALTIME_MODEL_TB)
	$(call rate_run,model,one-slot-spread,holly,502,20000,+rate_flows=1024 +engine_stall=0 $(REALTIME_MODEL_ARGS))

# The same on the engine RTL, outside make test
test-top-one-per-slot-reduced: $(REALTIME_TB)
	$(call rate_run,reduced,one-slot-class,hornbeam,501,20000,+rate_flows=1024)
	$(call rate_run,reduced,one-slot-spread,holly,502,20000,+rate_flows=1024)

# The engine model at the longest answer of the engine specification (256
# cycles) and with its ready low in 5% of cycles. Every grant must still
# match the reference model, and the slots lost to late answers and refused
# requests must show in CNT_DECISION_WAITS or CNT_HAZARD_STALLS.
test-top-model-slow-engine: $(REALTIME_MODEL_TB)
	$(call rate_run,model,slow-engine,juniper,503,10000,+rate_flows=1024 +engine_latency=256 +engine_stall=5)

# The scenario of rate-top-uniform on the engine model, with a tenant re-key
# every 1,000 cycles and with a NOP in its place, same seed. The model never
# holds its ready low here, because the scheduler needs the tenant list to
# take a class request in its decision cycle (a checker assertion).
rate-top-model: rate-top-model-command rate-top-model-nop

rate-top-model-command: $(REALTIME_MODEL_TB)
	$(call rate_run,model,uniform,umber,251,20000,+rate_rekey +engine_stall=0 $(REALTIME_MODEL_ARGS))

rate-top-model-nop: $(REALTIME_MODEL_TB)
	$(call rate_run,model,uniform-nop,umber,251,20000,+engine_stall=0 $(REALTIME_MODEL_ARGS))

# ----------------------------------------------------------------------------
# Review cases of the real-time decision path
# ----------------------------------------------------------------------------
test-top-pending-twice: $(REALTIME_TB)
	$(call top_run,reduced,pending_twice,ironwood,511)

test-top-read-before-charge: $(REALTIME_TB)
	$(call top_run,reduced,read_before_charge,jacaranda,521)

test-top-defer-bound: $(REALTIME_TB)
	$(call top_run,reduced,defer_bound,kapok,531)

# The same cases on the engine model, outside make test
test-top-pending-twice-model test-top-read-before-charge-model test-top-defer-bound-model: \
  TOP_PLUSARGS += +engine_stall=0 $(REALTIME_MODEL_ARGS)

test-top-pending-twice-model: $(REALTIME_MODEL_TB)
	$(call top_run,model,pending_twice,ironwood,511)

test-top-read-before-charge-model: $(REALTIME_MODEL_TB)
	$(call top_run,model,read_before_charge,jacaranda,521)

test-top-defer-bound-model: $(REALTIME_MODEL_TB)
	$(call top_run,model,defer_bound,kapok,531)

# ----------------------------------------------------------------------------
# Grant timing, early post-grant events and tenant commands
# ----------------------------------------------------------------------------
REALTIME_GRANT_TESTS := test-top-grant-time test-top-early-event test-top-tenant-cmd \
                        test-top-tenant-cmd-slots
REALTIME_GRANT_MODEL := $(addsuffix -model,$(REALTIME_GRANT_TESTS))
.PHONY: $(REALTIME_GRANT_TESTS) $(REALTIME_GRANT_MODEL)
TESTS += $(REALTIME_GRANT_TESTS)

test-top-grant-time: $(REALTIME_TB)
	$(call top_run,reduced,grant_time,cedar,541)

test-top-early-event: $(REALTIME_TB)
	$(call top_run,reduced,early_event,alder,551)

test-top-tenant-cmd: $(REALTIME_TB)
	$(call top_run,reduced,tenant_cmd,sorrel,561)

test-top-tenant-cmd-slots: $(REALTIME_TB)
	$(call top_run,reduced,tenant_cmd_slots,teasel,562)

# The same on the engine model, outside make test
$(REALTIME_GRANT_MODEL): TOP_PLUSARGS += +engine_stall=0 $(REALTIME_MODEL_ARGS)

test-top-grant-time-model: $(REALTIME_MODEL_TB)
	$(call top_run,model,grant_time,cedar,541)

test-top-early-event-model: $(REALTIME_MODEL_TB)
	$(call top_run,model,early_event,alder,551)

test-top-tenant-cmd-model: $(REALTIME_MODEL_TB)
	$(call top_run,model,tenant_cmd,sorrel,561)

test-top-tenant-cmd-slots-model: $(REALTIME_MODEL_TB)
	$(call top_run,model,tenant_cmd_slots,teasel,562)

# ----------------------------------------------------------------------------
# Events in every cycle on small traffic, and moves rebased late
# ----------------------------------------------------------------------------
# test-top-busy-events is the smallest stimulus found that stops the block
# with a tenant still listed: BUSY_ARGS gives its size.
REALTIME_CHECK_TESTS := test-top-busy-events test-top-move-rebase
REALTIME_CHECK_MODEL := $(addsuffix -model,$(REALTIME_CHECK_TESTS))
.PHONY: $(REALTIME_CHECK_TESTS) $(REALTIME_CHECK_MODEL)
TESTS += $(REALTIME_CHECK_TESTS)

BUSY_ARGS := +busy_classes=1 +busy_tenants=1 +busy_flows=1 +busy_frames=1

test-top-busy-events: TOP_PLUSARGS += $(BUSY_ARGS)
test-top-busy-events: $(REALTIME_TB)
	$(call top_run,reduced,busy_events,mica,571)

test-top-move-rebase: $(REALTIME_TB)
	$(call top_run,reduced,move_rebase,nutmeg,581)

# The same on the engine model, outside make test
$(REALTIME_CHECK_MODEL): TOP_PLUSARGS += +engine_stall=0 $(REALTIME_MODEL_ARGS)
test-top-busy-events-model: TOP_PLUSARGS += $(BUSY_ARGS)

test-top-busy-events-model: $(REALTIME_MODEL_TB)
	$(call top_run,model,busy_events,mica,571)

test-top-move-rebase-model: $(REALTIME_MODEL_TB)
	$(call top_run,model,move_rebase,nutmeg,581)
