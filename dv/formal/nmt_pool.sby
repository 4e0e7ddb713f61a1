# ============================================================================
# nmt_pool.sby : sublist pool unbounded proof
# ============================================================================
# The prove task is unbounded (abc pdr). The bmc task, depth 30, gives a
# readable trace when the proof fails.

[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 30

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
read_slang -DFORMAL --top nmt_pool_fv_harness nmt_ram_1r1w.sv nmt_fifo_flop.sv nmt_fifo.sv nmt_pool_if.sv nmt_pool.sv nmt_pool_fv_harness.sv
prep -flatten -top nmt_pool_fv_harness

[files]
../../rtl/common/nmt_ram_1r1w.sv
../../rtl/common/nmt_fifo_flop.sv
../../rtl/common/nmt_fifo.sv
../../rtl/if/nmt_pool_if.sv
../../rtl/olist/nmt_pool.sv
nmt_pool_fv_harness.sv
