# Reset value 1 of expect_phase_q in the APB bridge. The flop is read only in ApbWait,
# which is entered only through a start that loads it, so its reset value never
# reaches a port. Each side starts from its own reset state (sim -w), and the pclk
# state machine stays unmatched so that one partition holds it whole for PDR.
[gold]
read_slang -D SYNTHESIS --top ubf_apb_bridge rtl/pkg/ubf_pkg.sv rtl/common/ubf_sync.sv rtl/common/ubf_reset_sync.sv rtl/ctrl/ubf_apb_bridge.sv
prep -top ubf_apb_bridge
sim -clock pclk -clock clk -resetn presetn -resetn rst_n -rstlen 4 -n 4 -w

[gate]
read_slang -D SYNTHESIS --top ubf_apb_bridge rtl/pkg/ubf_pkg.sv rtl/common/ubf_sync.sv rtl/common/ubf_reset_sync.sv mutant/rtl/ctrl/ubf_apb_bridge.sv
prep -top ubf_apb_bridge
sim -clock pclk -clock clk -resetn presetn -resetn rst_n -rstlen 4 -n 4 -w

[match *]
gold-nomatch apb_state_*
gold-nomatch expect_phase_*
gold-nomatch settle_q
gold-nomatch start
gold-nomatch respond*

[strategy pdr]
use sby
engine abc pdr
