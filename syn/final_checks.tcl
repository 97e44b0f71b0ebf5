# ROUTED NETS
set signal_nets 0
set open_nets 0
foreach net [[ord::get_db_block] getNets] {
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

# SLACK AT EVERY CORNER
set report [open $::env(REPORTS_DIR)/final_checks.txt w]
puts $report "signal_nets $signal_nets"
puts $report "open_nets $open_nets"
foreach corner $::env(CORNERS) {
  puts $report [format "%s_setup %.1f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "%s_hold %.1f" $corner [worst_slack -min -corner $corner]]
}
close $report
