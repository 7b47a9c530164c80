// =============================================================================
// tests_l2alone.svh : an L2 powered on alone over cores that are off
// =============================================================================

// =============================================================================
// Cluster flag and decisions against the model
// =============================================================================
// While la_watch_on is set, the idle flag of cluster la_k at the idle
// monitor's output must equal the model's flag once the model has held its
// value for LA_SETTLE cycles. The margin covers the synchronizers and the
// register stage that the pin follower leaves out. Every decision of the
// cluster context and every release of the L2 by DOM_OFF is kept with the
// L2 state of its cycle. The cycles of the wake by DOM_ON and of X_RST are
// kept as well.
localparam int LA_SETTLE = 6;
localparam int LA_DEC_N = 8;
localparam int LA_OFF_MAX = 20000;

logic                   la_watch_on;
int                     la_k;
int                     la_stable;
logic                   la_model_q;
logic                   la_monitor_q;
int                     la_flag_bad;
int                     la_model_rises;
int                     la_monitor_rises;
int                     la_dec_n;
logic            [15:0] la_dec_wait      [LA_DEC_N];
int                     la_dec_state     [LA_DEC_N];
int                     la_dec_cyc       [LA_DEC_N];
int                     la_on_cyc;
int                     la_off_cyc;
int                     la_off_state;
int                     la_xrst_cyc;
logic [N_DOM-1:0][15:0] la_save_base;

initial begin
  la_watch_on  = 1'b0;
  la_save_base = '0;
end

