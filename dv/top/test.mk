# ============================================================================
# test.mk : top-level testbench builds and tests
# ============================================================================
TOP_TB_DIR     := dv/top
TOP_TB_SOURCES := $(addprefix $(TOP_TB_DIR)/,nmt_tb_sys_if.sv nmt_tb_axil_if.sv \
                  nmt_tb_evt_if.sv nmt_tb_gnt_if.sv nmt_tb_cpl_if.sv nmt_tb_pkg.sv \
                  nmt_top_port_chk.sv nmt_top_tb.sv)
TOP_TB_HEADERS := $(wildcard $(TOP_TB_DIR)/*.svh)
TOP_RTL        := $(shell find rtl -name '*.sv' -o -name '*.f')

# The reference model replaces this placeholder once it exists, with the
# include flags its sources need
TOP_MODEL_C      ?= $(TOP_TB_DIR)/nmt_model_stub.c
TOP_MODEL_CFLAGS ?=

# Undriven and uninitialized state starts random, so that a missing reset
# shows up as a failure rather than as a lucky zero.
TOP_VFLAGS     := --binary --timing --assert --timescale 1ps/1ps \
                  --x-assign unique --x-initial unique -Wno-fatal \
                  -CFLAGS "-O2 $(TOP_MODEL_CFLAGS)" --top-module nmt_top_tb -o Vnmt_top_tb

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
.PHONY: tb-top-reduced tb-top-full
tb-top-reduced: $(BUILD)/top/reduced/Vnmt_top_tb
tb-top-full: $(BUILD)/top/full/Vnmt_top_tb

$(BUILD)/top/%/Vnmt_top_tb: $(TOP_TB_SOURCES) $(TOP_TB_HEADERS) $(TOP_MODEL_C) $(TOP_RTL)
	@mkdir -p $(@D)
	@echo "building top testbench ($*)"
	@$(VERILATOR) $(TOP_VFLAGS) --Mdir $(@D) -f rtl/nmt_$*.f +incdir+$(TOP_TB_DIR) \
	  $(TOP_TB_SOURCES) $(TOP_MODEL_C) > $(@D)/build.log 2>&1 || \
	  { tail -40 $(@D)/build.log; echo "FAIL: top testbench build ($*)"; exit 1; }

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# $(call top_run,build,test,seed name,simulator seed). A run passes only with
# exit code zero, the PASSED line and no error line in its log.
define top_run
	@mkdir -p $(BUILD)/top/logs
	@log=$(BUILD)/top/logs/$(2)-$(1)-$(3).log; rc=0; \
	  $(BUILD)/top/$(1)/Vnmt_top_tb +test=$(2) +seed=$(3) \
	    +verilator+seed+$(4) +verilator+rand+reset+2 > $$log 2>&1 || rc=$$?; \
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
             test-top-cmdq test-top-idle-ports test-top-full-reset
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

test-top-idle-ports: $(BUILD)/top/reduced/Vnmt_top_tb
	$(call top_run,reduced,idle_ports,gneiss,61)

test-top-full-reset: $(BUILD)/top/full/Vnmt_top_tb
	$(call top_run,full,reset,marble,71)
