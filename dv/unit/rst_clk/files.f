rtl/pnc_pkg.sv
rtl/pnc_sync.sv
rtl/pnc_rst_sync.sv
rtl/pnc_timers.sv
rtl/pnc_aon.sv
rtl/pnc_rst_clk.sv
dv/unit/rst_clk/tb_rst_clk_timers.sv
dv/unit/rst_clk/tb_rst_clk.sv
