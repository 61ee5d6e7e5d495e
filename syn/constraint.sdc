# One clock at 333 MHz; ASAP7 times are in picoseconds
set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]

# Clock budget shared by every unit (syn/config.mk)
set insertion_wc $::env(JRT_CLOCK_INSERTION_WC)
set insertion_bc $::env(JRT_CLOCK_INSERTION_BC)
set skew_setup $::env(JRT_UNIT_SKEW_SETUP)
set skew_hold $::env(JRT_UNIT_SKEW_HOLD)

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

# Skew between units, only on paths that leave or enter the unit
foreach {from to} {partner_launch clk clk partner_capture partner_launch partner_capture} {
  set_clock_uncertainty -setup $skew_setup -from [get_clocks $from] -to [get_clocks $to]
  set_clock_uncertainty -hold $skew_hold -from [get_clocks $from] -to [get_clocks $to]
}

# Ports see a registered partner: 40% of the cycle outside, and at least 20 ps held
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr $clk_period * 0.4] -clock partner_launch $data_inputs
set_input_delay -min 20 -clock partner_launch $data_inputs
set_output_delay -max [expr $clk_period * 0.4] -clock partner_capture [all_outputs]
set_output_delay -min -20 -clock partner_capture [all_outputs]
