# A valid tap read that covers the watched sample returns it (proof build)
[options]
mode prove
depth 20

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -G CheckData=1 ubf_pkg.sv ubf_ram_1r1w.sv ubf_sample_buffer.sv ubf_formal_sample_buffer.sv --top ubf_formal_sample_buffer
prep -top ubf_formal_sample_buffer
techmap t:$shiftx
opt_clean
setundef -anyseq
chformal -assert2assume c:ring_state_linked c:valid_tap_in_ring c:ram_read_write_apart c:write_of_newest_frame c:read_of_tap_words c:taps_from_read_words

[files]
rtl/pkg/ubf_pkg.sv
rtl/common/ubf_ram_1r1w.sv
rtl/lane/ubf_sample_buffer.sv
dv/formal/ubf_formal_sample_buffer.sv
