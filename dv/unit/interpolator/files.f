rtl/pkg/ubf_pkg.sv
rtl/lane/ubf_interp_coef.sv
rtl/lane/ubf_interpolator.sv
dv/unit/interpolator/tb_interpolator.sv
