# ============================================================================
# canonicalize.tcl : cut the row-wide cells before the flow's synthesis
# ============================================================================
# Sourced by the flow after it reads the design. The check pass inside the
# flow's synthesis costs the square of a cell's port width, so the row-wide
# multiplexers of the list engines are cut into slices first, as make elab
# does. The processes are turned into cells here so that theirs are cut too.
yosys proc
yosys techmap -map $::env(NMT_ROOT)/syn/elab_split.v
yosys opt_clean
