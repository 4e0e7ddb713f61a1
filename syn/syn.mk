# ============================================================================
# syn.mk : synthesis, layout and timing targets
# ============================================================================
SYN_BUILD  := $(BUILD)/syn
SYN_CORES  ?= 4
SYN_CONFIG := $(CURDIR)/syn/config.mk

# Unit builds, each as name:top:file-list:parameters
SYN_UNITS := olist:nmt_olist_flat:rtl/olist/olist.f:PARENTS=64:POOL_SIZE=576:LOC_DEPTH=4096:ENTRIES=16
SYN_UNITS += csr:nmt_csr:syn/units.f:NUM_FLOWS=4096:NUM_TENANTS=64
SYN_UNITS += vtime:nmt_vtime:syn/units.f:NUM_TENANTS=16:PORTS=1
SYN_UNITS += shaper:nmt_shaper:syn/units.f:NUM_TENANTS=16:PORTS=1
SYN_UNITS += release:nmt_release_flat:syn/units.f:NUM_FLOWS=4096:NUM_TENANTS=16
SYN_UNITS += weight:nmt_ready_weight_flat:syn/units.f:NUM_FLOWS=1024:NUM_TENANTS=16
SYN_UNITS += root:nmt_root:syn/units.f
SYN_UNITS += ctl:nmt_ctl_flat:syn/units.f:NUM_FLOWS=4096:NUM_TENANTS=64
SYN_UNITS += flowtab:nmt_flowtab:syn/units.f:NUM_FLOWS=1024:NUM_TENANTS=16
SYN_UNITS += evt:nmt_evt:syn/units.f:NUM_FLOWS=1024
SYN_UNITS += sched:nmt_sched:syn/units.f:NUM_FLOWS=4096:NUM_TENANTS=64

.PHONY: synth pnr syn-tools

syn-tools:
	@test -n "$${FLOW_HOME:-}" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -f "$${FLOW_HOME}/Makefile" || { echo "no OpenROAD flow in $${FLOW_HOME}"; exit 1; }

# ----------------------------------------------------------------------------
# Flow call
# ----------------------------------------------------------------------------
# $(call syn_flow,build,top,file-list,parameters,flow targets and variables)
# Parameters are space separated NAME VALUE pairs. Every build has its own
# work folder, so the flow's file dates decide what is rerun.
define syn_flow
	@mkdir -p $(SYN_BUILD)/$(1)
	$(MAKE) --no-print-directory -C $(SYN_BUILD)/$(1) -f $${FLOW_HOME}/Makefile \
	  DESIGN_CONFIG=$(SYN_CONFIG) \
	  WORK_HOME=$(abspath $(SYN_BUILD)/$(1)) \
	  NUM_CORES=$(SYN_CORES) \
	  NMT_ROOT=$(CURDIR) \
	  NMT_TOP=$(2) \
	  NMT_FLIST=$(3) \
	  NMT_PARAMS='$(4)' \
	  $(5)
endef

# $(call syn_report,build,top,file-list,parameters,stage)
syn_report_args = run RUN_SCRIPT=$(CURDIR)/syn/report.tcl RUN_LOG_NAME_STEM=nmt_report_$(2) \
                  NMT_STAGE=$(2) NMT_SUMMARY=$(abspath $(SYN_BUILD)/$(1))/summary_$(2).txt

define syn_report
	$(call syn_flow,$(1),$(2),$(3),$(4),$(call syn_report_args,$(1),$(5))) > /dev/null \
	  || { cat $(SYN_BUILD)/$(1)/summary_$(5).txt 2> /dev/null; exit 1; }
	@cat $(SYN_BUILD)/$(1)/summary_$(5).txt
endef

# ----------------------------------------------------------------------------
# Top level and layouts
# ----------------------------------------------------------------------------
# make synth times the whole block at full size after synthesis. The block is
# far past the size the flow can lay out here, so make pnr lays out every unit
# of SYN_UNITS on its own, PNR_JOBS at a time, and fails if any of them does.
PNR_JOBS ?= 3

