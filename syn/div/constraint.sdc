# One clock at 333 MHz; ASAP7 library times are in picoseconds
current_design jrt_div_engine

set clk_period 3000
set io_max [expr {$clk_period * 0.2}]
set io_min 20

create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]
