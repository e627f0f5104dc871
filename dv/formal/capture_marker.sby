# Output writer, capture lines: the header is issued only after the last data response of its line and carries the final OVERFLOW and WRITE_ERROR (k-induction)
[options]
mode prove
depth 2
timeout 3600

[engines]
smtbmc bitwuzla

# Same harness as capture_writer.sby, with the header properties asserted
# instead of the beat flow. The FIFO's outputs are cut as there.
[script]
read_slang -D SYNTHESIS -D FORMAL -G MarkerProof=1 ubf_pkg.sv ubf_ram_1r1w.sv ubf_flop_fifo.sv ubf_output_fifo.sv ubf_output_packer.sv ubf_output_writer.sv ubf_formal_capture_writer.sv --top ubf_formal_capture_writer
prep -top ubf_formal_capture_writer
flatten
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
dv/formal/ubf_formal_capture_writer.sv
