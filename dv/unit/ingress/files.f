rtl/pkg/ubf_pkg.sv
rtl/common/ubf_ram_1r1w.sv
rtl/front/ubf_timebase.sv
rtl/front/ubf_test_pattern.sv
rtl/front/ubf_ingress.sv
dv/unit/ingress/ingress_harness.sv
dv/common/tb_bench_verdict.sv
dv/unit/ingress/tb_ingress.sv
