rtl/pkg/ubf_pkg.sv
rtl/output/ubf_wall_filter.sv
dv/common/tb_bench_verdict.sv
dv/unit/wall_filter/tb_wall_filter.sv
