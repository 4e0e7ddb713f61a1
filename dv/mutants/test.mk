# ============================================================================
# test.mk : mutant runs, kept out of make test
# ============================================================================
MUTANT_JOBS ?= $(shell nproc)

.PHONY: mutants
mutants:
	python3 dv/mutants/mutants.py run --build $(BUILD)/mutants --jobs $(MUTANT_JOBS)

