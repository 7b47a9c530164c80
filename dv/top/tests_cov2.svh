// =============================================================================
// tests_cov2.svh : timeouts, resets in handshakes and package refusals
// =============================================================================

// =============================================================================
// Event codes, sources and interrupt bits
// =============================================================================
localparam int C2_EVT_RUNNING = 2;
localparam int C2_EVT_TO_RAIL = 10;
localparam int C2_EVT_AON_RESET = 13;
localparam int C2_EVT_PKG_SLEEP = 14;
localparam int C2_EVT_PKG_WAKE = 15;
localparam int C2_EVT_CAP_SAT = 17;
localparam int C2_EVT_SENSOR_STALE = 18;
localparam int C2_EVT_PKG_REFUSED = 19;
localparam int C2_SRC_PKG = 27;
localparam int C2_SRC_LIMITS = 28;

localparam int C2_IRQ_LOG = 0;
localparam int C2_IRQ_TIMEOUT = 2;
localparam int C2_IRQ_AON_RST = 4;
localparam int C2_IRQ_PKG_WAKE = 6;
localparam int C2_IRQ_PKG_SLEEP = 7;
localparam int C2_IRQ_CAP_SAT = 8;
localparam int C2_IRQ_STALE = 9;

localparam int R_RAIL_VID1 = 12'h424;
localparam int R_PLL_CEIL1 = 12'h444;
localparam int R_RAIL_TEMP1 = 12'h738;

// =============================================================================
// Log reader
// =============================================================================
// The whole log is popped into the arrays below. CODE is LOG_DATA[27:23],
// SOURCE [22:18] and TIME [17:0].
int c2_log_n;
int c2_log_code[40];
int c2_log_src[40];
int c2_log_time[40];

task automatic c2_log_read();
  logic [31:0] data;
  c2_log_n = 0;
  for (int i = 0; i < 40; i++) begin
    reg_rd(R_LOG_DATA, data);
    if (!data[31]) break;
    c2_log_code[c2_log_n] = int'(data[27:23]);
    c2_log_src[c2_log_n]  = int'(data[22:18]);
    c2_log_time[c2_log_n] = int'(data[17:0]);
    note($sformatf(
         "log entry %0d: code %0d source %0d time %0d",
         c2_log_n,
         data[27:23],
         data[22:18],
         data[17:0]
         ));
    c2_log_n++;
  end
endtask

function automatic int c2_log_count(input int code, input int src);
  int n;
  n = 0;
  for (int i = 0; i < c2_log_n; i++) if (c2_log_code[i] == code && c2_log_src[i] == src) n++;
  return n;
endfunction

function automatic int c2_log_src_count(input int src);
  int n;
  n = 0;
  for (int i = 0; i < c2_log_n; i++) if (c2_log_src[i] == src) n++;
  return n;
endfunction

// Index of the first entry of a code and source, or -1
function automatic int c2_log_find(input int code, input int src);
  for (int i = 0; i < c2_log_n; i++) if (c2_log_code[i] == code && c2_log_src[i] == src) return i;
  return -1;
endfunction

// TIME of entry i against the NOW values the control domain showed between
// cycles c_lo and c_hi, less the ticks of base (the harness tick count at
// the last always-on reset release, 0 without one)
task automatic c2_check_time(input int i, input int c_lo, input int c_hi, input int base,
                             input string what);
  int t_lo;
  int t_span;
  int t_late;
  if (i < 0) return;
  t_lo   = ticks_by(c_lo, 5) - base;
  t_span = (ticks_by(c_hi, 2) - base - t_lo) & TIME_MASK;
  t_late = (c2_log_time[i] - t_lo) & TIME_MASK;
  check(t_late <= t_span, $sformatf(
        "%s: TIME %0d, pins allow NOW %0d to %0d (cycles %0d to %0d)",
        what,
        c2_log_time[i],
        t_lo & TIME_MASK,
        (t_lo + t_span) & TIME_MASK,
        c_lo,
        c_hi
        ));
endtask

// =============================================================================
// Pin waits
// =============================================================================
task automatic c2_wait_rail_req(input int r, input logic level, input int max_cycles,
                                output int at);
  int n;
  n = 0;
  while (o_rail_req[r] !== level && n < max_cycles) begin
    @(posedge i_clk);
    #1;
    n++;
  end
  at = (o_rail_req[r] === level) ? cyc : -1;
endtask

// Every rail idle at the given VID, on the free clock
task automatic c2_wait_rails_at(input logic [VID_W-1:0] vid, input int max_cycles,
                                output logic reached);
  int n;
  n = 0;
  forever begin
    reached = (o_rail_req == '0) && (i_rail_ack == '0);
    for (int r = 0; r < N_RAIL; r++) if (o_rail_vid[r] != vid) reached = 1'b0;
    if (reached || n >= max_cycles) break;
    @(posedge clk_free);
    #1;
    n++;
  end
endtask

// Rails whose request rises in this cycle at a sleep VID other than the
// floor. With every domain off outside package sleep a rail is held at its
// floor, so such a request marks a package entry.
function automatic logic [N_RAIL-1:0] c2_sleep_requests(input logic [N_RAIL-1:0] req_q);
  logic [N_RAIL-1:0] m;
  for (int r = 0; r < N_RAIL; r++)
    m[r] = !req_q[r] && o_rail_req[r] && o_rail_vid[r] == cfg_sleep(pk_cfg, r)
        && cfg_sleep(pk_cfg, r) != cfg_floor(pk_cfg, r);
  return m;
endfunction

// First cycle with every domain off and a PLL disable or a sleep VID
// request, the start of a package entry at the pins; returns the free cycle
// or -1. After a wake that enabled no PLL only the rail requests show.
task automatic c2_wait_entry(input int max_cycles, output int at);
  logic [ N_PLL-1:0] en_q;
  logic [N_RAIL-1:0] req_q;
  int                n;
  n     = 0;
  at    = -1;
  en_q  = o_pll_en;
  req_q = o_rail_req;
  while (n < max_cycles) begin
    @(posedge clk_free);
    #1;
    n++;
    if (all_dom_off() && ((en_q & ~o_pll_en) != '0 || c2_sleep_requests(req_q) != '0)) begin
      at = fcyc;
      break;
    end
    en_q  = o_pll_en;
    req_q = o_rail_req;
  end
