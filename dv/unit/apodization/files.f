rtl/pkg/ubf_pkg.sv
rtl/lane/ubf_apodization.sv
dv/unit/apodization/apodization_bench.sv
dv/unit/apodization/tb_apodization.sv
