// =============================================================================
// pnc_rail_bfm.sv : voltage regulator model with slew delay
// =============================================================================

module pnc_rail_bfm
  import pnc_pkg::*;
#(
    parameter int ID = 0
) (
    input logic i_clk,
    input logic i_por_n,

    // Regulator port group
    input  logic [VID_W-1:0] i_vid,
    input  logic             i_req,
    output logic             o_ack,

    // Testbench controls: cycles per VID step and settling time
    input logic [VID_W-1:0] i_boot_vid,
    input logic [     15:0] i_slew_cycles,
    input logic [     15:0] i_settle_cycles,
    input logic             i_stuck,

    // Status
    output logic [VID_W-1:0] o_vout,
    output logic [     15:0] o_moves
);

  // ===========================================================================
  // Output voltage and handshake
  // ===========================================================================
  // The regulator is outside the PMU reset. It slews one VID step per
  // i_slew_cycles toward the requested VID, settles, then acknowledges.
  typedef enum logic [1:0] {
    R_IDLE   = 2'd0,
    R_SLEW   = 2'd1,
    R_SETTLE = 2'd2,
    R_ACK    = 2'd3
  } rail_state_e;

  rail_state_e             state_r;
  logic        [     15:0] cnt_r;
  logic        [VID_W-1:0] vout_r;
  logic        [VID_W-1:0] target_r;
  logic        [     15:0] moves_r;

  always_ff @(posedge i_clk) begin
    if (!i_por_n) begin
      state_r  <= R_IDLE;
      cnt_r    <= '0;
      vout_r   <= i_boot_vid;
      target_r <= i_boot_vid;
      moves_r  <= '0;
      o_ack    <= 1'b0;
    end else begin
      case (state_r)
        R_IDLE: begin
          if (i_req && !i_stuck) begin
            target_r <= i_vid;
            cnt_r    <= '0;
            state_r  <= R_SLEW;
            moves_r  <= moves_r + 1'b1;
          end
        end
        R_SLEW: begin
          if (vout_r == target_r) begin
            cnt_r   <= '0;
            state_r <= R_SETTLE;
          end else if (cnt_r + 1 >= i_slew_cycles) begin
            cnt_r  <= '0;
            vout_r <= (vout_r < target_r) ? vout_r + 1'b1 : vout_r - 1'b1;
          end else begin
            cnt_r <= cnt_r + 1'b1;
          end
        end
        R_SETTLE: begin
          if (cnt_r >= i_settle_cycles) begin
            o_ack   <= 1'b1;
            state_r <= R_ACK;
          end else begin
            cnt_r <= cnt_r + 1'b1;
          end
        end
        default: begin
          if (!i_req) begin
            o_ack   <= 1'b0;
            state_r <= R_IDLE;
          end
        end
      endcase
    end
  end

  assign o_vout  = vout_r;
  assign o_moves = moves_r;

endmodule
