# ============================================================================
# test.mk : top-level testbench builds and tests
# ============================================================================
TOP_TB_DIR     := dv/top
TOP_TB_SOURCES := $(addprefix $(TOP_TB_DIR)/,nmt_tb_sys_if.sv nmt_tb_axil_if.sv \
                  nmt_tb_evt_if.sv nmt_tb_gnt_if.sv nmt_tb_cpl_if.sv nmt_tb_pkg.sv \
                  nmt_top_port_chk.sv nmt_top_tb.sv)
TOP_TB_HEADERS := $(wildcard $(TOP_TB_DIR)/*.svh)
TOP_RTL        := $(shell find rtl -name '*.sv' -o -name '*.f')

# Reference model and fluid-share checker, compiled into the simulation
TOP_MODEL_C      ?= $(addprefix $(CURDIR)/dv/model/,nmt_model.c fluid_check.c bucket_check.c)
TOP_MODEL_CFLAGS ?= -I$(CURDIR)/dv/model

# Undriven and uninitialized state starts random, so that a missing reset
# shows up as a failure rather than as a lucky zero.
# The wide list rows give very large generated functions, which take several
# times longer to compile at -O2 than at -O1 for little run time.
# Each compile job of the top testbench takes about 2 GB, so two jobs per
# build keep the reduced and full builds of a parallel make within memory.
TOP_JOBS       ?= 2
TOP_VFLAGS     := --main --exe --timing --assert --timescale 1ps/1ps \
                  --x-assign unique --x-initial unique -Wno-fatal \
                  -CFLAGS "-O1 $(TOP_MODEL_CFLAGS)" --top-module nmt_top_tb -o Vnmt_top_tb
TOP_CXX_OPT    := OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
.PHONY: tb-top-reduced tb-top-full
tb-top-reduced: $(BUILD)/top/reduced/Vnmt_top_tb
tb-top-full: $(BUILD)/top/full/Vnmt_top_tb

# Verilating has its own stamp, so a change to the C model alone only
# recompiles its objects and relinks. Verilator exits before the compile
# starts, because it holds over a gigabyte that the compile jobs need.
$(BUILD)/top/%/verilated.ok: $(TOP_TB_SOURCES) $(TOP_TB_HEADERS) $(TOP_RTL)
	@mkdir -p $(@D)
	@echo "building top testbench ($*)"
	@rm -f $@
	@$(VERILATOR) $(TOP_VFLAGS) --Mdir $(@D) -f rtl/nmt_$*.f +incdir+$(TOP_TB_DIR) \
	  $(TOP_TB_SOURCES) $(TOP_MODEL_C) > $(@D)/build.log 2>&1 || \
	  { tail -40 $(@D)/build.log; echo "FAIL: top testbench build ($*)"; exit 1; }
	@touch $@

# The stamps are kept, so that a later make does not verilate again.
.SECONDARY: $(BUILD)/top/reduced/verilated.ok $(BUILD)/top/full/verilated.ok

$(BUILD)/top/%/Vnmt_top_tb: $(BUILD)/top/%/verilated.ok $(TOP_MODEL_C) $(wildcard dv/model/*.h)
	@$(MAKE) --no-print-directory -C $(@D) -f Vnmt_top_tb.mk -j$(TOP_JOBS) $(TOP_CXX_OPT) \
	  Vnmt_top_tb >> $(@D)/build.log 2>&1 || \
	  { tail -40 $(@D)/build.log; echo "FAIL: top testbench link ($*)"; exit 1; }
	@touch $@

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# $(call top_run,build,test,seed name,simulator seed). A run passes only with
# exit code zero, the PASSED line and no error line in its log. TOP_PLUSARGS
# is passed to every run and TOP_LOGS moves the logs, so that runs of one
# test against a shared build can go side by side. The model's BOUND line,
# printed under +bound_measure, is copied to the output with the seed.
TOP_LOGS     ?= $(BUILD)/top/logs
TOP_PLUSARGS ?=

define top_run
	@mkdir -p $(TOP_LOGS)
	@log=$(TOP_LOGS)/$(2)-$(1)-$(3).log; rc=0; \
	  $(BUILD)/top/$(1)/Vnmt_top_tb +test=$(2) +seed=$(3) \
	    +verilator+seed+$(4) +verilator+rand+reset+2 $(TOP_PLUSARGS) > $$log 2>&1 || rc=$$?; \
	  { grep '^BOUND: ' $$log || true; } | tail -1 | sed 's/$$/ ($(2) $(1) seed $(3))/'; \
	  if [ $$rc -ne 0 ] || ! grep -q '^TEST PASSED' $$log || grep -q '%Error\|ERROR:' $$log; then \
	    grep -m 20 '%Error\|ERROR:\|TEST' $$log || tail -20 $$log; \
	    echo "FAIL: $(2) $(1) seed $(3), log in $$log"; exit 1; \
	  fi; \
	  echo "PASS: $(2) $(1) seed $(3)"
endef

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
TOP_TESTS := test-top-regs test-top-timebase test-top-reset test-top-walk-end \
             test-top-cmdq test-top-full-reset \
             test-top-random-mixed test-top-random-mixed-birch test-top-random-bursts \
             test-top-full-random
.PHONY: $(TOP_TESTS)
TESTS += $(TOP_TESTS)

test-top-regs: $(BUILD)/top/reduced/Vnmt_top_tb
	$(call top_run,reduced,regs,basalt,11)
	$(call top_run,reduced,regs,quartz,12)

test-top-timebase: $(BUILD)/top/reduced/Vnmt_top_tb
	$(call top_run,reduced,timebase,cobalt,21)

test-top-reset: $(BUILD)/top/reduced/Vnmt_top_tb
	$(call top_run,reduced,reset,dolomite,31)
	$(call top_run,reduced,reset,garnet,32)

test-top-walk-end: $(BUILD)/top/reduced/Vnmt_top_tb
	$(call top_run,reduced,walk_end,jasper,41)

test-top-cmdq: $(BUILD)/top/reduced/Vnmt_top_tb
	$(call top_run,reduced,cmdq,flint,51)

test-top-full-reset: $(BUILD)/top/full/Vnmt_top_tb
	$(call top_run,full,reset,marble,71)

# Random traffic against the reference model and the fluid-share checker
test-top-random-mixed: $(BUILD)/top/reduced/Vnmt_top_tb
	$(call top_run,reduced,random_mixed,amber,81)

test-top-random-mixed-birch: $(BUILD)/top/reduced/Vnmt_top_tb
	$(call top_run,reduced,random_mixed,birch,82)

test-top-random-bursts: $(BUILD)/top/reduced/Vnmt_top_tb
	$(call top_run,reduced,random_bursts,cedar,83)
	$(call top_run,reduced,random_bursts,dune,84)

test-top-full-random: $(BUILD)/top/full/Vnmt_top_tb
	$(call top_run,full,random_full,ember,85)
