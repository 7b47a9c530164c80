// =============================================================================
// pnc_cap_therm.sv : Thermal ceiling P-states and critical trip
// =============================================================================

module pnc_cap_therm
  import pnc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick,

    input logic [TEMP_W-1:0] i_therm_hot,
    input logic [TEMP_W-1:0] i_therm_hyst,
    input logic [  TEMP_W-1:0] i_therm_crit,
    input logic [   DUR_W-1:0] i_therm_interval,
    input logic [PSTATE_W-1:0] i_therm_failsafe,

    input logic [N_RAIL-1:0][TEMP_W-1:0] i_rail_temp,
    input logic [N_RAIL-1:0]             i_rail_temp_valid,
    input logic [N_RAIL-1:0]             i_rail_lost,

    output logic [   N_RAIL-1:0][PSTATE_W-1:0] o_pstate,
    output logic                               o_trip,
    output logic                               o_trip_cause,
    output logic                               o_hot_cause,
    output logic                               o_limit_cause,
    output logic [EVT_ARG_W-1:0]               o_limit_rail
);

  localparam logic [PSTATE_W-1:0] PSTATE_TOP = PSTATE_W'(N_PSTATE - 1);

  // ===========================================================================
  // Rail conditions
  // ===========================================================================
  logic [N_RAIL-1:0] hot;
  logic [N_RAIL-1:0] cool;
  logic [N_RAIL-1:0] crit;

  always_comb begin
    for (int r = 0; r < N_RAIL; r++) begin
      hot[r] = i_rail_temp_valid[r] && (i_rail_temp[r] >= i_therm_hot);
      cool[r] = i_rail_temp_valid[r] &&
          (({1'b0, i_rail_temp[r]} + {1'b0, i_therm_hyst}) < {1'b0, i_therm_hot});
      crit[r] = i_rail_temp_valid[r] && (i_rail_temp[r] >= i_therm_crit);
    end
  end

  // ===========================================================================
  // Interval counter
  // ===========================================================================
  logic [DUR_W-1:0] count_r;
  logic [DUR_W-1:0] last;
  logic             interval_end;

  assign last         = (i_therm_interval == '0) ? '0 : i_therm_interval - DUR_W'(1);
  assign interval_end = i_tick && (count_r >= last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_tick) begin
      count_r <= interval_end ? '0 : count_r + DUR_W'(1);
    end
  end

  // ===========================================================================
  // Ceiling P-states and trip
  // ===========================================================================
  logic [   N_RAIL-1:0][PSTATE_W-1:0] pstate_r;
  logic [   N_RAIL-1:0][PSTATE_W-1:0] pstate_step;
  logic [   N_RAIL-1:0][PSTATE_W-1:0] pstate_lost;
  logic [   N_RAIL-1:0][PSTATE_W-1:0] pstate_nxt;
  logic [   N_RAIL-1:0][PSTATE_W-1:0] held_r;
  logic [   N_RAIL-1:0][PSTATE_W-1:0] held_nxt;
  logic [   N_RAIL-1:0]               stepped;
  logic [EVT_ARG_W-1:0]               stepped_first;
  logic                               trip_r;
  logic                               trip_now;
  logic [   N_RAIL-1:0]               hot_r;

  assign trip_now = |crit;

  always_comb begin
    for (int r = 0; r < N_RAIL; r++) begin
      pstate_step[r] = pstate_r[r];
      if (hot[r] && pstate_r[r] != '0) begin
        pstate_step[r] = pstate_r[r] - PSTATE_W'(1);
      end else if (cool[r] && pstate_r[r] != PSTATE_TOP) begin
        pstate_step[r] = pstate_r[r] + PSTATE_W'(1);
      end
    end
  end

  // A lost rail takes the lower of FAILSAFE and the P-state it held at the
  // loss, so that a FAILSAFE above a stepped-down ceiling never raises it.
  // held_r follows the ceiling outside a loss and freezes during one.
  always_comb begin
    for (int r = 0; r < N_RAIL; r++) begin
      pstate_lost[r] = (i_therm_failsafe < held_r[r]) ? i_therm_failsafe : held_r[r];
      held_nxt[r]    = i_rail_lost[r] ? held_r[r] : pstate_nxt[r];
    end
  end

  // Trip, then fail-safe, then the interval step
  always_comb begin
    for (int r = 0; r < N_RAIL; r++) begin
      if (trip_r || trip_now) begin
        pstate_nxt[r] = '0;
      end else if (i_rail_lost[r]) begin
        pstate_nxt[r] = pstate_lost[r];
      end else if (interval_end) begin
        pstate_nxt[r] = pstate_step[r];
      end else begin
        pstate_nxt[r] = pstate_r[r];
      end
      stepped[r] = interval_end && !trip_r && !trip_now && !i_rail_lost[r] &&
          (pstate_step[r] != pstate_r[r]);
    end
  end

  always_comb begin
    stepped_first = '0;
    for (int r = N_RAIL - 1; r >= 0; r--) begin
      if (stepped[r]) stepped_first = EVT_ARG_W'(r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pstate_r <= {N_RAIL{PSTATE_TOP}};
      held_r   <= {N_RAIL{PSTATE_TOP}};
      trip_r   <= 1'b0;
      hot_r    <= '0;
    end else begin
      pstate_r <= pstate_nxt;
      held_r   <= held_nxt;
      trip_r   <= trip_r || trip_now;
      hot_r    <= hot;
    end
  end

  assign o_pstate      = pstate_r;
  assign o_trip        = trip_r;
  assign o_trip_cause  = trip_now && !trip_r;
  assign o_hot_cause   = |(hot & ~hot_r);
  assign o_limit_cause = |stepped;
  assign o_limit_rail  = stepped_first;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  // The trip is sticky and holds every rail at P-state 0
  a_trip_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trip_r |=> trip_r && pstate_r == '0)
  else $error("thermal trip released or a ceiling left P-state 0");

  // A rail moves at most one P-state per interval, unless it is lost
  for (genvar r = 0; r < N_RAIL; r++) begin : g_sva
    a_one_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !trip_now && !trip_r && !interval_end && !i_rail_lost[r] |=> $stable(
        pstate_r[r]
    ))
    else $error("rail %0d thermal P-state moved between intervals", r);

    a_step_size :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !trip_now && !trip_r && !i_rail_lost[r] |=>
        (pstate_r[r] == $past(
        pstate_r[r]
    ) + PSTATE_W'(1)) || (pstate_r[r] == $past(
        pstate_r[r]
    ) - PSTATE_W'(1)) || $stable(
        pstate_r[r]
    ))
    else $error("rail %0d thermal P-state moved by more than one", r);

    a_failsafe :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !trip_now && !trip_r && i_rail_lost[r] |=> pstate_r[r] <= $past(
        i_therm_failsafe
    ) && pstate_r[r] <= $past(
        held_r[r]
    ) && (pstate_r[r] == $past(
        i_therm_failsafe
    ) || pstate_r[r] == $past(
        held_r[r]
    )))
    else $error("lost rail %0d not at the lower of FAILSAFE and its held P-state", r);

    a_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_rail_lost[r] |=> held_r[r] == pstate_r[r])
    else $error("rail %0d held P-state differs from its ceiling outside a loss", r);

    a_held_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rail_lost[r] |=> $stable(held_r[r]))
    else $error("rail %0d held P-state moved while the rail is lost", r);
  end
`endif
`endif

endmodule
