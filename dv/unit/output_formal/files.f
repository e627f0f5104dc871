rtl/pkg/ubf_pkg.sv
rtl/common/ubf_ram_1r1w.sv
rtl/output/ubf_flop_fifo.sv
rtl/output/ubf_output_fifo.sv
rtl/output/ubf_output_packer.sv
rtl/output/ubf_output_writer.sv
rtl/output/ubf_axi_master.sv
dv/formal/ubf_formal_output_path.sv
dv/unit/output_formal/tb_output_formal.sv
