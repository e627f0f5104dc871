rtl/pkg/ubf_pkg.sv
rtl/common/ubf_ram_1r1w.sv
rtl/back/ubf_sine_table.sv
rtl/common/ubf_mult.sv
rtl/back/ubf_dot_product.sv
rtl/back/ubf_iq_demod.sv
dv/unit/iq_demod/iq_demod_harness.sv
dv/common/tb_bench_verdict.sv
dv/unit/iq_demod/tb_iq_demod.sv
