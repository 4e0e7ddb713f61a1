# ============================================================================
# lint.mk : virtual-time unit lint
# ============================================================================
# nmt_vtime has an interface port, so it is linted through the flat-port
# harness of its unit test, together with its bound checker.
LINT_UNITS += vtime_full:nmt_vtime_harness:dv/vtime/lint.f:NUM_TENANTS=1024:PORTS=3
LINT_UNITS += vtime_reduced:nmt_vtime_harness:dv/vtime/lint.f:NUM_TENANTS=64:PORTS=3
LINT_UNITS += vtime_single:nmt_vtime_harness:dv/vtime/lint.f:NUM_TENANTS=64:PORTS=1
