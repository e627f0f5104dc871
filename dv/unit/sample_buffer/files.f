rtl/pkg/ubf_pkg.sv
rtl/common/ubf_ram_1r1w.sv
rtl/lane/ubf_sample_buffer.sv
dv/unit/sample_buffer/sample_buffer_bench.sv
dv/common/tb_bench_verdict.sv
dv/unit/sample_buffer/tb_sample_buffer.sv
