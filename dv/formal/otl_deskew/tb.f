rtl/bdo_pkg.sv
rtl/bdo_otl_pkg.sv
rtl/bdo_ram_rf.sv
rtl/models/fakeregfile_64x64.sv
rtl/bdo_otl_rx_deskew.sv
dv/formal/otl_deskew/bdo_formal_otl_deskew.sv
dv/formal/otl_deskew/tb_formal_otl_deskew.sv
