# Worst slack at every corner and unrouted nets of a finished unit
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set report [open $::env(REPORTS_DIR)/7_corners.rpt w]
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set slack [expr {[sta::worst_slack_scene $scene $min_max] * 1e12}]
    puts $report [format "corner %s %s %.1f" $corner $check $slack]
  }
}

# A signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins > 1 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $report "unrouted nets $unrouted"
close $report

# Worst paths for the designers
set paths $::env(REPORTS_DIR)/7_corner_paths.rpt
close [open $paths w]
foreach corner $::env(CORNERS) {
  foreach min_max {max min} {
    report_checks -path_delay $min_max -scenes $corner -group_path_count 3 \
      -fields {fanout cap slew} >> $paths
  }
}
