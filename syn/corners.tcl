# Routed timing at each corner, with the parasitics extracted by the final step
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

# The project's constraints again, because the flow's own copy can have lost
# the partner clocks' latency. Only the real clock is propagated.
read_sdc $::env(SDC_FILE)
set_propagated_clock [get_clocks clk]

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

# Clock tree insertion delay, earliest and latest rising edge at the clock
# pins of the unit's flip-flops and macros, against the target of
# syn/config.mk
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_clock_latency -clocks [get_clocks clk] -scenes $corner -include_internal_latency -digits 1
  set text [sta::redirect_string_end]
  set section ""
  set found 0
  foreach row [split $text "\n"] {
    if { [regexp {^(rise|fall) -> (rise|fall)} $row section] } {
      continue
    }
    if { $section == "rise -> rise"
         && [regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\s*$} $row -> earliest latest] } {
      set found 1
    }
  }
  if { !$found } {
    puts $text
    error "no rising clock latency at corner $corner"
  }
  set line "insertion $corner min $earliest max $latest target $::env(JRT_CLOCK_INSERTION_$corner)"
  puts $report $line
  puts $line
}
close $report
