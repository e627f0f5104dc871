# A delay engine pass without a step or a load writes back the state it read (proof build)
[options]
mode prove
depth 14

[engines]
smtbmc yices

# The register file read data are cut to free values, so the proof holds for
# any word the files return.
[script]
read_slang -D SYNTHESIS -D FORMAL -G CheckState=0 -G CheckIdle=1 ubf_pkg.sv ubf_delay_pkg.sv ubf_ram_1r1w.sv ubf_delay_engine.sv ubf_formal_delay_state.sv --top ubf_formal_delay_state
prep -top ubf_formal_delay_state
flatten
cutpoint w:u_dut.state_rdata w:u_dut.pair_rdata
opt_clean
setundef -anyseq

[files]
rtl/pkg/ubf_pkg.sv
rtl/lane/ubf_delay_pkg.sv
rtl/common/ubf_ram_1r1w.sv
rtl/lane/ubf_delay_engine.sv
dv/formal/ubf_formal_delay_state.sv
