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

report_checks -path_delay max -group_path_count 5000 -endpoint_path_count 1 -format summary
report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew}
report_tns -max
report_worst_slack -max
