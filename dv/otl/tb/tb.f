-f rtl/bdo_otl_sim.f
+incdir+dv/otl/tb
+incdir+dv/otl/model
+incdir+dv/tb
dv/otl/model/bdo_otl_model_pkg.sv
dv/otl/tb/bdo_otl_tb_if.sv
dv/otl/tb/bdo_otl_tb_pkg.sv
dv/otl/tb/tb_otl.sv
dv/otl/tb/bdo_otl_cover.sv
