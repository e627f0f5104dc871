# Output path, output FIFO: every beat is read once, in the order written and unchanged (k-induction)
[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL ubf_pkg.sv ubf_ram_1r1w.sv ubf_output_fifo.sv ubf_formal_output_fifo.sv --top ubf_formal_output_fifo
prep -top ubf_formal_output_fifo
setundef -anyseq

[files]
rtl/pkg/ubf_pkg.sv
rtl/common/ubf_ram_1r1w.sv
rtl/output/ubf_output_fifo.sv
dv/formal/ubf_formal_output_fifo.sv
