// =============================================================================
// pnc_qual_energy_pkg.sv : energy model of the decision-quality runs
// =============================================================================

package pnc_qual_energy_pkg;
  import pnc_pkg::*;

  // ===========================================================================
  // Model constants
  // ===========================================================================
  // Energy is in energy units (eu), power in eu per tick, time in ticks.
  localparam int CLASS_CORE = 0;
  localparam int CLASS_L2 = 1;

  typedef enum logic [1:0] {
    DEPTH_CG,
    DEPTH_RET,
    DEPTH_OFF
  } depth_e;

  localparam int CORE_P_RUN = 1024;
  localparam int CORE_P_CG = 288;
  localparam int CORE_P_OFF = 32;
  localparam int CORE_E_FIXED = 5120;

  localparam int L2_P_RUN = 648;
  localparam int L2_P_CG = 288;
  localparam int L2_P_OFF = 32;
  localparam int L2_E_FIXED = 32768;
  localparam int L2_E_LINE = 2;

  // Retention: power while retained, entry-and-exit energy, restore ticks
  localparam int CORE_P_RET = 96;
  localparam int CORE_E_RET = 384;
  localparam int CORE_T_RR = 2;

  localparam int L2_P_RET = 128;
  localparam int L2_E_RET = 1920;
  localparam int L2_T_RR = 4;

  // Flush rate and time base at nominal clock rates
  localparam int FLUSH_CYC_PER_LINE = 4;
  localparam int CLK_PER_TICK = 480;

  // ===========================================================================
  // Break-even coefficients programmed into the block
  // ===========================================================================
  // The block adds the flush time to E_ovh x R, so the clock-on excess of
  // the flush over clock gating, (P_run - P_cg) x flush ticks per line, is
  // folded into E_LINE. The restore runs after the wake, when the domain
  // would be clocked anyway, so it costs nothing and T_RESTORE is 0.
  localparam logic [E_FIXED_W-1:0] PROG_E_FIXED_CORE = E_FIXED_W'(CORE_E_FIXED);
  localparam logic [E_FIXED_W-1:0] PROG_E_FIXED_L2 = E_FIXED_W'(L2_E_FIXED);
  localparam logic [RECIP_W-1:0] PROG_RECIP_CORE = RECIP_W'(65536 / (CORE_P_CG - CORE_P_OFF));
  localparam logic [RECIP_W-1:0] PROG_RECIP_L2 = RECIP_W'(65536 / (L2_P_CG - L2_P_OFF));
  localparam logic [E_LINE_W-1:0] PROG_E_LINE = E_LINE_W'(
      256 * L2_E_LINE + (256 * (L2_P_RUN - L2_P_CG) * FLUSH_CYC_PER_LINE) / CLK_PER_TICK);
  localparam logic [C_LINE_W-1:0] PROG_C_LINE = C_LINE_W'(16 * FLUSH_CYC_PER_LINE);
  localparam logic [K_TICK_W-1:0] PROG_K_TICK = K_TICK_W'(((1 << 24) + CLK_PER_TICK / 2)
                                                          / CLK_PER_TICK);
  localparam logic [DUR_W-1:0] PROG_T_RESTORE = '0;

  function automatic be_coef_t prog_coef(input int cls);
    be_coef_t coef;
    coef.e_fixed   = (cls == CLASS_CORE) ? PROG_E_FIXED_CORE : PROG_E_FIXED_L2;
    coef.e_line    = PROG_E_LINE;
    coef.recip     = (cls == CLASS_CORE) ? PROG_RECIP_CORE : PROG_RECIP_L2;
    coef.c_line    = PROG_C_LINE;
    coef.k_tick    = PROG_K_TICK;
    coef.t_restore = PROG_T_RESTORE;
    return coef;
  endfunction

  // Retention coefficients, floored from model_tbe_ret and model_tx
  localparam logic [DUR_W-1:0] PROG_TBE_RET_CORE = DUR_W'(
      CORE_E_RET / (CORE_P_CG - CORE_P_RET) + CORE_T_RR);
  localparam logic [DUR_W-1:0] PROG_TBE_RET_L2 = DUR_W'(L2_E_RET / (L2_P_CG - L2_P_RET) + L2_T_RR);
  localparam logic [DUR_W-1:0] PROG_TX_CORE = DUR_W'(
      (CORE_E_FIXED - CORE_E_RET - CORE_T_RR * (CORE_P_CG - CORE_P_RET)) / (CORE_P_RET - CORE_P_OFF));
  localparam logic [DUR_W-1:0] PROG_X_FIXED = DUR_W'(
      (L2_E_FIXED - L2_E_RET - L2_T_RR * (L2_P_CG - L2_P_RET)) / (L2_P_RET - L2_P_OFF));
  localparam longint X_LINE_NUM = 65536 * (
      longint'(L2_E_LINE * CLK_PER_TICK) + longint'((L2_P_RUN - L2_P_OFF) * FLUSH_CYC_PER_LINE));
  localparam logic [DUR_W-1:0] PROG_X_LINE = DUR_W'(
      X_LINE_NUM / longint'(CLK_PER_TICK * (L2_P_RET - L2_P_OFF)));

  // ===========================================================================
  // Class parameters
  // ===========================================================================
  function automatic real p_run(input int cls);
    return (cls == CLASS_CORE) ? real'(CORE_P_RUN) : real'(L2_P_RUN);
  endfunction

  function automatic real p_cg(input int cls);
    return (cls == CLASS_CORE) ? real'(CORE_P_CG) : real'(L2_P_CG);
  endfunction

  function automatic real p_off(input int cls);
    return (cls == CLASS_CORE) ? real'(CORE_P_OFF) : real'(L2_P_OFF);
  endfunction

  function automatic real e_fixed(input int cls);
    return (cls == CLASS_CORE) ? real'(CORE_E_FIXED) : real'(L2_E_FIXED);
  endfunction

  function automatic real e_line(input int cls);
    return (cls == CLASS_CORE) ? 0.0 : real'(L2_E_LINE);
  endfunction

  function automatic real p_ret(input int cls);
    return (cls == CLASS_CORE) ? real'(CORE_P_RET) : real'(L2_P_RET);
  endfunction

  function automatic real e_ret(input int cls);
    return (cls == CLASS_CORE) ? real'(CORE_E_RET) : real'(L2_E_RET);
  endfunction

  function automatic real t_rr(input int cls);
    return (cls == CLASS_CORE) ? real'(CORE_T_RR) : real'(L2_T_RR);
  endfunction

  // Charge of one retention restore over retention power
  function automatic real restore_ret(input int cls);
    return (p_cg(cls) - p_ret(cls)) * t_rr(cls);
  endfunction

  function automatic real flush_ticks(input int dirty);
    return real'(dirty) * real'(FLUSH_CYC_PER_LINE) / real'(CLK_PER_TICK);
  endfunction

  // ===========================================================================
  // Idle event cost and oracle
  // ===========================================================================
  // Clock gating only: clock gated for the whole event
  function automatic real cost_cg(input int cls, input real dur);
    return p_cg(cls) * dur;
  endfunction

  // Gating at once: flush with the clock on, then off until the wake, plus
  // the entry-and-exit overhead. An event shorter than its flush cannot be
  // gated and costs as if the flush ran to its end.
  function automatic real cost_pg(input int cls, input real dur, input int dirty);
    real flush;
    flush = flush_ticks(dirty);
    if (dur < flush) dur = flush;
    return e_fixed(
        cls
    ) + real'(dirty) * e_line(
        cls
    ) + p_run(
        cls
    ) * flush + p_off(
        cls
    ) * (dur - flush);
  endfunction

  // Retention at once: entry-and-exit energy, retained for the event, and
  // the restore at clock-gated power in place of retention power
  function automatic real cost_ret(input int cls, input real dur);
    return e_ret(cls) + restore_ret(cls) + p_ret(cls) * dur;
  endfunction

  function automatic logic oracle_gates(input int cls, input real dur, input int dirty);
    return cost_pg(cls, dur, dirty) < cost_cg(cls, dur);
  endfunction

  function automatic real cost_oracle(input int cls, input real dur, input int dirty);
    return oracle_gates(cls, dur, dirty) ? cost_pg(cls, dur, dirty) : cost_cg(cls, dur);
  endfunction

  // Cheapest single depth of an event when retention is allowed
  function automatic depth_e oracle_depth(input int cls, input real dur, input int dirty);
    depth_e best;
    real    cost;
    best = DEPTH_CG;
    cost = cost_cg(cls, dur);
    if (cost_ret(cls, dur) < cost) begin
      best = DEPTH_RET;
      cost = cost_ret(cls, dur);
    end
    if (cost_pg(cls, dur, dirty) < cost) best = DEPTH_OFF;
    return best;
  endfunction

  function automatic real cost_depth(input int cls, input real dur, input int dirty,
                                     input depth_e depth);
    case (depth)
      DEPTH_RET: return cost_ret(cls, dur);
      DEPTH_OFF: return cost_pg(cls, dur, dirty);
      default:   return cost_cg(cls, dur);
    endcase
  endfunction

  // Duration at which both choices cost the same
  function automatic real model_tbe(input int cls, input int dirty);
    real flush;
    flush = flush_ticks(dirty);
    return (e_fixed(
        cls
    ) + real'(dirty) * e_line(
        cls
    ) + (p_run(
        cls
    ) - p_off(
        cls
    )) * flush) / (p_cg(
        cls
    ) - p_off(
        cls
    ));
  endfunction

  // Duration at which retention starts to beat clock gating
  function automatic real model_tbe_ret(input int cls);
    return (e_ret(cls) + restore_ret(cls)) / (p_cg(cls) - p_ret(cls));
  endfunction

  // Duration at which OFF starts to beat retention. The clock-on excess of
  // the flush is part of OFF's overhead energy, and the flush time is
  // weighted against clock-gated power as in the retention Decision formula.
  function automatic real model_tx(input int cls, input int dirty);
    real e_off;
    real t_off;
    e_off = e_fixed(cls) + real'(dirty) * e_line(cls) + (p_run(cls) - p_cg(cls)) * flush_ticks(
        dirty
    );
    t_off = real'(PROG_T_RESTORE) + flush_ticks(dirty);
    return (e_off - e_ret(cls) + t_off * (p_cg(cls) - p_off(cls)) - t_rr(cls) * (p_cg(
        cls
    ) - p_ret(
        cls
    ))) / (p_ret(
        cls
    ) - p_off(
        cls
    ));
  endfunction

  // ===========================================================================
  // Block break-even, bit exact from the specification's formula
  // ===========================================================================
  function automatic longint unsigned sat16(input longint unsigned value);
    return (value > 65535) ? 65535 : value;
  endfunction

  function automatic longint unsigned block_tbe(input be_coef_t coef, input int dirty);
    longint unsigned d;
    longint unsigned e_ovh;
    longint unsigned energy_term;
    longint unsigned flush_term;
    d           = longint'(dirty);
    e_ovh       = longint'(coef.e_fixed) + ((d * longint'(coef.e_line)) >> 8);
    energy_term = (e_ovh * longint'(coef.recip)) >> 16;
    flush_term  = (d * longint'(coef.c_line) * longint'(coef.k_tick)) >> 28;
    return sat16(energy_term + flush_term + longint'(coef.t_restore));
  endfunction

  function automatic longint unsigned block_tx(input logic [DUR_W-1:0] x_fixed,
                                               input logic [DUR_W-1:0] x_line, input int dirty);
    return sat16(((longint'(dirty) * longint'(x_line)) >> 16) + longint'(x_fixed));
  endfunction

  function automatic longint unsigned block_fallback(input longint unsigned tbe, input int factor);
    if (factor == 0) return 65535;
    return sat16((tbe * longint'(factor)) >> 4);
  endfunction

  // ===========================================================================
  // Accounting of a run
  // ===========================================================================
  // Cycle counts per state of one domain, converted with the run's cycles
  // per tick, plus the overhead of every switch-off and flushed line. The
  // retained residency and R switch-offs are added only when present, so
  // that a run without retention sums exactly the terms of release 1.0.
  function automatic real cost_run(input int cls, input longint cyc_run, input longint cyc_cg,
                                   input longint cyc_off, input real clk_per_tick,
                                   input longint n_off, input longint n_lines,
                                   input longint cyc_ret, input longint n_ret);
    real cost;
    cost = (real'(cyc_run) * p_run(cls) + real'(cyc_cg) * p_cg(cls) + real'(cyc_off) * p_off(cls)) /
        clk_per_tick + real'(n_off) * e_fixed(cls) + real'(n_lines) * e_line(cls);
    if (cyc_ret != 0 || n_ret != 0)
      cost += real'(cyc_ret) * p_ret(cls) / clk_per_tick + real'(n_ret) * (e_ret(
          cls
      ) + restore_ret(
          cls
      ));
    return cost;
  endfunction

endpackage
