rtl/pkg/ubf_pkg.sv
rtl/lane/ubf_delay_pkg.sv
rtl/common/ubf_mult.sv
rtl/common/ubf_ram_1r1w.sv
rtl/lane/ubf_delay_engine.sv
rtl/lane/ubf_delay_init.sv
rtl/lane/ubf_beam_geometry.sv
dv/unit/delay_large/tb_delay_bench.sv
dv/unit/delay_large/tb_delay_large.sv
