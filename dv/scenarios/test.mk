# ============================================================================
# test.mk : directed scenario, fairness and rate tests of the top level
# ============================================================================
SCENARIO_TOP_TB := $(BUILD)/top/reduced/Vnmt_top_tb
SCENARIO_FULL_TB := $(BUILD)/top/full/Vnmt_top_tb

# ----------------------------------------------------------------------------
# Directed tests
# ----------------------------------------------------------------------------
SCENARIO_TESTS := test-top-smoke test-top-events test-top-crossing test-top-inservice \
                  test-top-pending-race test-top-refill-park test-top-clamp-park \
                  test-top-head-clamp test-top-heavy-tenant test-top-dv-lag test-top-class \
                  test-top-xoff test-top-deferral test-top-dominant-2of3 \
                  test-top-dominant-10of11 test-top-smoke-full test-top-fairness \
                  test-top-ties test-top-tag-wrap test-top-equal-ranks test-top-equal-ranks-cmd
.PHONY: $(SCENARIO_TESTS)
TESTS += $(SCENARIO_TESTS)

test-top-smoke: $(SCENARIO_TOP_TB)
	$(call top_run,reduced,smoke,amber,101)
	$(call top_run,reduced,smoke,birch,102)

test-top-smoke-full: $(SCENARIO_FULL_TB)
	$(call top_run,full,smoke,cedar,103)

test-top-events: $(SCENARIO_TOP_TB)
	$(call top_run,reduced,events,damson,111)

test-top-crossing: $(SCENARIO_TOP_TB)
	$(call top_run,reduced,crossing,elder,121)

test-top-inservice: $(SCENARIO_TOP_TB)
	$(call top_run,reduced,inservice,fir,131)
	$(call top_run,reduced,inservice,gorse,132)

test-top-pending-race: $(SCENARIO_TOP_TB)
	$(call top_run,reduced,pending_race,hazel,141)
	$(call top_run,reduced,pending_race,ivy,142)

test-top-refill-park: $(SCENARIO_TOP_TB)
	$(call top_run,reduced,refill_park,juniper,151)

test-top-clamp-park: $(SCENARIO_TOP_TB)
	$(call top_run,reduced,clamp_park,larch,161)

test-top-head-clamp: $(SCENARIO_TOP_TB)
	$(call top_run,reduced,head_clamp,maple,171)

test-top-heavy-tenant: $(SCENARIO_TOP_TB)
	$(call top_run,reduced,heavy_tenant,nettle,181)

test-top-dv-lag: $(SCENARIO_TOP_TB)
	$(call top_run,reduced,dv_lag,oak,191)

test-top-class: $(SCENARIO_TOP_TB)
	$(call top_run,reduced,class,pine,201)

test-top-xoff: $(SCENARIO_TOP_TB)
	$(call top_run,reduced,xoff,quince,211)

test-top-deferral: $(SCENARIO_TOP_TB)
	$(call top_run,reduced,deferral,rowan,221)

# ----------------------------------------------------------------------------
# Fairness with a dominant flow
# ----------------------------------------------------------------------------
test-top-dominant-2of3: $(SCENARIO_TOP_TB)
	$(call top_run,reduced,dominant_2of3,sloe,231)

test-top-dominant-10of11: $(SCENARIO_TOP_TB)
	$(call top_run,reduced,dominant_10of11,teasel,241)

# ----------------------------------------------------------------------------
# Ties, tag wrap, weight limit and equal ranks
# ----------------------------------------------------------------------------
test-top-fairness: $(SCENARIO_TOP_TB)
	$(call top_run,reduced,fairness,aspen,271)

test-top-ties: $(SCENARIO_TOP_TB)
	$(call top_run,reduced,ties,bramble,281)
	$(call top_run,reduced,ties,clover,282)

test-top-tag-wrap: $(SCENARIO_TOP_TB)
	$(call top_run,reduced,tag_wrap,dogwood,291)

test-top-equal-ranks: $(SCENARIO_TOP_TB)
	$(call top_run,reduced,equal_ranks,eglantine,301)

# Reweight and move among the equal ranks, which need commands not yet built
test-top-equal-ranks-cmd: $(SCENARIO_TOP_TB)
	$(call top_run,reduced,equal_ranks_cmd,eglantine,302)

# ----------------------------------------------------------------------------
# Rate
# ----------------------------------------------------------------------------
# $(call rate_run,build,variant,seed name,simulator seed,window,plusargs). As
# top_run, and the RATE lines of the log are printed whether the run passes or
# not.
define rate_run
	@mkdir -p $(BUILD)/top/logs
	@test=rate_$(subst -,_,$(2)); log=$(BUILD)/top/logs/$$test-$(1)-$(3).log; rc=0; \
	  $(BUILD)/top/$(1)/Vnmt_top_tb +test=$$test +seed=$(3) +rate_window=$(5) \
	    +verilator+seed+$(4) +verilator+rand+reset+2 $(6) $(TOP_PLUSARGS) > $$log 2>&1 || rc=$$?; \
	  grep '^RATE' $$log || true; \
	  { grep '^BOUND: ' $$log || true; } | tail -1 | sed "s/$$/ ($$test $(1) seed $(3))/"; \
	  if [ $$rc -ne 0 ] || ! grep -q '^TEST PASSED' $$log || grep -q '%Error\|ERROR:' $$log; then \
	    grep -m 20 '%Error\|ERROR:\|TEST' $$log || tail -20 $$log; \
	    echo "FAIL: $$test $(1) seed $(3), log in $$log"; exit 1; \
	  fi; \
	  echo "PASS: $$test $(1) seed $(3)"
endef

# The command every 1,000 cycles sets a class-0 tenant's weight to its own
# value, so that the tenant is taken out of its class list and listed again
RATE_VARIANTS := rate-top-uniform rate-top-one-tenant rate-top-dominant
.PHONY: rate-top $(RATE_VARIANTS) rate-top-full
TESTS += rate-top

rate-top: $(RATE_VARIANTS)

rate-top-uniform: $(SCENARIO_TOP_TB)
	$(call rate_run,reduced,uniform,umber,251,20000,+rate_rekey)

rate-top-one-tenant: $(SCENARIO_TOP_TB)
	$(call rate_run,reduced,one-tenant,vetch,252,20000,+rate_rekey)

rate-top-dominant: $(SCENARIO_TOP_TB)
	$(call rate_run,reduced,dominant,willow,253,20000,+rate_rekey)

# Full size, outside the test suite
rate-top-full: $(SCENARIO_FULL_TB)
	$(call rate_run,full,uniform,yarrow,261,20000,+rate_rekey)
