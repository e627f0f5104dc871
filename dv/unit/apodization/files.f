rtl/pkg/ubf_pkg.sv
rtl/lane/ubf_apodization.sv
dv/unit/apodization/apodization_bench.sv
dv/common/tb_bench_verdict.sv
dv/unit/apodization/tb_apodization.sv
