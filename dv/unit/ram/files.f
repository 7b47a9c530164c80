+define+PNC_MACROS
dv/models/fakeram_512x8.sv
dv/models/fakeram7_256x32.sv
dv/models/fakeregfile_32x46.sv
dv/models/fakeregfile_128x64.sv
rtl/pnc_ram_sp.sv
rtl/pnc_rf_1r1w.sv
dv/unit/ram/tb_ram.sv
