# ============================================================================
# elab.tcl : elaborate nmt_top and check its structure
# ============================================================================
yosys -import

read_slang -f $::env(NMT_FLIST) --top nmt_top
hierarchy -check -top nmt_top
yosys proc
flatten
opt_clean

# unintended latches
select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$sr}

# The loop search of check costs the square of a cell's port width, so the
# row-wide cells of the list engines are cut into slices first.
techmap -map syn/elab_split.v
opt_clean

# undriven, multiply driven and combinational loops
check -assert
