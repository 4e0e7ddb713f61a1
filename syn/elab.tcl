# ============================================================================
# elab.tcl : elaborate nmt_top and check its structure
# ============================================================================
yosys -import

read_slang -f $::env(NMT_FLIST) --top nmt_top
hierarchy -check -top nmt_top
yosys proc
flatten
opt_clean

# undriven, multiply driven and combinational loops
check -assert

# unintended latches
select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$sr}
