# Routed timing at each corner, with the parasitics extracted by the final step
file delete -force $::env(REPORTS_DIR)/6_corners.rpt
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

proc slack_figures { corner } {
  set line ""
  foreach {check min_max} {setup max hold min} {
    append line " ${check}_ws [sta::format_time [sta::worst_slack_scene $corner $min_max] 1]"
    append line " ${check}_tns [sta::format_time [sta::total_negative_slack_scene_cmd $corner $min_max] 1]"
  }
  set path [find_timing_paths -path_delay max -to $::endpoints -scenes $corner]
  if { $path == "" } {
    append line " flop_setup_ws none"
  } else {
    append line " flop_setup_ws [format %.1f [get_property $path slack]]"
  }
  return $line
}

# Earliest and latest rising edge at the clock pins of the unit's flip-flops
# and macros
proc clock_insertion { corner } {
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
  return [list $earliest $latest]
}

set lines {}

# The flow's own view: this tree unpadded against partners on the target
foreach corner $::env(CORNERS) {
  lappend lines "corner $corner[slack_figures $corner]"
}

# Own tree against the target
foreach corner $::env(CORNERS) {
  lassign [clock_insertion $corner] earliest latest
  set insertion($corner) $latest
  lappend lines "insertion $corner min $earliest max $latest target $::env(JRT_CLOCK_INSERTION_$corner)\
 skew $::env(JRT_UNIT_SKEW_$corner)"
}

# Joined view. The joined block pads every tree at its root up to the
# target, so each corner is timed with clk late by the target less this
# unit's latest arrival there, and with both partners exactly on that
# corner's target. The same padding serves setup and hold, which leaves
# paths inside the unit as they were. The skew figure of the corner covers
# a partner's spread below the target in both checks. A tree over the
# target is not padded (and fails the insertion check).
foreach corner $::env(CORNERS) {
  set target $::env(JRT_CLOCK_INSERTION_$corner)
  set skew $::env(JRT_UNIT_SKEW_$corner)
  set padding [expr { max(0.0, $target - $insertion($corner)) }]
  set_clock_latency -source $padding [get_clocks clk]
  set_clock_latency -source $target [get_clocks {partner_launch partner_capture}]
  foreach {from to} {partner_launch clk clk partner_capture partner_launch partner_capture} {
    set_clock_uncertainty $skew -from [get_clocks $from] -to [get_clocks $to]
  }
  lappend lines [format "padded %s padding %.1f%s" $corner $padding [slack_figures $corner]]
}

# Written only once every figure is in, because a script error does not
# fail the flow's run target
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach line $lines {
  puts $report $line
  puts $line
}
close $report
