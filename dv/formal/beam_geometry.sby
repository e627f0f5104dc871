# Every channel-beam pair of a lane gets one slot tag per step (proof build)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL ubf_pkg.sv ubf_delay_pkg.sv ubf_mult.sv ubf_timebase.sv ubf_beam_geometry.sv ubf_formal_beam_geometry.sv --top ubf_formal_beam_geometry
prep -top ubf_formal_beam_geometry

[files]
rtl/pkg/ubf_pkg.sv
rtl/lane/ubf_delay_pkg.sv
rtl/common/ubf_mult.sv
rtl/front/ubf_timebase.sv
rtl/lane/ubf_beam_geometry.sv
dv/formal/ubf_formal_beam_geometry.sv
