// =============================================================================
// formal_cap_therm.sv : thermal ceiling and fail-safe proof harness
// =============================================================================

module pnc_formal_cap_therm
  import pnc_pkg::*;
(
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic                            i_tick,
    input logic [  TEMP_W-1:0]             i_therm_hot,
    input logic [  TEMP_W-1:0]             i_therm_hyst,
    input logic [  TEMP_W-1:0]             i_therm_crit,
    input logic [   DUR_W-1:0]             i_therm_interval,
    input logic [PSTATE_W-1:0]             i_therm_failsafe,
    input logic [  N_RAIL-1:0][TEMP_W-1:0] i_rail_temp,
    input logic [  N_RAIL-1:0]             i_rail_temp_valid,
    input logic [  N_RAIL-1:0]             i_rail_lost
);

  localparam logic [PSTATE_W-1:0] PSTATE_TOP = PSTATE_W'(N_PSTATE - 1);

  // ===========================================================================
  // Unit
  // ===========================================================================
  logic [   N_RAIL-1:0][PSTATE_W-1:0] pstate;
  logic                               trip;
  logic                               trip_cause;
  logic                               hot_cause;
  logic                               limit_cause;
  logic [EVT_ARG_W-1:0]               limit_rail;

  pnc_cap_therm u_therm (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_tick           (i_tick),
      .i_therm_hot      (i_therm_hot),
      .i_therm_hyst     (i_therm_hyst),
      .i_therm_crit     (i_therm_crit),
      .i_therm_interval (i_therm_interval),
      .i_therm_failsafe (i_therm_failsafe),
      .i_rail_temp      (i_rail_temp),
      .i_rail_temp_valid(i_rail_temp_valid),
      .i_rail_lost      (i_rail_lost),
      .o_pstate         (pstate),
      .o_trip           (trip),
      .o_trip_cause     (trip_cause),
      .o_hot_cause      (hot_cause),
      .o_limit_cause    (limit_cause),
      .o_limit_rail     (limit_rail)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // ===========================================================================
  // Reference rules
  // ===========================================================================
  logic [    DUR_W-1:0]               count_r;
  logic                               trip_r;
  logic [   N_RAIL-1:0][PSTATE_W-1:0] tps_r;
  logic [   N_RAIL-1:0][PSTATE_W-1:0] tps_nxt;
  logic [   N_RAIL-1:0]               lost_prev_r;
  logic [   N_RAIL-1:0][PSTATE_W-1:0] loss_start_r;
  logic [   N_RAIL-1:0][PSTATE_W-1:0] loss_held;
  logic [    DUR_W-1:0]               span;
  logic                               iend;
  logic                               crit_any;
  logic [   N_RAIL-1:0]               stepped;
  logic                               limit_expect;
  logic [EVT_ARG_W-1:0]               rail_expect;

  assign span = (i_therm_interval == '0) ? DUR_W'(1) : i_therm_interval;
  assign iend = i_tick && ({1'b0, count_r} + 17'd1 >= {1'b0, span});

  always_comb begin
    crit_any = 1'b0;
    for (int r = 0; r < N_RAIL; r++)
    if (i_rail_temp_valid[r] && i_rail_temp[r] >= i_therm_crit) crit_any = 1'b1;
  end

  // The held P-state is the ceiling in the first cycle of the loss
  always_comb begin
    for (int r = 0; r < N_RAIL; r++) loss_held[r] = lost_prev_r[r] ? loss_start_r[r] : tps_r[r];
  end

  always_comb begin
    limit_expect = 1'b0;
    rail_expect  = '0;
    for (int r = 0; r < N_RAIL; r++) begin
      tps_nxt[r] = tps_r[r];
      stepped[r] = 1'b0;
      if (trip_r || crit_any) begin
        tps_nxt[r] = '0;
      end else if (i_rail_lost[r]) begin
        tps_nxt[r] = (i_therm_failsafe < loss_held[r]) ? i_therm_failsafe : loss_held[r];
      end else if (iend && i_rail_temp_valid[r]) begin
        if (i_rail_temp[r] >= i_therm_hot) begin
          if (tps_r[r] != '0) tps_nxt[r] = tps_r[r] - PSTATE_W'(1);
        end else if ({1'b0, i_rail_temp[r]} + {1'b0, i_therm_hyst} < {1'b0, i_therm_hot}) begin
          if (tps_r[r] != PSTATE_TOP) tps_nxt[r] = tps_r[r] + PSTATE_W'(1);
        end
        stepped[r] = tps_nxt[r] != tps_r[r];
      end
    end
    for (int r = N_RAIL - 1; r >= 0; r--) begin
      if (stepped[r]) begin
        limit_expect = 1'b1;
        rail_expect  = EVT_ARG_W'(r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r      <= '0;
      trip_r       <= 1'b0;
      tps_r        <= {N_RAIL{PSTATE_TOP}};
      lost_prev_r  <= '0;
      loss_start_r <= {N_RAIL{PSTATE_TOP}};
    end else begin
      if (i_tick) count_r <= iend ? '0 : count_r + DUR_W'(1);
      trip_r       <= trip_r || crit_any;
      tps_r        <= tps_nxt;
      lost_prev_r  <= i_rail_lost;
      loss_start_r <= loss_held;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic check;

  assign check = !init_r && i_rst_n;

  always_comb begin
    if (check) begin
      p_pstate : assert (pstate == tps_r);
      p_trip : assert (trip == trip_r);
      p_limit_cause : assert (limit_cause == limit_expect);
      p_limit_rail : assert (!limit_cause || limit_rail == rail_expect);
      p_limit_not_lost : assert (!limit_cause || !i_rail_lost[limit_rail]);
    end
  end

endmodule
