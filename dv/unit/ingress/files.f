rtl/pkg/ubf_pkg.sv
rtl/front/ubf_timebase.sv
rtl/front/ubf_ingress.sv
dv/unit/ingress/ingress_harness.sv
dv/unit/ingress/tb_ingress.sv
