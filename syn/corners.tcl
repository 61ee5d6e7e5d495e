# Routed timing at each corner, with the parasitics extracted by the final step
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# A clock gate latch that borrows time reads zero slack and hides the
# flip-flop figure, so the worst setup slack to edge-triggered flip-flops
# is printed beside the overall one.
set endpoints [all_registers -edge_triggered -data_pins]

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  set line "corner $corner"
  foreach {check min_max} {setup max hold min} {
    append line " ${check}_ws [sta::format_time [sta::worst_slack_scene $corner $min_max] 1]"
    append line " ${check}_tns [sta::format_time [sta::total_negative_slack_scene_cmd $corner $min_max] 1]"
  }
  set path [find_timing_paths -path_delay max -to $endpoints -scenes $corner]
  if { $path == "" } {
    append line " flop_setup_ws none"
  } else {
    append line " flop_setup_ws [format %.1f [get_property $path slack]]"
  }
  puts $report $line
  puts $line
}
close $report
