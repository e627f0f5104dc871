# SHADOW_COMMIT stays pending exactly as its reference says (proof build)
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -G CheckPending=1 ubf_pkg.sv ubf_regs.sv ubf_formal_regs.sv --top ubf_formal_regs
prep -top ubf_formal_regs

[files]
rtl/pkg/ubf_pkg.sv
rtl/ctrl/ubf_regs.sv
dv/formal/ubf_formal_regs.sv
