lassign $argv build top out ref
set root [file normalize [file dirname [info script]]/..]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
file mkdir $out

# LIBRARIES
# Cells come first because the first library sets the time unit. The set and
# the barred cells follow the platform's WC corner, which the layout times.
# The macros are those that the layout config lists.
set libs {}
foreach cells {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
    OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend libs $lib_dir/asap7sc7p5t_$cells
}
if {![info exists ::env(MACROS)] || [string trim $::env(MACROS)] eq ""} {
  error "MACROS must list the RAM macros of syn/config.mk"
}
foreach macro $::env(MACROS) {
  lappend libs $lib_dir/$macro.lib
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$libs

# SOURCES
# The build's file list comes first, with the shared list of units after -F.
# Units that are not listed yet are found by module name in rtl/.
proc read_list {path} {
  set files {}
  set list [open $path]
  foreach line [split [read $list] "\n"] {
    set line [string trim $line]
    if {[regexp {^-[Ff]\s+(\S+)$} $line -> nested]} {
      lappend files {*}[read_list [file join [file dirname $path] $nested]]
    } elseif {$line ne "" && ![string match "#*" $line] && ![string match "+*" $line]} {
      lappend files [file join [file dirname $path] $line]
    }
  }
  close $list
  return $files
}
set files [read_list $root/rtl/lbo_$build.f]
read_rtl -top $top -define SYNTHESIS=1 -ignore_assertions -library_dir $root/rtl {*}$files

# Registers keep their polarity so that the layout can be proved against the RTL.
set_design_rules -same_polarity
set_thread_count [expr {[info exists ::env(THREADS)] ? $::env(THREADS) : 3}]
read_sdc $root/syn/lbo.sdc

# The layout build also keeps its stages and writes the RTL as the reference
# for the equivalence check.
if {$ref eq "ref"} {
  synthesize -effort medium -stages $out/stages
  write_reference -findings $out/ref.found $out/ref.v
} else {
  synthesize -effort medium
}

# REPORTS
write_verilog $out/$top.v
report_results > $out/results.rpt
report_estimate -path_count 2 > $out/estimate.rpt
report_checks -path_count 5 -format full > $out/timing.rpt
report_design_area > $out/area.rpt
report_cell_usage > $out/cells.rpt

# The estimate's worst path has wires and a clock tree, report_checks an ideal
# clock with wires by fan-out. Both go into the summary.
set estimate [open $out/estimate.rpt]
set estimate_slack {}
foreach line [split [read $estimate] "\n"] {
  if {[regexp {^Path from .* slack (-?[0-9.]+)$} $line -> slack]} {
    lappend estimate_slack $slack
  }
}
close $estimate
set estimate_slack [expr {[llength $estimate_slack] ? [tcl::mathfunc::min {*}$estimate_slack] : "none"}]

set summary [open $out/summary.txt w]
puts $summary [format "%s %s: %d cells, worst setup slack %s ps by the layout estimate, %.0f ps with an ideal clock (period 2604 ps)" \
  $top $build [llength [get_cells -hierarchical *]] $estimate_slack [worst_slack -max]]
close $summary