endtask

// The pin view of a refusal after a package entry began: a segment or PLL
// enable, or a rail that has gone to its sleep VID requested at another
// VID. Returns the free cycle or -1. A clock stop ends the wait with
// stopped set.
task automatic c2_wait_refusal(input int max_cycles, output int at, output logic stopped);
  logic [ N_PLL-1:0] en_q;
  logic [N_RAIL-1:0] req_q;
  logic [N_RAIL-1:0] at_sleep;
  logic [N_RAIL-1:0] back;
  logic [ N_DOM-1:0] on;
  int                n;
  n       = 0;
  at      = -1;
  on      = '0;
  stopped = 1'b0;
  en_q    = o_pll_en;
  req_q   = o_rail_req;
  for (int r = 0; r < N_RAIL; r++) at_sleep[r] = o_rail_vid[r] == cfg_sleep(pk_cfg, r);
  while (n < max_cycles) begin
    @(posedge clk_free);
    #1;
    n++;
    if (clk_gate === 1'b0) begin
      stopped = 1'b1;
      break;
    end

    // Rail requests since the last cycle
    back = '0;
    for (int r = 0; r < N_RAIL; r++) begin
      if (!req_q[r] && o_rail_req[r]) begin
        if (o_rail_vid[r] == cfg_sleep(pk_cfg, r)) at_sleep[r] = 1'b1;
        else if (at_sleep[r]) back[r] = 1'b1;
      end
    end

    if (!all_dom_off() || (~en_q & o_pll_en) != '0 || back != '0) begin
      at = fcyc;
      for (int d = 0; d < N_DOM; d++) if (!dom_is_off(d)) on[d] = 1'b1;
      note($sformatf(
           "refusal seen at the pins: domains on 0x%07h, PLLs enabled 0x%02h, rails back 0x%02h",
           on,
           o_pll_en,
           back
           ));
      break;
    end
    en_q  = o_pll_en;
    req_q = o_rail_req;
  end
endtask

// Package counters and interrupts of a handoff counted as refused
task automatic c2_check_refused(input logic [31:0] status0, input logic [31:0] res0,
                                input string what);
  logic [31:0] data;
  reg_rd(R_PKG_STATUS, data);
  check_eq($sformatf("%s: PKG_STATUS.ENTRIES unchanged by the refused handoff", what),
           status0[31:16], data[31:16]);
  reg_expect(R_PKG_RESIDENCY, res0, $sformatf("%s: PKG_RESIDENCY unchanged", what));
  reg_rd(R_IRQ_STATUS, data);
  check(!data[C2_IRQ_PKG_SLEEP] && !data[C2_IRQ_PKG_WAKE], $sformatf(
        "%s: no PKG_SLEEP or PKG_WAKE interrupt (IRQ_STATUS 0x%03h)", what, data));
endtask

// =============================================================================
// Test: cov_rail_timeout
// =============================================================================
// The GPU is switched on by DOM_ON while the GFX regulator withholds the
// acknowledge of its first request. With TIMEOUT3.RAIL = 16 the request
// must fall after 16 x 16 + 1 cycles, TO_RAIL is logged by source 27 with
// the TIMEOUT interrupt, RAIL_VID keeps the safe VID, no GPU PLL step runs,
// and the request rises again at the same VID four cycles after it fell.
// That request is acknowledged and the GPU runs.
task automatic t_cov_rail_timeout();
  localparam int R = RAIL_GFX;
  localparam int RAIL_LIMIT = 16;
  logic [     31:0] data;
  logic             err;
  logic [VID_W-1:0] vid_exp;
  logic [VID_W-1:0] vid_soc;
  logic [VID_W-1:0] vid_floor;
  int               rise_at;
  int               fall_at;
  int               rise2_at;
  int               spent;
  logic             pll_moved;

  wait_boot("cov_rail_timeout");
  vid_exp   = pnc_model_pkgslp_pkg::rail_target(cfg_reset(), R, BOOT_MASK | (N_DOM'(1) << DOM_GPU));
  vid_floor = pnc_model_pkgslp_pkg::rail_target(cfg_reset(), R, BOOT_MASK);
  vid_soc   = pnc_model_pkgslp_pkg::rail_target(cfg_reset(), RAIL_SOC, BOOT_MASK);
  reg_wr(R_LOG_CTRL, 32'h1);
  reg_wr(R_IRQ_STATUS, 32'h3FF);
  reg_wr(R_IRQ_ENABLE, 32'h1 << C2_IRQ_TIMEOUT);
  reg_wr(R_TIMEOUT3, {16'h0800, 16'(RAIL_LIMIT)});
  check(!o_pll_en[PLL_GPU] && !o_rail_req[R], "GPU PLL off and GFX regulator idle after boot");
  reg_expect(R_RAIL_VID1, {16'h0, vid_soc, vid_floor}, "RAIL_VID1 before the GPU wakes");
  check(o_irq === 1'b0, "o_irq low before the timeout");

  // Withheld request
  rail_withhold[R] = 1'b1;
  reg_wr(R_DOM_ON, 32'h1 << DOM_GPU);
  c2_wait_rail_req(R, 1'b1, 2000, rise_at);
  check(rise_at >= 0, "GFX rail requested once the GPU leaves OFF");
  check_eq("GFX request VID is the GPU PLL's need", vid_exp, o_rail_vid[R]);
  spent = 0;
  while (!rail_withheld[R] && spent < 20) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  check(rail_withheld[R], "the regulator model withholds the acknowledge of this request");
  rail_withhold[R] = 1'b0;
  pll_moved = 1'b0;
  while (o_rail_req[R] === 1'b1 && cyc - rise_at < 16 * RAIL_LIMIT + 40) begin
    pll_moved = pll_moved | o_pll_en[PLL_GPU] | o_pll_update[PLL_GPU];
    @(posedge i_clk);
    #1;
  end
  fall_at = cyc;
  check(!o_rail_req[R], "GFX request dropped without an acknowledge");
  check_eq("request high for 16 x TIMEOUT3.RAIL + 1 cycles", 16 * RAIL_LIMIT + 1,
           fall_at - rise_at);

  // Safe VID read while the second request is awaited
  fork
    apb_do(1'b0, R_RAIL_VID1, 32'h0, 4'h0, data, err);
    c2_wait_rail_req(R, 1'b1, 200, rise2_at);
  join
  check_eq("RAIL_VID1 keeps the safe VID of GFX after the timeout", vid_floor, data[7:0]);
  check(rise2_at >= 0, "GFX rail requested again after the timeout");
  check_eq("the request rises again four cycles after it fell", 4, rise2_at - fall_at);
  check_eq("the new request asks for the same VID", vid_exp, o_rail_vid[R]);
  while (o_rail_req[R] === 1'b1 && !i_rail_ack[R] && cyc - rise2_at < 16 * RAIL_LIMIT) begin
    pll_moved = pll_moved | o_pll_en[PLL_GPU] | o_pll_update[PLL_GPU];
    @(posedge i_clk);
    #1;
  end
  check(i_rail_ack[R] === 1'b1, "the second request is acknowledged");
  check(!pll_moved, "no GPU PLL step while the GFX rail is to be raised");
  wait_running_mask(N_DOM'(1) << DOM_GPU, 3000, spent);
  check(dom_running(DOM_GPU), "GPU common runs after the second request");
  check_eq("GFX regulator at the GPU need", vid_exp, rail_vout[R]);
  check_eq("the checker saw one regulator timeout on GFX", 1, u_chk.rail_timeouts[R]);

  // Interrupt and log
  reg_rd(R_IRQ_STATUS, data);
  check(data[C2_IRQ_TIMEOUT] === 1'b1, "IRQ_STATUS.TIMEOUT set by the TO_RAIL event");
  check(data[C2_IRQ_LOG] === 1'b1, "IRQ_STATUS.LOG set by the first event into the empty log");
  check(o_irq === 1'b1, "o_irq raised for TIMEOUT");
  reg_expect(R_RAIL_VID1, {16'h0, vid_soc, vid_exp}, "RAIL_VID1 shows GFX at the GPU need");
  reg_expect(R_DOM_FAULT, 32'h0, "no domain faulted");
  c2_log_read();
  check_eq("one TO_RAIL logged by source 27", 1, c2_log_count(C2_EVT_TO_RAIL, C2_SRC_PKG));
  check_eq("one RUNNING logged by GPU common", 1, c2_log_count(C2_EVT_RUNNING, DOM_GPU));
  check_eq("no other event logged", 2, c2_log_n);
  c2_check_time(c2_log_find(C2_EVT_TO_RAIL, C2_SRC_PKG), fall_at - 2, fall_at + LOG_ARB + 4, 0,
                "TO_RAIL");
  reg_wr(R_IRQ_STATUS, 32'h1 << C2_IRQ_TIMEOUT);
  wait_cycles(2);
  check(o_irq === 1'b0, "o_irq falls once TIMEOUT is cleared");
  reg_wr(R_DOM_OFF, 32'h1 << DOM_GPU);
endtask

// =============================================================================
// Test: cov_reset_ctl_dvfs
// =============================================================================
// The control reset alone while the GFX regulator slews for the GPU (20
// cycles a step) and PLL 0 relocks for a P-state change (400 cycles). Timer
// 5 is armed. During the reset every DVFS and domain output takes its reset
// value. An access in the first cycle after the reset waits for the RAM
// clearing, reads NOW_STATUS.VALID = 1, and NOW has kept counting. The
// cut requests are not acknowledged, the first GFX request after the
// reset is at the floor, PLL 0 runs the reset P-state, no AON_RST is
// raised, and timer 5 no longer exists.
task automatic t_cov_reset_ctl_dvfs();
  logic [31:0] data;
  logic [31:0] now0;
  logic        err;
  int          spent;
  int          deadline;
  int          from;
  int          i_req;
  int          i_ack;
  int          c0;
  int          t_lo;
  int          t_hi;
  logic        ok;

  wait_boot("cov_reset_ctl_dvfs");
  reg_rd(R_NOW, now0);
  deadline = int'(now0) + 150;
  reg_wr(R_TIMER_DL + 4 * 5, 32'(deadline));
  reg_wr(R_TIMER_ARM, 32'h1 << 5);
  reg_wr(R_LOG_CTRL, 32'h1);

  // A rail raise and a PLL relock in flight
  rail_slew[RAIL_GFX]      = 16'd20;
  pll_lock_cycles[PLL_CL0] = 16'd400;
  reg_wr(R_PSTATE_REQ, 32'h0444_4443);
  reg_wr(R_DOM_ON, 32'h1 << DOM_GPU);
  spent = 0;
  while (!(o_rail_req[RAIL_GFX] && o_pll_update[PLL_CL0]) && spent < 2000) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  wait_cycles(20);
  check(o_rail_req[RAIL_GFX] && !i_rail_ack[RAIL_GFX], "GFX request pending at the reset");
  check(o_pll_update[PLL_CL0] && !i_pll_lock[PLL_CL0], "PLL 0 update pending at the reset");
  check(o_clk_req === 1'b1, "control clock requested before the reset");
  check(model_ticks + 60 < deadline, "timer 5 still 60 ticks from its deadline at the reset");

  // Outputs in reset
  from = prec_n;
  ctl_reset_assert();
  wait_cycles(4);
  check(o_rail_req == '0 && o_rail_vid == '0, "regulator requests and VIDs 0 in reset");
  check(o_pll_update == '0 && o_pll_en == '0 && o_pll_freq == '0,
        "PLL updates, enables and words 0 in reset");
  check(o_dom_clk_en == '0 && o_dom_iso == '1 && o_dom_rst_n == '0 && o_dom_seg_en == '0,
        "domains clock off, isolated, in reset and switched off in reset");
  check(
      o_core_quiesce_req == '1 && o_l2_flush_req == '0 && o_dom_save_req == '0
        && o_dom_restore_req == '0,
      "handshake requests at their reset values in reset");
  check(o_irq === 1'b0 && o_pready === 1'b0 && o_thermal_trip === 1'b0 && o_cluster_throttle == '0,
        "interrupt, PREADY and limits low in reset");
  check(o_clk_req === 1'b1, "control clock still requested in reset");
  wait_cycles(2);
  ctl_reset_release();

  // Access in the first cycle after the reset
  apb_do(1'b0, R_NOW_STATUS, 32'h0, 4'h0, data, err);
  check(!err, "access in the first cycle after the control reset completes");
  check(u_apb.last_wait > 0, "PREADY held low until the RAM clearing ends");
  check_eq("NOW_STATUS.VALID high at the first access after a control reset", 1, data[0]);
  measure("cov_reset_ctl_dvfs_init_wait_cycles", u_apb.last_wait);
  c0 = cyc;
  reg_rd(R_NOW, data);
  t_lo = ticks_by(c0, 5);
  t_hi = ticks_by(cyc, 2);
  check(data >= now0, "NOW keeps counting through a control reset");
  check(int'(data) >= t_lo && int'(data) <= t_hi, $sformatf(
        "NOW %0d equals the ticks since the always-on reset (%0d to %0d)", data, t_lo, t_hi));
  // The boot domains log RUNNING into the log emptied by the reset, so LOG
  // may be set
  reg_rd(R_IRQ_STATUS, data);
  check_eq("no interrupt but LOG pending after a control reset alone", 0, data & ~32'h1);
  reg_expect(R_TIMER_ARM, 32'h0, "timer 5 disarmed by the control reset");
  reg_expect(R_PSTATE_REQ, 32'h0444_4444, "PSTATE_REQ at its reset value");
  check_after_ctl_reset("cov_reset_ctl_dvfs");

  // Rails and PLLs after the reset
  rail_slew[RAIL_GFX] = 16'd2;
  spent = 0;
  while ((o_rail_req != '0 || i_rail_ack != '0 || rail_busy != '0) && spent < 4000) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  prec_check_room("cov_reset_ctl_dvfs");
  i_req = prec_find(from, PS_RAIL_REQ, RAIL_GFX);
  i_ack = prec_find(from, PS_RAIL_ACK, RAIL_GFX);
  check(i_req >= 0 && (i_ack < 0 || i_ack > i_req),
        "no GFX acknowledge between the reset and the next request");
  if (i_req >= 0)
    check_eq("first GFX request after the reset is at the floor", 8'h30, prec_val[i_req]);
  check_eq("GFX regulator back at the floor", 8'h30, rail_vout[RAIL_GFX]);
  reg_rd(R_RAIL_VID1, data);
  check_eq("RAIL_VID1 shows GFX at the floor", 8'h30, data[7:0]);
  check(!o_pll_en[PLL_GPU], "GPU PLL disabled, its domains off since the reset");
  check(dom_is_off(DOM_GPU), "GPU common off, DOM_ON back at its reset value");
  check(o_pll_en[PLL_CL0] && i_pll_lock[PLL_CL0] && !o_pll_update[PLL_CL0],
        "PLL 0 enabled and locked after the reset");
  check_eq("PLL 0 runs the word of the reset P-state 4", 12'h280, o_pll_freq[PLL_CL0]);
  pll_lock_cycles[PLL_CL0] = 16'd40;

  // No always-on restart and no timer fire
  c2_log_read();
  check_eq("no AON_RESET logged after a control reset alone", 0, c2_log_count(
           C2_EVT_AON_RESET, C2_SRC_PKG));
  while (model_ticks < deadline + 20) @(posedge i_clk);
  check(dom_is_off(5), "core 5 stays off past the deadline of the timer cleared by the reset");
  ok = 1'b1;
  for (int d = 0; d < N_DOM; d++) if (BOOT_MASK[d] && !dom_running(d)) ok = 1'b0;
  check(ok, "boot domains still running");
endtask

// =============================================================================
// Package helpers
// =============================================================================
// Setup as for the other package tests, with the AON_RST interrupt enabled
// too, the log and interrupts cleared and timer 6 armed far ahead. Core 6
// is off since boot, so only the timer can wake it.
task automatic c2_pkg_prepare(input string what, output logic [31:0] status0,
                              output logic [31:0] res0, output int deadline);
  logic [31:0] now;
  pkg_setup();
  reg_wr(R_IRQ_ENABLE,
         (32'h1 << C2_IRQ_PKG_SLEEP) | (32'h1 << C2_IRQ_PKG_WAKE) | (32'h1 << C2_IRQ_AON_RST));
  reg_rd(R_NOW, now);
  deadline = int'(now) + 20000;
  reg_wr(R_TIMER_DL + 4 * 6, 32'(deadline));
  reg_wr(R_TIMER_ARM, 32'h1 << 6);
  reg_rd(R_PKG_STATUS, status0);
  reg_rd(R_PKG_RESIDENCY, res0);
  reg_wr(R_LOG_CTRL, 32'h1);
  reg_wr(R_IRQ_STATUS, 32'h3FF);
  check(dom_is_off(6), $sformatf("%s: core 6 off since boot", what));
endtask

// Always-on reset checks once the package runs again: the restart, the
// fire of timer 6 and the wake of core 6 it causes, the interrupt, and the
// package events of a handoff counted as refused
task automatic c2_check_aon_refused(input logic [31:0] status0, input logic [31:0] res0,
                                    input int rel_tick, input string what);
  logic [31:0] data;
  int          spent;
  int          c0;
  int          t_lo;
  int          t_hi;
  int          n_aon;
  int          n_ref;
  spent = 0;
  do begin
    reg_rd(R_NOW_STATUS, data);
    spent++;
  end while (!data[0] && spent < 500);
  check(data[0] === 1'b1, $sformatf("%s: NOW_STATUS.VALID returns to 1 after the restart", what));
  c0 = cyc;
  reg_rd(R_NOW, data);
  t_lo = ticks_by(c0, 5) - rel_tick;
  t_hi = ticks_by(cyc, 2) - rel_tick;
  check(int'(data) >= t_lo && int'(data) <= t_hi, $sformatf(
        "%s: NOW %0d restarted from 0 at the always-on reset (%0d to %0d ticks since)",
        what,
        data,
        t_lo,
        t_hi
        ));
  reg_expect(R_TIMER_ARM, 32'h0, $sformatf("%s: timer 6 fired with the always-on reset", what));
  check(rec_find(6, 0, ST_SEG_ON, 0) >= 0, $sformatf("%s: the fire of timer 6 woke core 6", what));
  reg_rd(R_IRQ_STATUS, data);
  check(data[C2_IRQ_AON_RST] === 1'b1, $sformatf("%s: IRQ_STATUS.AON_RST set", what));
  check(o_irq === 1'b1, $sformatf("%s: o_irq raised for AON_RST", what));
  c2_check_refused(status0, res0, what);
  c2_log_read();
  n_aon = c2_log_count(C2_EVT_AON_RESET, C2_SRC_PKG);
  n_ref = c2_log_count(C2_EVT_PKG_REFUSED, C2_SRC_PKG);
  check_eq($sformatf("%s: one AON_RESET logged by source 27", what), 1, n_aon);
  check_eq($sformatf("%s: one PKG_REFUSED logged by source 27", what), 1, n_ref);
  check_eq($sformatf("%s: no PKG_SLEEP or PKG_WAKE logged", what), 0, c2_log_count(
           C2_EVT_PKG_SLEEP, C2_SRC_PKG) + c2_log_count(C2_EVT_PKG_WAKE, C2_SRC_PKG));
  reg_wr(R_IRQ_STATUS, 32'h3FF);
endtask

// =============================================================================
// Test: cov_aon_pkg_sleep
// =============================================================================
// The always-on reset alone while the package sleeps. The clock request
// must rise at the third reference edge after the pin falls, and the
// handoff ends without a slept report, so it is counted as refused:
// AON_RESET and PKG_REFUSED are logged, ENTRIES and RESIDENCY do not move
// and no package interrupt is raised. The time base restarts from 0 and
// timer 6 fires, waking core 6. An access in the first cycle after the pin
// rises completes.
task automatic t_cov_aon_pkg_sleep();
  logic [31:0] status0;
  logic [31:0] res0;
  logic [31:0] data;
  logic        err;
  logic        asleep;
  int          deadline;
  int          edges;
  int          rel_tick;
  int          spent;
  int          stop_at;
  int          off_at;

  wait_boot("cov_aon_pkg_sleep");
  c2_pkg_prepare("cov_aon_pkg_sleep", status0, res0, deadline);
  pkg_all_off("cov_aon_pkg_sleep", off_at);
  pkg_wait_stop(6000, stop_at);
  asleep = stop_at > 0 && o_clk_req === 1'b0;
  check(asleep, "cov_aon_pkg_sleep: the package sleeps and the clock stops");
  if (!asleep) return;
  wait_ref(3 * 24);
  rec_clear_all();

  // Reset pin low for four reference cycles, placed between two edges
  wait_ref(1);
  #(ref_half / 2 + 211);
  i_ref_rst_n = 1'b0;
  edges       = 0;
  while (o_clk_req !== 1'b1 && edges < 8) begin
    @(posedge i_ref_clk);
    #1;
    edges++;
  end
  check_eq("clock request rises at the third reference edge after the pin falls", 3, edges);
  repeat (4 - edges) @(posedge i_ref_clk);
  #(ref_half / 3 + 5);
  i_ref_rst_n = 1'b1;
  rel_tick    = model_ticks;
  apb_do(1'b0, R_ID, 32'h0, 4'h0, data, err);
  check(!err, "access in the first cycle after the always-on reset completes");
  check_eq("that access reads ID", 32'h504E_0100, data);

  // Core 0 keeps the package up for the checks
  i_core_irq[0] = 1'b1;
  wait_running_mask(N_DOM'(1), 20000, spent);
  check(dom_running(0), "core 0 runs after the package woke");
  wait_cycles(200);
  c2_check_aon_refused(status0, res0, rel_tick, "cov_aon_pkg_sleep");
  pkg_drop_wakes();
endtask

// =============================================================================
// Test: cov_aon_pkg_entry
// =============================================================================
// The always-on reset alone in a package entry, one reference cycle after
// the first PLL disable. The entry must be refused, so the clock never
// stops, and the fire of timer 6 at the reset wakes core 6. The log,
// counters and interrupts are those of a refused handoff after an
// always-on reset.
task automatic t_cov_aon_pkg_entry();
  logic [31:0] status0;
  logic [31:0] res0;
  int          deadline;
  int          off_at;
  int          entry_at;
  int          refused_at;
  int          rel_tick;
  int          spent;
  logic        stopped;

  wait_boot("cov_aon_pkg_entry");
  c2_pkg_prepare("cov_aon_pkg_entry", status0, res0, deadline);
  pkg_all_off("cov_aon_pkg_entry", off_at);
  rec_clear_all();
  c2_wait_entry(3000, entry_at);
  check(entry_at > 0, "cov_aon_pkg_entry: a package entry begins with a PLL disable");
  if (entry_at < 0) return;

  wait_ref(1);
  aon_reset(4);
  rel_tick = model_ticks;
  c2_wait_refusal(20000, refused_at, stopped);
  check(!stopped, "the control clock does not stop after an always-on reset in the entry");
  check(refused_at > 0, "the refused entry ends with a domain switched on");
  measure("cov_aon_pkg_entry_refusal_free_cycles", refused_at - entry_at);

  i_core_irq[0] = 1'b1;
  wait_running_mask(N_DOM'(1), 20000, spent);
  check(dom_running(0), "core 0 runs after the refusal");
  wait_cycles(200);
  c2_check_aon_refused(status0, res0, rel_tick, "cov_aon_pkg_entry");
  pkg_drop_wakes();
endtask

// =============================================================================
// Test: cov_pkg_refuse_apb
// =============================================================================
// The boot PLLs stay enabled after every domain has gone off, so the entry
// begins by disabling them, and every rail then settles at its sleep VID.
// A read of PKG_STATUS started in the HOLD or SCAN step refuses the entry
// and completes without waiting for a sleep. No domain wakes, so the pins
// show the refusal only as the rails returning to their floors while every
// PLL stays disabled, and PKG_REFUSED is the only package event.
task automatic t_cov_pkg_refuse_apb();
  logic [      31:0] status0;
  logic [      31:0] res0;
  logic [      31:0] data;
  logic              err;
  logic [ N_PLL-1:0] boot_plls;
  logic [N_RAIL-1:0] floor_reached;
  logic              reached;
  logic              stopped;
  int                deadline;
  int                off_at;
  int                entry_at;
  int                refused_at;
  int                spent;

  wait_boot("cov_pkg_refuse_apb");
  c2_pkg_prepare("cov_pkg_refuse_apb", status0, res0, deadline);
  reg_wr(R_TIMER_DISARM, 32'h1 << 6);
  boot_plls = plls_after_sleep(BOOT_MASK);
  check(boot_plls != '0, "the boot domains need at least one PLL");

  pkg_all_off("cov_pkg_refuse_apb", off_at);
  check_eq("the PLLs of the boot domains alone are enabled with every domain off", boot_plls,
           o_pll_en);
  c2_wait_entry(3000, entry_at);
  check(entry_at > 0, "a package entry begins with a PLL disable");
  if (entry_at < 0) return;
  c2_wait_rails_at(8'h20, 3000, reached);
  check(reached, "every rail settles at its sleep VID");
  check_eq("every PLL disabled in the entry", N_PLL'(0), o_pll_en);

  // Read placed in HOLD or SCAN. With the last acknowledge low at the pins
  // in cycle A + 4, HOLD is A + 9 to A + 12 and SCAN A + 13 to A + 28, and
  // PSEL rises at the next falling edge. The pins are watched from before
  // the read, because the rails are requested again while it completes.
  wait_free(10);
  fork
    c2_wait_refusal(4000, refused_at, stopped);
    begin
      apb_do(1'b0, R_PKG_STATUS, 32'h0, 4'h0, data, err);

      // Package sleep is withdrawn at once, so that no new entry takes the
      // rails back to their sleep VIDs before the refusal is seen
      reg_wr(R_PKG_CTRL, 32'h0);
    end
  join
  check(!err, "the read in the entry completes without PSLVERR");
  check_le("the read completes without waiting for a sleep", 40, u_apb.last_wait);
  check_eq("the read returns ENTRIES unchanged", status0[31:16], data[31:16]);
  check(int'(data[3:0]) == PKG_RUN || int'(data[3:0]) == PKG_RELEASE, $sformatf(
        "the read sees the sequence in RUN or RELEASE (reads %0d)", data[3:0]));
  check(!stopped, "the control clock does not stop after the read");
  check(refused_at > 0, "a rail leaves its sleep VID after the read");
  c2_wait_rails_at(8'h30, 3000, reached);
  for (int r = 0; r < N_RAIL; r++) floor_reached[r] = o_rail_vid[r] == cfg_floor(pk_cfg, r);
  check(reached && floor_reached == '1, "every rail returns to its floor after the refusal");
  check(all_dom_off() && o_pll_en == '0, "every domain off and every PLL disabled after the refusal");
  reg_rd(R_PKG_STATUS, data);
  check_eq("PKG_STATUS reads RUN after the refusal", PKG_RUN, int'(data[3:0]));
  wait_cycles(100);
  c2_check_refused(status0, res0, "cov_pkg_refuse_apb");
  c2_log_read();
  check_eq("one PKG_REFUSED logged by source 27", 1, c2_log_count(C2_EVT_PKG_REFUSED, C2_SRC_PKG));
  check_eq("no other package event logged", 1, c2_log_src_count(C2_SRC_PKG));
  check(all_dom_off() && o_pll_en == '0, "every domain still off and every PLL still disabled");

  // Entry with no PLL enabled, seen by the sleep VID requests alone
  reg_wr(R_PKG_CTRL, 32'h1);
  c2_wait_entry(3000, entry_at);
  check(entry_at > 0, "a second entry with every PLL disabled begins at the rails");
  c2_wait_refusal(3000, refused_at, stopped);
  check(stopped && refused_at < 0, "the second entry stops the control clock");
  reg_rd(R_PKG_STATUS, data);
  reg_wr(R_PKG_CTRL, 32'h0);
  check_eq("the read that woke the package sees one more entry", status0[31:16] + 16'd1,
           data[31:16]);
endtask

// =============================================================================
// Test: cov_pkg_refuse_timer
// =============================================================================
// The CL0 regulator withholds every acknowledge of its sleep VID request,
// so the entry waits in its RAIL step while TO_RAIL is logged at every
// attempt, each request falling after 16 x TIMEOUT3.RAIL + 1 cycles and
// rising again four cycles later. Timer 1, armed before the entry, then
// comes due: no pin and no APB transfer is seen, its fire wakes core 1 and
// the entry is refused. The regulator then acknowledges, and core 1 runs.
task automatic t_cov_pkg_refuse_timer();
  localparam int RAIL_LIMIT = 64;
  logic [31:0] status0;
  logic [31:0] res0;
  logic [31:0] now;
  int          dummy;
  int          deadline;
  int          off_at;
  int          entry_at;
  int          refused_at;
  int          spent;
  int          n_to;
  logic        stopped;

  wait_boot("cov_pkg_refuse_timer");
  c2_pkg_prepare("cov_pkg_refuse_timer", status0, res0, dummy);
  reg_wr(R_TIMER_DISARM, 32'h1 << 6);
  reg_wr(R_TIMEOUT3, {16'h0800, 16'(RAIL_LIMIT)});
  reg_rd(R_NOW, now);
  deadline = int'(now) + 250;
  reg_wr(R_TIMER_DL + 4 * 1, 32'(deadline));
  reg_wr(R_TIMER_ARM, 32'h1 << 1);
  reg_wr(R_LOG_CTRL, 32'h1);

  pkg_all_off("cov_pkg_refuse_timer", off_at);
  rec_clear_all();
  check(!o_rail_req[RAIL_CL0] && o_rail_vid[RAIL_CL0] == 8'h30, "CL0 settled at its floor");
  rail_withhold[RAIL_CL0] = 1'b1;
  c2_wait_entry(3000, entry_at);
  check(entry_at > 0, "a package entry begins with a PLL disable");
  if (entry_at < 0) return;
  check(model_ticks + 100 < deadline, $sformatf(
        "the entry begins at least 100 ticks before the deadline (%0d ticks left)",
        deadline - model_ticks
        ));

  c2_wait_refusal(40000, refused_at, stopped);
  check(!stopped, "the control clock does not stop while CL0 withholds its acknowledge");
  check(refused_at > 0, "the refused entry ends with a domain switched on");
  check(model_ticks >= deadline, "the refusal follows the timer deadline");
  rail_withhold[RAIL_CL0] = 1'b0;
  n_to = u_chk.rail_timeouts[RAIL_CL0];
  check(n_to >= 2, $sformatf("CL0 timed out at every attempt before the deadline (%0d)", n_to));

  // The interrupt that keeps core 1 up is raised once CL0 has been raised,
  // because the wake bound does not cover the remaining timeout
  spent = 0;
  while (!(o_rail_req[RAIL_CL0] && i_rail_ack[RAIL_CL0]) && spent < 16 * RAIL_LIMIT + 400) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  check(i_rail_ack[RAIL_CL0] === 1'b1, "CL0 acknowledges its first request after the refusal");
  check_eq("that request raises CL0 to the need of core 1", pnc_model_pkgslp_pkg::rail_target(
           pk_cfg, RAIL_CL0, pnc_model_pkgslp_pkg::wake_mask(WS_TIMER, 1)), o_rail_vid[RAIL_CL0]);
  i_core_irq[1] = 1'b1;
  wait_running_mask(N_DOM'(1) << 1, 3000, spent);
  check(dom_running(1), "core 1 runs once CL0 acknowledges");
  reg_expect(R_TIMER_ARM, 32'h0, "timer 1 fired");
  check(rec_find(1, 0, ST_SEG_ON, 0) >= 0, "core 1 switched on");
  wait_cycles(100);
  n_to = u_chk.rail_timeouts[RAIL_CL0];
  c2_check_refused(status0, res0, "cov_pkg_refuse_timer");
  c2_log_read();
  check_eq("one PKG_REFUSED logged by source 27", 1, c2_log_count(C2_EVT_PKG_REFUSED, C2_SRC_PKG));
  check_eq("no PKG_SLEEP or PKG_WAKE logged", 0, c2_log_count(C2_EVT_PKG_SLEEP, C2_SRC_PKG
           ) + c2_log_count(C2_EVT_PKG_WAKE, C2_SRC_PKG));
  check_eq("one TO_RAIL logged for every timeout at the pins", n_to, c2_log_count(
           C2_EVT_TO_RAIL, C2_SRC_PKG));
  reg_expect(R_DOM_FAULT, 32'h0, "no domain faulted");
  i_core_irq[1] = 1'b0;
  reg_wr(R_TIMEOUT3, 32'h0800_1000);
endtask

// =============================================================================
// Test: cov_sensor_stale
// =============================================================================
// Sensors read distinct temperatures below HOT, sensor 9 the hottest of
// rail 3. With SENSOR_CTRL.STALE = 16 ticks sensor 9 stops reporting: it
// must become stale 16 ticks after its last valid reading, raise STALE and
// log one SENSOR_STALE at source 28 with the time of that tick, and rail 3
// must then read the hotter of sensors 10 and 11. A new reading clears the
// flag without a second event.
task automatic t_cov_sensor_stale();
  localparam int S = 9;
  localparam int T = 16;
  logic [31:0] data;
  int          last_valid;
  int          spent;
  int          i;
  int          n0;
  int          t_lo;
  int          t_hi;

  wait_boot("cov_sensor_stale");
  for (int s = 0; s < N_SENSOR; s++) begin
    sensor_target[s] = TEMP_W'(200 + s);
    sensor_step[s]   = TEMP_W'(512);
  end
  sensor_target[S]   = TEMP_W'(350);
  sensor_target[S+1] = TEMP_W'(300);
  sensor_target[S+2] = TEMP_W'(310);
  reg_wr(R_SENSOR_CTRL, 32'(T));
  wait_cycles(3 * 256 + 64);
  reg_wr(R_LOG_CTRL, 32'h1);
  reg_wr(R_IRQ_STATUS, 32'h3FF);
  reg_wr(R_IRQ_ENABLE, 32'h1 << C2_IRQ_STALE);
  reg_expect(R_SENSOR_STATUS, 32'h0, "no sensor stale while all report");
  reg_rd(R_RAIL_TEMP1, data);
  check_eq("rail 3 reads sensor 9", 350, data[25:16]);

  // Sensor 9 stops after a valid reading
  while (i_sensor_valid[S] !== 1'b1) @(posedge i_clk);
  last_valid = cyc;
  #1;
  sensor_period[S] = 16'd0;
  n0 = ticks_by(last_valid + 1, 2);
  spent = 0;
  do begin
    reg_rd(R_SENSOR_STATUS, data);
    spent++;
  end while (!data[S] && spent < 40 * T);
  check_eq("SENSOR_STATUS shows sensor 9 alone stale", 32'h1 << S, data);
  measure("cov_sensor_stale_ticks", ticks_by(cyc, 2) - n0);
  check(ticks_by(cyc, 2) - ticks_by(last_valid + 1, 5) >= T,
        "sensor 9 stale no earlier than 16 ticks after its last reading");
  reg_rd(R_IRQ_STATUS, data);
  check(data[C2_IRQ_STALE] === 1'b1, "IRQ_STATUS.STALE set");
  check(o_irq === 1'b1, "o_irq raised for STALE");
  wait_cycles(48);
  reg_rd(R_RAIL_TEMP1, data);
  check_eq("rail 3 reads the hotter of sensors 10 and 11 once sensor 9 is stale", 310, data[25:16]);

  c2_log_read();
  check_eq("one SENSOR_STALE logged by source 28", 1, c2_log_count(
           C2_EVT_SENSOR_STALE, C2_SRC_LIMITS));
  check_eq("no other event logged", 1, c2_log_n);
  i = c2_log_find(C2_EVT_SENSOR_STALE, C2_SRC_LIMITS);
  t_lo = ticks_by(last_valid + 1, 5) + T;
  t_hi = ticks_by(last_valid + 1, 2) + T + 1;
  if (i >= 0)
    check(((c2_log_time[i] - t_lo) & TIME_MASK) <= ((t_hi - t_lo) & TIME_MASK), $sformatf(
          "SENSOR_STALE TIME %0d is 16 ticks after the last reading, or one more (%0d to %0d)",
          c2_log_time[i],
          t_lo & TIME_MASK,
          t_hi & TIME_MASK
          ));

  // A new reading clears the flag
  reg_wr(R_IRQ_STATUS, 32'h1 << C2_IRQ_STALE);
  sensor_period[S] = 16'd256;
  wait_cycles(340);
  reg_expect(R_SENSOR_STATUS, 32'h0, "a new reading clears the stale flag of sensor 9");
  reg_rd(R_RAIL_TEMP1, data);
  check_eq("rail 3 reads sensor 9 again", 350, data[25:16]);
  c2_log_read();
  check_eq("no event when the flag clears", 0, c2_log_n);
  check(o_irq === 1'b0, "o_irq low after STALE is cleared");
endtask

// =============================================================================
// Test: cov_cap_sat
// =============================================================================
// The capping loop runs with a limit of 0, an integral gain of 0xFFF and
// no proportional gain, on windows of 16 us, which take effect once the
// first window of the reset code (1024 us) has closed. Every leakage entry
// holds 100 EU per tick, so the boot domains alone draw about 500. With the
// package
// power of every window at least 257, the first computed step takes frac
// to 0, so
// every capped PLL (0 to 3) gets its entry-0 word and the cap saturates:
// CAP_STATUS reads SAT with FRAC 0, the ceilings read 0x080, PLL 0 runs at
// 0x080, CAP_SAT is raised and one CAP_SAT event is logged at source 28,
// however many steps follow. Disabling the loop clears SAT and restores
// FRAC.
task automatic t_cov_cap_sat();
  logic [31:0] data;
  int          en_at;
  int          sat_at;
  int          spent;
  int          p_min;

  wd_limit = 200000;
  wait_boot("cov_cap_sat");
  for (int a = 0; a < 256; a++) reg_wr(R_LEAK + 4 * a, 32'd100);
  reg_wr(R_EST_CTRL, 32'h0);
  spent = 0;
  do begin
    wait_cycles(200);
    reg_rd(R_PKG_POWER, data);
    spent += 200;
  end while (data == 0 && spent < 1100 * tick_cycles());
  check(data != 0, "the first estimation window closes within 1100 ticks");
  wait_cycles(2 * 16 * tick_cycles());
  p_min = 32'h7FFF_FFFF;
  for (int k = 0; k < 3; k++) begin
    reg_rd(R_PKG_POWER, data);
    note($sformatf("PKG_POWER %0d", data));
    if (int'(data) < p_min) p_min = int'(data);
    wait_cycles(16 * tick_cycles());
  end
  measure("cov_cap_sat_min_window_power", p_min);
  check(p_min >= 257, "package power at least 257 in every window read");
  reg_wr(R_LOG_CTRL, 32'h1);
  reg_wr(R_IRQ_STATUS, 32'h3FF);
  reg_wr(R_IRQ_ENABLE, 32'h1 << C2_IRQ_CAP_SAT);
  reg_expect(R_CAP_STATUS, 32'h0000_FFFF, "CAP_STATUS at its reset value with the loop off");

  // Saturating loop
  reg_wr(R_CAP_LIMIT, 32'h0);
  reg_wr(R_CAP_PI, {4'h0, 12'hFFF, 4'h0, 12'h000});
  en_at = cyc;
  reg_wr(R_CAP_CTRL, 32'h0000_0F01);
  spent = 0;
  do begin
    reg_rd(R_CAP_STATUS, data);
    spent++;
  end while (!data[16] && spent < 16 * tick_cycles());
  sat_at = cyc;
  check(data[16] === 1'b1, "CAP_STATUS.SAT set by the first steps");
  check_eq("CAP_STATUS.FRAC at 0", 0, data[15:0]);
  measure("cov_cap_sat_cycles", sat_at - en_at);
  reg_expect(R_PLL_CEIL0, {4'h0, 12'h080, 4'h0, 12'h080},
             "PLL_CEIL0: PLLs 0 and 1 capped at 0x080");
  reg_expect(R_PLL_CEIL1, {4'h0, 12'h080, 4'h0, 12'h080},
             "PLL_CEIL1: PLLs 2 and 3 capped at 0x080");
  reg_rd(R_IRQ_STATUS, data);
  check(data[C2_IRQ_CAP_SAT] === 1'b1, "IRQ_STATUS.CAP_SAT set");
  check(o_irq === 1'b1, "o_irq raised for CAP_SAT");
  spent = 0;
  while ((o_pll_freq[PLL_CL0] != 12'h080 || o_pll_update[PLL_CL0]) && spent < 2000) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  check_eq("PLL 0 runs at the entry-0 word", 12'h080, o_pll_freq[PLL_CL0]);

  // More steps, still one event
  wait_cycles(3 * 16 * tick_cycles());
  reg_rd(R_CAP_STATUS, data);
  check(data[16] === 1'b1 && data[15:0] == 16'h0, "the cap stays saturated at FRAC 0");
  c2_log_read();
  check_eq("one CAP_SAT logged by source 28", 1, c2_log_count(C2_EVT_CAP_SAT, C2_SRC_LIMITS));
  c2_check_time(c2_log_find(C2_EVT_CAP_SAT, C2_SRC_LIMITS), en_at, sat_at + LOG_ARB, 0, "CAP_SAT");

  // Loop off
  reg_wr(R_CAP_CTRL, 32'h0000_0F00);
  wait_cycles(4);
  reg_expect(R_CAP_STATUS, 32'h0000_FFFF, "disabling the loop clears SAT and restores FRAC");
  reg_wr(R_IRQ_STATUS, 32'h1 << C2_IRQ_CAP_SAT);
  reg_wr(R_EST_CTRL, 32'h6);
  wait_cycles(4);
  check(o_irq === 1'b0, "o_irq low after CAP_SAT is cleared");
endtask
