// =============================================================================
// pnc_rst_sync.sv : reset synchronizer wrapper
// =============================================================================

module pnc_rst_sync #(
    parameter int STAGES = 2
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  // Asserts asynchronously and releases after STAGES rising edges, so a
  // reset reaches its domain even while the clock is stopped. This is the
  // only asynchronous reset in the block.
  logic [STAGES-1:0] stage_r;

  always_ff @(posedge i_clk or negedge i_rst_n) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[STAGES-2:0], 1'b1};
    end
  end

  assign o_rst_n = stage_r[STAGES-1];

endmodule
