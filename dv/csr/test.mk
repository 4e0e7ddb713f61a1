# ============================================================================
# test.mk : register file unit test
# ============================================================================
CSR_DV    := dv/csr
CSR_BUILD := $(BUILD)/csr
CSR_FLIST := $(CSR_DV)/tb.f
CSR_SRC   := $(wildcard rtl/nmt_pkg.sv rtl/if/nmt_axil_if.sv rtl/if/nmt_csr_if.sv \
               rtl/csr/*.sv rtl/csr/csr.f rtl/chk/nmt_csr_chk.sv rtl/chk/nmt_axil_chk.sv \
               $(CSR_DV)/*.sv $(CSR_DV)/*.svh $(CSR_DV)/*.f)

CSR_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
              --top-module nmt_csr_tb +incdir+$(CSR_DV) +define+NMT_REDUCED \
              -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2" -CFLAGS -O2

# name : seed
CSR_TESTS := regs-1:1 regs-2:2 regs-3:3

CSR_TARGETS := $(foreach t,$(CSR_TESTS),test-csr-$(word 1,$(subst :, ,$(t))))
TESTS += $(CSR_TARGETS)
.PHONY: $(CSR_TARGETS)

$(CSR_BUILD)/tb/Vnmt_csr_tb: $(CSR_SRC)
	@for f in rtl/csr/csr.f $(CSR_FLIST) $(CSR_DV)/lint.f; do \
	  test -f $$f || { echo "missing $$f"; exit 1; }; done
	@mkdir -p $(@D)
	$(VERILATOR) $(CSR_VFLAGS) --Mdir $(@D) -f $(CSR_FLIST) \
	  >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

define CSR_TEST_RULE
test-csr-$(word 1,$(subst :, ,$(1))): $(CSR_BUILD)/tb/Vnmt_csr_tb
	@mkdir -p $(CSR_BUILD)/run
	$$< +seed=$(word 2,$(subst :, ,$(1))) >$(CSR_BUILD)/run/$(word 1,$(subst :, ,$(1))).log 2>&1 \
	  || { tail -n 30 $(CSR_BUILD)/run/$(word 1,$(subst :, ,$(1))).log; exit 1; }
	@grep -q "seed .*: PASS" $(CSR_BUILD)/run/$(word 1,$(subst :, ,$(1))).log
	@grep -h "tests passed" $(CSR_BUILD)/run/$(word 1,$(subst :, ,$(1))).log
endef

$(foreach t,$(CSR_TESTS),$(eval $(call CSR_TEST_RULE,$(t))))
