rtl/models/fakeram_64x20.sv
rtl/models/fakeregfile_64x64.sv
-f rtl/bdo_otl.f
