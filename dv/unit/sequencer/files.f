rtl/pkg/ubf_pkg.sv
rtl/lane/ubf_delay_pkg.sv
rtl/common/ubf_ram_1rw.sv
rtl/ctrl/ubf_desc_table.sv
rtl/ctrl/ubf_sequencer.sv
rtl/ctrl/ubf_window_stream.sv
dv/unit/sequencer/tb_sequencer.sv
