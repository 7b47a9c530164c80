// =============================================================================
// pnc_sensor_bfm.sv : digital thermal sensor model
// =============================================================================

module pnc_sensor_bfm
  import pnc_pkg::*;
#(
    parameter int ID = 0
) (
    input logic i_clk,
    input logic i_por_n,

    // Sensor port
    output logic [TEMP_W-1:0] o_temp,
    output logic              o_valid,

    // Testbench controls: sample period, target and step per sample
    input logic [      15:0] i_period,
    input logic [TEMP_W-1:0] i_target,
    input logic [TEMP_W-1:0] i_step
);

  // ===========================================================================
  // Sampling
  // ===========================================================================
  // Readings move toward the target by at most one step per sample. The
  // sample phase is staggered by sensor so valid pulses spread out.
  logic [      15:0] cnt_r;
  logic [TEMP_W-1:0] temp_r;

  always_ff @(posedge i_clk) begin
    if (!i_por_n) begin
      cnt_r   <= 16'(ID * 7);
      temp_r  <= i_target;
      o_temp  <= '0;
      o_valid <= 1'b0;
    end else begin
      o_valid <= 1'b0;
      if (i_period == 0) begin
        cnt_r <= '0;
      end else if (cnt_r + 1 >= i_period) begin
        cnt_r <= '0;
        if (temp_r + i_step < i_target) temp_r <= temp_r + i_step;
        else if (temp_r > i_target + i_step) temp_r <= temp_r - i_step;
        else temp_r <= i_target;
        o_temp  <= temp_r;
        o_valid <= 1'b1;
      end else begin
        cnt_r <= cnt_r + 1'b1;
      end
    end
  end

endmodule
