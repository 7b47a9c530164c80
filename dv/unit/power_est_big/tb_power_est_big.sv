// =============================================================================
// tb_power_est_big.sv : estimation testbench with a saturated long window
// =============================================================================

`timescale 1ns / 100ps

module tb_power_est_big;

  tb_power_est #(.BIG_WINDOW(1'b1)) u_tb ();

endmodule