always @(posedge i_clk) begin
  logic model;
  logic monitor;
  logic accept;
  int   ctx;
  int   d;
  #2;
  if (la_watch_on) begin
    ctx     = N_CORE + la_k;
    d       = DOM_L2_0 + la_k;
    model   = fd_cluster[la_k];
    monitor = u_harness.u_dut.u_idle_mon.o_ctx_idle[ctx];

    // Settled model flag against the monitor
    la_stable = (model === la_model_q) ? la_stable + 1 : 0;
    if (la_stable >= LA_SETTLE && monitor !== model) begin
      if (la_flag_bad < 4)
        $display("%0t [cycle %0d] cluster %0d flag %b, model %b, L2 state %0d", $time, cyc, la_k,
                 monitor, model, int'(u_harness.u_dut.dom_state[d]));
      la_flag_bad++;
    end
    if (model === 1'b1 && la_model_q !== 1'b1) la_model_rises++;
    if (monitor === 1'b1 && la_monitor_q !== 1'b1) la_monitor_rises++;
    la_model_q   = model;
    la_monitor_q = monitor;

    // Decisions of the context
    if (u_harness.u_dut.u_predict.o_dec_valid === 1'b1 &&
        int'(u_harness.u_dut.u_predict.o_dec_ctx) == ctx) begin
      if (la_dec_n < LA_DEC_N) begin
        la_dec_wait[la_dec_n]  = u_harness.u_dut.u_predict.o_dec_wait;
        la_dec_state[la_dec_n] = int'(u_harness.u_dut.dom_state[d]);
        la_dec_cyc[la_dec_n]   = cyc;
      end
      la_dec_n++;
    end

    if (int'(u_harness.u_dut.dom_state[d]) == SEQ_X_RST) la_xrst_cyc = cyc;

    // Wake and release of the L2
    accept = i_psel && o_pready && i_pwrite && !o_pslverr;
    if (accept && int'(i_paddr) == R_DOM_ON && i_pwdata[d]) la_on_cyc = cyc;
    if (accept && int'(i_paddr) == R_DOM_OFF && i_pwdata[d]) begin
      la_off_cyc   = cyc;
      la_off_state = int'(u_harness.u_dut.dom_state[d]);
    end
  end
end

task automatic la_watch_start(input int k);
  @(posedge i_clk);
  #3;
  la_k             = k;
  la_stable        = 0;
  la_model_q       = fd_cluster[k];
  la_monitor_q     = u_harness.u_dut.u_idle_mon.o_ctx_idle[N_CORE+k];
  la_flag_bad      = 0;
  la_model_rises   = 0;
  la_monitor_rises = 0;
  la_dec_n         = 0;
  la_on_cyc        = -1;
  la_off_cyc       = -1;
  la_off_state     = -1;
  la_xrst_cyc      = -1;
  la_watch_on      = 1'b1;
endtask

task automatic la_watch_stop(input string what);
  wait_cycles(LA_SETTLE + 2);
  la_watch_on = 1'b0;
  check_eq($sformatf("%s: cycles in which the cluster %0d flag differs from the settled model flag",
                     what, la_k), 0, la_flag_bad);
  check_eq($sformatf("%s: cluster %0d events begun, monitor against model", what, la_k),
           la_model_rises, la_monitor_rises);
endtask

// =============================================================================
// Steps and log of an exit followed by an entry
// =============================================================================
task automatic la_compare_exit_entry(input int d, input logic saved, input string what);
  int    got   [64];
  int    want  [64];
  int    ng;
  int    ne;
  logic  ok;
  string s_got;
  string s_exp;
  ng = 0;
  for (int i = 0; i < rec_n[d] && ng < 64; i++) begin
    if (is_order_step(rec_step[d][i])) begin
      got[ng] = rec_step[d][i];
      ng++;
    end
  end
  ne = 0;
  for (int i = 0; i < exp_count(KIND_L2, SC_EXIT, 0, saved); i++) begin
    want[ne] = exp_step(KIND_L2, SC_EXIT, 0, saved, i);
    ne++;
  end
  for (int i = 0; i < exp_count(KIND_L2, SC_ENTRY, 0, 1'b0); i++) begin
    want[ne] = exp_step(KIND_L2, SC_ENTRY, 0, 1'b0, i);
    ne++;
  end
  ok = (ng == ne);
  for (int i = 0; i < ne && i < ng; i++) if (got[i] != want[i]) ok = 1'b0;
  if (!ok) begin
    s_got = "";
    s_exp = "";
    for (int i = 0; i < ng; i++) s_got = {s_got, " ", step_name(got[i])};
    for (int i = 0; i < ne; i++) s_exp = {s_exp, " ", step_name(want[i])};
    $display("  expected:%s", s_exp);
    $display("  seen:    %s", s_got);
  end
  check(ok, $sformatf("%s: dom %0d steps are the model's exit then entry (%0d steps)", what, d, ne));
endtask

task automatic la_log_exit_entry(input int d, input string what);
  int    want [6];
  int    ne;
  logic  ok;
  string s;
  ne = 0;
  for (int i = 0; i < 3 && exp_event(SC_EXIT, 0, i) != EVT_NONE; i++) begin
    want[ne] = exp_event(SC_EXIT, 0, i);
    ne++;
  end
  for (int i = 0; i < 3 && exp_event(SC_ENTRY, 0, i) != EVT_NONE; i++) begin
    want[ne] = exp_event(SC_ENTRY, 0, i);
    ne++;
  end
  fd_log_pop();
  ok = (fd_log_n[d] == ne);
  for (int i = 0; i < ne && i < fd_log_n[d]; i++) if (fd_log_code[d][i] != want[i]) ok = 1'b0;
  if (!ok) begin
    s = "";
    for (int i = 0; i < fd_log_n[d] && i < FD_LOG_N; i++) s = {s, $sformatf(" %0d", fd_log_code[d][i])};
    $display("  dom %0d expected %0d codes, seen:%s", d, ne, s);
  end
  check(ok, $sformatf("%s: dom %0d logs the model's exit then entry", what, d));
endtask

// Measure name from a check label, with every other character than a letter
// or digit turned into an underscore
function automatic string la_name(input string what);
  string out;
  string ch;
  out = "";
  for (int i = 0; i < what.len(); i++) begin
    ch = what.substr(i, i);
    if ((ch >= "a" && ch <= "z") || (ch >= "A" && ch <= "Z") || (ch >= "0" && ch <= "9"))
      out = {out, ch};
    else out = {out, "_"};
  end
  return out;
endfunction

task automatic la_expect_off(input int d, input int max_cycles, input logic keep,
                             input string what);
  int spent;
  int st;
  wait_off(d, max_cycles, spent);
  check(dom_is_off(d), $sformatf("%s: dom %0d reaches off within %0d cycles", what, d, max_cycles));
  if (!dom_is_off(d)) begin
    read_dom_state(d, st);
    $display("  dom %0d DOM_STATE %0d after %0d cycles", d, st, spent);
  end else if (keep) begin
    measure($sformatf("%s_dom%0d_off_cycles", la_name(what), d), spent);
  end
endtask

// =============================================================================
// One wake and release of an L2 alone
// =============================================================================
// DOM_ON wakes L2 k over its four cores, which are off. With to_run set the
// release waits until the L2 runs and then gap cycles more; otherwise it is
// written gap cycles after DOM_ON, during the exit. In mode 1 the L2 must then
// take one decision in RUN, with the model wait, and power down alone.
task automatic la_cycle(input int k, input int gap, input logic to_run, input string what,
                        output logic ok);
  int          d;
  int          st;
  int          spent;
  int          dec_before;
  logic        saved;
  logic [15:0] wait_exp;
  d     = DOM_L2_0 + k;
  saved = (dom_saves[d] != la_save_base[d]);
  ok    = 1'b0;
  check(dom_is_off(d), $sformatf("%s: L2 %0d off before DOM_ON", what, k));

  // The last power-down can still log its event
  wait_cycles(LOG_ARB + 8);
  reg_wr(R_LOG_CTRL, 32'h1);
  rec_clear_all();
  dec_before = la_dec_n;

  // Wake
  reg_wr(R_DOM_ON, 32'h1 << d);
  if (to_run) begin
    wait_running_mask(N_DOM'(1) << d, LA_OFF_MAX, spent);
    check(dom_running(d), $sformatf("%s: L2 %0d runs after DOM_ON", what, k));
    measure($sformatf("%s_l2_%0d_exit_cycles", la_name(what), k), cyc - la_on_cyc);
  end
  wait_cycles(gap);
  if (to_run) begin
    read_dom_state(d, st);
    check_eq($sformatf("%s: DOM_STATE of L2 %0d reads RUN while DOM_ON holds it", what, k),
             SEQ_RUN, st);
    check(!fd_cluster_idle(k), $sformatf(
          "%s: model gives cluster %0d no event while DOM_ON holds L2 %0d", what, k, k));
    check_eq($sformatf("%s: decisions of context %0d while DOM_ON holds L2 %0d", what, N_CORE + k,
                       k), dec_before, la_dec_n);
  end

  // Release, then the end of the exit at the pins
  reg_wr(R_DOM_OFF, 32'h1 << d);
  spent = 0;
  while (rec_find(d, 0, ST_ISO_0, 0) < 0 && spent < LA_OFF_MAX) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  check(rec_find(d, 0, ST_ISO_0, 0) >= 0, $sformatf(
        "%s: L2 %0d releases its isolation after DOM_ON", what, k));
  la_expect_off(d, LA_OFF_MAX, to_run, what);
  for (int c = CORES_PER_CLUSTER * k; c < CORES_PER_CLUSTER * (k + 1); c++) begin
    check(dom_is_off(c), $sformatf("%s: core %0d stays off", what, c));
    check(rec_find(c, 0, ST_SEG_ON, 0) < 0, $sformatf("%s: core %0d never switches on", what, c));
  end
  if (!dom_is_off(d)) return;
  ok = 1'b1;

  // Event, decision and steps
  check(fd_cluster_idle(k), $sformatf(
        "%s: model gives cluster %0d an event from the release on", what, k));
  wait_exp = mdl_mode_wait(MODE_ALWAYS, 16'h40, 1'b0);
  check_eq($sformatf("%s: decisions of context %0d after the release", what, N_CORE + k), 1,
           la_dec_n - dec_before);
  if (la_dec_n - dec_before >= 1 && dec_before < LA_DEC_N) begin
    check_eq($sformatf("%s: wait of the decision, model mode 1", what), wait_exp,
             la_dec_wait[dec_before]);
    check_eq($sformatf("%s: L2 %0d state at its decision", what, k), SEQ_RUN,
             la_dec_state[dec_before]);
    check(la_dec_cyc[dec_before] > la_off_cyc, $sformatf(
          "%s: the decision follows the release (cycles %0d and %0d)", what,
          la_dec_cyc[dec_before], la_off_cyc));
    if (to_run)
      measure($sformatf("%s_l2_%0d_release_to_decision_cycles", la_name(what), k),
              la_dec_cyc[dec_before] - la_off_cyc);
  end
  la_compare_exit_entry(d, saved, what);
  check(rec_ticks_between(d, ST_CLK_0, 0, ST_CLK_1, 1) <= 1, $sformatf(
        "%s: L2 %0d passes its clock-gated step with the model wait of 0 ticks", what, k));
  la_log_exit_entry(d, what);
endtask

// =============================================================================
// Test: l2_alone_unstarted
// =============================================================================
// Cores 4 to 7 and L2 1 have been off since boot. In mode 1 firmware wakes
// L2 1 alone by DOM_ON and releases it 50 cycles after it runs. L2 1 must
// power down with its cores still off. Package sleep is then permitted and
// core 0 idles, so L2 0, the LLC and the fabric follow and the control clock
// stops. An interrupt of core 0 wakes the package.
task automatic t_l2_alone_unstarted();
  int          idle_at;
  int          stop_at;
  int          spent;
  logic        ok;
  logic [31:0] status;
  string       what;
  what = "l2_alone_unstarted";
  wait_boot(what);
  set_modes(MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS);
  reg_expect(R_POLICY_MODE, 32'h1111, $sformatf("%s: POLICY_MODE", what));
  wait_cycles(20);
  check(!fd_cluster_idle(1), $sformatf("%s: model gives cluster 1 no event after boot", what));

  la_watch_start(1);
  la_cycle(1, 50, 1'b1, what, ok);
  la_watch_stop(what);
  if (!ok) return;

  // Package sleep
  pkg_setup();
  reg_wr(R_IRQ_STATUS, 32'h3FF);
  core_enter_wfi(16'h0001, idle_at);
  la_expect_off(DOM_CORE0, 3000, 1'b1, what);
  la_expect_off(DOM_L2_0, LA_OFF_MAX, 1'b1, what);
  la_expect_off(DOM_LLC, LA_OFF_MAX, 1'b1, what);
  la_expect_off(DOM_FABRIC, LA_OFF_MAX, 1'b1, what);
  check(all_dom_off(), $sformatf("%s: every domain off", what));
  pkg_wait_stop(LA_OFF_MAX, stop_at);
  check(stop_at > 0, $sformatf("%s: the package sleeps and the control clock stops", what));
  if (stop_at < 0) return;

  // Wake by core 0
  wait_free(200);
  pkg_raise(WS_IRQ, 0);
  pkg_wait_target(WS_IRQ, 0, 40000, spent);
  check(dom_running(DOM_CORE0), $sformatf("%s: core 0 runs after its interrupt", what));
  wait_cycles(10);
  i_core_irq[0] = 1'b0;
  wait_cycles(10);
  check(dom_is_off(DOM_L2_0 + 1), $sformatf("%s: L2 1 stays off after the package wake", what));
  reg_rd(R_PKG_STATUS, status);
  check_eq($sformatf("%s: PKG_STATUS counts one package entry", what), 1, status[31:16]);
  reg_wr(R_PKG_CTRL, 32'h0);
endtask

// =============================================================================
// Test: l2_alone_after_run
// =============================================================================
// Cores 8 to 11 are woken by their interrupts and all four idle, so they and
// L2 2 power off and the cluster event stays open. Firmware then wakes L2 2
// alone by DOM_ON, which ends that event, and releases it 50 cycles after it
// runs. L2 2 must power down again.
task automatic la_cluster_down(input int k, input string what);
  logic [N_CORE-1:0] mask;
  int                idle_at;
  mask = N_CORE'(16'hF << (CORES_PER_CLUSTER * k));
  wake_cores(mask, what);
  core_enter_wfi(mask, idle_at);
  for (int c = CORES_PER_CLUSTER * k; c < CORES_PER_CLUSTER * (k + 1); c++)
    la_expect_off(c, 3000, 1'b1, what);
  la_expect_off(DOM_L2_0 + k, LA_OFF_MAX, 1'b1, what);
  check(fd_cluster_idle(k), $sformatf(
        "%s: model keeps the cluster %0d event with its four cores off", what, k));
endtask

task automatic t_l2_alone_after_run();
  logic  ok;
  string what;
  what = "l2_alone_after_run";
  wait_boot(what);
  set_modes(MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS);
  reg_expect(R_POLICY_MODE, 32'h1111, $sformatf("%s: POLICY_MODE", what));
  la_watch_start(2);
  la_cluster_down(2, what);
  check_eq($sformatf("%s: decisions of context 18 for the four cores' event", what), 1, la_dec_n);
  la_cycle(2, 50, 1'b1, what, ok);
  la_watch_stop(what);
endtask

// =============================================================================
// Test: l2_alone_early_release
// =============================================================================
// DOM_OFF is written while the L2 is still in its exit, at every offset from
// the DOM_ON write to the first cycle of RUN, first over cores never started
// (cluster 1) and then over cores that ran before (cluster 2). Each release
// must let the L2 reach RUN, take one decision there and power down. Inside
// the long wait of X_CLK the offset moves in steps of LA_CLK_STEP, and it
// goes back to single steps once a release lands past X_CLK.
//
// Only the first exit after a control reset has no restore and passes
// through X_ISO, for one cycle. Its tail is therefore swept with a control
// reset before each release, around the X_RST offset of a first exit
// measured after one more reset. Every exit state must see a release.
localparam int LA_SWEEP_MAX = 400;
localparam int LA_TAIL_N = 8;
localparam int LA_CLK_STEP = 8;

task automatic la_fresh(input int k, input string what);
  ctl_reset(4);
  for (int d = 0; d < N_DOM; d++) la_save_base[d] = dom_saves[d];
  wait_boot(what);
  set_modes(MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS);
  la_watch_start(k);
endtask

task automatic la_sweep(input int k, input int o_first, input int o_last, input logic reset_each,
                        input string what, inout logic [31:0] seen, output int lag);
  logic ok;
  logic fine;
  int   o;
  int   n;
  int   step;
  int   state_q;
  o       = o_first;
  n       = 0;
  step    = 1;
  fine    = reset_each;
  state_q = -1;
  forever begin
    if (reset_each) la_fresh(k, what);
    la_cycle(k, o, 1'b0, $sformatf("%s cluster %0d offset %0d", what, k, o), ok);
    if (reset_each) la_watch_stop($sformatf("%s cluster %0d offset %0d", what, k, o));
    note($sformatf("%s: cluster %0d offset %0d, release %0d cycles after DOM_ON in state %0d",
                   what, k, o, la_off_cyc - la_on_cyc, la_off_state));
    if (n == 0) lag = la_off_cyc - la_on_cyc - o;
    n++;
    if (!ok || o >= o_last) break;

    // A coarse step that left X_CLK is taken again in single steps
    if (step > 1 && la_off_state != SEQ_X_CLK) begin
      o    = o - step + 1;
      step = 1;
      fine = 1'b1;
      continue;
    end
    if (la_off_state >= 0 && la_off_state < 32) seen[la_off_state] = 1'b1;
    if (la_off_state == SEQ_RUN) break;
    step    = (!fine && la_off_state == SEQ_X_CLK && state_q == SEQ_X_CLK) ? LA_CLK_STEP : 1;
    state_q = la_off_state;
    o       = o + step;
  end
  check(ok && la_off_state == SEQ_RUN, $sformatf(
        "%s: cluster %0d releases from offset %0d reach the first cycle of RUN by offset %0d",
        what, k, o_first, o_last));
  note($sformatf("%s: cluster %0d, %0d releases, states at release 0x%08h", what, k, n, seen));
endtask

task automatic la_seen_check(input int k, input logic [31:0] seen, input logic first_exit,
                             input string what);
  for (int s = SEQ_X_SEG; s <= SEQ_X_ISO; s++)
    if (first_exit || s != SEQ_X_ISO)
      check(seen[s], $sformatf("%s: cluster %0d has a release in exit state %0d", what, k, s));
endtask

task automatic t_l2_alone_early_release();
  logic [31:0] seen;
  logic        ok;
  int          x_rst;
  int          lag;
  string       what;
  what = "l2_alone_early_release";
  if (!$test$plusargs("WATCHDOG=")) wd_limit = wd_limit + 80000;
  wait_boot(what);
  set_modes(MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS);

  // Cores never started
  seen = '0;
  la_watch_start(1);
  la_sweep(1, 0, LA_SWEEP_MAX, 1'b0, what, seen, lag);
  la_watch_stop(what);

  // Tail of a first exit, whose X_RST offset is measured first
  la_fresh(1, what);
  la_cycle(1, 0, 1'b1, {what, ", first exit measured"}, ok);
  la_watch_stop({what, ", first exit measured"});
  x_rst = la_xrst_cyc - la_on_cyc;
  note($sformatf("%s: first exit in X_RST %0d cycles after DOM_ON, release %0d cycles after its write",
                 what, x_rst, lag));
  if (ok)
    la_sweep(1, x_rst - lag - 1, x_rst - lag - 1 + LA_TAIL_N, 1'b1, {what, ", first exit"}, seen,
             lag);
  la_seen_check(1, seen, 1'b1, what);

  // Cores that ran before
  seen = '0;
  la_watch_start(2);
  la_cluster_down(2, what);
  la_sweep(2, 0, LA_SWEEP_MAX, 1'b0, what, seen, lag);
  la_watch_stop(what);
  la_seen_check(2, seen, 1'b0, what);
endtask

// =============================================================================
// Test: l2_alone_core_wake
// =============================================================================
// After an L2 has powered down alone, never started (cluster 1) or after its
// cores ran (cluster 2), an interrupt wakes one core of the cluster. The L2
// comes up before it, stays in RUN while the core runs, and once the core
// idles and powers off, the L2 takes its decision and powers down after it.
task automatic la_core_wake(input int k, input int c, input string what);
  int   r0;
  int   spent;
  int   st;
  int   idle_at;
  int   dec_before;
  int   d;
  logic saved_l2;
  logic saved_core;
  d          = DOM_L2_0 + k;
  saved_l2   = (dom_saves[d] != la_save_base[d]);
  saved_core = (dom_saves[c] != la_save_base[c]);
  rec_clear_all();
  raise_irq(c, r0);
  wait_running_mask(N_DOM'(1) << c, 3000, spent);
  check(dom_running(c), $sformatf("%s: core %0d runs after its interrupt", what, c));
  wait_cycles(8);
  i_core_irq[c] = 1'b0;
  wait_cycles(10);
  compare_steps(d, 0, KIND_L2, SC_EXIT, 0, saved_l2, $sformatf("%s, L2 %0d exit", what, k));
  compare_steps(c, 0, KIND_CORE, SC_EXIT, 0, saved_core, $sformatf("%s, core %0d exit", what, c));
  check(rec_find(c, 0, ST_SEG_ON, 0) >= rec_find(d, 0, ST_PG, 0), $sformatf(
        "%s: core %0d switch-on starts only after L2 %0d power good", what, c, k));

  // Core runs
  dec_before = la_dec_n;
  wait_cycles(500);
  check(!fd_cluster_idle(k), $sformatf("%s: model gives cluster %0d no event while core %0d runs",
                                       what, k, c));
  read_dom_state(d, st);
  check_eq($sformatf("%s: DOM_STATE of L2 %0d reads RUN while core %0d runs", what, k, c), SEQ_RUN,
           st);
  check_eq($sformatf("%s: decisions of context %0d while core %0d runs", what, N_CORE + k, c),
           dec_before, la_dec_n);

  // Core idles, L2 follows
  rec_clear_all();
  core_enter_wfi(N_CORE'(1) << c, idle_at);
  la_expect_off(c, 3000, 1'b1, what);
  la_expect_off(d, LA_OFF_MAX, 1'b1, what);
  check(fd_cluster_idle(k), $sformatf("%s: model gives cluster %0d an event with core %0d idle",
                                      what, k, c));
  check_eq($sformatf("%s: decisions of context %0d after core %0d idles", what, N_CORE + k, c), 1,
           la_dec_n - dec_before);
  if (la_dec_n - dec_before >= 1 && dec_before < LA_DEC_N)
    check_eq($sformatf("%s: L2 %0d state at its decision", what, k), SEQ_RUN,
             la_dec_state[dec_before]);
  if (!dom_is_off(d)) return;
  compare_steps(c, 0, KIND_CORE, SC_ENTRY, 0, 1'b0, $sformatf("%s, core %0d entry", what, c));
  compare_steps(d, 0, KIND_L2, SC_ENTRY, 0, 1'b0, $sformatf("%s, L2 %0d entry", what, k));
  check(rec_find(d, 0, ST_CLK_0, 0) > rec_find(c, 0, ST_CLK_0, 0), $sformatf(
        "%s: L2 %0d gates its clock only after core %0d", what, k, c));
  for (int x = CORES_PER_CLUSTER * k; x < CORES_PER_CLUSTER * (k + 1); x++)
    if (x != c) check(dom_is_off(x), $sformatf("%s: core %0d stays off", what, x));
endtask

task automatic t_l2_alone_core_wake();
  logic  ok;
  string what;
  what = "l2_alone_core_wake";
  if (!$test$plusargs("WATCHDOG=")) wd_limit = wd_limit + 20000;
  wait_boot(what);
  set_modes(MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS);

  // Cores never started
  la_watch_start(1);
  la_cycle(1, 50, 1'b1, {what, ", cluster 1"}, ok);
  if (ok) la_core_wake(1, 5, {what, ", cluster 1"});
  la_watch_stop({what, ", cluster 1"});

  // Cores that ran before
  la_watch_start(2);
  la_cluster_down(2, {what, ", cluster 2"});
  la_cycle(2, 50, 1'b1, {what, ", cluster 2"}, ok);
  if (ok) la_core_wake(2, 9, {what, ", cluster 2"});
  la_watch_stop({what, ", cluster 2"});
endtask
