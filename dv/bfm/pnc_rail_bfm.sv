// =============================================================================
// pnc_rail_bfm.sv : voltage regulator model with slew delay
// =============================================================================

module pnc_rail_bfm
  import pnc_pkg::*;
  import pnc_bfm_pkg::*;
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
    input logic             i_withhold,
    input logic             i_rand_en,
    input logic [     31:0] i_seed,

    // Status and response records
    output logic [VID_W-1:0] o_vout,
    output logic [     15:0] o_moves,
    output logic             o_busy,
    output logic             o_withheld,
    output logic [     15:0] o_resp_last
);

  // ===========================================================================
  // Output voltage and handshake
  // ===========================================================================
  // The regulator is outside the PMU reset. It slews one VID step per
  // i_slew_cycles toward the requested VID, settles, then acknowledges.
  // With random delays the slew per step (1 to i_slew_cycles) and the
  // settling time (0 to i_settle_cycles) are drawn at each request.
  // A request that falls before its acknowledge is acknowledged never, and
  // the output stays where the slew had brought it. A request taken while
  // i_withhold is high slews and settles as usual but is never
  // acknowledged; o_withheld is high from the cycle after it is taken
  // until the cycle after it falls.
  typedef enum logic [2:0] {
    R_IDLE   = 3'd0,
    R_SLEW   = 3'd1,
    R_SETTLE = 3'd2,
    R_ACK    = 3'd3,
    R_HOLD   = 3'd4
  } rail_state_e;

  rail_state_e             state_r;
  logic        [     15:0] cnt_r;
  logic        [VID_W-1:0] vout_r;
  logic        [VID_W-1:0] target_r;
  logic        [     15:0] moves_r;
  logic        [     31:0] rng_r;
  logic        [     15:0] slew_r;
  logic        [     15:0] settle_r;
  logic        [     15:0] span_r;
  logic        [     15:0] slew;
  logic        [     15:0] settle;
  logic                    withheld_r;

  assign slew   = i_rand_en ? slew_r : i_slew_cycles;
  assign settle = i_rand_en ? settle_r : i_settle_cycles;

  always_ff @(posedge i_clk) begin
    if (!i_por_n) begin
      rng_r    <= rng_seed(i_seed, 2, ID);
      slew_r   <= '0;
      settle_r <= '0;
    end else begin
      rng_r <= rng_next(rng_r);
      if (state_r == R_IDLE) begin
        slew_r   <= rng_pick(rng_r, 1, int'(i_slew_cycles));
        settle_r <= rng_pick(rng_next(rng_r), 0, int'(i_settle_cycles));
      end
    end
  end

  // Response time from the request taken to the acknowledge
  always_ff @(posedge i_clk) begin
    if (!i_por_n) begin
      span_r      <= '0;
      o_resp_last <= '0;
    end else if (o_busy) begin
      span_r <= span_r + 1'b1;
      if (state_r == R_SETTLE && cnt_r >= settle && !withheld_r) o_resp_last <= span_r + 1'b1;
    end else begin
      span_r <= '0;
    end
  end

  assign o_busy = (state_r == R_SLEW) || (state_r == R_SETTLE) || (state_r == R_HOLD);
  assign o_withheld = withheld_r;

  always_ff @(posedge i_clk) begin
    if (!i_por_n) begin
      state_r    <= R_IDLE;
      cnt_r      <= '0;
      vout_r     <= i_boot_vid;
      target_r   <= i_boot_vid;
      moves_r    <= '0;
      withheld_r <= 1'b0;
      o_ack      <= 1'b0;
    end else if (!i_req && (state_r == R_SLEW || state_r == R_SETTLE || state_r == R_HOLD)) begin
      state_r    <= R_IDLE;
      withheld_r <= 1'b0;
    end else begin
      case (state_r)
        R_IDLE: begin
          if (i_req && !i_stuck) begin
            target_r   <= i_vid;
            cnt_r      <= '0;
            state_r    <= R_SLEW;
            moves_r    <= moves_r + 1'b1;
            withheld_r <= i_withhold;
          end
        end
        R_SLEW: begin
          if (vout_r == target_r) begin
            cnt_r   <= '0;
            state_r <= R_SETTLE;
          end else if (cnt_r + 1 >= slew) begin
            cnt_r  <= '0;
            vout_r <= (vout_r < target_r) ? vout_r + 1'b1 : vout_r - 1'b1;
          end else begin
            cnt_r <= cnt_r + 1'b1;
          end
        end
        R_SETTLE: begin
          if (cnt_r >= settle && withheld_r) begin
            state_r <= R_HOLD;
          end else if (cnt_r >= settle) begin
            o_ack   <= 1'b1;
            state_r <= R_ACK;
          end else begin
            cnt_r <= cnt_r + 1'b1;
          end
        end
        R_HOLD: ;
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
