# ============================================================================
# test.mk : common wrapper unit tests
# ============================================================================
COMMON_BUILD  := $(BUILD)/common
COMMON_VFLAGS := --binary --timing --assert --build-jobs 1 -CFLAGS -O2 \
                 --x-assign unique --x-initial unique
COMMON_RUN    := +verilator+rand+reset+2

TESTS += test-common-ram test-common-ram-macro test-common-fifo test-common-sync
.PHONY: test-common-ram test-common-ram-macro test-common-fifo test-common-sync

# Build in $(COMMON_BUILD)/<name>, run on a fixed seed, and require the verdict
# line as well as a clean exit.
define common_test
	@mkdir -p $(COMMON_BUILD)/$(1)
	$(VERILATOR) $(COMMON_VFLAGS) -Mdir $(COMMON_BUILD)/$(1) -o sim $(2) \
	  > $(COMMON_BUILD)/$(1)/build.log 2>&1 || { tail -40 $(COMMON_BUILD)/$(1)/build.log; exit 1; }
	$(COMMON_BUILD)/$(1)/sim $(COMMON_RUN) +verilator+seed+$(3) 2>&1 | tee $(COMMON_BUILD)/$(1)/run.log
	@grep -q '^TEST PASSED' $(COMMON_BUILD)/$(1)/run.log
endef

test-common-ram:
	$(call common_test,ram,-f rtl/common/common.f dv/common/nmt_ram_tb_port.sv \
	  dv/common/nmt_ram_tb.sv --top-module nmt_ram_tb,11)

test-common-ram-macro:
	$(call common_test,ram_macro,-f syn/macros/models.f dv/common/nmt_ram_tb_port.sv \
	  dv/common/nmt_ram_tb.sv --top-module nmt_ram_tb,12)

test-common-fifo:
	$(call common_test,fifo,-f rtl/common/common.f dv/common/nmt_fifo_tb_port.sv \
	  dv/common/nmt_fifo_tb.sv --top-module nmt_fifo_tb,13)

test-common-sync:
	$(call common_test,sync,-f rtl/common/common.f dv/common/nmt_sync_tb.sv \
	  --top-module nmt_sync_tb,14)
