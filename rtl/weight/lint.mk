# ============================================================================
# lint.mk : ready weight unit lint
# ============================================================================
# nmt_ready_weight has an interface port, so it is linted through its flat-port
# wrapper, together with its bound checker.
LINT_UNITS += weight_full:nmt_ready_weight_flat:dv/weight/lint.f:NUM_FLOWS=65536:NUM_TENANTS=1024
LINT_UNITS += weight_reduced:nmt_ready_weight_flat:dv/weight/lint.f:NUM_FLOWS=4096:NUM_TENANTS=64
LINT_UNITS += weight_two:nmt_ready_weight_flat:dv/weight/lint.f:NUM_FLOWS=4096:NUM_TENANTS=64:CHANGE_PORTS=3
