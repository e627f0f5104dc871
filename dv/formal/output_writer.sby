# Output path, writer: no beat read from an empty FIFO, and the marker leaves towards the AXI master once (k-induction)
[options]
mode prove
depth 2
timeout 1800

[engines]
smtbmc yices

# The packer's outputs and the FIFO's are cut to free values, which the
# harness ties to what output_packer.sby and output_fifo.sby prove of them.
[script]
read_slang -D SYNTHESIS -D FORMAL ubf_pkg.sv ubf_ram_1r1w.sv ubf_flop_fifo.sv ubf_output_fifo.sv ubf_output_packer.sv ubf_output_writer.sv ubf_formal_output_writer.sv --top ubf_formal_output_writer
prep -top ubf_formal_output_writer
flatten
cutpoint w:u_dut.start_valid w:u_dut.start_ctx w:u_dut.beat_valid w:u_dut.beat_ctx w:u_dut.beat_last w:u_dut.beat_window_error w:u_dut.beat_data
cutpoint w:u_dut.fifo_rdata w:u_dut.fifo_full w:u_dut.fifo_empty
opt_clean
setundef -anyseq
opt -fast

[files]
rtl/pkg/ubf_pkg.sv
rtl/common/ubf_ram_1r1w.sv
rtl/output/ubf_flop_fifo.sv
rtl/output/ubf_output_fifo.sv
rtl/output/ubf_output_packer.sv
rtl/output/ubf_output_writer.sv
dv/formal/ubf_formal_output_writer.sv
