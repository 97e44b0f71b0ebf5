# ROUTED NETS
set block [ord::get_db_block]
set signal_nets 0
set open_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr open_nets
  }
}

# MACROS AND CORE AREA
set macros 0
set placed_macros 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  incr macros
  if {[$inst getPlacementStatus] in {PLACED LOCKED FIRM COVER}} {
    incr placed_macros
  }
}
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

# SLACK AT EVERY CORNER
set report [open $::env(REPORTS_DIR)/final_checks.txt w]
puts $report "signal_nets $signal_nets"
puts $report "open_nets $open_nets"
puts $report "macros $macros"
puts $report "placed_macros $placed_macros"
puts $report [format "core_area %.0f" $core_area]
foreach corner $::env(CORNERS) {
  puts $report [format "%s_setup %.1f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "%s_hold %.1f" $corner [worst_slack -min -corner $corner]]
  set output_path [find_timing_paths -path_delay min -corner $corner -to [all_outputs]]
  puts $report [format "%s_output_hold %.1f" $corner [get_property $output_path slack]]
}
close $report
