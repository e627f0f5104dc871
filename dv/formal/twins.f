rtl/pkg/ubf_pkg.sv
rtl/lane/ubf_delay_pkg.sv
rtl/common/ubf_ram_1r1w.sv
rtl/common/ubf_ram_1rw.sv
rtl/front/ubf_timebase.sv
rtl/common/ubf_mult.sv
rtl/lane/ubf_beam_geometry.sv
rtl/lane/ubf_sample_buffer.sv
rtl/lane/ubf_delay_engine.sv
rtl/lane/ubf_interp_coef.sv
rtl/lane/ubf_interpolator.sv
rtl/lane/ubf_apodization.sv
rtl/lane/ubf_lane.sv
rtl/top/ubf_lane_fanout_group.sv
rtl/top/ubf_lane_fanout.sv
rtl/capture/ubf_capture.sv
rtl/ctrl/ubf_regs.sv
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
dv/formal/ubf_formal_beam_geometry.sv
dv/formal/ubf_formal_sample_buffer.sv
dv/formal/ubf_formal_regs.sv
dv/formal/ubf_formal_compound.sv
dv/formal/ubf_formal_output_doppler.sv
dv/formal/ubf_formal_doppler_beats.sv
dv/formal/ubf_formal_delay_state.sv
dv/formal/ubf_formal_capture_ring.sv
dv/formal/ubf_formal_capture_writer.sv
dv/formal/tb_formal_twins.sv
