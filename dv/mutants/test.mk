# ============================================================================
# test.mk : mutant runs, kept out of make test
# ============================================================================
MUTANT_JOBS ?= $(shell nproc)

.PHONY: mutants
mutants:
	python3 dv/mutants/mutants.py run --build $(BUILD)/mutants --jobs $(MUTANT_JOBS)

# Proofs of the survivors listed in equivalent.tsv, outside CI
EQUIVALENT_IDS := $(shell grep -v '^\#' dv/mutants/equivalent.tsv 2>/dev/null | cut -f1)

.PHONY: mutants-equiv
mutants-equiv:
	python3 dv/mutants/mutants.py run --build $(BUILD)/mutants-equiv --prove --timeout 3600 \
	  --only $(EQUIVALENT_IDS)
