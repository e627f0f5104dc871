rtl/pkg/ubf_pkg.sv
rtl/common/ubf_ram_1r1w.sv
rtl/output/ubf_flop_fifo.sv
rtl/output/ubf_output_fifo.sv
rtl/output/ubf_output_packer.sv
rtl/output/ubf_output_writer.sv
rtl/output/ubf_compound_record.sv
rtl/output/ubf_compound_reader.sv
rtl/output/ubf_wall_filter.sv
rtl/output/ubf_compound_lines.sv
rtl/output/ubf_compound_doppler.sv
rtl/output/ubf_compound.sv
rtl/output/ubf_axi_master.sv
dv/common/tb_bench_verdict.sv
dv/unit/compound/compound_harness.sv
dv/unit/compound/tb_compound.sv
