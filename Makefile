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
# here must have an entry in doc/known_issues.rst. A listed test that passes,
# or that fails on anything but its listed reason, fails the run, so that
# the list stays true and every other check of a listed test still counts.
KNOWN_FAIL := test-top-visibility test-top-reset-traffic-paced test-top-reset-short-release \
              test-release-engine-group \
              test-top-cmd-states \
              test-top-withdraw test-top-flush \
              test-top-pace-alone test-top-pace-slew test-top-pace-idle test-top-shape-range \
              test-top-release-wrap test-top-pace-random rate-top-paced \
              test-top-defer-paced \
              test-top-refill-exact test-top-meet-cycle test-model-fair-lead \
              test-top-effect-decision test-top-stress-cmd-lag \
              test-top-alarm-passed-over test-top-alarm-alone \
              test-top-one-per-slot test-top-pending-twice test-top-move-back \
              test-top-tenant-cmd-slots test-top-model-slow-engine \
              test-olist-slot-stream test-olist-narrow-slot-stream \
              test-olist-bound-slot test-olist-narrow-bound-slot \
              test-olist-extract-option-slot test-olist-narrow-extract-option-slot \
              test-olist-freed-slot test-olist-narrow-freed-slot \
              test-olist-two-winners-slot test-olist-narrow-two-winners-slot \
              test-olist-pushed-split-slot test-olist-narrow-pushed-split-slot \
              test-olist-fixup-slot test-olist-narrow-fixup-slot \
              test-olist-moved-extract-slot test-olist-narrow-moved-extract-slot \
              test-olist-dirty-stream-slot test-olist-narrow-dirty-stream-slot \
              test-olist-narrow-emptied-slot test-olist-narrow-emptied-orders-slot \
              test-olist-narrow-emptied-stream-slot
KNOWN_FAIL += test-top-paced-removed-listed test-top-paced-removed-head test-top-paced-flushed \
              test-top-alarm-new-backlog
KNOWN_FAIL += test-top-lag-remove test-top-lag-effect test-top-pending-end
KNOWN_FAIL += test-top-release-lag-push test-top-release-lag-slew test-top-rate-paced-release
KNOWN_FAIL += test-top-release-event-load

# Tests listed for the release bound run with +bound_measure, under which the
# model prints the misses on a BOUND line instead of failing them. Each must
# miss the bound at least once, and must pass every other check or fail only
# for its reason below.
KNOWN_BOUND := test-top-reset-traffic-paced test-top-reset-short-release test-top-cmd-states \
               test-top-withdraw \
               test-top-flush test-top-pace-alone test-top-pace-slew test-top-pace-idle \
               test-top-shape-range test-top-release-wrap test-top-pace-random \
               rate-top-paced test-top-defer-paced test-top-pending-twice test-top-move-back \
               test-top-release-lag-push test-top-release-lag-slew test-top-rate-paced-release \
               test-top-release-event-load

# Listed reason of each other listed test, as a regular expression that
# every failure line of its runs must match. Each run must also end in its
# own verdict, or in the stop of the assertion that its reason names, so a
# crash or a watchdog fails the check. Unit runs name their logs here.
OLIST_SLOT_REASON  := request on parent [0-9]+ waited
OLIST_REACH_REASON := : not reached, responses [0-9]+ cycles apart|: no case one slot apart
FLUID_REASON       := fluid share: [0-9]+ grants past the bound|^fluid: ([0-9]+ grants,|flow [0-9]+:) [0-9]+ violations,
ALARM_LATE_REASON  := class [0-9]+: alarm (not set|due in cycle)|class [0-9]+: irq from ERR_STARVATION:|(ERR_STATUS|CLASS_STATUS.ALARM) after the alarm:|error status at the end: expected 0x0, observed 0x40$$|class [0-9]+: (CLASS_STATUS\.ALARM|ERR_STATUS\.ERR_STARVATION) wrong in [0-9]+ of [0-9]+ reads, the first in cycle [0-9]+ reading 0,
PACED_FREED_REASON := : event error bits: expected 0x1, observed 0x[04]$$|: CNT_DROPPED( at the end)?: expected 0x[0-9a-f]+, observed 0x[0-9a-f]+$$

