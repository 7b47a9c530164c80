// =============================================================================
// pnc_model_pkgslp_pkg.sv : package sleep reference model
// =============================================================================

// Every function is pure and marked no_inline_task, as in the sequence model.
package pnc_model_pkgslp_pkg;
  import pnc_pkg::*;

  // ===========================================================================
  // Sequence constants
  // ===========================================================================
  localparam int PKG_RUN = 0;
  localparam int PKG_PLL_OFF = 1;
  localparam int PKG_RAIL = 2;
  localparam int PKG_HOLD = 3;
  localparam int PKG_SCAN = 4;
  localparam int PKG_HANDOFF = 5;
  localparam int PKG_RESUME = 6;
  localparam int PKG_RELEASE = 7;

  localparam int DWELL_CYCLES = 32;
  localparam int HOLD_CYCLES = 4;
  localparam int SCAN_CYCLES = 16;

  // APB hold ahead of the request: HOLD plus SCAN
  localparam int HOLD_LEAD_CYCLES = HOLD_CYCLES + SCAN_CYCLES;

  // ===========================================================================
  // Wake sources
  // ===========================================================================
  localparam int WS_IRQ = 0;
  localparam int WS_DEV = 1;
  localparam int WS_EXT = 2;
  localparam int WS_TIMER = 3;
  localparam int WS_APB = 4;
  localparam int WS_RESET = 5;
  localparam int N_WS = 6;

  // Not a source of its own: a device wake that the control domain sees in
  // HANDOFF just before the always-on part accepts the handoff, so that it
  // also reaches the always-on part through the cancel flop
  localparam int WS_CANCEL = 6;

  function automatic string ws_name(input int src);
    /* verilator no_inline_task */
    case (src)
      WS_IRQ:   return "irq";
      WS_DEV:   return "dev";
      WS_EXT:   return "ext";
      WS_TIMER: return "timer";
      WS_APB:   return "apb";
      WS_RESET: return "reset";
      WS_CANCEL: return "cancel";
      default:  return "?";
    endcase
  endfunction

  // Domain d and every ancestor of it
  function automatic logic [N_DOM-1:0] chain_mask(input int d);
    /* verilator no_inline_task */
    logic [N_DOM-1:0] m;
    int               p;
    m = '0;
    p = d;
    while (p != DOM_NONE) begin
      m[p] = 1'b1;
      p    = dom_parent(p);
    end
    return m;
  endfunction

  // Domains that a wake source brings up from package sleep. idx is the core
  // of an interrupt or timer and the device of a device wake. An APB select
  // wakes only the control clock, and a control reset runs the boot.
  function automatic logic [N_DOM-1:0] wake_mask(input int src, input int idx);
    /* verilator no_inline_task */
    case (src)
      WS_IRQ, WS_TIMER: return chain_mask(idx);
      WS_DEV, WS_CANCEL: return chain_mask(DEV_BASE + idx);
      WS_EXT:           return chain_mask(DOM_CORE0);
      WS_RESET:         return BOOT_MASK;
      default:          return '0;
    endcase
  endfunction

  // ===========================================================================
  // DVFS settings seen by the model
  // ===========================================================================
  typedef struct packed {
    pstate_t [N_PLL-1:0][N_PSTATE-1:0] pstate;
    logic [N_PLL-1:0][PSTATE_W-1:0]    pstate_req;
    logic [N_RAIL-1:0][VID_W-1:0]      rail_floor;
    logic [N_RAIL-1:0][VID_W-1:0]      rail_sleep;
    logic [VID_W-1:0]                  io_vid;
    logic                              llc_follow;
    logic                              trip;
  } pkgslp_cfg_t;

  // Register reset values of the interface specification
  function automatic pkgslp_cfg_t cfg_reset();
    /* verilator no_inline_task */
    pkgslp_cfg_t c;
    pstate_t     entry;
    // Whole-field writes only: Icarus takes no variable index into a member
    logic [N_PLL*N_PSTATE*$bits(pstate_t)-1:0] table_bits;
    logic [N_PLL*PSTATE_W-1:0]                 req_bits;
    for (int p = 0; p < N_PLL; p++) begin
      for (int e = 0; e < N_PSTATE; e++) begin
        entry.freq = FREQ_W'(12'h080 * (e + 1));
        entry.vid  = VID_W'(8'h30 + 8 * e);
        table_bits[(p*N_PSTATE+e)*$bits(pstate_t)+:$bits(pstate_t)] = entry;
      end
      req_bits[p*PSTATE_W+:PSTATE_W] = PSTATE_W'(4);
    end
    c.pstate     = table_bits;
    c.pstate_req = req_bits;
    c.rail_floor = {N_RAIL{8'h30}};
    c.rail_sleep = {N_RAIL{8'h20}};
    c.io_vid     = 8'h40;
    c.llc_follow = 1'b1;
    c.trip       = 1'b0;
    return c;
  endfunction

  // Field accessors. Icarus takes no variable index into a struct member, so
  // each member is copied to a plain vector and sliced.
  localparam int PSTATE_BITS = $bits(pstate_t);

  function automatic pstate_t cfg_entry(input pkgslp_cfg_t c, input int p, input int e);
    /* verilator no_inline_task */
    logic [N_PLL*N_PSTATE*PSTATE_BITS-1:0] bits;
    bits = c.pstate;
    return bits[(p*N_PSTATE+e)*PSTATE_BITS+:PSTATE_BITS];
  endfunction

  function automatic logic [FREQ_W-1:0] cfg_freq(input pkgslp_cfg_t c, input int p, input int e);
    /* verilator no_inline_task */
    pstate_t entry;
    entry = cfg_entry(c, p, e);
    return entry.freq;
  endfunction

  function automatic logic [VID_W-1:0] cfg_vid(input pkgslp_cfg_t c, input int p, input int e);
    /* verilator no_inline_task */
    pstate_t entry;
    entry = cfg_entry(c, p, e);
    return entry.vid;
  endfunction

  function automatic int cfg_req(input pkgslp_cfg_t c, input int p);
    /* verilator no_inline_task */
    logic [N_PLL*PSTATE_W-1:0] bits;
    bits = c.pstate_req;
    return int'(bits[p*PSTATE_W+:PSTATE_W]);
  endfunction

  function automatic logic [VID_W-1:0] cfg_floor(input pkgslp_cfg_t c, input int r);
    /* verilator no_inline_task */
    logic [N_RAIL*VID_W-1:0] bits;
    bits = c.rail_floor;
    return bits[r*VID_W+:VID_W];
  endfunction

  function automatic logic [VID_W-1:0] cfg_sleep(input pkgslp_cfg_t c, input int r);
    /* verilator no_inline_task */
    logic [N_RAIL*VID_W-1:0] bits;
    bits = c.rail_sleep;
    return bits[r*VID_W+:VID_W];
  endfunction

  function automatic int pll_rail(input int p);
    /* verilator no_inline_task */
    if (p < PLL_UNCORE) return RAIL_CL0 + p;
    if (p == PLL_GPU) return RAIL_GFX;
    return RAIL_SOC;
  endfunction

  // A PLL is on when any of its domains is not off
  function automatic logic pll_on(input int p, input logic [N_DOM-1:0] on_mask);
    /* verilator no_inline_task */
    for (int d = 0; d < N_DOM; d++) if (on_mask[d] && dom_pll(d) == p) return 1'b1;
    return 1'b0;
  endfunction

  // Requested word, lowered to entry 0 by a thermal trip
  function automatic logic [FREQ_W-1:0] own_word(input pkgslp_cfg_t c, input int p);
    /* verilator no_inline_task */
    if (c.trip) return cfg_freq(c, p, 0);
    return cfg_freq(c, p, cfg_req(c, p));
  endfunction

  // The uncore word follows the fastest cluster that is on, up to the word
  // of the uncore's entry 7
  function automatic logic [FREQ_W-1:0] pll_word(input pkgslp_cfg_t c, input int p,
                                                 input logic [N_DOM-1:0] on_mask);
    /* verilator no_inline_task */
    logic [FREQ_W-1:0] w;
    logic [FREQ_W-1:0] follow;
    w = own_word(c, p);
    if (p == PLL_UNCORE && c.llc_follow) begin
      follow = '0;
      for (int q = 0; q < N_CLUSTER; q++)
      if (pll_on(q, on_mask) && own_word(c, q) > follow) follow = own_word(c, q);
      if (follow > cfg_freq(c, PLL_UNCORE, N_PSTATE - 1)) follow = cfg_freq(c, PLL_UNCORE, N_PSTATE - 1);
      if (follow > w) w = follow;
    end
    return w;
  endfunction

  // VID of the lowest entry whose word reaches w, entry 7 when none does
  function automatic logic [VID_W-1:0] word_need(input pkgslp_cfg_t c, input int p,
                                                 input logic [FREQ_W-1:0] w);
    /* verilator no_inline_task */
    for (int e = 0; e < N_PSTATE; e++) if (cfg_freq(c, p, e) >= w) return cfg_vid(c, p, e);
    return cfg_vid(c, p, N_PSTATE - 1);
  endfunction

  function automatic logic [VID_W-1:0] pll_need(input pkgslp_cfg_t c, input int p,
                                                input logic [N_DOM-1:0] on_mask);
    /* verilator no_inline_task */
    return word_need(c, p, pll_word(c, p, on_mask));
  endfunction

  // Rail target outside package sleep: highest need of the PLLs that are on,
  // with IO_VID on SOC while the I/O domain is on, else the floor
  function automatic logic [VID_W-1:0] rail_target(input pkgslp_cfg_t c, input int r,
                                                   input logic [N_DOM-1:0] on_mask);
    /* verilator no_inline_task */
    logic [VID_W-1:0] t;
    logic             any;
    t   = '0;
    any = 1'b0;
    for (int p = 0; p < N_PLL; p++) begin
      if (pll_rail(p) == r && pll_on(p, on_mask)) begin
        any = 1'b1;
        if (pll_need(c, p, on_mask) > t) t = pll_need(c, p, on_mask);
      end
    end
    if (r == RAIL_SOC && on_mask[DOM_IO]) begin
      any = 1'b1;
      if (c.io_vid > t) t = c.io_vid;
    end
    return any ? t : cfg_floor(c, r);
  endfunction

  // After the exit has settled, a PLL is enabled when its rail supports its
  // word. This also holds for a PLL whose domains are all off.
  function automatic logic pll_enabled_after(input pkgslp_cfg_t c, input int p,
                                             input logic [N_DOM-1:0] on_mask);
    /* verilator no_inline_task */
    return rail_target(c, pll_rail(p), on_mask) >= pll_need(c, p, on_mask);
  endfunction

  // After a package sleep a PLL is enabled only for a woken domain. The
  // others stay disabled, whatever their rail supports, until one of their
  // own domains is woken.
  function automatic logic [N_PLL-1:0] plls_after_sleep(input logic [N_DOM-1:0] woken);
    /* verilator no_inline_task */
    logic [N_PLL-1:0] m;
    for (int p = 0; p < N_PLL; p++) m[p] = pll_on(p, woken);
    return m;
  endfunction

  // ===========================================================================
  // Package steps
  // ===========================================================================
  // Steps seen at the SoC ports, recorded by the testbench in cycle order.
  localparam int PS_PLL_EN_0 = 1;  // idx = PLL
  localparam int PS_PLL_EN_1 = 2;  // idx = PLL
  localparam int PS_RAIL_REQ = 3;  // idx = rail, val = VID
  localparam int PS_RAIL_ACK = 4;  // idx = rail, val = VID
  localparam int PS_CLK_REQ_0 = 5;
  localparam int PS_CLK_REQ_1 = 6;
  localparam int PS_READY_0 = 7;
  localparam int PS_READY_1 = 8;
  localparam int PS_CLK_STOP = 9;
  localparam int PS_CLK_RUN = 10;
  localparam int PS_PLL_LOCK = 11;  // idx = PLL

  function automatic string ps_name(input int s);
    /* verilator no_inline_task */
    case (s)
      PS_PLL_EN_0:  return "pll_en-";
      PS_PLL_EN_1:  return "pll_en+";
      PS_RAIL_REQ:  return "rail_req";
      PS_RAIL_ACK:  return "rail_ack";
      PS_CLK_REQ_0: return "clk_req-";
      PS_CLK_REQ_1: return "clk_req+";
      PS_READY_0:   return "clk_ready-";
      PS_READY_1:   return "clk_ready+";
      PS_CLK_STOP:  return "clk_stop";
      PS_CLK_RUN:   return "clk_run";
      PS_PLL_LOCK:  return "pll_lock+";
      default:      return "?";
    endcase
  endfunction

  // Entry phase of a step: PLLs off (0), rails to sleep (1), request down
  // (2), clock stopped (3). -1 for a step that has no place in the entry.
  function automatic int entry_phase(input int s);
    /* verilator no_inline_task */
    case (s)
      PS_PLL_EN_0:                return 0;
      PS_RAIL_REQ, PS_RAIL_ACK:   return 1;
      PS_CLK_REQ_0:               return 2;
      PS_READY_0, PS_CLK_STOP:    return 3;
      default:                    return -1;
    endcase
  endfunction

  // Rails that the entry moves, from the VIDs held when the entry starts:
  // each rail is requested once, at its sleep VID, unless already there.
  function automatic logic entry_moves_rail(input pkgslp_cfg_t c, input int r,
                                            input logic [VID_W-1:0] vid_before);
    /* verilator no_inline_task */
    return vid_before != cfg_sleep(c, r);
  endfunction

  // ===========================================================================
  // Earliest deadline
  // ===========================================================================
  // Timer handed to the always-on part: the armed timer with the least time
  // left before now reaches its deadline, the lower index on a tie, or -1
  // when none is armed. Times are taken relative to now, modulo 2^32, so the
  // order holds across the wrap of the time base.
  function automatic int earliest_timer(input logic [N_CORE-1:0] arm,
                                        input logic [N_CORE-1:0][TICK_W-1:0] deadline,
                                        input logic [TICK_W-1:0] now);
    /* verilator no_inline_task */
    int                best;
    logic [TICK_W-1:0] left;
    logic [TICK_W-1:0] best_left;
    best      = -1;
    best_left = '0;
    for (int k = 0; k < N_CORE; k++) begin
      left = deadline[k] - now;
      if (arm[k] && (best < 0 || left < best_left)) begin
        best      = k;
        best_left = left;
      end
    end
    return best;
  endfunction

  // ===========================================================================
  // APB select around the handoff
  // ===========================================================================
  // Offsets count control cycles from F, the first free-running control edge
  // at which the clock request reads low, to the setup phase of a transfer,
  // whose PSEL rose half a cycle earlier. The request falls at the reference
  // edge that decides the handoff, less than one control period before F.
  // The decision takes a select through two reference flops, and a first
  // stage that resolves late adds one edge. It is made at the 3rd reference
  // edge after the handoff request rises (4th when late), and the request
  // rises HOLD_LEAD_CYCLES edges after the APB hold. Periods are in ps.
  localparam int SEL_SYNC_EDGES = 2;
  localparam int REQ_SEEN_EDGES = 3;

  localparam int APB_SLEEPS = 1;
  localparam int APB_REFUSES = 0;
  localparam int APB_EITHER = -1;

  // Edges from the one at which the request rises to F
  function automatic int req_to_fall_min(input int ctl_ps, input int ref_ps);
    /* verilator no_inline_task */
    return (REQ_SEEN_EDGES - 1) * ref_ps / ctl_ps + 1;
  endfunction

  function automatic int req_to_fall_max(input int ctl_ps, input int ref_ps);
    /* verilator no_inline_task */
    return ((REQ_SEEN_EDGES + 1) * ref_ps + ctl_ps - 1) / ctl_ps;
  endfunction

  // Latest offset at which the decision can still see a select. PSEL must
  // rise two reference periods before the decision edge, which is at most F.
  function automatic int sel_refuse_last(input int ctl_ps, input int ref_ps);
    /* verilator no_inline_task */
    int lim;
    lim = ctl_ps / 2 - SEL_SYNC_EDGES * ref_ps;
    return -((-lim) / ctl_ps) - 1;
  endfunction

  // Earliest offset of a select still pending at an accepted handoff. An
  // earlier PSEL rose three reference periods before the decision edge,
  // which lies less than one control period before F, so it was seen.
  function automatic int sel_slept_first(input int ctl_ps, input int ref_ps);
    /* verilator no_inline_task */
    int lim;
    lim = -ctl_ps / 2 - (SEL_SYNC_EDGES + 1) * ref_ps;
    return -((-lim) / ctl_ps);
  endfunction

  // Earliest setup phase that can meet HOLD. The hold and the request rise
  // at edges HOLD_LEAD_CYCLES apart, and a setup phase at the edge at which
  // the hold rises is accepted in the cycle before HOLD and still in flight
  // when it starts.
  function automatic int hold_refuse_first(input int ctl_ps, input int ref_ps);
    /* verilator no_inline_task */
    return -(HOLD_LEAD_CYCLES + req_to_fall_max(ctl_ps, ref_ps));
  endfunction

  // Setup phases from this offset on meet HOLD for every request timing
  function automatic int hold_refuse_sure(input int ctl_ps, input int ref_ps);
    /* verilator no_inline_task */
    return -(HOLD_LEAD_CYCLES + req_to_fall_min(ctl_ps, ref_ps));
  endfunction

  // Integer division rounded down and up, for either sign of n
  function automatic int div_floor(input int n, input int d);
    /* verilator no_inline_task */
    return (n >= 0) ? n / d : -((-n + d - 1) / d);
  endfunction

  function automatic int div_ceil(input int n, input int d);
    /* verilator no_inline_task */
    return (n >= 0) ? (n + d - 1) / d : -((-n) / d);
  endfunction

  // A select that the decision misses still wakes the package, and the
  // request rises at the 2nd reference edge after the first edge that
  // samples PSEL (3rd when late). stop_edges counts the reference edges
  // from the fall of the request to the fall of ready of a controller that
  // abandons a stop when the request rises first. A rise at or before edge
  // D + stop_edges - 1 keeps the clock, so the handoff is refused.

  // Latest offset at which the select keeps the clock for every timing:
  // sampled late, at the edge before D, with D just after F - 1
  function automatic int sel_kept_last(input int ctl_ps, input int ref_ps, input int stop_edges);
    /* verilator no_inline_task */
    return div_floor(-ctl_ps / 2 + (stop_edges - 4) * ref_ps, ctl_ps);
  endfunction

  // Earliest offset at which the controller stops the clock for every
  // timing: PSEL first sampled after D, with D just before F
  function automatic int sel_stop_first(input int ctl_ps, input int ref_ps, input int stop_edges);
    /* verilator no_inline_task */
    return div_ceil(ctl_ps / 2 + (stop_edges - 3) * ref_ps, ctl_ps);
  endfunction

  // Outcome of a handoff met by one transfer whose setup phase is at offset
  // o from a predicted F that is off by at most jitter cycles. A transfer
  // that completes before HOLD leaves the entry alone. One in flight when
  // HOLD starts, one selected in HOLD or SCAN, one that the decision sees
  // and one that raises the request again before ready falls refuse the
  // handoff. A later select waits for the sleep.
  function automatic int apb_stop_outcome(input int o, input int jitter, input int ctl_ps,
                                          input int ref_ps, input int stop_edges);
    /* verilator no_inline_task */
    if (o + jitter < hold_refuse_first(ctl_ps, ref_ps)) return APB_SLEEPS;
    if (o - jitter >= sel_stop_first(ctl_ps, ref_ps, stop_edges)) return APB_SLEEPS;
    if (o - jitter >= hold_refuse_sure(ctl_ps, ref_ps)
        && o + jitter <= sel_kept_last(ctl_ps, ref_ps, stop_edges))
      return APB_REFUSES;
    return APB_EITHER;
  endfunction

  // ===========================================================================
  // Clock controller outcomes
  // ===========================================================================
  // Reference edges from the last edge before a wake at the pins to the rise
  // of the clock request, ready high or not. A synchronized source takes 3
  // edges and one more when its first stage resolves late. The captured
  // control reset is asserted at the pin, so it takes 1 edge, and one more
  // is allowed for the edge that the pin may just miss.
  function automatic int req_rise_min(input int src);
    /* verilator no_inline_task */
    return (src == WS_RESET) ? 1 : 3;
  endfunction

  function automatic int req_rise_max(input int src);
    /* verilator no_inline_task */
    return (src == WS_RESET) ? 2 : 4;
  endfunction

  // A handoff with the clock kept running is acknowledged at the 11th
  // reference edge after the request rises again, counted exactly
  localparam int KEPT_ACK_EDGES = 11;

  // An accepted handoff is a sleep exactly when ready was seen low before
  // the acknowledge. Every ready fall that the interface permits lasts 3
  // reference cycles and falls before the 8th edge after the request rose
  // again, so the confirmation window of WAKE sees it, and the outcome
  // follows from the pins.
  function automatic logic handoff_slept(input logic ready_fell);
    /* verilator no_inline_task */
    return ready_fell;
  endfunction

  // ===========================================================================
  // Events and counters
  // ===========================================================================
  // Package event codes of one handoff: slept gives PKG_SLEEP then PKG_WAKE,
  // a refused or aborted entry gives PKG_REFUSED.
  function automatic int exp_pkg_event(input logic slept, input int idx);
    /* verilator no_inline_task */
    if (slept) return (idx == 0) ? EVT_PKG_SLEEP : (idx == 1) ? EVT_PKG_WAKE : EVT_NONE;
    return (idx == 0) ? EVT_PKG_REFUSED : EVT_NONE;
  endfunction

  // Residency of one sleep counts the ticks from the cycle before the
  // request rose to the wake pulse. Bounds from the harness tick count: at
  // least the ticks while the clock request was low, at most the ticks from
  // the last SCAN cycle to the wake pulse, taken with a tolerance of one tick
  // for the crossing and two for the few reference cycles at each end.
  function automatic logic residency_ok(input int delta, input int ticks_req_low,
                                        input int ticks_window);
    /* verilator no_inline_task */
    return delta >= ticks_req_low - 1 && delta <= ticks_window + 2;
  endfunction

endpackage
