# ============================================================================
# lint.mk : lint tops for the ordered-list engine instances
# ============================================================================
OLIST_LINT := nmt_olist_flat:rtl/olist/olist_lint.f

# Flow list, full and reduced
LINT_UNITS += olist_flow_full:$(OLIST_LINT):PARENTS=1024:POOL_SIZE=3072:LOC_DEPTH=65536
LINT_UNITS += olist_flow_reduced:$(OLIST_LINT):PARENTS=64:POOL_SIZE=192:LOC_DEPTH=4096

# Tenant list, full and reduced
LINT_UNITS += olist_tenant_full:$(OLIST_LINT):PARENTS=8:POOL_SIZE=40:LOC_DEPTH=1024:DESC_FLOPS=1
LINT_UNITS += olist_tenant_reduced:$(OLIST_LINT):PARENTS=8:POOL_SIZE=10:LOC_DEPTH=64:DESC_FLOPS=1

# Release list, full and reduced
LINT_UNITS += olist_release_full:$(OLIST_LINT):PARENTS=65:POOL_SIZE=2145:LOC_EN=0:HEAD_N=4
LINT_UNITS += olist_release_reduced:$(OLIST_LINT):PARENTS=5:POOL_SIZE=135:LOC_EN=0:HEAD_N=4

# Small proof build
LINT_UNITS += olist_small:$(OLIST_LINT):PARENTS=4:POOL_SIZE=24:ENTRIES=4:SLOTS=4:LOC_DEPTH=64:HEAD_N=2
