# ============================================================================
# test.mk : ordered-list engine smoke test with small sublists
# ============================================================================
OLIST_SMOKE_BUILD  := $(BUILD)/olist_smoke
OLIST_SMOKE_SEEDS  := 1 2
OLIST_SMOKE_PARAMS := -GPARENTS=4 -GPOOL_SIZE=24 -GENTRIES=4 -GSLOTS=4 -GHEAD_N=2 -GLOC_DEPTH=64
OLIST_SMOKE_FILES  := rtl/chk/nmt_ram_chk.sv rtl/chk/nmt_fifo_chk.sv \
                      rtl/chk/nmt_pool_chk.sv rtl/chk/nmt_olist_chk.sv \
                      dv/olist_smoke/nmt_olist_smoke_tb.sv

TESTS += test-olist_smoke-small
.PHONY: test-olist_smoke-small

$(OLIST_SMOKE_BUILD)/Vnmt_olist_smoke_tb: rtl/olist/olist.f $(OLIST_SMOKE_FILES) \
    $(shell cat rtl/olist/olist.f 2>/dev/null | grep -v '^+')
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2" -CFLAGS -O2 \
	  --top-module nmt_olist_smoke_tb $(OLIST_SMOKE_PARAMS) --Mdir $(@D) \
	  -f rtl/olist/olist.f $(OLIST_SMOKE_FILES) >$(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

test-olist_smoke-small: $(OLIST_SMOKE_BUILD)/Vnmt_olist_smoke_tb
	@for seed in $(OLIST_SMOKE_SEEDS); do \
	  $< +verilator+seed+$$seed >$(OLIST_SMOKE_BUILD)/seed_$$seed.log 2>&1 \
	    || { tail -n 20 $(OLIST_SMOKE_BUILD)/seed_$$seed.log; exit 1; }; \
	  grep -q '^PASS' $(OLIST_SMOKE_BUILD)/seed_$$seed.log \
	    || { echo "seed $$seed: no PASS line"; exit 1; }; \
	  echo "olist smoke seed $$seed: $$(grep '^PASS' $(OLIST_SMOKE_BUILD)/seed_$$seed.log)"; \
	done
