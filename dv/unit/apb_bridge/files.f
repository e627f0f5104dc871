rtl/pkg/ubf_pkg.sv
rtl/common/ubf_sync.sv
rtl/common/ubf_reset_sync.sv
rtl/ctrl/ubf_apb_bridge.sv
dv/unit/apb_bridge/tb_apb_bridge.sv
