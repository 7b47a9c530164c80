// =============================================================================
// pnc_cap.sv : Power cap, thermal limits and current throttle
// =============================================================================

module pnc_cap
  import pnc_pkg::*;
#(
    localparam int LIMIT_W      = 16,
    localparam int GAIN_W       = 12,
    localparam int BAND_W       = 8,
    localparam int CUR_WEIGHT_W = 6,
    localparam int CUR_LIMIT_W  = 12
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick,

    // Power cap settings
    input logic               i_cap_en,
    input logic [  N_PLL-1:0] i_cap_pll_mask,
    input logic [LIMIT_W-1:0] i_power_limit,
    input logic [ GAIN_W-1:0] i_pi_kp,
    input logic [ GAIN_W-1:0] i_pi_ki,
    input logic [ BAND_W-1:0] i_pi_band,
    input logic [ FREQ_W-1:0] i_cap_min_step,

    // Thermal settings
    input logic [  TEMP_W-1:0] i_therm_hot,
    input logic [  TEMP_W-1:0] i_therm_hyst,
    input logic [  TEMP_W-1:0] i_therm_crit,
    input logic [   DUR_W-1:0] i_therm_interval,
    input logic [PSTATE_W-1:0] i_therm_failsafe,

    // Current throttle settings
    input logic [    N_CLASS-1:0][CUR_WEIGHT_W-1:0] i_cur_weight,
    input logic [  N_CLUSTER-1:0][ CUR_LIMIT_W-1:0] i_cur_limit,
    input logic [CUR_LIMIT_W-1:0]                   i_cur_hyst,

    // P-state tables
    input pstate_t [N_PLL-1:0][N_PSTATE-1:0] i_pstate,

    // Estimation and sensors
    input logic [ POWER_W-1:0]              i_pkg_power,
    input logic                             i_pkg_power_valid,
    input logic [  N_RAIL-1:0][ TEMP_W-1:0] i_rail_temp,
    input logic [  N_RAIL-1:0]              i_rail_temp_valid,
    input logic [N_SENSOR-1:0]              i_sensor_stale,
    input logic [  N_RAIL-1:0]              i_rail_lost,
    input logic [  N_CORE-1:0][N_CLASS-1:0] i_core_activity,

    // DVFS activity
    input logic [ N_PLL-1:0]            i_pll_relock,
    input logic [N_RAIL-1:0][VID_W-1:0] i_rail_vid,

    // Ceilings, limits and status
    output logic [    N_PLL-1:0][  FREQ_W-1:0] o_ceiling,
    output logic [   N_RAIL-1:0][PSTATE_W-1:0] o_therm_pstate,
    output logic [   FRAC_W-1:0]               o_cap_frac,
    output logic                               o_cap_sat,
    output logic                               o_cap_hold,
    output logic                               o_thermal_trip,
    output logic [   N_RAIL-1:0]               o_therm_lost,
    output logic [N_CLUSTER-1:0]               o_cluster_throttle,

    // Shared datapath client
    output logic                o_dp_req,
    output dp_op_t              o_dp_op,
    input  logic                i_dp_gnt,
    input  logic                i_dp_res_valid,
    input  logic   [DP_R_W-1:0] i_dp_res,

    // Limits event source and interrupts
    output logic                  o_evt_valid,
    output logic [EVT_CODE_W-1:0] o_evt_code,
    output logic [ EVT_ARG_W-1:0] o_evt_arg,
    input  logic                  i_evt_ack,
    output logic                  o_irq_trip,
    output logic                  o_irq_hot,
    output logic                  o_irq_cap_sat,
    output logic                  o_irq_stale
);

  localparam logic [FREQ_W-1:0] NO_CEILING = '1;
  localparam logic [PSTATE_W-1:0] PSTATE_TOP = PSTATE_W'(N_PSTATE - 1);

  function automatic int pll_rail(input int p);
    // An arm that returns never reads as hit in Verilator 5.052
    // verilator coverage_off
    if (p < N_CLUSTER) return RAIL_CL0 + p;
    if (p == PLL_GPU) return RAIL_GFX;
    // verilator coverage_on
    return RAIL_SOC;
  endfunction

  // ===========================================================================
  // PI loop
  // ===========================================================================
  logic [N_PLL-1:0][FREQ_W-1:0] top_word;
  logic [N_PLL-1:0][FREQ_W-1:0] low_word;
  logic [N_PLL-1:0][FREQ_W-1:0] cap_word;
  logic                         sat_cause;

  for (genvar p = 0; p < N_PLL; p++) begin : g_table
    assign top_word[p] = i_pstate[p][N_PSTATE-1].freq;
    assign low_word[p] = i_pstate[p][0].freq;
  end

  pnc_cap_pi u_pi (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cap_en         (i_cap_en),
      .i_cap_pll_mask   (i_cap_pll_mask),
      .i_power_limit    (i_power_limit),
      .i_pi_kp          (i_pi_kp),
      .i_pi_ki          (i_pi_ki),
      .i_pi_band        (i_pi_band),
      .i_cap_min_step   (i_cap_min_step),
      .i_top_word       (top_word),
      .i_low_word       (low_word),
      .i_pkg_power      (i_pkg_power),
      .i_pkg_power_valid(i_pkg_power_valid),
      .i_pll_relock     (i_pll_relock),
      .i_rail_vid       (i_rail_vid),
      .o_cap_word       (cap_word),
      .o_frac           (o_cap_frac),
      .o_sat            (o_cap_sat),
      .o_hold           (o_cap_hold),
      .o_sat_cause      (sat_cause),
      .o_dp_req         (o_dp_req),
      .o_dp_op          (o_dp_op),
      .i_dp_gnt         (i_dp_gnt),
      .i_dp_res_valid   (i_dp_res_valid),
      .i_dp_res         (i_dp_res)
  );

  // ===========================================================================
  // Thermal limits
  // ===========================================================================
  logic [   N_RAIL-1:0][PSTATE_W-1:0] therm_pstate;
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
      .o_pstate         (therm_pstate),
      .o_trip           (o_thermal_trip),
      .o_trip_cause     (trip_cause),
      .o_hot_cause      (hot_cause),
      .o_limit_cause    (limit_cause),
      .o_limit_rail     (limit_rail)
  );

  assign o_therm_pstate = therm_pstate;

  // ===========================================================================
  // Current throttle
  // ===========================================================================
  pnc_cap_throttle u_throttle (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_core_activity(i_core_activity),
      .i_cur_weight   (i_cur_weight),
      .i_cur_limit    (i_cur_limit),
      .i_cur_hyst     (i_cur_hyst),
      .o_throttle     (o_cluster_throttle)
  );

  // ===========================================================================
  // Effective ceiling
  // ===========================================================================
  logic [N_PLL-1:0][FREQ_W-1:0] therm_word;
  logic [N_PLL-1:0][FREQ_W-1:0] ceiling_r;

  always_comb begin
    for (int p = 0; p < N_PLL; p++) begin
      logic [PSTATE_W-1:0] entry;
      entry = therm_pstate[pll_rail(p)];
      therm_word[p] = (entry == PSTATE_TOP) ? NO_CEILING : i_pstate[p][entry].freq;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ceiling_r <= {N_PLL{NO_CEILING}};
    end else begin
      for (int p = 0; p < N_PLL; p++) begin
        ceiling_r[p] <= (cap_word[p] < therm_word[p]) ? cap_word[p] : therm_word[p];
      end
    end
  end

  assign o_ceiling = ceiling_r;

  // ===========================================================================
  // Interrupts
  // ===========================================================================
  logic [N_SENSOR-1:0] stale_prev_r;
  logic [  N_RAIL-1:0] lost_prev_r;
  logic                stale_cause;
  logic [  N_RAIL-1:0] lost_cause;
  logic                irq_trip_r;
  logic                irq_hot_r;
  logic                irq_cap_sat_r;
  logic                irq_stale_r;

  assign stale_cause = |(i_sensor_stale & ~stale_prev_r);
  assign lost_cause  = i_rail_lost & ~lost_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_prev_r  <= '0;
      lost_prev_r   <= '0;
      irq_trip_r    <= 1'b0;
      irq_hot_r     <= 1'b0;
      irq_cap_sat_r <= 1'b0;
      irq_stale_r   <= 1'b0;
    end else begin
      stale_prev_r  <= i_sensor_stale;
      lost_prev_r   <= i_rail_lost;
      irq_trip_r    <= trip_cause;
      irq_hot_r     <= hot_cause;
      irq_cap_sat_r <= sat_cause;
      irq_stale_r   <= stale_cause;
    end
  end

  assign o_irq_trip    = irq_trip_r;
  assign o_irq_hot     = irq_hot_r;
  assign o_irq_cap_sat = irq_cap_sat_r;
  assign o_irq_stale   = irq_stale_r;
  assign o_therm_lost  = lost_prev_r;

  // ===========================================================================
  // Event queue: one pending bit per code and lost rail, offered in order
  // ===========================================================================
  localparam int PEND_TRIP = 0;
  localparam int PEND_LOST = 1;
  localparam int PEND_STALE = PEND_LOST + N_RAIL;
  localparam int PEND_SAT = PEND_STALE + 1;
  localparam int PEND_LIMIT = PEND_SAT + 1;
  localparam int N_PEND = PEND_LIMIT + 1;

  logic      [    N_PEND-1:0] pend_r;
  logic      [    N_PEND-1:0] cause;
  logic      [    N_PEND-1:0] take;
  logic                       evt_valid_r;
  logic      [EVT_CODE_W-1:0] evt_code_r;
  logic      [ EVT_ARG_W-1:0] evt_arg_r;
  logic      [ EVT_ARG_W-1:0] limit_rail_r;
  logic                       load;
  evt_code_e                  next_code;
  logic      [ EVT_ARG_W-1:0] next_arg;

  always_comb begin
    cause = '0;
    cause[PEND_TRIP] = trip_cause;
    cause[PEND_LOST+:N_RAIL] = lost_cause;
    cause[PEND_STALE] = stale_cause;
    cause[PEND_SAT] = sat_cause;
    cause[PEND_LIMIT] = limit_cause;
  end

  assign load = !evt_valid_r || i_evt_ack;

  always_comb begin
    take      = '0;
    next_code = EVT_NONE;
    next_arg  = '0;
    for (int i = N_PEND - 1; i >= 0; i--) begin
      if (pend_r[i]) begin
        take      = '0;
        take[i]   = 1'b1;
        next_code = EVT_NONE;
        next_arg  = '0;
        if (i == PEND_TRIP) begin
          next_code = EVT_THERM_TRIP;
        end else if (i < PEND_STALE) begin
          next_code = EVT_SENSOR_LOST;
          next_arg  = EVT_ARG_W'(i - PEND_LOST);
        end else if (i == PEND_STALE) begin
          next_code = EVT_SENSOR_STALE;
        end else if (i == PEND_SAT) begin
          next_code = EVT_CAP_SAT;
        end else begin
          next_code = EVT_THERM_LIMIT;
          next_arg  = limit_rail_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r       <= '0;
      evt_valid_r  <= 1'b0;
      evt_code_r   <= EVT_NONE;
      evt_arg_r    <= '0;
      limit_rail_r <= '0;
    end else begin
      pend_r <= (pend_r & ~(load ? take : '0)) | cause;
      if (limit_cause) begin
        limit_rail_r <= limit_rail;
      end
      if (load) begin
        evt_valid_r <= |pend_r;
        evt_code_r  <= next_code;
        evt_arg_r   <= next_arg;
      end
    end
  end

  assign o_evt_valid = evt_valid_r;
  assign o_evt_code  = evt_code_r;
  assign o_evt_arg   = evt_arg_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  a_evt_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_evt_valid && !i_evt_ack |=> o_evt_valid && $stable(
      o_evt_code
  ) && $stable(
      o_evt_arg
  ))
  else $error("limits event changed before it was taken");

  a_evt_arg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_evt_valid && o_evt_code != EVT_SENSOR_LOST && o_evt_code != EVT_THERM_LIMIT |->
      o_evt_arg == '0)
  else $error("limits event other than a rail event with an argument");

  a_lost_arg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_evt_valid && o_evt_code == EVT_SENSOR_LOST |-> o_evt_arg < EVT_ARG_W'(N_RAIL))
  else $error("SENSOR_LOST names no rail");

  // After a trip every ceiling is at entry 0 from the second cycle on
  for (genvar p = 0; p < N_PLL; p++) begin : g_sva
    a_trip_ceiling :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_thermal_trip && $past(
        o_thermal_trip
    ) |-> o_ceiling[p] <= $past(
        low_word[p]
    ))
    else $error("PLL %0d ceiling above entry 0 after a trip", p);
  end
`endif
`endif

endmodule
