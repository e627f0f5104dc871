+define+UBF_ASAP7_MACROS
rtl/common/ubf_ram_1r1w.sv
rtl/common/ubf_ram_1rw.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeram7_256x256.sv
dv/unit/ram_wrappers/tb_ram_wrappers.sv
