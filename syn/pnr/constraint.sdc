# Unau-BF unit constraints for placement and routing, ASAP7 (times in ps)
current_design $::env(DESIGN_NAME)

set clk_period 1667

# The APB clock may have any ratio to clk, so it is timed at the core clock,
# which bounds every APB clock up to 600 MHz.
set pclk_period 1667

create_clock -name clk -period $clk_period [get_ports clk]

# Unit ports
set unit_inputs [all_inputs -no_clocks]
set unit_outputs [all_outputs]
set_input_delay -max [expr $clk_period * 0.2] -clock clk $unit_inputs
set_input_delay -min [expr $clk_period * 0.05] -clock clk $unit_inputs
set_output_delay -max [expr $clk_period * 0.2] -clock clk $unit_outputs
set_output_delay -min [expr $clk_period * 0.05] -clock clk $unit_outputs

# APB side, where the unit has one
if {[llength [get_ports -quiet pclk]] > 0} {
  create_clock -name pclk -period $pclk_period [get_ports pclk]

  # Exception: clk and pclk are asynchronous. Only the bridge's stored access
  # and its phase bits cross, the phase bits through ubf_sync, and the access
  # is held stable while its request is open.
  set_clock_groups -asynchronous -group {clk} -group {pclk}

  set apb_inputs [get_ports {apb_req_i* presetn}]
  set apb_outputs [get_ports {apb_resp_o*}]
  set_input_delay -max [expr $pclk_period * 0.2] -clock pclk $apb_inputs
  set_input_delay -min [expr $pclk_period * 0.05] -clock pclk $apb_inputs
  set_output_delay -max [expr $pclk_period * 0.2] -clock pclk $apb_outputs
  set_output_delay -min [expr $pclk_period * 0.05] -clock pclk $apb_outputs
}
