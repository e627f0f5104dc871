# Compounding on the proof build: history reads of filtered Doppler members with T = 2 and 3 are reached, and reads and history reads after a hold (cover)
[options]
mode cover
depth 30
timeout 1200

[engines]
smtbmc yices

# The read buffer's room is cut to a free value, so a read may leave whether
# or not the buffer has space. That keeps the write path out of the induction,
# and the order of reads does not depend on it.
[script]
read_slang -D SYNTHESIS -D FORMAL -D COVER_RUN -D COVER_TAPS_2_3 ubf_pkg.sv ubf_ram_1r1w.sv ubf_flop_fifo.sv ubf_compound_record.sv ubf_compound_reader.sv ubf_wall_filter.sv ubf_compound_lines.sv ubf_compound_doppler.sv ubf_compound.sv ubf_formal_compound.sv --top ubf_formal_compound
prep -top ubf_formal_compound
flatten
cutpoint w:u_dut.u_reader.buffer_room
memory_map
opt_clean
setundef -anyseq
opt -fast

[files]
rtl/pkg/ubf_pkg.sv
rtl/common/ubf_ram_1r1w.sv
rtl/output/ubf_flop_fifo.sv
rtl/output/ubf_compound_record.sv
rtl/output/ubf_compound_reader.sv
rtl/output/ubf_wall_filter.sv
rtl/output/ubf_compound_lines.sv
rtl/output/ubf_compound_doppler.sv
rtl/output/ubf_compound.sv
dv/formal/ubf_formal_compound.sv
