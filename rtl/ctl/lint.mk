# ============================================================================
# lint.mk : command sequencer unit lint
# ============================================================================
# nmt_ctl has interface ports, so it is linted through its flat-port
# wrapper, together with its bound checker.
CTL_LINT := nmt_ctl_flat:rtl/ctl/ctl_lint.f

LINT_UNITS += ctl_full:$(CTL_LINT):NUM_FLOWS=65536:NUM_TENANTS=1024
LINT_UNITS += ctl_reduced:$(CTL_LINT):NUM_FLOWS=4096:NUM_TENANTS=64
