# ============================================================================
# test.mk : list-engine runs that lean on forwarded rows
# ============================================================================
# Same testbench and builds as the engine unit tests. Each run keeps one or
# two parents busy back to back, so most decisions meet a sublist that an
# older operation is still editing.
#
# name : build : scenario : seed name : plusargs
OLIST_FWD_TESTS := \
  fwd-alternate:reduced:alternate:fwd-alternate-thorn:+ops=8000 \
  fwd-one-parent:reduced:mixed:fwd-one-parent-bramble:+ops=30000+parents=1 \
  fwd-one-parent-options:reduced:mixed:fwd-one-parent-options-briar:+ops=30000+parents=1+options=40 \
  fwd-two-winners:reduced:two-winners:fwd-two-winners-gorse:+ops=60 \
  fwd-wrap-one-parent:reduced:wrap:fwd-wrap-one-parent-furze:+ops=20000+parents=1

OLIST_FWD_TARGETS := $(foreach t,$(OLIST_FWD_TESTS),test-olist-$(call olist_word,$(t),1))
TESTS += $(OLIST_FWD_TARGETS)
.PHONY: $(OLIST_FWD_TARGETS)

$(foreach t,$(OLIST_FWD_TESTS),$(eval $(call OLIST_TEST_RULE,$(t),$(call olist_log,$(t)))))
