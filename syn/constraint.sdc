# One clock at 333 MHz; ASAP7 times are in picoseconds
set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]

# Clock budget shared by every unit (syn/config.mk)
set insertion_wc $::env(JRT_CLOCK_INSERTION_WC)
set insertion_bc $::env(JRT_CLOCK_INSERTION_BC)
set skew_wc $::env(JRT_UNIT_SKEW_WC)
set skew_bc $::env(JRT_UNIT_SKEW_BC)

# Before clock tree synthesis the tree is taken to be on target. Once the
# clock is propagated this ideal latency no longer applies.
set_clock_latency $insertion_wc [get_clocks clk]

# Partner units, one clock that launches into our inputs and one that
# captures our outputs, each on a tree at the target
create_clock -name partner_launch -period $clk_period
create_clock -name partner_capture -period $clk_period

# OpenSTA takes the -max latency for a launch in a setup check and the -min
# latency for a capture, and the other way round in a hold check. The slow
# corner's figure must reach setup and the fast corner's figure must reach
# hold, so the capturing partner gets its -min above its -max on purpose.
# The latency is source latency, because clock tree synthesis marks every
# clock propagated, and that drops a virtual clock's network latency.
set_clock_latency -source -max $insertion_wc [get_clocks partner_launch]
set_clock_latency -source -min $insertion_bc [get_clocks partner_launch]
set_clock_latency -source -min $insertion_wc [get_clocks partner_capture]
set_clock_latency -source -max $insertion_bc [get_clocks partner_capture]

# Skew between units, only on paths that leave or enter the unit. With one
# SDC for both corners, setup takes the WC figure and hold the BC figure.
foreach {from to} {partner_launch clk clk partner_capture partner_launch partner_capture} {
  set_clock_uncertainty -setup $skew_wc -from [get_clocks $from] -to [get_clocks $to]
  set_clock_uncertainty -hold $skew_bc -from [get_clocks $from] -to [get_clocks $to]
}

# Port budgets. Every port leaves 40% of the cycle to the partner, which
# holds when the partner registers the port. A path that runs through logic
# in two units can use 60% of the cycle in each, and no unit check sees the
# sum.
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $::env(JRT_PORT_DELAY_MAX) -clock partner_launch $data_inputs
set_input_delay -min $::env(JRT_PORT_INPUT_HOLD) -clock partner_launch $data_inputs
set_output_delay -max $::env(JRT_PORT_DELAY_MAX) -clock partner_capture [all_outputs]
set_output_delay -min $::env(JRT_PORT_OUTPUT_HOLD) -clock partner_capture [all_outputs]

# Port electrical view
set_driving_cell -lib_cell $::env(JRT_PORT_DRIVER) -pin Y \
  -input_transition_rise $::env(JRT_PORT_DRIVER_SLEW) \
  -input_transition_fall $::env(JRT_PORT_DRIVER_SLEW) $data_inputs
set_load $::env(JRT_PORT_LOAD) [all_outputs]
