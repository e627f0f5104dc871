rtl/pkg/ubf_pkg.sv
rtl/output/ubf_flop_fifo.sv
rtl/output/ubf_axi_master.sv
dv/unit/axi_master/tb_axi_master.sv
