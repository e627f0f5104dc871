# Output path, compounding engine with Doppler members: every command on AW once, a filtered member's twice (raw, then its copy), in order, and one response per command after both B responses with the errors ORed (k-induction)
[options]
mode prove
depth 2
timeout 1800

[engines]
smtbmc bitwuzla

# The engine's read side and slot record are cut to free values, which only
# time the write path here, and so is its registered beat ready, which only
# times the order queue's pops and so the command ready.
[script]
read_slang -D SYNTHESIS -D FORMAL ubf_pkg.sv ubf_ram_1r1w.sv ubf_flop_fifo.sv ubf_compound_record.sv ubf_compound_reader.sv ubf_wall_filter.sv ubf_compound_lines.sv ubf_compound_doppler.sv ubf_compound.sv ubf_formal_output_doppler.sv --top ubf_formal_output_doppler
prep -top ubf_formal_output_doppler
flatten
cutpoint w:u_dut.lines_head w:u_dut.lines_empty w:u_dut.lines_push w:u_dut.buffer_rdata w:u_dut.buffered_q w:u_dut.continues_q w:u_dut.mismatch_q w:u_dut.read_error_q w:u_dut.stored_valid_q w:u_dut.stored_flags_q w:u_dut.counted_q w:u_dut.line_base_q w:u_dut.angle_sequence w:u_dut.reader_busy
cutpoint w:u_dut.record_pending w:u_dut.record_continues w:u_dut.record_history w:u_dut.record_busy
cutpoint w:u_dut.beat_room_q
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
dv/formal/ubf_formal_output_doppler.sv
