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

# Worst path from the reset to an output port, through the port gates that
# hold outputs low in reset without a flop. A unit alone takes port_hold too.
set reset_ports [get_ports -quiet {rst_n port_hold}]
if { [llength $reset_ports] } {
  set reset_path [find_timing_paths -path_delay max -from $reset_ports -to [all_outputs]]
  if { $reset_path == "" } {
    puts "port path from reset none"
  } else {
    puts [format "port path from reset %.1f from %s to %s" [get_property $reset_path slack] \
      [get_full_name [get_property $reset_path startpoint]] \
      [get_full_name [get_property $reset_path endpoint]]]
  }
}

# Worst path ending in each kept module of a hierarchical netlist
set module_pins [dict create]
foreach pin $flops {
  set parts [split [get_full_name $pin] /]
  if { [llength $parts] > 2 } {
    dict lappend module_pins [join [lrange $parts 0 end-2] /] $pin
  }
}
foreach instance [lsort [dict keys $module_pins]] {
  set path [find_timing_paths -path_delay max -to [dict get $module_pins $instance]]
  if { $path == "" } {
    puts "module $instance no constrained path"
    continue
  }
  puts [format "module %s worst %.1f from %s to %s" $instance [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
