rtl/pkg/ubf_pkg.sv
rtl/lane/ubf_delay_pkg.sv
rtl/common/ubf_ram_1r1w.sv
rtl/common/ubf_ram_1rw.sv
rtl/common/ubf_sync.sv
rtl/common/ubf_reset_sync.sv
rtl/common/ubf_mult.sv
rtl/front/ubf_timebase.sv
rtl/front/ubf_test_pattern.sv
rtl/front/ubf_ingress.sv
rtl/ctrl/ubf_apb_bridge.sv
rtl/ctrl/ubf_regs.sv
rtl/ctrl/ubf_window_stream.sv
rtl/ctrl/ubf_register_block.sv
rtl/ctrl/ubf_desc_table.sv
rtl/ctrl/ubf_sequencer.sv
rtl/lane/ubf_beam_geometry.sv
rtl/lane/ubf_delay_init.sv
rtl/lane/ubf_delay_engine.sv
rtl/lane/ubf_sample_buffer.sv
rtl/lane/ubf_interp_coef.sv
rtl/lane/ubf_interpolator.sv
rtl/lane/ubf_apodization.sv
rtl/lane/ubf_lane.sv
rtl/top/ubf_lane_fanout_group.sv
rtl/top/ubf_lane_fanout.sv
rtl/capture/ubf_capture.sv
rtl/back/ubf_sine_table.sv
rtl/back/ubf_dot_product.sv
rtl/back/ubf_channel_sum.sv
rtl/back/ubf_iq_demod.sv
rtl/output/ubf_flop_fifo.sv
rtl/output/ubf_output_fifo.sv
rtl/output/ubf_output_packer.sv
rtl/output/ubf_output_writer.sv
rtl/output/ubf_compound_record.sv
rtl/output/ubf_compound_reader.sv
rtl/output/ubf_wall_filter.sv
rtl/output/ubf_compound.sv
rtl/output/ubf_axi_master.sv
rtl/top/ubf_top.sv
