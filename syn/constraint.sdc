# Unau-BF timing constraints, ASAP7 (times in ps).
current_design $::env(DESIGN_NAME)

set clk_period 1667
# The APB clock may have any ratio to clk up to 600 MHz, so it is timed at that rate
set pclk_period 1667

create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name pclk -period $pclk_period [get_ports pclk]

source $::env(UBF_APB_CROSSING_TCL)

set apb_inputs [get_ports {apb_req_i* presetn}]
set apb_outputs [get_ports {apb_resp_o*}]
set core_inputs [get_ports {axi_resp_i* afe_sample_i* afe_valid_i* trigger_i trigger_index_i* rst_n}]
set core_outputs [get_ports {axi_req_o* irq_o}]

# Separate minimum and maximum delays on every port
set_input_delay -max [expr $clk_period * 0.3] -clock clk $core_inputs
set_input_delay -min [expr $clk_period * 0.05] -clock clk $core_inputs
set_output_delay -max [expr $clk_period * 0.3] -clock clk $core_outputs
set_output_delay -min [expr $clk_period * 0.05] -clock clk $core_outputs
set_input_delay -max [expr $pclk_period * 0.3] -clock pclk $apb_inputs
set_input_delay -min [expr $pclk_period * 0.05] -clock pclk $apb_inputs
set_output_delay -max [expr $pclk_period * 0.3] -clock pclk $apb_outputs
set_output_delay -min [expr $pclk_period * 0.05] -clock pclk $apb_outputs
