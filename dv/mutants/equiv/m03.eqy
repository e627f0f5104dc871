# Header merge with <= for <: when the stored and own valid counts are equal, both arms
# of the select give the same count, so the change is combinational and equivalent.
[gold]
read_slang -D SYNTHESIS --top ubf_compound rtl/pkg/ubf_pkg.sv rtl/common/ubf_ram_1r1w.sv rtl/output/ubf_flop_fifo.sv rtl/output/ubf_compound_record.sv rtl/output/ubf_compound_reader.sv rtl/output/ubf_wall_filter.sv rtl/output/ubf_compound_lines.sv rtl/output/ubf_compound_doppler.sv rtl/output/ubf_compound.sv
prep -top ubf_compound

[gate]
read_slang -D SYNTHESIS --top ubf_compound rtl/pkg/ubf_pkg.sv rtl/common/ubf_ram_1r1w.sv rtl/output/ubf_flop_fifo.sv rtl/output/ubf_compound_record.sv rtl/output/ubf_compound_reader.sv rtl/output/ubf_wall_filter.sv rtl/output/ubf_compound_lines.sv rtl/output/ubf_compound_doppler.sv mutant/rtl/output/ubf_compound.sv
prep -top ubf_compound

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr

# The bits of a net are proved together, so the proof runs as a few hundred partitions
# instead of one for every bit
[collect *]
join *
