# Clamp of the burst cap of a line that reads two blocks in the output writer to
# LineBurstBeats2, > against >=: at equality both keep the same value. Only the proof
# build's read buffer reaches the clamp, so both sides are elaborated with its
# configuration.
[gold]
read_slang -D SYNTHESIS --top ubf_output_writer -G Cfg=ubf_pkg::UBF_PROOF rtl/pkg/ubf_pkg.sv rtl/common/ubf_ram_1r1w.sv rtl/output/ubf_flop_fifo.sv rtl/output/ubf_output_fifo.sv rtl/output/ubf_output_packer.sv rtl/output/ubf_output_writer.sv
prep -top ubf_output_writer
memory_map

[gate]
read_slang -D SYNTHESIS --top ubf_output_writer -G Cfg=ubf_pkg::UBF_PROOF rtl/pkg/ubf_pkg.sv rtl/common/ubf_ram_1r1w.sv rtl/output/ubf_flop_fifo.sv rtl/output/ubf_output_fifo.sv rtl/output/ubf_output_packer.sv mutant/rtl/output/ubf_output_writer.sv
prep -top ubf_output_writer
memory_map

[strategy sat]
use sat
depth 5

[collect *]
join *
