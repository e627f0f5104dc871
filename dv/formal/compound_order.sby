# Compounding on the proof build: a read of a line never passes a write of an earlier line to its slot (bounded, 16 cycles)
[options]
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL ubf_pkg.sv ubf_ram_1r1w.sv ubf_flop_fifo.sv ubf_compound.sv ubf_formal_compound.sv --top ubf_formal_compound
prep -top ubf_formal_compound

[files]
rtl/pkg/ubf_pkg.sv
rtl/common/ubf_ram_1r1w.sv
rtl/output/ubf_flop_fifo.sv
rtl/output/ubf_compound.sv
dv/formal/ubf_formal_compound.sv
