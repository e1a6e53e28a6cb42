-f rtl/bdo_sim.f
+incdir+dv/tb
dv/model/bdo_model_pkg.sv
dv/tb/bdo_tb_if.sv
dv/tb/bdo_tb_pkg.sv
dv/tb/bdo_apb_wait_check.sv
dv/tb/tb_top.sv
dv/tb/bdo_cover.sv
