rtl/pnc_pkg.sv
rtl/pnc_regs_pkg.sv
rtl/pnc_sync.sv
rtl/pnc_rst_sync.sv
rtl/pnc_ram_sp.sv
rtl/pnc_rf_1r1w.sv
rtl/pnc_aon.sv
rtl/pnc_timers.sv
rtl/pnc_rst_clk.sv
rtl/pnc_regs_log.sv
rtl/pnc_regs_rd.sv
rtl/pnc_regs_cfg.sv
rtl/pnc_regs.sv
rtl/pnc_idle_mon.sv
rtl/pnc_pattern_table.sv
rtl/pnc_predict_depth.sv
rtl/pnc_predict.sv
rtl/pnc_datapath.sv
rtl/pnc_breakeven.sv
rtl/pnc_flush_if.sv
rtl/pnc_seq_timer.sv
rtl/pnc_seq_event.sv
rtl/pnc_seq_ret.sv
rtl/pnc_domain_seq.sv
rtl/pnc_rush_arb.sv
rtl/pnc_dep.sv
rtl/pnc_dvfs_rail.sv
rtl/pnc_dvfs.sv
rtl/pnc_sensor.sv
rtl/pnc_est_count.sv
rtl/pnc_est_energy.sv
rtl/pnc_power_est.sv
rtl/pnc_cap_pi.sv
rtl/pnc_cap_therm.sv
rtl/pnc_cap_throttle.sv
rtl/pnc_cap.sv
rtl/pnc_pkg_seq.sv
rtl/pnc_top.sv
