rtl/pkg/ubf_pkg.sv
rtl/back/ubf_channel_sum.sv
dv/unit/channel_sum/channel_sum_harness.sv
dv/common/tb_bench_verdict.sv
dv/unit/channel_sum/tb_channel_sum.sv
