// Both RTL lists name the shared packages and wrappers, so the second copies are dropped
-Wno-MODDUP
-f rtl/bdo_sim.f
-f rtl/bdo_otl_sim.f
+incdir+dv/tb
+incdir+dv/otl/tb
+incdir+dv/otl/model
+incdir+dv/system/tb
dv/otl/model/bdo_otl_model_pkg.sv
dv/tb/bdo_tb_if.sv
dv/otl/tb/bdo_otl_tb_if.sv
dv/system/tb/bdo_sys_tb_pkg.sv
dv/system/tb/bdo_sys_fec_model.sv
dv/system/tb/tb_system.sv
