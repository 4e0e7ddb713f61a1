# ============================================================================
# lint.mk : register file unit lint
# ============================================================================
# nmt_csr has interface ports, so it is linted through the flat-port harness
# of its unit test, together with its bound checkers.
LINT_UNITS += csr:nmt_csr_harness:dv/csr/lint.f
