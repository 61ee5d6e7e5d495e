# Timing of a synthesized netlist at one corner: LIBS, NETLIST, TOP and SDC come from the environment
foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)
report_checks -path_delay max -format full_clock_expanded -digits 1
report_checks -path_delay min -digits 1
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
report_tns -digits 1

# Flip-flop endpoints alone, so latch time borrowing in the clock-gate model is not the headline
set flops [all_registers -edge_triggered -data_pins]
set worst_path [find_timing_paths -path_delay max -to $flops]
puts "worst flop slack max [format %.1f [get_property $worst_path slack]]"
