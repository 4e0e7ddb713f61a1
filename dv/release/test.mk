# ============================================================================
# test.mk : release list unit tests
# ============================================================================
RELEASE_DV    := dv/release
RELEASE_BUILD := $(BUILD)/release
RELEASE_SRC   := $(wildcard rtl/nmt_pkg.sv rtl/if/nmt_release_if.sv rtl/if/nmt_olist_if.sv \
                   rtl/if/nmt_pool_if.sv rtl/release/*.sv rtl/release/*.f rtl/olist/*.sv \
                   rtl/olist/*.svh rtl/olist/*.f rtl/common/*.sv rtl/chk/nmt_release_chk.sv \
                   rtl/chk/nmt_olist_chk.sv rtl/chk/nmt_pool_chk.sv rtl/chk/nmt_ram_chk.sv \
                   rtl/chk/nmt_fifo_chk.sv rtl/chk/nmt_release_front_chk.sv $(RELEASE_DV)/*.sv $(RELEASE_DV)/*.c $(RELEASE_DV)/*.f)

# The engine's wide rows compile slowly at -O2 for little run time.
RELEASE_VFLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
                  --top-module nmt_release_tb \
                  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1" -CFLAGS -O1 --build-jobs 2

# Builds
# model       reduced size, engine model that keeps the engine specification
# model_full  full size, same engine model
# engine      reduced size, the engine RTL
RELEASE_PARAMS_model      := -GNUM_FLOWS=4096 -GNUM_TENANTS=64
RELEASE_PARAMS_model_full := -GNUM_FLOWS=65536 -GNUM_TENANTS=1024
RELEASE_PARAMS_engine     := -GNUM_FLOWS=4096 -GNUM_TENANTS=64
RELEASE_FLIST_model       := $(RELEASE_DV)/model.f
RELEASE_FLIST_model_full  := $(RELEASE_DV)/model.f
RELEASE_FLIST_engine      := $(RELEASE_DV)/tb.f

# name : build : scenario : seed name : plusargs
RELEASE_TESTS := \
  random:model:random:random-alder:+ops=20000 \
  group:model:group:group-birch:+mix+load=20 \
  tenant:model:tenant:tenant-cedar: \
  wrap:model:wrap:wrap-dune:+ops=8000 \
  reset:model:reset:reset-elm:+ops=12000 \
  full-tenant:model_full:tenant:full-tenant-fir: \
  full-group:model_full:group:full-group-hazel: \
  full-random:model_full:random:full-random-gorse:+ops=6000 \
  engine-random:engine:random:engine-random-ivy:+ops=2000+load=4+horizon=60000 \
  engine-wrap:engine:wrap:engine-wrap-lime:+ops=1500+load=4 \
  engine-reset:engine:reset:engine-reset-maple:+ops=1500+load=4 \
  engine-group:engine:group:engine-group-juniper: \
  engine-tenant:engine:tenant:engine-tenant-kale:

release_word = $(word $(2),$(subst :, ,$(1)))

RELEASE_TARGETS := $(foreach t,$(RELEASE_TESTS),test-release-$(call release_word,$(t),1))
TESTS += $(RELEASE_TARGETS)
.PHONY: $(RELEASE_TARGETS)

$(RELEASE_BUILD)/%/Vnmt_release_tb: $(RELEASE_SRC)
	@for f in rtl/release/release.f $(RELEASE_DV)/lint.f $(RELEASE_DV)/tb.f $(RELEASE_DV)/model.f \
	  $(RELEASE_DV)/release_ref.c; do test -f $$f || { echo "missing $$f"; exit 1; }; done
	@mkdir -p $(@D)
	$(VERILATOR) $(RELEASE_VFLAGS) $(RELEASE_PARAMS_$*) --Mdir $(@D) -f $(RELEASE_FLIST_$*) \
	  $(CURDIR)/$(RELEASE_DV)/release_ref.c \
	  >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

define RELEASE_TEST_RULE
test-release-$(call release_word,$(1),1): $(RELEASE_BUILD)/$(call release_word,$(1),2)/Vnmt_release_tb
	@mkdir -p $(RELEASE_BUILD)/run
	$$< +scenario=$(call release_word,$(1),3) +seed=$(call release_word,$(1),4) \
	  $(subst +, +,$(call release_word,$(1),5)) >$(2) 2>&1 || { tail -n 30 $(2); exit 1; }
	@grep -h "releases, \|drops, \|releases of a push\|: PASS\|TEST FAILED" $(2)
	@grep -q "seed .*: PASS" $(2)
endef

release_log = $(RELEASE_BUILD)/run/$(call release_word,$(1),1).log

$(foreach t,$(RELEASE_TESTS),$(eval $(call RELEASE_TEST_RULE,$(t),$(call release_log,$(t)))))
