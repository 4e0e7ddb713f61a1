# ============================================================================
# test.mk : ordered-list engine unit tests
# ============================================================================
OLIST_DV    := dv/olist
OLIST_BUILD := $(BUILD)/olist
OLIST_FLIST := rtl/olist/olist.f
OLIST_RTL   := $(wildcard rtl/olist/*.sv rtl/olist/*.svh rtl/olist/*.f rtl/chk/*.sv \
                 rtl/common/*.sv rtl/if/*.sv)

# Bound checkers of the wrappers and of the list units
OLIST_CHK   := $(filter rtl/chk/%,$(shell cat rtl/common/common.f 2>/dev/null)) \
               $(wildcard rtl/chk/nmt_olist*_chk.sv rtl/chk/nmt_pool*_chk.sv)
OLIST_TB    := $(OLIST_DV)/nmt_olist_tb.sv $(OLIST_DV)/nmt_olist_tb_tests.svh \
               $(OLIST_DV)/olist_model.c $(OLIST_DV)/olist_model.h \
               rtl/nmt_pkg.sv rtl/if/nmt_olist_if.sv

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
# reduced  flow list of the reduced build
# release  release list of the reduced build
# small    four-entry sublists, four slots, where splits and borrows are frequent
# narrow   four-entry sublists with room for the directed layouts
OLIST_PARAMS_reduced := -GPARENTS=64 -GPOOL_SIZE=192 -GLOC_EN=1 -GLOC_DEPTH=4096 -GHEAD_N=1
OLIST_PARAMS_release := -GPARENTS=5 -GPOOL_SIZE=135 -GLOC_EN=0 -GLOC_DEPTH=4096 -GHEAD_N=4
OLIST_PARAMS_small   := -GPARENTS=4 -GPOOL_SIZE=16 -GENTRIES=4 -GSLOTS=4 -GLOC_EN=1 \
                        -GLOC_DEPTH=256 -GHEAD_N=2
OLIST_PARAMS_narrow  := -GPARENTS=4 -GPOOL_SIZE=16 -GENTRIES=4 -GSLOTS=8 -GLOC_EN=1 \
                        -GLOC_DEPTH=256 -GHEAD_N=1

# The engine's wide rows give very large generated functions, which take
# several times longer to compile at -O2 than at -O1 for little run time.
OLIST_VFLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
                --top-module nmt_olist_tb +incdir+$(OLIST_DV) \
                -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1" -CFLAGS -O1 --build-jobs 2

$(OLIST_BUILD)/%/Vnmt_olist_tb: $(OLIST_TB) $(OLIST_RTL)
	@test -f $(OLIST_FLIST) || { echo "missing $(OLIST_FLIST)"; exit 1; }
	@mkdir -p $(@D)
	$(VERILATOR) $(OLIST_VFLAGS) $(OLIST_PARAMS_$*) --Mdir $(@D) \
	  -f $(OLIST_FLIST) $(OLIST_CHK) $(OLIST_DV)/nmt_olist_tb.sv \
	  $(CURDIR)/$(OLIST_DV)/olist_model.c \
	  >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# Testbench mock, used only to check the testbench without the engine
$(OLIST_BUILD)/mock_%/Vnmt_olist_tb: $(OLIST_TB) $(OLIST_DV)/nmt_olist_mock.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(OLIST_VFLAGS) $(OLIST_PARAMS_$*) --Mdir $(@D) +define+NMT_OLIST_MOCK \
	  rtl/nmt_pkg.sv rtl/if/nmt_olist_if.sv $(OLIST_DV)/nmt_olist_mock.sv \
	  $(OLIST_DV)/nmt_olist_tb.sv $(CURDIR)/$(OLIST_DV)/olist_model.c \
	  >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# One request per slot on one parent, with every wait at the ports counted
# by a stall counter and no replay (+waits)
OLIST_WAIT_TESTS := \
  dirty-stream:reduced:dirty-stream:dirty-stream-bryony:+ops=3000+waits \
  narrow-dirty-stream:narrow:dirty-stream:narrow-dirty-stream-vetch:+ops=3000+waits \
  fixup:reduced:fixup:fixup-tansy:+ops=60+waits \
  narrow-fixup:narrow:fixup:narrow-fixup-sorrel:+ops=60+waits \
  moved-extract:reduced:moved-extract:moved-extract-yarrow:+ops=36+waits \
  narrow-moved-extract:narrow:moved-extract:narrow-moved-extract-teasel:+ops=72+waits \
  freed-decision:reduced:freed-decision:freed-decision-burdock:+ops=24+waits \
  narrow-freed-decision:narrow:freed-decision:narrow-freed-decision-mallow:+ops=48+waits \
  freed-waits:reduced:freed:freed-waits-campion:+ops=24+waits \
  two-winners-waits:reduced:two-winners:two-winners-waits-clover:+ops=30+waits \
  narrow-two-winners-waits:narrow:two-winners:narrow-two-winners-waits-daisy:+ops=40+waits \
  pushed-split-waits:reduced:pushed-split:pushed-split-waits-fennel:+ops=24+waits \
  narrow-pushed-split-waits:narrow:pushed-split:narrow-pushed-split-waits-gentian:+ops=24+waits \
  pushed-split-options-waits:reduced:pushed-split-options:pushed-split-options-waits-henbane:+ops=24+waits \
  split-borrow-waits:reduced:split-borrow:split-borrow-waits-iris:+ops=36+waits \
  bound-waits:reduced:bound:bound-waits-knapweed:+ops=2000+waits \
  bound-listed-waits:reduced:bound-listed:bound-listed-waits-lovage:+ops=24+waits \
  narrow-bound-listed-waits:narrow:bound-listed:narrow-bound-listed-waits-madder:+ops=48+waits \
  extract-option-waits:reduced:extract-option:extract-option-waits-nettle:+ops=40+waits \
  narrow-extract-option-waits:narrow:extract-option:narrow-extract-option-waits-orache:+ops=60+waits

# name : build : scenario : seed name : plusargs
OLIST_TESTS := \
  mixed-few:reduced:mixed:mixed-few-amber:+ops=20000+parents=2 \
  mixed-many:reduced:mixed:mixed-many-birch:+ops=30000+parents=64 \
  split:reduced:split:split-cedar: \
  wrap:reduced:wrap:wrap-dune:+ops=20000+parents=8 \
  equal:reduced:equal:equal-elm: \
  full:reduced:full:full-fir: \
  clamp:reduced:clamp:clamp-gorse: \
  race:reduced:race:race-heath: \
  reset:reduced:reset:reset-iris:+ops=20000 \
  release:release:release:release-juniper:+ops=20000 \
  alternate:reduced:alternate:alternate-larch:+ops=3000 \
  split-borrow:reduced:split-borrow:split-borrow-maple:+ops=36 \
  pushed-split:reduced:pushed-split:pushed-split-oak:+ops=24 \
  freed:reduced:freed:freed-pine:+ops=24 \
  side-push:reduced:side-push:side-push-walnut:+ops=18 \
  clamp-round:reduced:clamp-round:clamp-round-rowan:+ops=1500 \
  clamp-dirty:reduced:clamp-dirty:clamp-dirty-sloe:+ops=3000 \
  bound:reduced:bound:bound-quince:+ops=4000 \
  bound-listed:reduced:bound-listed:bound-listed-spindle:+ops=24 \
  extract-option:reduced:extract-option:extract-option-medlar:+ops=40 \
  two-winners:reduced:two-winners:two-winners-hornbeam:+ops=30 \
  pushed-split-options:reduced:pushed-split-options:pushed-split-options-holly:+ops=24 \
  small-one:small:small:small-one-teak:+ops=20000+parents=1 \
  small-many:small:small:small-many-yew:+ops=30000+parents=4 \
  small-options:small:small:small-options-ash:+ops=20000+parents=1+options=40 \
  narrow-one:narrow:small:narrow-one-hawthorn:+ops=20000+parents=1 \
  narrow-options:narrow:small:narrow-options-aspen:+ops=20000+parents=1+options=40 \
  narrow-bound:narrow:bound:narrow-bound-linden:+ops=2000 \
  narrow-bound-listed:narrow:bound-listed:narrow-bound-listed-guelder:+ops=48 \
  narrow-extract-option:narrow:extract-option:narrow-extract-option-poplar:+ops=60 \
  narrow-two-winners:narrow:two-winners:narrow-two-winners-sorbus:+ops=40 \
  narrow-pushed-split-options:narrow:pushed-split-options:narrow-pushed-split-options-lime:+ops=24 \
  narrow-directed:narrow:directed:narrow-directed-hazel:+ops=400 \
  narrow-behind:narrow:behind:narrow-behind-alder:+ops=60 \
  narrow-split-borrow:narrow:split-borrow:narrow-split-borrow-beech:+ops=36 \
  narrow-pushed-split:narrow:pushed-split:narrow-pushed-split-cherry:+ops=24 \
  narrow-clamp-dirty:narrow:clamp-dirty:narrow-clamp-dirty-damson:+ops=1500 \
  narrow-side-push:narrow:side-push:narrow-side-push-willow:+ops=72 \
  behind:reduced:behind:behind-elder:+ops=10 \
  deq-entry:small:deq-entry:deq-entry-sallow:+ops=6000+parents=2+options=40 \
  deq-entry-reduced:reduced:deq-entry:deq-entry-reduced-osier:+ops=6000+parents=2+options=40 \
  narrow-emptied:narrow:emptied:narrow-emptied-catmint:+ops=32 \
  narrow-emptied-orders:narrow:emptied-orders:narrow-emptied-orders-sweetbriar:+ops=2 \
  narrow-emptied-stream:narrow:emptied-stream:narrow-emptied-stream-mullein:+ops=4000 \
  $(OLIST_WAIT_TESTS)

olist_word = $(word $(2),$(subst :, ,$(1)))

OLIST_TARGETS := $(foreach t,$(OLIST_TESTS),test-olist-$(call olist_word,$(t),1))
TESTS += $(OLIST_TARGETS)
.PHONY: $(OLIST_TARGETS) rate-olist tbcheck-olist

define OLIST_TEST_RULE
test-olist-$(call olist_word,$(1),1): $(OLIST_BUILD)/$(call olist_word,$(1),2)/Vnmt_olist_tb
	@mkdir -p $(OLIST_BUILD)/run
	$$< +scenario=$(call olist_word,$(1),3) +seed=$(call olist_word,$(1),4) \
	  $(subst +, +,$(call olist_word,$(1),5)) >$(2) 2>&1 || { tail -n 30 $(2); exit 1; }
	@tail -n 5 $(2)
	@grep -q "seed .*: PASS" $(2)
endef

olist_log = $(OLIST_BUILD)/run/$(call olist_word,$(1),1).log

$(foreach t,$(OLIST_TESTS),$(eval $(call OLIST_TEST_RULE,$(t),$(call olist_log,$(t)))))

# One parent whose entries fit in one sublist, where a request may wait
# only in the cycle after an acceptance on its parent. The testbench mock
# stalls at random, so tbcheck-olist leaves these out.
OLIST_SLOT_TESTS := \
  slot-stream:reduced:slot-stream:slot-stream-agrimony:+ops=3000+waits \
  narrow-slot-stream:narrow:slot-stream:narrow-slot-stream-betony:+ops=3000+waits

OLIST_SLOT_TARGETS := $(foreach t,$(OLIST_SLOT_TESTS),test-olist-$(call olist_word,$(t),1))
TESTS += $(OLIST_SLOT_TARGETS)
.PHONY: $(OLIST_SLOT_TARGETS)

$(foreach t,$(OLIST_SLOT_TESTS),$(eval $(call OLIST_TEST_RULE,$(t),$(call olist_log,$(t)))))

# Pairs of requests on one parent offered one slot apart (+reach): a bound
# entry one slot behind an edit, the EXTRACT option, a freed sublist pushed
# into, winners in different sublists, a decision on the entry pushed by a
# split, a fix-up, an EXTRACT of a moved entry, every two consecutive
# requests of the dirty-sublist stream, and the removals that empty a
# sublist with the PUSH and EXTRACT behind them. A case is reached when the second
# request of the pair answers within four cycles of the first, and at least
# one case must answer two cycles after it, so these fail on an engine that
# does not overlap operations on one parent. Every run prints the distances.
OLIST_REACH_TESTS := \
  bound-slot:reduced:bound-slot:bound-slot-woad:+ops=54+waits+reach \
  narrow-bound-slot:narrow:bound-slot:narrow-bound-slot-sedge:+ops=54+waits+reach \
  extract-option-slot:reduced:extract-option:extract-option-slot-rocket:+ops=40+waits+reach \
  narrow-extract-option-slot:narrow:extract-option:narrow-extract-option-slot-chervil:+ops=60+waits+reach \
  freed-slot:reduced:freed-decision:freed-slot-comfrey:+ops=24+waits+reach \
  narrow-freed-slot:narrow:freed-decision:narrow-freed-slot-tormentil:+ops=48+waits+reach \
  two-winners-slot:reduced:two-winners:two-winners-slot-bugle:+ops=30+waits+reach \
  narrow-two-winners-slot:narrow:two-winners:narrow-two-winners-slot-speedwell:+ops=40+waits+reach \
  pushed-split-slot:reduced:pushed-split:pushed-split-slot-harebell:+ops=24+waits+reach \
  narrow-pushed-split-slot:narrow:pushed-split:narrow-pushed-split-slot-lungwort:+ops=24+waits+reach \
  fixup-slot:reduced:fixup:fixup-slot-meadowsweet:+ops=60+waits+reach \
  narrow-fixup-slot:narrow:fixup:narrow-fixup-slot-primrose:+ops=60+waits+reach \
  moved-extract-slot:reduced:moved-extract:moved-extract-slot-ragwort:+ops=36+waits+reach \
  narrow-moved-extract-slot:narrow:moved-extract:narrow-moved-extract-slot-sanicle:+ops=72+waits+reach \
  dirty-stream-slot:reduced:dirty-stream:dirty-stream-slot-cowslip:+ops=3000+waits+reach \
  narrow-dirty-stream-slot:narrow:dirty-stream:narrow-dirty-stream-slot-foxglove:+ops=3000+waits+reach \
  narrow-emptied-slot:narrow:emptied:narrow-emptied-slot-eyebright:+ops=32+waits+reach \
  narrow-emptied-orders-slot:narrow:emptied-orders:narrow-emptied-orders-slot-fleabane:+ops=2+waits+reach \
  narrow-emptied-stream-slot:narrow:emptied-stream:narrow-emptied-stream-slot-groundsel:+ops=4000+waits+reach

OLIST_REACH_TARGETS := $(foreach t,$(OLIST_REACH_TESTS),test-olist-$(call olist_word,$(t),1))
TESTS += $(OLIST_REACH_TARGETS)
.PHONY: $(OLIST_REACH_TARGETS)

$(foreach t,$(OLIST_REACH_TESTS),$(eval $(call OLIST_TEST_RULE,$(t),$(call olist_log,$(t)))))

# Random same-parent streams at ENTRIES = 4 over several seeds, with both
# options on the even seeds. The short set runs in make test, the long set
# only under its own target. Every seed runs, and any failure fails the set.
OLIST_SEEDS_short := 1 2 3 4
OLIST_SEEDS_long  := $(shell seq 1 24)
OLIST_OPS_short   := 3000
OLIST_OPS_long    := 40000

TESTS += test-olist-small-seeds
.PHONY: test-olist-small-seeds test-olist-small-seeds-long

define OLIST_SEEDS_RULE
test-olist-small-seeds$(2): $(OLIST_BUILD)/small/Vnmt_olist_tb $(OLIST_BUILD)/narrow/Vnmt_olist_tb
	@mkdir -p $(OLIST_BUILD)/run
	@failed=0; \
	for build in small narrow; do \
	  for seed in $(OLIST_SEEDS_$(1)); do \
	    options=$$$$(( seed % 2 == 0 ? 40 : 0 )); \
	    log=$(OLIST_BUILD)/run/seeds-$(1)-$$$$build-$$$$seed.log; \
	    $(OLIST_BUILD)/$$$$build/Vnmt_olist_tb +scenario=small +seed=seeds-$$$$build-$$$$seed \
	      +ops=$(OLIST_OPS_$(1)) +parents=1 +options=$$$$options >$$$$log 2>&1 || true; \
	    if grep -q "seed .*: PASS" $$$$log; then \
	      echo "$$$$build seed $$$$seed options $$$$options: $$$$(grep -h 'requests,' $$$$log)"; \
	    else \
	      echo "$$$$build seed $$$$seed options $$$$options: FAIL, log $$$$log"; \
	      grep -m 3 'ERROR\|FATAL\|FAIL' $$$$log; failed=1; \
	    fi; \
	  done; \
	done; \
	exit $$$$failed
endef

$(eval $(call OLIST_SEEDS_RULE,short,))
$(eval $(call OLIST_SEEDS_RULE,long,-long))

# Operations per cycle of back-to-back decision streams: one parent under
# mixed weights, one parent under a clamp-heavy stream, every parent, and
# one parent under refills carrying both options. Prints each figure with
# its stall counts. A low rate does not fail the run, but a wrong response
# or a missing figure does.
OLIST_RATE_FIGURES := 4
OLIST_RATE_LINE    := ^RATE +[^ ]+ +[0-9]+\.[0-9]+ operations per cycle, perf_hazard_stall [0-9]+ \
                      perf_bank_stall [0-9]+ perf_replay [0-9]+
OLIST_RATE_LOG     := $(OLIST_BUILD)/run/rate.log

rate-olist: $(OLIST_BUILD)/reduced/Vnmt_olist_tb
	@mkdir -p $(OLIST_BUILD)/run
	@status=0; $< +scenario=rate +seed=rate-kale +ops=8000 >$(OLIST_RATE_LOG) 2>&1 || status=$$?; \
	  grep '^RATE' $(OLIST_RATE_LOG) || true; \
	  figures=$$(grep -cE '$(OLIST_RATE_LINE)' $(OLIST_RATE_LOG) || true); \
	  if [ "$$figures" -ne $(OLIST_RATE_FIGURES) ]; then \
	    echo "rate-olist: $$figures of $(OLIST_RATE_FIGURES) figures"; exit 1; \
	  fi; \
	  if [ $$status -ne 0 ] || ! grep -q "seed .*: PASS" $(OLIST_RATE_LOG); then \
	    tail -n 30 $(OLIST_RATE_LOG); exit 1; \
	  fi

# Runs every scenario on the testbench mock, the reach tests with a mock
# that takes a request in every cycle, then checks that injected mock
# faults make the testbench fail.
OLIST_FAULTS := entry key head order ready share drop bound extract

tbcheck-olist: $(foreach b,reduced release small narrow,$(OLIST_BUILD)/mock_$(b)/Vnmt_olist_tb)
	@mkdir -p $(OLIST_BUILD)/tbcheck
	@for t in $(OLIST_TESTS) rate:reduced:rate:rate-kale:+ops=8000; do \
	  set -- $${t//:/ }; args=$${5:-}; \
	  $(OLIST_BUILD)/mock_$$2/Vnmt_olist_tb +scenario=$$3 +seed=$$4 $${args//+/ +} \
	    >$(OLIST_BUILD)/tbcheck/$$1.log 2>&1 \
	    || { echo "mock $$1: FAIL"; tail -n 20 $(OLIST_BUILD)/tbcheck/$$1.log; exit 1; }; \
	  echo "mock $$1: $$(grep -h 'requests,' $(OLIST_BUILD)/tbcheck/$$1.log)"; \
	done
	@for t in $(OLIST_REACH_TESTS); do \
	  set -- $${t//:/ }; args=$${5:-}; \
	  $(OLIST_BUILD)/mock_$$2/Vnmt_olist_tb +scenario=$$3 +seed=$$4 $${args//+/ +} +mock_steady \
	    >$(OLIST_BUILD)/tbcheck/$$1.log 2>&1 \
	    || { echo "mock $$1: FAIL"; tail -n 20 $(OLIST_BUILD)/tbcheck/$$1.log; exit 1; }; \
	  echo "mock $$1: $$(grep -h 'reach ' $(OLIST_BUILD)/tbcheck/$$1.log)"; \
	done
	@for f in $(OLIST_FAULTS); do \
	  if $(OLIST_BUILD)/mock_reduced/Vnmt_olist_tb +scenario=mixed +seed=fault-$$f +ops=8000 \
	      +parents=2 +options=30 +mock_fault=$$f >$(OLIST_BUILD)/tbcheck/fault_$$f.log 2>&1; then \
	    echo "mock fault $$f: not detected"; exit 1; \
	  else \
	    echo "mock fault $$f: detected, $$(grep -m1 ERROR $(OLIST_BUILD)/tbcheck/fault_$$f.log)"; \
	  fi; \
	done
