// =============================================================================
// tests_ret_order.svh : retention voltage, abort isolation and lost L2 order
// =============================================================================

// =============================================================================
// Helpers
// =============================================================================
localparam int RO_L2 = DOM_L2_0 + 1;
localparam logic [N_DOM-1:0] RO_CORES = N_DOM'(16'h00F0);

// Every handshake answered in the fewest cycles the models allow, with the
// retention acknowledge after ret_delay cycles
task automatic ro_fast_models(input int ret_delay);
  for (int d = 0; d < N_DOM; d++) begin
    for (int s = 0; s < N_SEG; s++) begin
      dom_on_delay[d][s]  = 16'd0;
      dom_off_delay[d][s] = 16'd0;
    end
    dom_save_delay[d]    = 16'd0;
    dom_restore_delay[d] = 16'd0;
    dom_release_delay[d] = 16'd0;
    dom_ret_delay[d]     = 16'(ret_delay);
    dom_ret_rel_delay[d] = 16'd0;
  end
  for (int c = 0; c < N_CORE; c++) begin
    core_qdelay[c]     = 16'd0;
    core_wake_delay[c] = 16'd0;
  end
  for (int r = 0; r < N_RAIL; r++) begin
    rail_slew[r]   = 16'd0;
    rail_settle[r] = 16'd0;
  end
  for (int p = 0; p < N_PLL; p++) pll_lock_cycles[p] = 16'd0;
endtask

