rtl/pkg/ubf_pkg.sv
rtl/lane/ubf_delay_pkg.sv
rtl/common/ubf_ram_1r1w.sv
rtl/lane/ubf_apodization.sv
dv/unit/apodization/apodization_bench.sv
dv/common/tb_bench_verdict.sv
dv/unit/apodization/tb_apodization.sv
