rtl/pkg/ubf_pkg.sv
rtl/common/ubf_ram_1r1w.sv
rtl/output/ubf_flop_fifo.sv
rtl/output/ubf_output_fifo.sv
rtl/output/ubf_output_packer.sv
rtl/output/ubf_output_writer.sv
rtl/output/ubf_axi_master.sv
dv/unit/output_path/output_path_harness.sv
dv/unit/output_path/tb_output_path.sv
