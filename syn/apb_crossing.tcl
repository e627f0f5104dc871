# Clock crossings of the APB bridge, sourced by every constraint file that creates pclk.

# Exception: clk and pclk are asynchronous. The group keeps -allow_paths because OpenSTA
# drops every path between asynchronous groups, the maximum delays below among them. Each
# crossing is therefore constrained here. A crossing not named here is timed as if the
# two clocks were synchronous, which keeps it constrained but does not flag it.
set_clock_groups -asynchronous -allow_paths -group {clk} -group {pclk}

proc apb_crossing_cells {patterns} {
  set cells [get_cells -quiet $patterns]
  if {[llength $cells] == 0} {
    error "APB crossing: no cell matches $patterns"
  }
  return $cells
}

# Exception: the phase bits and rst_n enter synchronizers, whose first stage may go metastable
set_false_path -from [apb_crossing_cells *u_apb_bridge.req_phase_q*] \
  -to [apb_crossing_cells *u_apb_bridge.u_req_sync.chain_q*]
set_false_path -from [apb_crossing_cells *u_apb_bridge.ack_phase_q*] \
  -to [apb_crossing_cells *u_apb_bridge.u_ack_sync.chain_q*]
set_false_path -from [get_ports rst_n] \
  -to [apb_crossing_cells {*u_apb_bridge.u_link_reset.* *u_apb_bridge.u_link_status.*}]

# Exception: the held access (pclk to clk) and the held answer (clk to pclk) are timed as
# data alone. Each is stable from before its phase bit flips until the bit has passed its
# synchronizer, at least one whole period of the receiving clock later, so half that period
# bounds the data path with room to spare. There is no hold relation between the clocks.
set apb_access_cells [apb_crossing_cells *u_apb_bridge.hold_*]
set apb_answer_cells [apb_crossing_cells {*u_apb_bridge.rsp_rdata_q* *u_apb_bridge.rsp_error_q*}]
set_max_delay -ignore_clock_latency -from $apb_access_cells -to [get_clocks clk] [expr {$clk_period / 2.0}]
set_false_path -hold -from $apb_access_cells -to [get_clocks clk]
set_max_delay -ignore_clock_latency -from $apb_answer_cells -to [get_clocks pclk] [expr {$pclk_period / 2.0}]
set_false_path -hold -from $apb_answer_cells -to [get_clocks pclk]
