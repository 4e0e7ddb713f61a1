# ============================================================================
# cts_repair.tcl : timing repair after the clock tree
# ============================================================================
# Sourced by the flow after clock tree synthesis, in place of its own repair
# (SKIP_CTS_REPAIR_TIMING). A unit laid out alone has every neighbour behind
# a port whose minimum input delay is taken from the ideal clock edge, while
# its own flops see the propagated clock, so each input bit needs a few
# hundred picoseconds of hold delay. That takes more buffers than the
# resizer's default share of 20% of the instances, so the share is raised.
# The margins and the repair of setup are the flow's own.
repair_timing_helper -max_buffer_percent 80

set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed after the clock tree repair: $msg"
}
check_placement -verbose
