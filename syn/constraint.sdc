# One clock at 333 MHz; ASAP7 times are in picoseconds
set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]

# Ports see a registered partner: 40% of the cycle outside, and at least 20 ps held
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr $clk_period * 0.4] -clock clk $data_inputs
set_input_delay -min 20 -clock clk $data_inputs
set_output_delay -max [expr $clk_period * 0.4] -clock clk [all_outputs]
set_output_delay -min -20 -clock clk [all_outputs]
