# ============================================================================
# lint.mk : flow table unit lint
# ============================================================================
# nmt_flowtab has interface ports, so it is linted through the flat-port
# harness of its unit test, together with its bound checker.
LINT_UNITS += flowtab_reduced:nmt_flowtab_harness:dv/flowtab/lint.f:NUM_FLOWS=4096:NUM_TENANTS=64
LINT_UNITS += flowtab_full:nmt_flowtab_harness:dv/flowtab/lint.f:NUM_FLOWS=65536:NUM_TENANTS=1024
