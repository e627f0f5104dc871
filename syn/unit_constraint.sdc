# Unau-BF unit timing constraints, ASAP7 (times in ps).
current_design $::env(DESIGN_NAME)

set clk_period 1667
# The APB clock may have any ratio to clk up to 600 MHz, so it is timed at that rate
set pclk_period 1667

create_clock -name clk -period $clk_period [get_ports clk]

set unit_inputs [all_inputs -no_clocks]
set_input_delay -max [expr $clk_period * 0.2] -clock clk $unit_inputs
set_input_delay -min [expr $clk_period * 0.05] -clock clk $unit_inputs
set_output_delay -max [expr $clk_period * 0.2] -clock clk [all_outputs]
set_output_delay -min [expr $clk_period * 0.05] -clock clk [all_outputs]

# Only the APB bridge has the pclk side. These delays replace the clk ones set above on
# the same ports.
if {[llength [get_ports -quiet pclk]] > 0} {
  create_clock -name pclk -period $pclk_period [get_ports pclk]
  source $::env(UBF_APB_CROSSING_TCL)
  set apb_inputs [get_ports {apb_req_i* presetn}]
  set apb_outputs [get_ports {apb_resp_o*}]
  set_input_delay -max [expr $pclk_period * 0.2] -clock pclk $apb_inputs
  set_input_delay -min [expr $pclk_period * 0.05] -clock pclk $apb_inputs
  set_output_delay -max [expr $pclk_period * 0.2] -clock pclk $apb_outputs
  set_output_delay -min [expr $pclk_period * 0.05] -clock pclk $apb_outputs
}

# The reset trees are not buffered before placement, so the resets are left untimed here.
set_false_path -from [get_ports -quiet {rst_n presetn}]
