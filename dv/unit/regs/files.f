rtl/pkg/ubf_pkg.sv
rtl/ctrl/ubf_regs.sv
dv/unit/regs/tb_regs.sv
