// =============================================================================
// formal_clk_ctrl.sv : always-on reset and clock controller model
// =============================================================================

module pnc_formal_clk_ctrl #(
    parameter int RESET_EDGES = 7
) (
    input  logic       i_ref_clk,
    input  logic       i_clk_req,
    input  logic       i_clk_stop,
    input  logic       i_clk_start,
    output logic       o_ref_rst_n,
    output logic [3:0] o_ref_edges,
    output logic       o_clk_run
);

  // ===========================================================================
  // Always-on reset for the first edges, then held released
  // ===========================================================================
  logic [3:0] edges_r = '0;

  always_ff @(posedge i_ref_clk) begin
    if (edges_r != '1) edges_r <= edges_r + 4'd1;
  end

  assign o_ref_rst_n = 32'(edges_r) >= RESET_EDGES;
  assign o_ref_edges = edges_r;

  // ===========================================================================
  // Clock controller
  // ===========================================================================
  // The clock stops only on a low request and starts only on a high one,
  // each after any number of reference cycles.
  logic run_r = 1'b1;

  always_ff @(posedge i_ref_clk) begin
    if (run_r && !i_clk_req && i_clk_stop) begin
      run_r <= 1'b0;
    end else if (!run_r && i_clk_req && i_clk_start) begin
      run_r <= 1'b1;
    end
  end

  assign o_clk_run = run_r;

endmodule
