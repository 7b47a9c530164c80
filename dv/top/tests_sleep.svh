// =============================================================================
// tests_sleep.svh : idle durations across a package sleep
// =============================================================================

// =============================================================================
// Duration windows of cluster 0
// =============================================================================
// The four cores of cluster 0 and the cluster context go through eight idle
// events that fill their rings of N = 8. The eighth spans a package sleep.
// Every entry and exit time is bracketed in harness ticks from the pins, so
// each duration is known to lie in a window, and the moving average that the
// ninth entry reports is bounded from both sides by the model's ring.
localparam int SL_N_CTX = 5;
localparam int SL_RING = 8;
localparam int SL_EVENTS = 10;
localparam int SL_HOLD_TICKS = 20;
localparam int SL_REF_HALF_ASLEEP = 50;

// An idle change reaches the synchronized inputs in 3 cycles and is served
// within 20 more, so its time is sampled in this many cycles of the pin edge
localparam int SL_LAT = 64;

localparam logic [N_DOM-1:0] SL_DOMS = (N_DOM'(1) << DOM_L2_0) | N_DOM'(4'hF);

int                sl_idle_cyc[N_CORE];
logic [N_CORE-1:0] sl_idle_q;
int                sl_ent_lo  [SL_N_CTX];
int                sl_ent_hi  [SL_N_CTX];
int                sl_dur_lo  [SL_N_CTX] [SL_EVENTS];
int                sl_dur_hi  [SL_N_CTX] [SL_EVENTS];

initial sl_idle_q = '0;

always @(posedge i_clk) begin
  #1;
  for (int c = 0; c < N_CORE; c++) begin
    if (i_core_idle[c] === 1'b1 && sl_idle_q[c] !== 1'b1) sl_idle_cyc[c] = cyc;
  end
  sl_idle_q = i_core_idle;
end

// Context of slot k: cores 0 to 3, then the cluster context of cluster 0
function automatic int sl_ctx(input int k);
  return (k < CORES_PER_CLUSTER) ? k : N_CORE;
endfunction

function automatic string sl_ctx_name(input int k);
  string s;
  if (k < CORES_PER_CLUSTER) s = $sformatf("core %0d", k);
  else s = "cluster 0";
  return s;
endfunction

// Entry windows, once SL_LAT cycles have passed since the last idle rise
task automatic sl_entry_windows(input int at, input string what);
  int last;
  // One edge first, so that the pin recorder has seen the cycle of at
  @(posedge i_clk);
  #2;
  last = sl_idle_cyc[0];
  for (int c = 0; c < CORES_PER_CLUSTER; c++) begin
    check(sl_idle_cyc[c] >= at - 2, $sformatf("%s: idle pin of core %0d rises", what, c));
    if (sl_idle_cyc[c] > last) last = sl_idle_cyc[c];
  end
  while (cyc < last + SL_LAT) @(posedge i_clk);
  for (int c = 0; c < CORES_PER_CLUSTER; c++) begin
    sl_ent_lo[c] = ticks_by(sl_idle_cyc[c], 5);
    sl_ent_hi[c] = ticks_by(sl_idle_cyc[c] + SL_LAT, 2);
  end
  sl_ent_lo[CORES_PER_CLUSTER] = ticks_by(last, 5);
  sl_ent_hi[CORES_PER_CLUSTER] = ticks_by(last + SL_LAT, 2);
endtask

// Every context of the cluster exits together, because all four cores are
// woken in one cycle and the cluster event ends with the first of them
task automatic sl_exit_windows(input int ev, input int lo, input int hi);
  for (int k = 0; k < SL_N_CTX; k++) begin
    sl_dur_lo[k][ev] = lo - sl_ent_hi[k];
    sl_dur_hi[k][ev] = hi - sl_ent_lo[k];
  end
endtask

// Reset edges of BIN_EDGE01 to BIN_EDGE6
function automatic logic [N_BIN-2:0][DUR_W-1:0] sl_edges();
  logic [N_BIN-2:0][DUR_W-1:0] edges;
  for (int b = 0; b < N_BIN - 1; b++) edges[b] = DUR_W'(16'h10 << b);
  return edges;
endfunction

// Moving average the model reports at entry ev + 1 of slot k, after the
// durations of events ev - 7 to ev. Each duration is its low or high bound,
// and one event may be given a duration of its own.
function automatic logic [DUR_W-1:0] sl_model_ma(input int k, input int ev, input logic high,
                                                 input int ev_set, input int dur_set);
  int dur;
  im_reset(2'd0);
  for (int e = 0; e <= ev; e++) begin
    dur = high ? sl_dur_hi[k][e] : sl_dur_lo[k][e];
    if (e == ev_set) dur = dur_set;
    void'(im_exit(sl_ctx(k), im_duration(32'h0, TICK_W'(dur)), sl_edges()));
  end
  return im_ma(sl_ctx(k));
endfunction

// Core set 0 or L2 set 1 with a break-even of exactly t ticks at zero dirty
// lines: (e_fixed x 0x100) >> 16 plus T_RESTORE
function automatic be_coef_t sl_coef(input int kind, input int t);
  int t_restore;
  t_restore = (kind == 0) ? 4 : 16;
  return coef((t - t_restore) << 8, 32'h100, 32'h100, (kind == 0) ? 32'h10 : 32'h40, 32'h8889,
              t_restore);
endfunction

// =============================================================================
// Events
// =============================================================================
// All four cores in one cycle, then the event windows
task automatic sl_wake_cluster(input int ev, input string what);
  int q;
  int spent;
  @(posedge i_clk);
  #(CLK_HALF / 4);
  i_core_irq[CORES_PER_CLUSTER-1:0] = '1;
  q = cyc;
  wait_running_mask(SL_DOMS, 20000, spent);
  check(spent < 20000, $sformatf("%s: cores 0 to 3 and L2 0 running after the wake", what));
  while (cyc < q + SL_LAT) @(posedge i_clk);
  sl_exit_windows(ev, ticks_by(q, 5), ticks_by(q + SL_LAT, 2));
  wait_cycles(8);
  i_core_irq[CORES_PER_CLUSTER-1:0] = '0;
  wait_cycles(8);
endtask

// One event in mode never: every core clock gated for a while, then woken
task automatic sl_gated_event(input int ev, input string what);
  int at;
  int spent;
  core_enter_wfi(N_CORE'((1 << CORES_PER_CLUSTER) - 1), at);
  for (int c = 0; c < CORES_PER_CLUSTER; c++) begin
    wait_core_gated(c, 400, spent);
    check(core_is_gated(c), $sformatf("%s: core %0d clock gated", what, c));
  end
  sl_entry_windows(at, what);
  wait_cycles(SL_HOLD_TICKS * tick_cycles());
  for (int c = 0; c < CORES_PER_CLUSTER; c++)
    check(core_is_gated(c), $sformatf("%s: core %0d still clock gated before the wake", what, c));
  sl_wake_cluster(ev, what);
endtask

// The event across a package sleep of sleep_ticks harness ticks. The
// reference clock runs faster while the control clock is stopped, which
// shortens the run without changing the count of reference cycles, and it
// is back at its own rate before the wake. A nonzero preset first moves the
// time base with the cores running and no context idle.
task automatic sl_sleep_event(input int ev, input int sleep_ticks, input logic [31:0] preset,
                              input string what, output logic [31:0] now_stop,
                              output logic [31:0] now_wake);
  logic [31:0] now0;
  logic [31:0] status0;
  logic [31:0] res0;
  int          from;
  int          tick0;
  int          at;
  int          n;
  int          stop_at;
  int          stop_tick;
  int          wake_tick;
  int          restart;
  int          spent;
  int          ref_normal;

  if (preset != 0) u_harness.preset_time_base(preset);
  reg_rd(R_NOW, now0);
  tick0 = model_ticks;
  if (preset != 0)
    check(now0 - preset <= 32'd2, $sformatf("%s: NOW reads 0x%08h after the preset to 0x%08h",
                                             what, now0, preset));

  // Package down
  set_modes(MODE_ALWAYS, MODE_FIXED, MODE_FIXED, MODE_FIXED);
  reg_wr(R_POLICY_DELAY, 32'h0002_0040);
  reg_wr(R_PKG_CTRL, 32'h1);
  reg_wr(R_DOM_OFF, 32'h07C0_0000);
  reg_wr(R_IRQ_ENABLE, (32'h1 << IRQ_PKG_SLEEP) | (32'h1 << IRQ_PKG_WAKE));
  reg_wr(R_IRQ_STATUS, 32'h3FF);
  reg_rd(R_PKG_STATUS, status0);
  reg_rd(R_PKG_RESIDENCY, res0);
  from = prec_n;
  core_enter_wfi(N_CORE'((1 << CORES_PER_CLUSTER) - 1), at);
  sl_entry_windows(at, what);
  n = 0;
  while (!all_dom_off() && n < 30000) begin
    @(posedge clk_free);
    #1;
    n++;
  end
  check(all_dom_off(), $sformatf("%s: every domain reaches off", what));
  pkg_wait_stop(6000, stop_at);
  check(stop_at > 0, $sformatf("%s: the package sleeps and the control clock stops", what));
  if (stop_at < 0) return;
  stop_tick = model_ticks;

  // Asleep
  ref_normal = ref_half;
  ref_half   = SL_REF_HALF_ASLEEP;
  wait (model_ticks >= stop_tick + sleep_ticks);
  ref_half = ref_normal;
  wait_ref(4);
  #(ref_half / 3);
  i_core_irq[CORES_PER_CLUSTER-1:0] = '1;
  wake_tick = model_ticks;
  check(wake_tick - stop_tick >= sleep_ticks, $sformatf(
        "%s: the clock stayed stopped for %0d ticks", what, wake_tick - stop_tick));
  note($sformatf("%s: clock stopped at harness tick %0d, woken at tick %0d", what, stop_tick,
                 wake_tick));

  // Wake. No exit time can precede the tick of the interrupt, because the
  // clock restarts several reference cycles later.
  @(posedge i_clk);
  #1;
  restart = cyc;
  wait_running_mask(SL_DOMS, 20000, spent);
  check(spent < 20000, $sformatf("%s: cores 0 to 3 and L2 0 running after the package wake", what));
  while (cyc < restart + SL_LAT) @(posedge i_clk);
  sl_exit_windows(ev, wake_tick, ticks_by(restart + SL_LAT, 2));
  wait_cycles(8);
  i_core_irq[CORES_PER_CLUSTER-1:0] = '0;
  wait_cycles(8);
  reg_wr(R_PKG_CTRL, 32'h0);
  pkg_check_counters(from, status0, res0, 1'b1, what);

  // NOW in the last cycle before the stop and in the first one after the
  // wake, from the offset of NOW to the harness count
  now_stop = now0 + 32'(stop_tick - tick0);
  reg_rd(R_NOW, now_wake);
  now_wake = now_wake - 32'(model_ticks - wake_tick);
  note($sformatf("%s: NOW about 0x%08h at the stop and 0x%08h at the wake", what, now_stop,
                 now_wake));
endtask

// =============================================================================
// Moving-average round
// =============================================================================
// Entry ev of the five contexts in moving-average mode with an infinite
// fallback, so each wait is 0 when the reported average reaches T_be and
// WAIT_INF otherwise. gate gives the expected outcome for every context.
task automatic sl_mavg_round(input int ev, input int tbe0, input int tbe1, input logic gate,
                             input string what);
  be_coef_t c0;
  be_coef_t c1;
  int       at;
  int       spent;
  int       c_gate;
  int       c_next;
  int       st;
  int       l2;
  l2 = DOM_L2_0;
  c0 = sl_coef(0, tbe0);
  c1 = sl_coef(1, tbe1);
  check_eq($sformatf("%s: model break-even of the core set", what), tbe0, be_tbe(c0, 0));
  check_eq($sformatf("%s: model break-even of the L2 set", what), tbe1, be_tbe(c1, 0));
  be_commit(c0, c1);
  set_modes(MODE_MAVG, MODE_FIXED, MODE_FIXED, MODE_FIXED);
  reg_expect(R_L2_DIRTY, 32'h0, $sformatf("%s: L2 0 has no dirty line", what));
  rec_clear_all();
  core_enter_wfi(N_CORE'((1 << CORES_PER_CLUSTER) - 1), at);
  sl_entry_windows(at, what);

  if (gate) begin
    for (int c = 0; c < CORES_PER_CLUSTER; c++) begin
      wait_off(c, 3000, spent);
      check(dom_is_off(c), $sformatf("%s: core %0d gates at once and reaches off", what, c));
      c_gate = rec_find(c, 0, ST_CLK_0, 0);
      c_next = rec_find(c, 0, ST_CLK_1, 0);
      check(c_gate >= 0 && c_next - c_gate >= 1 && c_next - c_gate <= 2, $sformatf(
            "%s: core %0d passes the clock-gated step in one cycle, a wait of 0 (seen %0d)",
            what,
            c,
            c_next - c_gate
            ));
    end
    wait_off(l2, 3000, spent);
    check(dom_is_off(l2), $sformatf("%s: L2 0 gates at once and reaches off", what));
    c_gate = rec_find(l2, 0, ST_CLK_0, 0);
    c_next = rec_find(l2, 0, ST_CLK_1, 0);
    check(c_gate >= 0 && c_next - c_gate >= 1 && c_next - c_gate <= 2, $sformatf(
          "%s: L2 0 passes the clock-gated step in one cycle, a wait of 0 (seen %0d)",
          what,
          c_next - c_gate
          ));
    // The sequencer sees the switch acknowledges through the synchronizers
    wait_cycles(8);
    read_dom_state(l2, st);
    check_eq($sformatf("%s: DOM_STATE of L2 0 reads OFF", what), SEQ_OFF, st);
  end else begin
    for (int c = 0; c < CORES_PER_CLUSTER; c++) begin
      wait_core_gated(c, 400, spent);
      check(core_is_gated(c), $sformatf("%s: core %0d clock gated", what, c));
    end
    wait_cycles(4 * tick_cycles());
    for (int c = 0; c < CORES_PER_CLUSTER; c++) begin
      check(core_is_gated(c) && dom_pg[c] && rec_find(c, 0, ST_CLK_1, 0) < 0, $sformatf(
            "%s: an infinite wait keeps core %0d clock gated and powered", what, c));
      read_dom_state(c, st);
      check_eq($sformatf("%s: DOM_STATE of core %0d reads N_WAIT", what, c), SEQ_N_WAIT, st);
    end
    check(!o_dom_clk_en[l2] && dom_pg[l2] && rec_find(l2, 0, ST_FLUSH_1, 0) < 0, $sformatf(
          "%s: an infinite wait keeps L2 0 clock gated and powered, with no flush", what));
    read_dom_state(l2, st);
    check_eq($sformatf("%s: DOM_STATE of L2 0 reads N_WAIT", what), SEQ_N_WAIT, st);
  end
  sl_wake_cluster(ev, what);
endtask

// =============================================================================
// Common body
// =============================================================================
// Seven events of mode never, each about SL_HOLD_TICKS long, then the sleep.
// Returns with the rings of the five contexts full.
task automatic sl_fill(input int sleep_ticks, input logic [31:0] preset, input string what,
                       output logic [31:0] now_stop, output logic [31:0] now_wake);
  wait_boot(what);
  if (!$test$plusargs("WATCHDOG=")) wd_limit = wd_limit + 24 * sleep_ticks + 100000;

  // Ring of 8, infinite fallback for both kinds
  reg_wr(R_POLICY_CTRL, 32'h0000_0020);
  set_modes(MODE_NEVER, MODE_FIXED, MODE_FIXED, MODE_FIXED);
  wake_cores(N_CORE'(4'hE), what);
  for (int ev = 0; ev < SL_RING - 1; ev++)
    sl_gated_event(ev, $sformatf("%s event %0d", what, ev + 1));
  sl_sleep_event(SL_RING - 1, sleep_ticks, preset, $sformatf("%s event %0d", what, SL_RING),
                 now_stop, now_wake);
  for (int k = 0; k < SL_N_CTX; k++)
    note($sformatf("%s: %s, duration windows of events 1 to 8: %0d..%0d %0d..%0d %0d..%0d",
                   what, sl_ctx_name(k), sl_dur_lo[k][0], sl_dur_hi[k][0], sl_dur_lo[k][6],
                   sl_dur_hi[k][6], sl_dur_lo[k][7], sl_dur_hi[k][7]));
endtask

// =============================================================================
// Test: pkg_sleep_long_idle
// =============================================================================
// A package sleep of 2^17 + 64 ticks. Every context was idle across it, so
// its eighth duration must be 65535 and its ninth entry must report an
// average of at least (65535 + the seven low bounds) >> 3. T_be of each set
// is that bound, the lowest over the cores for the core set, so every
// context gates at once. The 17-bit difference alone would give about the
// sleep minus 2^17, and an average far below T_be.
task automatic t_pkg_sleep_long_idle();
  string       what;
  logic [31:0] now_stop;
  logic [31:0] now_wake;
  int          tbe0;
  int          tbe1;
  int          ma;
  int          short_dur;
  what = "pkg_sleep_long_idle";
  sl_fill((1 << 17) + 64, 32'h0, what, now_stop, now_wake);
  check(now_wake - now_stop >= 32'((1 << 17) + 50), $sformatf(
        "%s: NOW moved by %0d ticks across the sleep", what, now_wake - now_stop));

  tbe0 = SAT16;
  for (int k = 0; k < SL_N_CTX; k++) begin
    check(sl_dur_lo[k][SL_RING-1] >= SAT16, $sformatf(
          "%s: %s was idle for at least 65535 ticks across the sleep", what, sl_ctx_name(k)));
    ma = int'(sl_model_ma(k, SL_RING - 1, 1'b0, SL_RING - 1, SAT16));
    if (k < CORES_PER_CLUSTER && ma < tbe0) tbe0 = ma;
    if (k == CORES_PER_CLUSTER) tbe1 = ma;
  end
  for (int k = 0; k < SL_N_CTX; k++) begin
    short_dur = sl_dur_hi[k][SL_RING-1] % (1 << 17);
    ma = int'(sl_model_ma(k, SL_RING - 1, 1'b1, SL_RING - 1, short_dur));
    check(ma < ((k < CORES_PER_CLUSTER) ? tbe0 : tbe1), $sformatf(
          "%s: model, %s with a duration of %0d would average %0d, below T_be", what,
          sl_ctx_name(k), short_dur, ma));
  end
  note($sformatf("%s: model T_be %0d for the cores and %0d for the cluster", what, tbe0, tbe1));
  sl_mavg_round(SL_RING, tbe0, tbe1, 1'b1, $sformatf("%s event 9", what));
endtask

// =============================================================================
// Tests: pkg_sleep_short_idle, pkg_sleep_wrap_idle
// =============================================================================
// The time base is preset 4096 ticks below a change of bit 16 and the
// package sleeps for 8192 ticks, so bit 16 of NOW changes once while the
// clock is stopped. The eighth duration must then be exact. The ninth entry
// is checked against the low bound of every average (every context gates at
// once), and the tenth, whose ring still holds the eighth duration, against
// one tick above the high bound (every context stays clock gated). A
// duration taken as 65535 would give an average far above both. In the wrap
// test NOW also wraps from 0xFFFF_FFFF to 0 during the sleep, and the preset
// itself moves bits 31 to 16 by more than one with no context idle.
task automatic sl_short_sleep(input logic [31:0] preset, input string what);
  logic [31:0] now_stop;
  logic [31:0] now_wake;
  int          tbe0;
  int          tbe1;
  int          ma;
  sl_fill(8192, preset, what, now_stop, now_wake);
  check(now_stop[31:16] == preset[31:16] && now_wake[31:16] == preset[31:16] + 16'h1, $sformatf(
        "%s: bit 16 of NOW changed once during the sleep (0x%08h to 0x%08h)", what, now_stop,
        now_wake));
  check(now_wake - now_stop < 32'h1_0000, $sformatf(
        "%s: the sleep is shorter than 2^16 ticks (%0d)", what, now_wake - now_stop));

  // Ninth entry: low bounds
  tbe0 = SAT16;
  for (int k = 0; k < SL_N_CTX; k++) begin
    ma = int'(sl_model_ma(k, SL_RING - 1, 1'b0, -1, 0));
    if (k < CORES_PER_CLUSTER && ma < tbe0) tbe0 = ma;
    if (k == CORES_PER_CLUSTER) tbe1 = ma;
  end
  note($sformatf("%s event 9: model T_be %0d for the cores and %0d for the cluster", what, tbe0,
                 tbe1));
  sl_mavg_round(SL_RING, tbe0, tbe1, 1'b1, $sformatf("%s event 9", what));

  // Tenth entry: high bounds, with events 2 to 9 in the ring
  tbe0 = 0;
  for (int k = 0; k < SL_N_CTX; k++) begin
    ma = int'(sl_model_ma(k, SL_RING, 1'b1, -1, 0)) + 1;
    if (k < CORES_PER_CLUSTER && ma > tbe0) tbe0 = ma;
    if (k == CORES_PER_CLUSTER) tbe1 = ma;
  end
  for (int k = 0; k < SL_N_CTX; k++) begin
    ma = int'(sl_model_ma(k, SL_RING, 1'b0, SL_RING - 1, SAT16));
    check(ma >= ((k < CORES_PER_CLUSTER) ? tbe0 : tbe1), $sformatf(
          "%s: model, %s with an eighth duration of 65535 would average %0d, reaching T_be",
          what, sl_ctx_name(k), ma));
  end
  note($sformatf("%s event 10: model T_be %0d for the cores and %0d for the cluster", what, tbe0,
                 tbe1));
  sl_mavg_round(SL_RING + 1, tbe0, tbe1, 1'b0, $sformatf("%s event 10", what));
endtask

task automatic t_pkg_sleep_short_idle();
  sl_short_sleep(32'h0000_F000, "pkg_sleep_short_idle");
endtask

task automatic t_pkg_sleep_wrap_idle();
  sl_short_sleep(32'hFFFF_F000, "pkg_sleep_wrap_idle");
endtask
