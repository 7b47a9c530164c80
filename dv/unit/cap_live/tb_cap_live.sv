// =============================================================================
// tb_cap_live.sv : capping testbench with P-state writes under requests
// =============================================================================

`timescale 1ns / 100ps

module tb_cap_live;

  tb_cap #(.LIVE_TABLES(1'b1)) u_tb ();

endmodule
