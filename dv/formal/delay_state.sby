# The state a delay engine reads for a slot is the one written back for it one period earlier or the load (proof build)
[options]
mode prove
depth 14

[engines]
smtbmc yices

# The write-back data registers are cut to free values, so the proof holds for
# any result the loop computes and the solver does not see through the search.
[script]
read_slang -D SYNTHESIS -D FORMAL -G CheckState=1 -G CheckIdle=0 ubf_pkg.sv ubf_delay_pkg.sv ubf_ram_1r1w.sv ubf_delay_engine.sv ubf_formal_delay_state.sv --top ubf_formal_delay_state
prep -top ubf_formal_delay_state
flatten
cutpoint w:u_dut.write_term_q w:u_dut.write_tap_q w:u_dut.write_offset_q w:u_dut.write_pair_q
opt_clean
setundef -anyseq

[files]
rtl/pkg/ubf_pkg.sv
rtl/lane/ubf_delay_pkg.sv
rtl/common/ubf_ram_1r1w.sv
rtl/lane/ubf_delay_engine.sv
dv/formal/ubf_formal_delay_state.sv
