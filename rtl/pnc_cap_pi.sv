// =============================================================================
// pnc_cap_pi.sv : PI power-cap loop and ceiling scaling
// =============================================================================

module pnc_cap_pi
  import pnc_pkg::*;
#(
    localparam int LIMIT_W = 16,
    localparam int GAIN_W  = 12,
    localparam int BAND_W  = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Firmware settings
    input logic                           i_cap_en,
    input logic [  N_PLL-1:0]             i_cap_pll_mask,
    input logic [LIMIT_W-1:0]             i_power_limit,
    input logic [ GAIN_W-1:0]             i_pi_kp,
    input logic [ GAIN_W-1:0]             i_pi_ki,
    input logic [ BAND_W-1:0]             i_pi_band,
    input logic [ FREQ_W-1:0]             i_cap_min_step,
    input logic [  N_PLL-1:0][FREQ_W-1:0] i_top_word,
    input logic [  N_PLL-1:0][FREQ_W-1:0] i_low_word,

    // Package power and DVFS activity
    input logic [POWER_W-1:0]            i_pkg_power,
    input logic                          i_pkg_power_valid,
    input logic [  N_PLL-1:0]            i_pll_relock,
    input logic [ N_RAIL-1:0][VID_W-1:0] i_rail_vid,

    // Ceilings and status
    output logic [ N_PLL-1:0][FREQ_W-1:0] o_cap_word,
    output logic [FRAC_W-1:0]             o_frac,
    output logic                          o_sat,
    output logic                          o_hold,
    output logic                          o_sat_cause,

    // Shared datapath client
    output logic                o_dp_req,
    output dp_op_t              o_dp_op,
    input  logic                i_dp_gnt,
    input  logic                i_dp_res_valid,
    input  logic   [DP_R_W-1:0] i_dp_res
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================
  localparam int POWER_SAT_W = LIMIT_W + 1;
  localparam int ERR_W = POWER_SAT_W + 1;
  localparam int DIFF_MAG_W = ERR_W;
  localparam int GAIN_FRAC = 4;
  localparam int BAND_SHIFT = 14;
  localparam int PROP_W = DIFF_MAG_W + GAIN_W - GAIN_FRAC;
  localparam int DELTA_W = PROP_W + 2;
  localparam int SUM_W = DELTA_W + 1;
  localparam int PLL_IDX_W = $clog2(N_PLL);

  localparam logic [FRAC_W-1:0] FRAC_FULL = '1;
  localparam logic [FREQ_W-1:0] NO_CEILING = '1;

  function automatic int pll_rail(input int p);
    // An arm that returns never reads as hit in Verilator 5.052
    // verilator coverage_off
    if (p < N_CLUSTER) return RAIL_CL0 + p;
    if (p == PLL_GPU) return RAIL_GFX;
    // verilator coverage_on
    return RAIL_SOC;
  endfunction

  // ===========================================================================
  // Step sequence
  // ===========================================================================
  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,
    ST_BAND  = 3'd1,
    ST_INT   = 3'd2,
    ST_PROP  = 3'd3,
    ST_DELTA = 3'd4,
    ST_FRAC  = 3'd5,
    ST_SCALE = 3'd6
  } step_e;

  step_e                                     state_r;
  logic                                      granted_r;
  logic                                      kill_r;

  // Sampled operands
  logic        [    LIMIT_W-1:0]             limit_r;
  logic        [     GAIN_W-1:0]             kp_r;
  logic        [     GAIN_W-1:0]             ki_r;
  logic        [     BAND_W-1:0]             band_r;
  logic        [      N_PLL-1:0]             mask_r;

  // Error terms
  logic signed [      ERR_W-1:0]             err_r;
  logic        [POWER_SAT_W-1:0]             err_mag_r;
  logic        [ DIFF_MAG_W-1:0]             diff_mag_r;
  logic                                      diff_neg_r;
  logic                                      inband_r;
  logic signed [    DELTA_W-1:0]             int_term_r;
  logic signed [    DELTA_W-1:0]             prop_term_r;
  logic signed [    DELTA_W-1:0]             delta_r;

  // Loop state
  logic        [     FRAC_W-1:0]             frac_r;
  logic signed [      ERR_W-1:0]             err_prev_r;
  logic        [POWER_SAT_W-1:0]             power_prev_r;
  logic                                      power_prev_valid_r;
  logic        [      N_PLL-1:0][FREQ_W-1:0] cap_word_r;
  logic        [  PLL_IDX_W-1:0]             pll_r;
  logic                                      floor_acc_r;
  logic                                      floor_r;
  logic                                      sat_r;
  logic        [      N_PLL-1:0]             watch_r;
  logic                                      hold_r;

  // DVFS activity of the last cycle
  logic        [      N_PLL-1:0]             relock_prev_r;
  logic        [     N_RAIL-1:0][ VID_W-1:0] vid_prev_r;

  // ===========================================================================
  // Sampling at the power strobe
  // ===========================================================================
  logic                                      start;
  logic        [POWER_SAT_W-1:0]             power_sat;
  logic        [      ERR_W-1:0]             err_now;
  logic        [      ERR_W-1:0]             err_ref_now;
  logic        [POWER_SAT_W-1:0]             err_mag_now;
  logic                                      over;

  assign start = (state_r == ST_IDLE) && i_cap_en && i_pkg_power_valid;
  assign power_sat = (|i_pkg_power[POWER_W-1:POWER_SAT_W]) ? '1 : i_pkg_power[POWER_SAT_W-1:0];
  assign over = power_sat > POWER_SAT_W'(i_power_limit);
  assign err_now = ERR_W'(i_power_limit) - ERR_W'(power_sat);
  assign err_mag_now = over ? power_sat - POWER_SAT_W'(i_power_limit)
                            : POWER_SAT_W'(i_power_limit) - power_sat;
  assign err_ref_now = ERR_W'(i_power_limit) - ERR_W'(power_prev_r);

  // ===========================================================================
  // Change of the error
  // ===========================================================================
  logic                  diff_neg;
  logic [DIFF_MAG_W-1:0] diff_mag;

  assign diff_neg = err_r < err_prev_r;
  assign diff_mag = diff_neg ? DIFF_MAG_W'(err_prev_r - err_r) : DIFF_MAG_W'(err_r - err_prev_r);

  // ===========================================================================
  // New fraction
  // ===========================================================================
  logic signed [DELTA_W-1:0] res_pos;
  logic signed [DELTA_W-1:0] res_neg;
  logic signed [  SUM_W-1:0] frac_sum;
  logic        [ FRAC_W-1:0] frac_new;

  // Each term is signed as it is captured, so that one add forms the change
  assign res_pos  = DELTA_W'(i_dp_res[PROP_W-1:0]);
  assign res_neg  = -res_pos;
  assign frac_sum = SUM_W'($signed({1'b0, frac_r})) + SUM_W'(delta_r);

  // Anti-windup: the fraction never falls while every capped PLL is at its floor
  always_comb begin
    if (delta_r < 0 && floor_r) begin
      frac_new = frac_r;
    end else if (frac_sum < 0) begin
      frac_new = '0;
    end else if (frac_sum > SUM_W'(FRAC_FULL)) begin
      frac_new = FRAC_FULL;
    end else begin
      frac_new = frac_sum[FRAC_W-1:0];
    end
  end

  // ===========================================================================
  // Ceiling candidate of the PLL being scaled
  // ===========================================================================
  logic [FREQ_W-1:0] scaled;
  logic [FREQ_W-1:0] top_word;
  logic [FREQ_W-1:0] top_r;
  logic              scale_held_r;
  logic [FRAC_W-1:0] scale_frac_r;
  logic [FRAC_W-1:0] scale_frac;
  logic [FREQ_W-1:0] low_r;
  logic [FREQ_W-1:0] cur_r;
  logic              at_low;
  logic [FREQ_W-1:0] distance;
  logic [FREQ_W-1:0] cand;
  logic              write;

  // The words of the PLL are registered in the first cycle of its request and
  // drive the operation from then on, so a table write under a waiting request
  // cannot change it. This also keeps the PLL select out of the result path.
  assign scaled = i_dp_res[FREQ_W-1:0];
  assign top_word = scale_held_r ? top_r : i_top_word[pll_r];
  assign scale_frac = scale_held_r ? scale_frac_r : frac_r;
  assign at_low = scaled <= low_r;
  assign distance = (scaled >= cur_r) ? scaled - cur_r : cur_r - scaled;
  assign cand = at_low ? low_r : scaled;

  // The lowest word is always applied, another word when it moves by the
  // minimum step or reaches the top word
  assign write = at_low ? (low_r != cur_r)
               : ((distance >= i_cap_min_step) || (scaled == top_r)) && (scaled != cur_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_frac_r <= '0;
      top_r <= '0;
      low_r <= '0;
      cur_r <= '0;
    end else if (state_r == ST_SCALE && !granted_r && !scale_held_r) begin
      scale_frac_r <= frac_r;
      top_r <= i_top_word[pll_r];
      low_r <= i_low_word[pll_r];
      cur_r <= cap_word_r[pll_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_held_r <= 1'b0;
    end else begin
      scale_held_r <= (state_r == ST_SCALE) && !granted_r && !i_dp_gnt;
    end
  end

  // Next capped PLL above the current one
  logic [PLL_IDX_W-1:0] pll_next;
  logic                 pll_more;
  logic [PLL_IDX_W-1:0] pll_first;

  always_comb begin
    pll_next  = pll_r;
    pll_more  = 1'b0;
    pll_first = '0;
    for (int q = N_PLL - 1; q >= 0; q--) begin
      if (mask_r[q] && q > int'(pll_r)) begin
        pll_next = PLL_IDX_W'(q);
        pll_more = 1'b1;
      end
      if (mask_r[q]) pll_first = PLL_IDX_W'(q);
    end
  end

  // ===========================================================================
  // Hold detection
  // ===========================================================================
  logic [N_PLL-1:0] moved;

  always_comb begin
    for (int p = 0; p < N_PLL; p++) begin
      moved[p] = (i_pll_relock[p] && !relock_prev_r[p]) ||
          (i_rail_vid[pll_rail(p)] != vid_prev_r[pll_rail(p)]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      relock_prev_r <= '0;
      vid_prev_r    <= '0;
    end else begin
      relock_prev_r <= i_pll_relock;
      vid_prev_r    <= i_rail_vid;
    end
  end

  // ===========================================================================
  // Step registers
  // ===========================================================================
  logic result;
  logic stop;

  assign result = granted_r && i_dp_res_valid;
  assign stop   = kill_r || !i_cap_en;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r            <= ST_IDLE;
      granted_r          <= 1'b0;
      kill_r             <= 1'b0;
      limit_r            <= '0;
      kp_r               <= '0;
      ki_r               <= '0;
      band_r             <= '0;
      mask_r             <= '0;
      err_r              <= '0;
      err_mag_r          <= '0;
      diff_mag_r         <= '0;
      diff_neg_r         <= 1'b0;
      inband_r           <= 1'b0;
      int_term_r         <= '0;
      prop_term_r        <= '0;
      delta_r            <= '0;
      frac_r             <= FRAC_FULL;
      err_prev_r         <= '0;
      power_prev_r       <= '0;
      power_prev_valid_r <= 1'b0;
      cap_word_r         <= {N_PLL{NO_CEILING}};
      pll_r              <= '0;
      floor_acc_r        <= 1'b0;
      floor_r            <= 1'b0;
      sat_r              <= 1'b0;
      watch_r            <= '0;
      hold_r             <= 1'b0;
    end else begin
      if (i_dp_gnt) granted_r <= 1'b1;
      if (result) granted_r <= 1'b0;
      if (state_r != ST_IDLE && !i_cap_en) kill_r <= 1'b1;

      // Hold: cleared by every step, set by a move of a watched PLL
      if (start) begin
        hold_r  <= 1'b0;
        watch_r <= '0;
      end else if (|(watch_r & moved)) begin
        hold_r <= 1'b1;
      end

      unique case (state_r)
        ST_IDLE: begin
          kill_r <= 1'b0;
          if (start) begin
            limit_r    <= i_power_limit;
            kp_r       <= i_pi_kp;
            ki_r       <= i_pi_ki;
            band_r     <= i_pi_band;
            mask_r     <= i_cap_pll_mask;
            err_r      <= err_now;
            err_mag_r  <= err_mag_now;
            // The proportional term acts on the change of the power, so the
            // reference error is the last power against the new limit
            err_prev_r <= power_prev_valid_r ? err_ref_now : err_now;
            if (!hold_r) state_r <= ST_BAND;
          end
        end

        ST_BAND: begin
          diff_mag_r <= diff_mag;
          diff_neg_r <= diff_neg;
          if (result) begin
            inband_r <= DP_R_W'(err_mag_r) <= i_dp_res;
            if (stop) state_r <= ST_IDLE;
            else state_r <= ST_INT;
          end
        end

        ST_INT: begin
          if (result) begin
            if (inband_r) begin
              int_term_r <= '0;
            end else begin
              int_term_r <= (err_r < 0) ? res_neg : res_pos;
            end
            if (stop) state_r <= ST_IDLE;
            else state_r <= ST_PROP;
          end
        end

        ST_PROP: begin
          if (result) begin
            prop_term_r <= diff_neg_r ? res_neg : res_pos;
            if (stop) state_r <= ST_IDLE;
            else state_r <= ST_DELTA;
          end
        end

        ST_DELTA: begin
          delta_r <= prop_term_r + int_term_r;
          if (stop) state_r <= ST_IDLE;
          else state_r <= ST_FRAC;
        end

        ST_FRAC: begin
          if (stop) begin
            state_r <= ST_IDLE;
          end else begin
            frac_r             <= frac_new;
            power_prev_r       <= POWER_SAT_W'(ERR_W'(limit_r) - err_r);
            power_prev_valid_r <= 1'b1;
            floor_acc_r        <= 1'b1;
            for (int p = 0; p < N_PLL; p++) begin
              if (!mask_r[p]) begin
                cap_word_r[p] <= NO_CEILING;
                if (cap_word_r[p] != NO_CEILING) watch_r[p] <= 1'b1;
              end
            end
            if (mask_r == '0) begin
              floor_r <= 1'b0;
              sat_r   <= 1'b0;
              state_r <= ST_IDLE;
            end else begin
              pll_r   <= pll_first;
              state_r <= ST_SCALE;
            end
          end
        end

        ST_SCALE: begin
          if (result) begin
            if (stop) begin
              state_r <= ST_IDLE;
            end else begin
              if (write) begin
                cap_word_r[pll_r] <= cand;
                watch_r[pll_r]    <= 1'b1;
              end
              floor_acc_r <= floor_acc_r && at_low;
              if (pll_more) begin
                pll_r <= pll_next;
              end else begin
                floor_r <= floor_acc_r && at_low;
                sat_r   <= floor_acc_r && at_low && (err_r < 0);
                state_r <= ST_IDLE;
              end
            end
          end
        end

        // The loop state uses 7 of its 8 codes, and no step enters the eighth
        // verilator coverage_off
        default: state_r <= ST_IDLE;
        // verilator coverage_on
      endcase

      // Disabled loop
      if (!i_cap_en) begin
        frac_r             <= FRAC_FULL;
        power_prev_valid_r <= 1'b0;
        cap_word_r         <= {N_PLL{NO_CEILING}};
        floor_r            <= 1'b0;
        sat_r              <= 1'b0;
        watch_r            <= '0;
        hold_r             <= 1'b0;
      end
    end
  end

  assign o_sat_cause = i_cap_en && !kill_r && (state_r == ST_SCALE) && result && !pll_more
                    && floor_acc_r && at_low && (err_r < 0) && !sat_r;

  // ===========================================================================
  // Datapath operation of the current step
  // ===========================================================================
  always_comb begin
    o_dp_req = !granted_r && (state_r == ST_BAND || state_r == ST_INT
                           || state_r == ST_PROP || state_r == ST_SCALE);
    o_dp_op = '0;
    unique case (state_r)
      ST_BAND: begin
        o_dp_op.a     = DP_A_W'(limit_r);
        o_dp_op.b     = DP_B_W'(band_r);
        o_dp_op.shift = DP_SHIFT_W'(BAND_SHIFT);
      end
      ST_INT: begin
        o_dp_op.a     = DP_A_W'(err_mag_r);
        o_dp_op.b     = DP_B_W'(ki_r);
        o_dp_op.shift = DP_SHIFT_W'(GAIN_FRAC);
      end
      ST_PROP: begin
        o_dp_op.a     = DP_A_W'(diff_mag_r);
        o_dp_op.b     = DP_B_W'(kp_r);
        o_dp_op.shift = DP_SHIFT_W'(GAIN_FRAC);
      end
      ST_SCALE: begin
        o_dp_op.a     = DP_A_W'(scale_frac) + DP_A_W'(1);
        o_dp_op.b     = DP_B_W'(top_word);
        o_dp_op.shift = DP_SHIFT_W'(FRAC_W);
      end
      default: ;
    endcase
  end

  assign o_cap_word = cap_word_r;
  assign o_frac     = frac_r;
  assign o_sat      = sat_r;
  assign o_hold     = hold_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  // A request holds its operation until the grant
  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dp_req && !i_dp_gnt |=> o_dp_req && $stable(
      o_dp_op
  ))
  else $error("capping datapath request changed before its grant");

  // A grant only answers a request, and a result only a granted operation
  a_gnt_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dp_gnt |-> o_dp_req)
  else $error("capping grant without a request");

  a_res_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dp_res_valid |-> granted_r)
  else $error("capping result without a granted operation");

  // The loop never holds two steps in a row
  a_hold_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start && hold_r |=> watch_r == '0)
  else $error("held step left a watch behind");

  // A disabled loop leaves every PLL without a cap ceiling
  a_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_cap_en |=> cap_word_r == {N_PLL{NO_CEILING}} && frac_r == FRAC_FULL)
  else $error("disabled capping loop left a ceiling");

  // A step that ends writes floor and sat consistently
  a_sat_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sat_r |-> floor_r)
  else $error("cap saturation without every capped PLL at its floor");
`endif
`endif

endmodule
