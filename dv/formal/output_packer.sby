# Output path, packer: every sample lands once in the beat and halfword of its place, and each line's beats lie between its start and its last beat (k-induction)
[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL ubf_pkg.sv ubf_output_packer.sv ubf_formal_output_packer.sv --top ubf_formal_output_packer
prep -top ubf_formal_output_packer

[files]
rtl/pkg/ubf_pkg.sv
rtl/output/ubf_output_packer.sv
dv/formal/ubf_formal_output_packer.sv
