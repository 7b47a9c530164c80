// =============================================================================
// tb_power_est_live.sv : estimation testbench with settings written in flight
// =============================================================================

`timescale 1ns / 100ps

module tb_power_est_live;

  tb_power_est #(.LIVE_SETTINGS(1'b1)) u_tb ();

endmodule
