# ============================================================================
# lint.mk : release list lint at both sizes
# ============================================================================
# nmt_release has an interface port, so it is linted through the flat-port
# harness of its unit test, together with its bound checkers.
LINT_UNITS += release_full:nmt_release_harness:dv/release/lint.f:NUM_FLOWS=65536:NUM_TENANTS=1024
LINT_UNITS += release_reduced:nmt_release_harness:dv/release/lint.f:NUM_FLOWS=4096:NUM_TENANTS=64
# The logic without the engine, as synthesized on its own
LINT_UNITS += release_core:nmt_release_flat:rtl/release/release_core.f:NUM_FLOWS=4096:NUM_TENANTS=64
