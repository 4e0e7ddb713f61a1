# ============================================================================
# test.mk : list-engine runs on one busy parent at a time
# ============================================================================
# Same testbench and builds as the engine unit tests. Each run issues its
# operations on one parent at a time, so that decisions meet sublists that
# older operations are still editing and some of them take a forwarded
# target row.
#
# name : build : scenario : seed name : plusargs
OLIST_FWD_TESTS := \
  fwd-alternate:reduced:alternate:fwd-alternate-thorn:+ops=8000 \
  fwd-one-parent:reduced:mixed:fwd-one-parent-bramble:+ops=30000+parents=1 \
  fwd-one-parent-options:reduced:mixed:fwd-one-parent-options-briar:+ops=30000+parents=1+options=40 \
  fwd-two-winners:reduced:two-winners:fwd-two-winners-gorse:+ops=60 \
  fwd-wrap-one-parent:reduced:wrap:fwd-wrap-one-parent-furze:+ops=20000+parents=1 \
  fwd-narrow-alternate:narrow:alternate:fwd-narrow-alternate-bilberry:+ops=4000

OLIST_FWD_TARGETS := $(foreach t,$(OLIST_FWD_TESTS),test-olist-$(call olist_word,$(t),1))
TESTS += $(OLIST_FWD_TARGETS)
.PHONY: $(OLIST_FWD_TARGETS)

$(foreach t,$(OLIST_FWD_TESTS),$(eval $(call OLIST_TEST_RULE,$(t),$(call olist_log,$(t)))))
