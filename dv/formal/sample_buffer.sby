# A valid tap read returns samples that are written and not overwritten (proof build)
[options]
mode prove
depth 20

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -G CheckData=0 ubf_pkg.sv ubf_ram_1r1w.sv ubf_sample_buffer.sv ubf_formal_sample_buffer.sv --top ubf_formal_sample_buffer
prep -top ubf_formal_sample_buffer
techmap t:$shiftx
opt_clean
setundef -anyseq

[files]
rtl/pkg/ubf_pkg.sv
rtl/common/ubf_ram_1r1w.sv
rtl/lane/ubf_sample_buffer.sv
dv/formal/ubf_formal_sample_buffer.sv
