# Output path, compounding engine's Doppler path: every beat on W once in its raw burst and, for a filtered member, once in its copy, in place (bounded)
[options]
mode bmc
depth 21
timeout 3600

[engines]
smtbmc bitwuzla

# The wall filter's data outputs are cut and tied by the harness to the
# filter arithmetic for h = [1, 0, 0, 0].
[script]
read_slang -D SYNTHESIS -D FORMAL ubf_pkg.sv ubf_ram_1r1w.sv ubf_flop_fifo.sv ubf_wall_filter.sv ubf_compound_doppler.sv ubf_formal_doppler_beats.sv --top ubf_formal_doppler_beats
prep -top ubf_formal_doppler_beats
flatten
cutpoint w:u_dut.filtered w:u_dut.filtered_saturated
memory_map
opt_clean
setundef -anyseq
opt -fast

[files]
rtl/pkg/ubf_pkg.sv
rtl/common/ubf_ram_1r1w.sv
rtl/output/ubf_flop_fifo.sv
rtl/output/ubf_wall_filter.sv
rtl/output/ubf_compound_doppler.sv
dv/formal/ubf_formal_doppler_beats.sv
