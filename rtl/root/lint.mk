# ============================================================================
# lint.mk : class root unit lint
# ============================================================================
# nmt_root has an interface port, so it is linted through the flat-port
# harness of its unit test, together with its bound checker.
LINT_UNITS += root:nmt_root_harness:dv/root/lint.f
