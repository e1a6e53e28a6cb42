rtl/bdo_pkg.sv
rtl/bdo_otl_pkg.sv
rtl/bdo_ram_rf.sv
rtl/models/fakeregfile_64x64.sv
rtl/bdo_otl_rx_reorder.sv
rtl/bdo_otl_rx_deskew.sv
dv/unit/otl_deskew/otl_deskew_tb_pkg.sv
dv/unit/otl_deskew/tb_otl_deskew.sv
