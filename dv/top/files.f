-f rtl/ubf.f
+incdir+dv/top
dv/top/tb_top_pkg.sv
dv/top/tb_apb_master.sv
dv/top/tb_axi_memory.sv
dv/top/tb_axi_checker.sv
dv/top/tb_afe_model.sv
dv/top/tb_cover.sv
dv/top/tb_top.sv
