# Output path, AXI master write side: beats reach W once, in order and unchanged, and every command is answered once, in order (k-induction)
[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL ubf_pkg.sv ubf_flop_fifo.sv ubf_axi_master.sv ubf_formal_axi_write.sv --top ubf_formal_axi_write
prep -top ubf_formal_axi_write

[files]
rtl/pkg/ubf_pkg.sv
rtl/output/ubf_flop_fifo.sv
rtl/output/ubf_axi_master.sv
dv/formal/ubf_formal_axi_write.sv
