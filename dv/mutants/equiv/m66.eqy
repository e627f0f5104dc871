# Group cap of a one-block read in the compounding reader, GroupBeats1 + first against
# GroupBeats1 - first. The proof build's read buffer keeps GroupBeats1 at 16, and the
# burst cap never exceeds 16 on its way here, so the assignment is never reached. Only
# that build reaches the group caps at all, so both sides are elaborated with its
# configuration.
[gold]
read_slang -D SYNTHESIS --top ubf_compound -G Cfg=ubf_pkg::UBF_PROOF rtl/pkg/ubf_pkg.sv rtl/common/ubf_ram_1r1w.sv rtl/output/ubf_flop_fifo.sv rtl/output/ubf_compound_record.sv rtl/output/ubf_compound_reader.sv rtl/output/ubf_wall_filter.sv rtl/output/ubf_compound_lines.sv rtl/output/ubf_compound_doppler.sv rtl/output/ubf_compound.sv
prep -top ubf_compound
memory_map

[gate]
read_slang -D SYNTHESIS --top ubf_compound -G Cfg=ubf_pkg::UBF_PROOF rtl/pkg/ubf_pkg.sv rtl/common/ubf_ram_1r1w.sv rtl/output/ubf_flop_fifo.sv rtl/output/ubf_compound_record.sv mutant/rtl/output/ubf_compound_reader.sv rtl/output/ubf_wall_filter.sv rtl/output/ubf_compound_lines.sv rtl/output/ubf_compound_doppler.sv rtl/output/ubf_compound.sv
prep -top ubf_compound
memory_map

[strategy sat]
use sat
depth 5

[collect *]
join *