KNOWN_REASON_test-top-visibility          := event against a decision: no event visible at offset (-1|0)$$
KNOWN_REASON_test-top-refill-exact        := a decision one or two cycles after the last took a tenant listed in its cycle only [0-9]+ times
KNOWN_REASON_test-top-meet-cycle          := an event, a refill outcome and a release met a decision only [0-9]+ times
KNOWN_REASON_test-top-pending-twice       := (event|release) activation in a decision run reached [0-9]+ times, needed 8
KNOWN_REASON_test-top-one-per-slot        := one-slot-(class|spread): [0-9]+ of [0-9]+ slots without a decision, [0-9]+ explained by the counters
KNOWN_REASON_test-top-tenant-cmd-slots    := [0-9]+ of 48 slots around it without a class-0 decision|[0-9]+ of [0-9]+ commands with class-0 slots lost around them|CNT_COMMAND_SLOTS over [0-9]+ commands: expected 0x0, observed
KNOWN_REASON_test-top-effect-decision     := KIND_[A-Z]+: no round with a decision in the effect cycle$$
KNOWN_REASON_test-top-alarm-passed-over   := $(ALARM_LATE_REASON)
KNOWN_REASON_test-top-alarm-alone         := $(ALARM_LATE_REASON)
KNOWN_REASON_test-top-alarm-new-backlog   := $(ALARM_LATE_REASON)
KNOWN_REASON_test-top-paced-removed-listed := $(PACED_FREED_REASON)
KNOWN_REASON_test-top-paced-removed-head  := $(PACED_FREED_REASON)
KNOWN_REASON_test-top-paced-flushed       := $(PACED_FREED_REASON)
KNOWN_REASON_test-top-model-slow-engine   := Assertion failed in \S+\.u_root_chk\.a_length_in_time:
KNOWN_REASON_test-top-stress-cmd-lag      := Assertion failed in \S+\.u_ctl_chk\.a_remove_result_in_time:
KNOWN_REASON_test-top-lag-remove          := Assertion failed in \S+\.u_ctl_chk\.a_remove_result_in_time:|remove of idle flow [0-9]+: no result yet in cycle
KNOWN_REASON_test-top-lag-effect          := : accepted in cycle [0-9]+ with the command queue empty and every earlier result read, effect cycle [0-9]+, expected [0-9]+$$
KNOWN_REASON_test-top-release-event-load := release bound applied to [0-9]+ decisions, at least 4 expected$$
KNOWN_REASON_test-top-pending-end         := (move|add) aimed [0-9]+ cycles after the event: (status: expected 0x9, observed 0xa|status: expected 0x0, observed 0x8|remove after a wrong answer: status: expected 0x0, observed 0x9)$$|model: (grant [0-9]+ \(flow 5, class 0, length 100, time [0-9]+\)|end of test): [0-9]+ failures? ?, last: command [0-9]+ \(opcode [234]\) at effect cycle [0-9]+: status (10, model gives 9|8, model gives 0|9, model gives 0)$$
KNOWN_REASON_test-model-fair-lead         := $(FLUID_REASON)
KNOWN_REASON_test-release-engine-group    := [0-9]+ burst entries not accepted before their due time|expected release of 0:[0-9]+, none seen
KNOWN_REASON_test-olist-slot-stream                := $(OLIST_SLOT_REASON)
KNOWN_REASON_test-olist-narrow-slot-stream         := $(OLIST_SLOT_REASON)
# Every listed engine test with a reach check fails on its reach alone
OLIST_REACH_KNOWN := $(filter-out %-slot-stream,$(filter test-olist-%-slot,$(KNOWN_FAIL)))
$(foreach test,$(OLIST_REACH_KNOWN),$(eval KNOWN_REASON_$(test) := $(OLIST_REACH_REASON)))

$(foreach test,$(filter test-olist-%,$(KNOWN_FAIL)), \
  $(eval KNOWN_LOG_$(test) := $(BUILD)/olist/run/$(test:test-olist-%=%).log))
$(foreach test,$(filter test-release-%,$(KNOWN_FAIL)), \
  $(eval KNOWN_LOG_$(test) := $(BUILD)/release/run/$(test:test-release-%=%).log))

# Under make test the listed tests run side by side once the others are
# through, so that every testbench they need is already built, and make
# known-X runs one alone. Each runs under make -k, so that every part of it
# is judged.
PASSING_TESTS := $(filter-out $(KNOWN_FAIL),$(TESTS))
KNOWN_RUNS    := $(addprefix known-,$(filter $(KNOWN_FAIL),$(TESTS)))
.PHONY: $(KNOWN_RUNS)

test: tools $(PASSING_TESTS) $(KNOWN_RUNS)

ifneq ($(filter test all,$(or $(MAKECMDGOALS),all)),)
$(KNOWN_RUNS): | $(PASSING_TESTS)
endif

$(KNOWN_RUNS): known-%: | tools
	@grep -q "$*" doc/known_issues.rst || { echo "$* is not in doc/known_issues.rst"; exit 1; }
	@mkdir -p $(BUILD)/known
	@rc=0; TOP_PLUSARGS='$(if $(filter $*,$(KNOWN_BOUND)),+bound_measure)' \
	  $(MAKE) --no-print-directory -k $* > $(BUILD)/known/$*.log 2>&1 || rc=$$?; \
	  python3 dv/known_check.py $* $$rc $(BUILD)/known/$*.log '$(KNOWN_REASON_$*)' \
	    $(if $(filter $*,$(KNOWN_BOUND)),bound,reason) $(KNOWN_LOG_$*)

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
