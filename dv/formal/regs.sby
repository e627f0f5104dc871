# The shadow settings change only after an accepted trigger with SHADOW_COMMIT pending (proof build)
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -G CheckPending=0 ubf_pkg.sv ubf_regs.sv ubf_formal_regs.sv --top ubf_formal_regs
prep -top ubf_formal_regs

[files]
rtl/pkg/ubf_pkg.sv
rtl/ctrl/ubf_regs.sv
dv/formal/ubf_formal_regs.sv
