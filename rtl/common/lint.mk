# ============================================================================
# lint.mk : lint tops for the common wrappers
# ============================================================================
LINT_UNITS += common_ram:nmt_ram_1r1w:rtl/common/common.f:WIDTH=64:DEPTH=64
LINT_UNITS += common_ram_odd:nmt_ram_1r1w:rtl/common/common.f:WIDTH=9:DEPTH=37
LINT_UNITS += common_ram_128x64:nmt_ram_1r1w:syn/macros/models.f:WIDTH=100:DEPTH=600
LINT_UNITS += common_ram_64x64:nmt_ram_1r1w:syn/macros/models.f:WIDTH=128:DEPTH=64
LINT_UNITS += common_ram_32x46:nmt_ram_1r1w:syn/macros/models.f:WIDTH=40:DEPTH=300
LINT_UNITS += common_sync:nmt_sync:rtl/common/common.f:WIDTH=8:STAGES=2
LINT_UNITS += common_fifo_2:nmt_fifo:rtl/common/common.f:WIDTH=16:DEPTH=2
LINT_UNITS += common_fifo_5:nmt_fifo:rtl/common/common.f:WIDTH=16:DEPTH=5
LINT_UNITS += common_fifo_ram:nmt_fifo:rtl/common/common.f:WIDTH=72:DEPTH=128:RAM_STORAGE=1
