rtl/pnc_pkg.sv
rtl/pnc_datapath.sv
rtl/pnc_breakeven.sv
dv/model/pnc_model_dec_pkg.sv
dv/unit/breakeven/tb_breakeven.sv
