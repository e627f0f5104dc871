# Setup timing of a synthesized netlist at one corner, before placement.
# Environment: LIB_FILES, NETLIST, DESIGN_NAME, SDC_FILE.
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# The reset trees are not buffered before placement, so only data pins are timed
set_false_path -from [get_ports -quiet {rst_n presetn}]
set sta_recovery_removal_checks_enabled 0

report_tns -max
report_worst_slack -max

# Worst path into each unit, by the register data pins it contains. The lanes
# are alike, so lane 0 stands for all of them.
set unit_pins [dict create]
foreach pin [all_registers -edge_triggered -data_pins] {
  set name [get_full_name $pin]
  if { [regexp {^(?:u_top\.)?(g_lane\[(\d+)\]\.)?([^./]+)} $name match lane index unit] } {
    if { $lane ne "" && $index ne "0" } {
      continue
    }
    dict lappend unit_pins $unit $pin
  }
}
foreach unit [lsort [dict keys $unit_pins]] {
  puts "Unit: $unit"
  report_checks -path_delay max -to [dict get $unit_pins $unit] -format summary
}
puts "Units: end"

report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew}