synth: syn-tools
	$(call syn_flow,top_full,nmt_top,rtl/nmt_full.f,,synth)
	$(call syn_report,top_full,nmt_top,rtl/nmt_full.f,,synth)

pnr: syn-tools
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-unit-,$(SYN_UNIT_NAMES)); \
	  status=$$?; \
	  for unit in $(SYN_UNIT_NAMES); do \
	    printf '%-10s %s\n' $$unit "$$(grep -h '^Sign-off' $(SYN_BUILD)/layout_$$unit/summary_final.txt 2> /dev/null || echo 'no summary')"; \
	  done; \
	  exit $$status

# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------
syn_unit_field  = $(word $(2),$(subst :, ,$(filter $(1):%,$(SYN_UNITS))))
syn_unit_params = $(subst =, ,$(wordlist 4,99,$(subst :, ,$(filter $(1):%,$(SYN_UNITS)))))

SYN_UNIT_NAMES := $(foreach unit,$(SYN_UNITS),$(word 1,$(subst :, ,$(unit))))

.PHONY: $(addprefix synth-unit-,$(SYN_UNIT_NAMES)) $(addprefix pnr-unit-,$(SYN_UNIT_NAMES))

$(addprefix synth-unit-,$(SYN_UNIT_NAMES)): synth-unit-%: syn-tools
	$(call syn_flow,unit_$*,$(call syn_unit_field,$*,2),$(call syn_unit_field,$*,3),$(call syn_unit_params,$*),synth)
	$(call syn_report,unit_$*,$(call syn_unit_field,$*,2),$(call syn_unit_field,$*,3),$(call syn_unit_params,$*),synth)

# The flow's own output goes to flow.log in the build folder, because several
# layouts run at once under make pnr.
$(addprefix pnr-unit-,$(SYN_UNIT_NAMES)): pnr-unit-%: syn-tools
	@mkdir -p $(SYN_BUILD)/layout_$*
	@rm -f $(SYN_BUILD)/layout_$*/summary_final.txt
	$(call syn_flow,layout_$*,$(call syn_unit_field,$*,2),$(call syn_unit_field,$*,3),$(call syn_unit_params,$*),finish) \
	  > $(SYN_BUILD)/layout_$*/flow.log 2>&1 || { tail -n 20 $(SYN_BUILD)/layout_$*/flow.log; exit 1; }
	$(call syn_report,layout_$*,$(call syn_unit_field,$*,2),$(call syn_unit_field,$*,3),$(call syn_unit_params,$*),final)

# ----------------------------------------------------------------------------
# Cells per module
# ----------------------------------------------------------------------------
# Reads the elaborated design that synth-unit-olist leaves in its build
# folder and synthesizes it again with the hierarchy kept.
SYN_OLIST_BASE := $(SYN_BUILD)/unit_olist/results/asap7/nmt_olist_flat/base

.PHONY: stat-unit-olist

stat-unit-olist: syn-tools
	@test -f $(SYN_OLIST_BASE)/1_1_yosys_canonicalize.rtlil \
	  || { echo "no elaborated design, run make synth-unit-olist first"; exit 1; }
	NMT_RTLIL=$(SYN_OLIST_BASE)/1_1_yosys_canonicalize.rtlil NMT_TOP=nmt_olist_flat \
	  NMT_CONSTR=$(abspath $(SYN_BUILD))/unit_olist/objects/asap7/nmt_olist_flat/base/abc.constr \
	  NMT_PERIOD=$$(cat $(SYN_OLIST_BASE)/clock_period.txt) \
	  NMT_STAT=$(abspath $(SYN_BUILD))/unit_olist/stat_modules.txt \
	  $(YOSYS) -q -l $(SYN_BUILD)/unit_olist/stat_modules.log -c syn/stat.tcl
	@grep -E '^=== |cells$$' $(SYN_BUILD)/unit_olist/stat_modules.txt
