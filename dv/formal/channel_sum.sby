# Channel sum on the proof build: the per-beam accumulators cannot overflow (unbounded, PDR).
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL ubf_pkg.sv ubf_channel_sum.sv channel_sum_formal.sv --top channel_sum_formal
prep -top channel_sum_formal

[files]
rtl/pkg/ubf_pkg.sv
rtl/back/ubf_channel_sum.sv
dv/formal/channel_sum_formal.sv
