// =============================================================================
// pnc_model_cap_pkg.sv : reference model of capping, thermal and throttle
// =============================================================================

package pnc_model_cap_pkg;
  import pnc_pkg::*;

  localparam int FRAC_MAX = 65535;
  localparam int POWER_CLAMP = 131071;
  localparam logic [FREQ_W-1:0] NO_CEILING = '1;
  localparam int PSTATE_TOP = N_PSTATE - 1;
  localparam int THROTTLE_SPAN = 8;
  localparam int THROTTLE_BOUND = 11;

  // Datapath operations of a computed step, in issue order
  localparam int OP_BAND = 0;
  localparam int OP_INT = 1;
  localparam int OP_PROP = 2;
  localparam int OP_SCALE = 3;

  // Event codes in offer order
  localparam int N_CAP_EVT = 4;

  typedef struct packed {
    longint pc;
    longint e;
    longint band;
    logic   inband;
    longint d;
    longint dp;
    longint di;
    longint delta;
    int     frac_new;
  } pi_step_t;

  // ===========================================================================
  // Rails of the PLLs
  // ===========================================================================
  function automatic int mdl_pll_rail(input int p);
    if (p < N_CLUSTER) return p;
    if (p == PLL_GPU) return RAIL_GFX;
    return RAIL_SOC;
  endfunction

  function automatic logic [EVT_CODE_W-1:0] mdl_evt_code(input int slot);
    case (slot)
      0: return EVT_THERM_TRIP;
      1: return EVT_SENSOR_STALE;
      2: return EVT_CAP_SAT;
      default: return EVT_THERM_LIMIT;
    endcase
  endfunction

  // ===========================================================================
  // PI arithmetic
  // ===========================================================================
  function automatic longint mdl_abs(input longint x);
    return (x < 0) ? -x : x;
  endfunction

  function automatic longint mdl_sgn(input longint x);
    return (x < 0) ? -1 : ((x > 0) ? 1 : 0);
  endfunction

  function automatic pi_step_t mdl_pi_step(input longint power, input int limit, input int kp,
                                           input int ki, input int band_code, input int frac,
                                           input longint power_prev, input logic floor_set);
    pi_step_t s;
    longint   pc;
    longint   next;
    pc = (power > POWER_CLAMP) ? POWER_CLAMP : power;
    s.pc = pc;
    s.e = longint'(limit) - pc;
    s.band = (longint'(limit) * band_code) >> 14;
    s.inband = mdl_abs(s.e) <= s.band;
    // Proportional on the change of the clamped power; a negative power_prev
    // means no computed step since the loop was enabled
    s.d = (power_prev < 0) ? 0 : power_prev - pc;
    s.dp = mdl_sgn(s.d) * ((mdl_abs(s.d) * kp) >> 4);
    s.di = s.inband ? 0 : mdl_sgn(s.e) * ((mdl_abs(s.e) * ki) >> 4);
    s.delta = s.dp + s.di;
    if (s.delta < 0 && floor_set) begin
      s.frac_new = frac;
    end else begin
      next = longint'(frac) + s.delta;
      s.frac_new = (next < 0) ? 0 : ((next > FRAC_MAX) ? FRAC_MAX : int'(next));
    end
    return s;
  endfunction

  // Scaled word of one PLL from the new fraction
  function automatic int mdl_scale(input int frac_new, input int top);
    return int'((longint'(frac_new + 1) * top) >> 16);
  endfunction

  // Value written to cap_word: the candidate when it moves by the minimum
  // step or lands on an end of the table, otherwise the old word
  function automatic int mdl_cap_word(input int scaled, input int top, input int low,
                                      input int old_word, input int min_step);
    int cand;
    int diff;
    cand = (scaled <= low) ? low : scaled;
    diff = (cand > old_word) ? cand - old_word : old_word - cand;
    if (diff >= min_step || cand == top || cand == low) return cand;
    return old_word;
  endfunction

  function automatic logic [DP_R_W-1:0] mdl_dp(input longint a, input longint b, input int shift,
                                               input longint c);
    longint unsigned sum;
    sum = ((longint'(a) * longint'(b)) >> shift) + longint'(c);
    return (sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

  // ===========================================================================
  // Thermal step of one rail at an interval end
  // ===========================================================================
  function automatic int mdl_therm_step(input int tps, input logic trip, input logic valid,
                                        input int temp, input int hot, input int hyst);
    if (trip) return 0;
    if (valid && temp >= hot) return (tps == 0) ? 0 : tps - 1;
    if (valid && temp + hyst < hot) return (tps == PSTATE_TOP) ? PSTATE_TOP : tps + 1;
    return tps;
  endfunction

  // ===========================================================================
  // Rail without a usable sensor
  // ===========================================================================
  // A rail is lost when every sensor mapped to it is stale, which a sensor
  // that never reported becomes at the stale limit, and a rail with no
  // mapped sensor is lost at once. The stale limit 0 turns staleness off.
  function automatic logic mdl_rail_lost(input logic [N_SENSOR-1:0] stale,
                                         input logic [N_SENSOR-1:0][2:0] map, input int r,
                                         input int stale_ticks);
    logic any;
    if (stale_ticks == 0) return 1'b0;
    any = 1'b0;
    for (int s = 0; s < N_SENSOR; s++) begin
      if (int'(map[s]) == r) begin
        any = 1'b1;
        if (!stale[s]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Ceiling P-state of a lost rail: the lower of the fail-safe P-state and
  // the P-state held in the first cycle of the loss, or 0 after a trip
  function automatic int mdl_therm_lost(input int held, input logic trip, input int failsafe);
    if (trip) return 0;
    return (failsafe < held) ? failsafe : held;
  endfunction

  // Thermal step at an interval end with the loss taken first; held is the
  // rail's P-state in the first cycle of the loss
  function automatic int mdl_therm_step_lost(input int tps, input int held, input logic trip,
                                             input logic lost, input int failsafe,
                                             input logic valid, input int temp, input int hot,
                                             input int hyst);
    if (lost) return mdl_therm_lost(held, trip, failsafe);
    return mdl_therm_step(tps, trip, valid, temp, hot, hyst);
  endfunction

  // ===========================================================================
  // Weighted activity of one cluster in one cycle
  // ===========================================================================
  function automatic int mdl_cluster_sum(input logic [N_CORE-1:0][N_CLASS-1:0] activity,
                                         input logic [N_CLASS-1:0][5:0] weight, input int c);
    logic [N_CORE*N_CLASS-1:0] flat;
    int sum;
    flat = activity;
    sum  = 0;
    for (int k = 0; k < CORES_PER_CLUSTER; k++)
    for (int j = 0; j < N_CLASS; j++)
    if (flat[(c*CORES_PER_CLUSTER+k)*N_CLASS+j]) sum = sum + int'(weight[j]);
    return sum;
  endfunction

endpackage
