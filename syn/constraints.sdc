# ============================================================================
# constraints.sdc : clock and port timing for every build
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
# 425 MHz, in ps
set clk_period 2353

create_clock -name clk -period $clk_period [get_ports clk]

# ----------------------------------------------------------------------------
# Port budget
# ----------------------------------------------------------------------------
# The neighbours are registered at their ports. A maximum delay gives the
# outside 30% of the period, a minimum input delay is the fastest clock to
# output of a neighbour flop, and a negative minimum output delay is the hold
# time that the receiving flop needs.
set input_max   706
set input_min    20
set output_max  706
set output_min  -20

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk -max $input_max  $data_inputs
set_input_delay  -clock clk -min $input_min  $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------
# The pause inputs are asynchronous and go straight to the first stage of the
# nmt_sync wrapper. Their port delays are replaced by zero, so that the bound
# starts at the pin, and the path to that stage is held within one period. A
# change at the pin is then captured by the edge that ends its cycle or by the
# next one, as the block specification's pause reaction time requires. Unit
# builds have no pause inputs.
set pause_inputs [get_ports -quiet xoff]
if {[llength $pause_inputs] > 0} {
  set_input_delay -clock clk -max 0 $pause_inputs
  set_input_delay -clock clk -min 0 $pause_inputs
  set_max_delay -ignore_clock_latency -from $pause_inputs $clk_period
}