// Cluster 1 in always mode, the other clusters in fixed-delay mode
task automatic ro_start(input string what);
  wait_boot(what);
  set_modes(MODE_FIXED, MODE_ALWAYS, MODE_FIXED, MODE_FIXED);
  reg_wr(R_LOG_CTRL, 32'h1);
endtask

// True when any used segment enable or acknowledge of d is high
function automatic logic ro_lit(input int d);
  return ((o_dom_seg_en[d] | i_dom_seg_ack[d]) & seg_mask(d)) != '0;
endfunction

// Event log popped once for every source, then searched per domain
int ro_log_src [64];
int ro_log_code[64];
int ro_log_n;

task automatic ro_log_pop();
  logic [31:0] data;
  int          n;
  ro_log_n = 0;
  n        = 0;
  do begin
    reg_rd(R_LOG_DATA, data);
    if (data[31] && ro_log_n < 64) begin
      ro_log_src[ro_log_n]  = int'(data[22:18]);
      ro_log_code[ro_log_n] = int'(data[27:23]);
      ro_log_n++;
    end
    n++;
  end while (data[31] && n < 40);
endtask

task automatic ro_logged(input int d, input int code, input string what);
  logic seen;
  seen = 1'b0;
  for (int i = 0; i < ro_log_n; i++)
    if (ro_log_src[i] == d && ro_log_code[i] == code) seen = 1'b1;
  check(seen, $sformatf("%s: event code %0d logged for dom %0d", what, code, d));
endtask

// Interrupt held on core c for n cycles: the core must not power up
task automatic ro_wake_refused(input int c, input int n, input string what);
  int on_before;
  on_before = 0;
  for (int i = 0; i < rec_n[c]; i++) if (rec_step[c][i] == ST_SEG_ON) on_before++;
  i_core_irq[c] = 1'b1;
  wait_cycles(n);
  check(!dom_running(c) && dom_is_off(c), $sformatf(
        "%s: core %0d stays off with its interrupt high for %0d cycles", what, c, n));
  check(rec_find(c, 0, ST_SEG_ON, on_before) < 0, $sformatf(
        "%s: no segment of core %0d switched on under the lost L2", what, c));
endtask

// DOM_ON of the lost L2 is ignored as a wake, and is released again
task automatic ro_l2_on_refused(input string what);
  int st;
  reg_wr(R_DOM_ON, 32'h1 << RO_L2);
  wait_cycles(100);
  read_dom_state(RO_L2, st);
  check_eq($sformatf("%s: L2 1 stays in R_LOST with its DOM_ON bit set", what), SEQ_R_LOST, st);
  check(dom_is_off(RO_L2), $sformatf("%s: L2 1 stays switched off", what));
  reg_wr(R_DOM_OFF, 32'h1 << RO_L2);
endtask

// DOM_RETRY of the lost L2, then the held interrupt of core c runs a cold
// L2 exit with no restore
task automatic ro_retry_l2(input int c, input string what);
  int          st;
  int          spent;
  logic [15:0] restores;
  read_dom_state(RO_L2, st);
  check_eq($sformatf("%s: L2 1 still in R_LOST before the retry", what), SEQ_R_LOST, st);
  restores = dom_restores[RO_L2];
  rec_clear_all();
  reg_wr(R_DOM_RETRY, 32'h1 << RO_L2);
  wait_running_mask((N_DOM'(1) << c) | (N_DOM'(1) << RO_L2), 4000, spent);
  check(spent < 4000, $sformatf("%s: core %0d and L2 1 run after the retry", what, c));
  wait_cycles(10);
  i_core_irq[c] = 1'b0;
  wait_cycles(20);
  compare_steps(RO_L2, 0, KIND_L2, SC_EXIT, 0, 1'b0, $sformatf("%s: cold exit of L2 1", what));
  check_eq($sformatf("%s: L2 1 ran no restore after the loss", what), restores,
           dom_restores[RO_L2]);
  read_dom_state(RO_L2, st);
  check_eq($sformatf("%s: DOM_STATE of L2 1 reads RUN", what), SEQ_RUN, st);
  reg_wr(R_IRQ_STATUS, 32'h1 << IRQ_UNCORR);
endtask

// =============================================================================
// Test: ret_vid_commit
// =============================================================================
// RET_VID of rail 1 (0x40) above the VID of the running P-state (0x30), and
// core 5 entering R from an always-mode decision. The first segment enable
// may fall only once rail 1 has settled at or above RET_VID, first with a
// regulator of 4 cycles plus one per VID step and then with one of 40 plus
// 8 per step, and last for L2 1 over its cores in OFF. The checkers judge
// every cycle of the retained state.
task automatic ro_vid_pass(input int slew, input int settle, input string what);
  int          idle_at;
  int          a;
  int          spent;
  int          st;
  logic [ 7:0] vout;
  logic [15:0] puts;
  rail_slew[1]   = 16'(slew);
  rail_settle[1] = 16'(settle);
  rec_clear_all();
  core_enter_wfi(16'h0020, idle_at);
  wait_probe(P_SEG0, 5, 1'b0, 2000, a);
  vout = rail_vout[1];
  check(a > 0, $sformatf("%s: core 5 first segment enable falls", what));
  measure($sformatf("ret_vid_commit_%0d_%0d_idle_to_commit_cycles", slew, settle), a - idle_at);
  check(vout >= 8'h40, $sformatf(
        "%s: rail 1 at or above RET_VID 0x40 when core 5 commits, seen 0x%02h", what, vout));
  wait_in_ret(N_DOM'(1) << 5, 2000, spent);
  check(dom_in_ret(5), $sformatf("%s: core 5 reaches R", what));
  compare_steps(5, 0, KIND_CORE, SC_R_ENTRY, 0, 1'b0, $sformatf("%s: R entry", what));
  wait_cycles(200);
  check(rail_vout[1] >= 8'h40, $sformatf("%s: rail 1 at 0x%02h stays at or above RET_VID", what,
                                         rail_vout[1]));
  read_dom_state(5, st);
  check_eq($sformatf("%s: DOM_STATE of core 5 reads RET", what), SEQ_RET, st);
  puts = dom_ret_puts[5];
  rec_clear_all();
  ret_wake(16'h0020, 4000, what);
  compare_steps(5, 0, KIND_CORE, SC_R_EXIT, 0, 1'b0, $sformatf("%s: R exit", what));
  check_eq($sformatf("%s: core 5 put its retained state back", what), puts + 1, dom_ret_puts[5]);
  check_eq($sformatf("%s: core 5 state token intact", what), 0, dom_err_token[5]);
endtask

// The same for L2 1 entering R over its cores in OFF
task automatic ro_vid_l2_pass(input string what);
  int   idle_at;
  int   a;
  int   spent;
  logic [7:0] vout;
  reg_wr(R_RET_CTRL, r_ctrl_word(1'b0, 1'b1, 1'b1, 1'b0, 4'h2, 4'h2, 1'b1, 1'b1));
  rec_clear_all();
  core_enter_wfi(16'h00F0, idle_at);
  wait_ret_probe(P_RET, RO_L2, 1'b1, 4000, a);
  check(a > 0, $sformatf("%s: L2 1 raises its retention request", what));
  wait_probe(P_SEG0, RO_L2, 1'b0, 2000, a);
  vout = rail_vout[1];
  check(a > 0, $sformatf("%s: L2 1 first segment enable falls", what));
  check(vout >= 8'h40, $sformatf(
        "%s: rail 1 at or above RET_VID 0x40 when L2 1 commits, seen 0x%02h", what, vout));
  wait_in_ret(N_DOM'(1) << RO_L2, 2000, spent);
  check(dom_in_ret(RO_L2), $sformatf("%s: L2 1 reaches R", what));
  wait_cycles(200);
  check(rail_vout[1] >= 8'h40, $sformatf("%s: rail 1 at 0x%02h stays at or above RET_VID", what,
                                         rail_vout[1]));
  ret_wake(16'h00F0, 6000, what);
endtask

task automatic t_ret_vid_commit();
  logic [31:0] pst;
  int          n;
  ro_start("ret_vid_commit");
  reg_wr(R_RET_CTRL, 32'h0001_2201);
  cluster_up(1, "ret_vid_commit");

  // PLL 1 at P-state 0 (word 0x080, VID 0x30)
  reg_rd(R_PSTATE_REQ, pst);
  reg_wr(R_PSTATE_REQ, pst & ~32'h0000_00F0);
  n = 0;
  while (n < 4000 && !(rail_vout[1] == 8'h30 && o_rail_vid[1] == 8'h30 && !o_rail_req[1])) begin
    wait_cycles(1);
    n++;
  end
  check(n < 4000, $sformatf("rail 1 settles at 0x30 (seen 0x%02h)", rail_vout[1]));
  reg_wr(R_RET_VID0, 32'h3030_4030);
  wait_cycles(20);

  ro_vid_pass(1, 4, "fast regulator");
  ro_vid_pass(8, 40, "slow regulator");
  ro_vid_l2_pass("L2 1, slow regulator");
endtask

// =============================================================================
// Test: ret_abort_iso_core
// =============================================================================
// Core 5 with RET_CTRL = 0x00012201 in always mode, every handshake at its
// fastest and the retention acknowledge after 4 cycles. The interrupt rises
// in the cycle in which the acknowledge rises, and then 1 to 3 cycles
// later. A wake before isolation withdraws the request, a later one
// restores through X_RRESTORE, and either keeps isolation as it was and
// never raises it with the clock running. Only a restore after the domain
// reset puts the retained state back.
task automatic t_ret_abort_iso_core();
  int          idle_at;
  int          a;
  int          o;
  int          st;
  int          spent;
  int          wake_at;
  int          iso_at;
  logic [15:0] puts;
  logic [15:0] restores;
  string       what;
  ro_start("ret_abort_iso_core");
  ro_fast_models(4);
  wake_cores(16'h0020, "ret_abort_iso_core");
  reg_wr(R_RET_CTRL, 32'h0001_2201);
  restores = dom_restores[5];
  for (int k = 0; k < 4; k++) begin
    what = $sformatf("ret_abort_iso_core k %0d", k);
    puts = dom_ret_puts[5];
    rec_clear_all();
    core_enter_wfi(16'h0020, idle_at);
    wait_ret_probe(P_RET_ACK, 5, 1'b1, 2000, a);
    check(a > 0, $sformatf("%s: retention acknowledge rises", what));
    irq_after(5, k);
    wake_at = cyc;
    wait_running_mask(N_DOM'(1) << 5, 3000, spent);
    check(spent < 3000, $sformatf("%s: core 5 back to running", what));
    wait_cycles(10);
    i_core_irq[5] = 1'b0;
    wait_cycles(20);
    o = r_classify(5, wake_at);
    if (o < 3 || (k == 0 && o > 6)) show_steps(5, 0, what);
    if (k == 0)
      check(o >= 3 && o <= 6, $sformatf(
            "%s: steps of a wake in N_RETAIN or N_ISO, outcome %0d", what, o));
    else check(o >= 3, $sformatf("%s: steps match one R abort outcome of the model", what));
    if (o >= 0) note($sformatf("%s: wake lands in %s", what, r_out_name(o)));
    iso_at = rec_find(5, 0, ST_ISO_1, 0);
    check(iso_at < 0 || iso_at < rec_find(5, 0, ST_CLK_1, 0),
          $sformatf("%s: isolation does not rise after the clock restarts", what));
    read_dom_state(5, st);
    check_eq($sformatf("%s: DOM_STATE reads RUN", what), SEQ_RUN, st);
    if (o == 3 || o == 4 || o == 6)
      check_eq($sformatf("%s: nothing to put back after a withdrawal", what), puts,
               dom_ret_puts[5]);
    else
      check_eq($sformatf("%s: core 5 put its retained state back", what), puts + 1,
               dom_ret_puts[5]);
  end
  check_eq("core 5 ran no full restore", restores, dom_restores[5]);
  check_eq("core 5 state token intact", 0, dom_err_token[5]);
endtask

// =============================================================================
// Test: ret_abort_iso_l2
// =============================================================================
// L2 1 in R over its four cores in OFF (EN_L2, DEPTH_L2 = R, DEPTH_CORE =
// OFF, RET_PROMO = 0xFFFFFFFF), every handshake at its fastest and the
// retention acknowledge after 4 cycles. An interrupt of core 4 + (k mod 4)
// rises k = 0 to 11 cycles after the L2's retention request. The L2 keeps
// its isolation as it was through the abort, and its isolation never rises
// over a core that has a segment on.
task automatic t_ret_abort_iso_l2();
  int          idle_at;
  int          a;
  int          o;
  int          st;
  int          spent;
  int          wake_at;
  int          wc;
  int          iso_at;
  logic [15:0] restores;
  string       what;
  ro_start("ret_abort_iso_l2");
  ro_fast_models(4);
  reg_wr(R_RET_PROMO, 32'hFFFF_FFFF);
  reg_wr(R_RET_CTRL, r_ctrl_word(1'b0, 1'b1, 1'b1, 1'b0, 4'h2, 4'h2, 1'b0, 1'b0));
  restores = dom_restores[RO_L2];
  for (int k = 0; k < 12; k++) begin
    what = $sformatf("ret_abort_iso_l2 k %0d", k);
    wc   = 4 + k % 4;
    wake_cores(16'h00F0, what);
    rec_clear_all();
    core_enter_wfi(16'h00F0, idle_at);
    wait_ret_probe(P_RET, RO_L2, 1'b1, 4000, a);
    check(a > 0, $sformatf("%s: L2 1 raises its retention request", what));
    for (int c = 4; c < 8; c++)
      check(dom_is_off(c), $sformatf("%s: core %0d off at the L2 request", what, c));
    irq_after(wc, k);
    wake_at = cyc;
    wait_running_mask((N_DOM'(1) << wc) | (N_DOM'(1) << RO_L2), 4000, spent);
    check(spent < 4000, $sformatf("%s: core %0d and L2 1 back to running", what, wc));
    wait_cycles(10);
    i_core_irq[wc] = 1'b0;
    wait_cycles(20);
    o = r_classify(RO_L2, wake_at);
    if (o < 3) show_steps(RO_L2, 0, what);
    check(o >= 3, $sformatf("%s: L2 1 steps match one R abort outcome of the model", what));
    if (o >= 0) note($sformatf("%s: wake lands in %s", what, r_out_name(o)));
    iso_at = rec_find(RO_L2, 0, ST_ISO_1, 0);
    check(iso_at < 0 || iso_at < rec_find(wc, 0, ST_SEG_ON, 0), $sformatf(
          "%s: L2 1 isolation does not rise after core %0d starts its switch-on", what, wc));
    read_dom_state(RO_L2, st);
    check_eq($sformatf("%s: DOM_STATE of L2 1 reads RUN", what), SEQ_RUN, st);
  end
  check_eq("L2 1 ran no full restore", restores, dom_restores[RO_L2]);
endtask

// =============================================================================
// Test: ret_lost_l2_exit
// =============================================================================
// L2 1 in R over its cores in OFF. Core 7 wakes, and once its first segment
// enable is high, with L2 1 powered and its retention request still high,
// the L2's retention acknowledge falls unasked. A PLL lock of 100 cycles
// keeps L2 1 in X_CLK, so the loss lands before its clock runs. Core 7 must
// be switched off before L2 1 drops its own switches, UNCORR is raised,
// RET_LOST is logged, and the L2 and its cores stay out of service until
// firmware retries.
task automatic t_ret_lost_l2_exit();
  int          idle_at;
  int          a;
  int          st;
  int          spent;
  int          core_off;
  int          l2_off;
  logic [31:0] status;
  string       what;
  what = "ret_lost_l2_exit";
  ro_start(what);
  ro_fast_models(0);
  pll_lock_cycles[PLL_CL0+1] = 16'd100;
  reg_wr(R_IRQ_ENABLE, 32'h1 << IRQ_UNCORR);
  reg_wr(R_RET_CTRL, r_ctrl_word(1'b0, 1'b1, 1'b1, 1'b0, 4'h2, 4'h2, 1'b0, 1'b1));
  cluster_up(1, what);
  core_enter_wfi(16'h00F0, idle_at);
  wait_in_ret(N_DOM'(1) << RO_L2, 4000, spent);
  check(dom_in_ret(RO_L2), "L2 1 in R");
  for (int c = 4; c < 8; c++) check(dom_is_off(c), $sformatf("core %0d off", c));
  log_collect(RO_L2);

  // Loss with core 7 switching on
  rec_clear_all();
  i_core_irq[7] = 1'b1;
  wait_probe(P_SEG0, 7, 1'b1, 2000, a);
  check(a > 0, "core 7 first segment enable rises");
  check(o_dom_ret_req[RO_L2] && dom_pg[RO_L2], "L2 1 powered with its retention request high");
  dom_ret_drop[RO_L2] = 1'b1;
  wait_cycles(2);
  dom_ret_drop[RO_L2] = 1'b0;
  wait_cycles(300);

  read_dom_state(RO_L2, st);
  check_eq("DOM_STATE of L2 1 reads R_LOST", SEQ_R_LOST, st);
  check(!o_dom_ret_req[RO_L2] && o_dom_iso[RO_L2] && !o_dom_rst_n[RO_L2] && !o_dom_clk_en[RO_L2],
        "L2 1 request low, isolated, in reset, clock off");
  check(dom_is_off(RO_L2), "L2 1 switched off");
  check(dom_is_off(7) && o_dom_iso[7] && !o_dom_rst_n[7],
        "core 7 switched off, isolated, in reset");
  core_off = rec_find(7, 0, ST_OFF, 0);
  l2_off   = rec_find(RO_L2, 0, ST_SEG_OFF, 0);
  check(core_off > 0 && l2_off > core_off, $sformatf(
        "L2 1 switches off (cycle %0d) only after core 7 is dark (cycle %0d)", l2_off, core_off));
  compare_steps(RO_L2, 0, KIND_L2, SC_R_LOST_EXIT, SEQ_X_CLK, 1'b0, "L2 1 lost before its clock");
  read_dom_state(7, st);
  check_eq("DOM_STATE of core 7 reads OFF", SEQ_OFF, st);
  ro_log_pop();
  ro_logged(7, EVT_GATED, what);
  reg_rd(R_IRQ_STATUS, status);
  check(status[IRQ_UNCORR], "UNCORR interrupt status set");
  check(o_irq === 1'b1, "interrupt pin high");
  ro_logged(RO_L2, EVT_RET_LOST, what);

  // Out of service until the retry
  check(!dom_running(7), "core 7 not running with its interrupt held");
  ro_wake_refused(4, 200, what);
  i_core_irq[4] = 1'b0;
  ro_l2_on_refused(what);
  for (int c = 4; c < 7; c++) check(dom_is_off(c), $sformatf("core %0d stays off", c));
  ro_retry_l2(7, what);
endtask

// =============================================================================
// Test: ret_lost_l2_entry
// =============================================================================
// L2 1 entering R over its cores, every handshake at its fastest except the
// segment acknowledges, which fall 60 cycles after their enables. Once the
// L2's retention request and acknowledge are both high, with its cores
// committed and their switches still closed, the acknowledge falls unasked.
// The L2 must raise isolation and open its switches only once every core
// is dark. UNCORR is raised, RET_LOST is logged, and the cores stay out of
// service until firmware retries the L2.
task automatic t_ret_lost_l2_entry();
  int          idle_at;
  int          a;
  int          st;
  int          spent;
  int          n;
  int          last_dark;
  int          l2_iso;
  int          l2_off;
  int          lit;
  logic [31:0] status;
  string       what;
  what = "ret_lost_l2_entry";
  ro_start(what);
  ro_fast_models(0);
  reg_wr(R_IRQ_ENABLE, 32'h1 << IRQ_UNCORR);
  reg_wr(R_RET_CTRL, r_ctrl_word(1'b0, 1'b1, 1'b1, 1'b0, 4'h2, 4'h2, 1'b0, 1'b1));
  cluster_up(1, what);
  for (int d = 0; d < N_DOM; d++)
    for (int s = 0; s < N_SEG; s++) dom_off_delay[d][s] = 16'd60;
  log_collect(RO_L2);

  // Loss with the cores committed and still powered
  rec_clear_all();
  core_enter_wfi(16'h00F0, idle_at);
  n = 0;
  while (n < 4000 && !(o_dom_ret_req[RO_L2] && i_dom_ret_ack[RO_L2])) begin
    wait_cycles(1);
    n++;
  end
  check(n < 4000, "L2 1 retention request and acknowledge both high");
  lit = 0;
  for (int c = 4; c < 8; c++) if (ro_lit(c)) lit++;
  check(lit > 0, $sformatf("%0d cores of cluster 1 still have a segment acknowledge high", lit));
  dom_ret_drop[RO_L2] = 1'b1;
  wait_cycles(2);
  dom_ret_drop[RO_L2] = 1'b0;
  wait_all_off(RO_CORES | (N_DOM'(1) << RO_L2), 2000, spent);
  wait_cycles(20);

  read_dom_state(RO_L2, st);
  check_eq("DOM_STATE of L2 1 reads R_LOST", SEQ_R_LOST, st);
  check(dom_is_off(RO_L2) && o_dom_iso[RO_L2] && !o_dom_rst_n[RO_L2],
        "L2 1 switched off, isolated, in reset");
  last_dark = -1;
  for (int c = 4; c < 8; c++) begin
    check(dom_is_off(c), $sformatf("core %0d off", c));
    if (rec_find(c, 0, ST_OFF, 0) > last_dark) last_dark = rec_find(c, 0, ST_OFF, 0);
  end
  l2_iso = rec_find(RO_L2, 0, ST_ISO_1, 0);
  l2_off = rec_find(RO_L2, 0, ST_SEG_OFF, 0);
  check(last_dark > 0 && l2_iso > last_dark, $sformatf(
        "L2 1 isolation (cycle %0d) only after every core is dark (cycle %0d)", l2_iso, last_dark));
  check(l2_off > l2_iso, $sformatf("L2 1 switch-off (cycle %0d) after its isolation (cycle %0d)",
                                   l2_off, l2_iso));
  compare_steps(RO_L2, 0, KIND_L2, SC_R_LOST_ENTRY, SEQ_N_RETAIN, 1'b0,
                "L2 1 lost before its isolation");
  for (int c = 4; c < 8; c++)
    compare_steps(c, 0, KIND_CORE, SC_ENTRY, 0, 1'b0, $sformatf("core %0d OFF entry", c));
  reg_rd(R_IRQ_STATUS, status);
  check(status[IRQ_UNCORR], "UNCORR interrupt status set");
  check(o_irq === 1'b1, "interrupt pin high");
  ro_log_pop();
  ro_logged(RO_L2, EVT_RET_LOST, what);

  // Out of service until the retry
  ro_wake_refused(4, 300, what);
  ro_l2_on_refused(what);
  for (int c = 5; c < 8; c++) check(dom_is_off(c), $sformatf("core %0d stays off", c));
  ro_retry_l2(4, what);
endtask
