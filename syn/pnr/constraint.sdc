# Unau-BF unit constraints for placement and routing, ASAP7 (times in ps)
current_design $::env(DESIGN_NAME)

set clk_period 1667

# The APB clock may have any ratio to clk up to 600 MHz, so it is timed at that rate
set pclk_period 1667

create_clock -name clk -period $clk_period [get_ports clk]

# Port delays are taken from the clock pin of one of the unit's own flip-flops.
# The register across a port sits in a neighbouring unit on the same clock tree,
# so after clock-tree synthesis it sees about the same insertion delay. Against
# the ideal clock edge every registered input failed hold by the whole insertion
# delay (about 120 to 160 ps), which no hold buffering of a real chip would need.
proc unit_reference_pin {clock} {
  foreach pin [all_registers -clock [get_clocks $clock] -edge_triggered -clock_pins] {
    if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
      return $pin
    }
  }
  error "no flip-flop of $clock to time the ports from"
}
set clk_reference [unit_reference_pin clk]

# Unit ports. The APB ports are left out here and get their pclk delays below, because
# OpenSTA crashes in its first timing update when a reference-pin input delay on a port
# is replaced by one on another clock.
set apb_ports [get_ports -quiet {apb_req_i* presetn apb_resp_o*}]
set unit_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[lsearch -exact $apb_ports $port] < 0} {
    lappend unit_inputs $port
  }
}
set unit_outputs {}
foreach port [all_outputs] {
  if {[lsearch -exact $apb_ports $port] < 0} {
    lappend unit_outputs $port
  }
}
set_input_delay -max [expr $clk_period * 0.2] -clock clk -reference_pin $clk_reference $unit_inputs
set_input_delay -min [expr $clk_period * 0.05] -clock clk -reference_pin $clk_reference $unit_inputs
set_output_delay -max [expr $clk_period * 0.2] -clock clk -reference_pin $clk_reference $unit_outputs
set_output_delay -min [expr $clk_period * 0.05] -clock clk -reference_pin $clk_reference $unit_outputs

# APB side, where the unit has one
if {[llength [get_ports -quiet pclk]] > 0} {
  create_clock -name pclk -period $pclk_period [get_ports pclk]

  source $::env(UBF_APB_CROSSING_TCL)

  set pclk_reference [unit_reference_pin pclk]
  set apb_inputs [get_ports {apb_req_i* presetn}]
  set apb_outputs [get_ports {apb_resp_o*}]
  set_input_delay -max [expr $pclk_period * 0.2] -clock pclk -reference_pin $pclk_reference $apb_inputs
  set_input_delay -min [expr $pclk_period * 0.05] -clock pclk -reference_pin $pclk_reference $apb_inputs
  set_output_delay -max [expr $pclk_period * 0.2] -clock pclk -reference_pin $pclk_reference $apb_outputs
  set_output_delay -min [expr $pclk_period * 0.05] -clock pclk -reference_pin $pclk_reference $apb_outputs
}
