rtl/pnc_pkg.sv
rtl/pnc_regs_pkg.sv
rtl/pnc_ram_sp.sv
rtl/pnc_rf_1r1w.sv
rtl/pnc_regs_log.sv
rtl/pnc_regs_rd.sv
rtl/pnc_regs_cfg.sv
rtl/pnc_regs.sv
dv/unit/regs/tb_regs.sv
