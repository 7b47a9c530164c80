// =============================================================================
// formal_clk_ctrl.sv : always-on reset and clock controller model
// =============================================================================

module pnc_formal_clk_ctrl #(
    parameter int RESET_EDGES = 7,
    parameter int LATE_EDGES  = 8,
    parameter int LOW_EDGES   = 3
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
  // A stop is begun only on a low request and completes any number of
  // reference cycles later. When the request rises again first, the stop
  // completes no later than LATE_EDGES edges after the rise. The interface
  // allows 7, and the eighth stands for a first synchronizer stage that
  // resolves late. The clock starts only on a high request, after at least
  // LOW_EDGES cycles stopped.
  logic       run_r = 1'b1;
  logic       begun_r = 1'b0;
  logic [2:0] late_r = '0;
  logic [1:0] low_r = '0;

  always_ff @(posedge i_ref_clk) begin
    if (run_r) begin
      if (!begun_r) begin
        if (!i_clk_req && i_clk_stop) begun_r <= 1'b1;
      end else if (i_clk_stop || (i_clk_req && 32'(late_r) == LATE_EDGES - 1)) begin
        run_r   <= 1'b0;
        begun_r <= 1'b0;
        late_r  <= '0;
        low_r   <= '0;
      end else if (i_clk_req) begin
        late_r <= late_r + 3'd1;
      end
    end else begin
      if (low_r != '1) low_r <= low_r + 2'd1;
      if (i_clk_req && i_clk_start && 32'(low_r) >= LOW_EDGES - 1) run_r <= 1'b1;
    end
  end

  assign o_clk_run = run_r;

endmodule
