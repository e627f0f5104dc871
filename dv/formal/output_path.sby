# Output path on the proof build: no output word is lost or duplicated (bounded, 24 cycles)
# The run takes 3 to 9 minutes on two cores and far longer when other jobs
# take most of them, so the limit is an hour.
[options]
mode bmc
depth 24
timeout 3600

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS ubf_pkg.sv ubf_ram_1r1w.sv ubf_flop_fifo.sv ubf_output_fifo.sv ubf_output_packer.sv ubf_output_writer.sv ubf_axi_master.sv ubf_formal_output_path.sv --top ubf_formal_output_path
prep -top ubf_formal_output_path

[files]
rtl/pkg/ubf_pkg.sv
rtl/common/ubf_ram_1r1w.sv
rtl/output/ubf_flop_fifo.sv
rtl/output/ubf_output_fifo.sv
rtl/output/ubf_output_packer.sv
rtl/output/ubf_output_writer.sv
rtl/output/ubf_axi_master.sv
dv/formal/ubf_formal_output_path.sv
