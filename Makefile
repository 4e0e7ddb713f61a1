# ============================================================================
# Makefile : Normanton-TM lint, elaboration and tests
# ============================================================================
SHELL      := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
BUILD      ?= build
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
export TMPDIR ?= /tmp

RTL_BUILDS := full reduced

# Unit lint tops, each as name:top:file-list:parameters
LINT_UNITS :=
TESTS      :=

.PHONY: all lint elab test tools
all: lint elab test

tools:
	@for tool in $(VERILATOR) $(SLANG) $(YOSYS) g++; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

include $(sort $(wildcard rtl/*/lint.mk dv/*/test.mk syn/syn.mk))

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
LINT_STAMPS := $(foreach b,$(RTL_BUILDS),$(BUILD)/lint/top_$(b).ok) \
               $(foreach u,$(LINT_UNITS),$(BUILD)/lint/unit_$(word 1,$(subst :, ,$(u))).ok)

lint: tools $(LINT_STAMPS) docs format-check

# Every document must parse without warnings
DOC_CHECK := import docutils.core, docutils.utils, sys; \
  text = open(sys.argv[1]).read(); \
  settings = {'report_level': 2, 'halt_level': 2, 'traceback': False}; \
  docutils.core.publish_doctree(text, source_path=sys.argv[1], settings_overrides=settings)

.PHONY: docs
docs:
	@cd doc && for file in *.rst; do python3 -c "$(DOC_CHECK)" $$file || exit 1; done

$(BUILD)/lint/top_%.ok: FORCE
	@mkdir -p $(@D)
	$(VERILATOR) --lint-only -Wall -Wno-fatal --Werror-WIDTH rtl/nmt_lint.vlt -f rtl/nmt_$*.f --top-module nmt_top 2>&1 | tee $(BUILD)/lint/verilator_top_$*.log
	@! grep -q '^%Warning\|^%Error' $(BUILD)/lint/verilator_top_$*.log
	$(SLANG) -q --top nmt_top -f rtl/nmt_$*.f 2>&1 | tee $(BUILD)/lint/slang_top_$*.log
	@touch $@

$(BUILD)/lint/unit_%.ok: FORCE
	@mkdir -p $(@D)
	@spec='$(filter $*:%,$(LINT_UNITS))'; set -- $${spec//:/ }; \
	  top=$$2; flist=$$3; shift 3; params=""; for p in "$$@"; do params="$$params -G$$p"; done; \
	  $(VERILATOR) --lint-only -Wall -Wno-fatal rtl/nmt_lint.vlt -f $$flist --top-module $$top $$params 2>&1 | tee $(BUILD)/lint/verilator_unit_$*.log; \
	  if grep -q '^%Warning\|^%Error' $(BUILD)/lint/verilator_unit_$*.log; then exit 1; fi; \
	  $(SLANG) -q --top $$top -f $$flist $${params//-G/-G } 2>&1 | tee $(BUILD)/lint/slang_unit_$*.log
	@touch $@

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------
elab: tools $(foreach b,$(RTL_BUILDS),$(BUILD)/elab/top_$(b).ok)

$(BUILD)/elab/top_%.ok: FORCE syn/elab.tcl syn/elab_split.v
	@mkdir -p $(@D)
	NMT_FLIST=rtl/nmt_$*.f $(YOSYS) -q -l $(BUILD)/elab/yosys_$*.log -c syn/elab.tcl
	@touch $@

# Each build takes up to 11 GB, so the two run one after the other.
$(BUILD)/elab/top_full.ok: | $(BUILD)/elab/top_reduced.ok

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# Tests that fail on the current design stay in the suite. Each one listed
# here must have an entry in doc/known_issues.rst, and a listed test that
# starts to pass fails the run so that the list stays true.
KNOWN_FAIL := test-top-visibility test-top-reset-traffic-paced \
              test-release-engine-group test-release-engine-tenant \
              test-top-cmd-states \
              test-top-withdraw test-top-flush \
              test-top-pace-alone test-top-pace-idle test-top-shape-range \
              test-top-release-wrap test-top-pace-random rate-top-paced \
              test-top-defer-paced \
              test-top-refill-exact test-top-meet-cycle test-model-fair-lead \
              test-top-effect-decision test-top-random-mixed \
              test-top-one-per-slot test-top-pending-twice test-top-move-back \
              test-top-tenant-cmd-slots test-top-model-slow-engine \
              test-olist-slot-stream test-olist-narrow-slot-stream \
              test-olist-bound-slot test-olist-narrow-bound-slot \
              test-olist-extract-option-slot test-olist-narrow-extract-option-slot \
              test-olist-freed-slot test-olist-narrow-freed-slot \
              test-olist-two-winners-slot test-olist-narrow-two-winners-slot

# The listed tests run side by side once the others are through, so that
# every testbench they need is already built.
PASSING_TESTS := $(filter-out $(KNOWN_FAIL),$(TESTS))
KNOWN_RUNS    := $(addprefix known-,$(filter $(KNOWN_FAIL),$(TESTS)))
.PHONY: $(KNOWN_RUNS)

test: tools $(PASSING_TESTS) $(KNOWN_RUNS)

$(KNOWN_RUNS): known-%: | tools $(PASSING_TESTS)
	@grep -q "$*" doc/known_issues.rst || { echo "$* is not in doc/known_issues.rst"; exit 1; }
	@mkdir -p $(BUILD)/known
	@if $(MAKE) --no-print-directory $* > $(BUILD)/known/$*.log 2>&1; then \
	  echo "$* passes but is listed in KNOWN_FAIL"; exit 1; \
	else \
	  grep -m 3 'ERROR\|FAIL' $(BUILD)/known/$*.log || tail -3 $(BUILD)/known/$*.log; \
	  echo "KNOWN ISSUE: $* fails, as listed in doc/known_issues.rst, log in $(BUILD)/known/$*.log"; \
	fi

.PHONY: FORCE
FORCE:

# ----------------------------------------------------------------------------
# Formatting
# ----------------------------------------------------------------------------
RTL_SOURCES := $(shell find rtl -name '*.sv')

.PHONY: format format-check
format:
	verible-verilog-format --flagfile=.verible-format --inplace $(RTL_SOURCES)

format-check:
	@for file in $(RTL_SOURCES); do \
	  verible-verilog-format --flagfile=.verible-format --verify $$file || exit 1; \
	done
