// =============================================================================
// tests_cov.svh : storm saturation, waits on readiness and children, resets
// =============================================================================

// =============================================================================
// Helpers
// =============================================================================
// Storm flag of a context at an interval end, from its entries in the interval
function automatic logic cov_storm_flag(input int entries, input int thresh);
  int count;
  count = (entries > 255) ? 255 : entries;
  return count >= thresh;
endfunction

// Ends the current storm interval at exactly one tick, then restores a long
// interval so that the flags stay for the checks. Each write is placed 6
// cycles after a reference tick, past the control domain's copy of that
// tick and well before the next one.
task automatic cov_tick_align();
  int k0;
  k0 = model_ticks;
  while (model_ticks == k0) @(posedge i_clk);
  wait_cycles(6);
endtask

task automatic cov_storm_end(input logic [7:0] thresh);
  cov_tick_align();
  reg_wr(R_STORM, {8'h0, thresh, 16'h0001});
  cov_tick_align();
  reg_wr(R_STORM, {8'h0, thresh, 16'hFFFF});
endtask

// Pops the whole event log and counts the entries of one code and source
task automatic cov_log_count(input int code_a, input int source_a, input int code_b,
                             input int source_b, output int found_a, output int found_b);
  logic [31:0] data;
  found_a = 0;
  found_b = 0;
  for (int i = 0; i < 40; i++) begin
    reg_rd(R_LOG_DATA, data);
    if (!data[31]) break;
    if (int'(data[27:23]) == code_a && int'(data[22:18]) == source_a) found_a++;
    if (int'(data[27:23]) == code_b && int'(data[22:18]) == source_b) found_b++;
  end
endtask

// =============================================================================
// Test: cov_storm_saturate
// =============================================================================
// Core 0 alone in cluster 0 makes 300 short idle events in one storm
// interval with a threshold of 255. The entry count saturates at 255 instead
// of wrapping to 44, so the context is demoted for the next interval. An
// interval with one entry then clears the flag again.
task automatic t_cov_storm_saturate();
  localparam int N_BURST = 300;
  localparam logic [7:0] THRESH = 8'd255;
  be_coef_t        c0;
  be_coef_t        c1;
  logic     [15:0] tbe;
  logic     [15:0] fb;
  int              k0;

  wait_boot("cov_storm_saturate");
  c0 = coef(32'h100, 32'h100, 32'h100, 32'h10, 32'h8889, 3);
  c1 = coef(32'h4000, 32'h100, 32'h100, 32'h40, 32'h8889, 16);
  be_commit(c0, c1);
  tbe = be_tbe(c0, 0);
  fb  = be_fallback(tbe, 8'h00);
  reg_wr(R_POLICY_DELAY, 32'h0080_0006);

  // Burst in never mode, counted from an interval start
  set_modes(MODE_NEVER, MODE_FIXED, MODE_FIXED, MODE_FIXED);
  cov_storm_end(THRESH);
  k0 = model_ticks;
  for (int i = 0; i < N_BURST; i++) md_short_event(0, $sformatf("storm burst event %0d", i));
  measure("cov_storm_burst_ticks", model_ticks - k0);
  check_le("storm burst fits inside one interval", 65535 - 16, model_ticks - k0);

  // Saturated count at the interval end
  cov_storm_end(THRESH);
  set_modes(MODE_STORM, MODE_FIXED, MODE_FIXED, MODE_FIXED);
  md_idle_check(0, dec_wait(MODE_STORM, 16'h6, cov_storm_flag(N_BURST, THRESH), 1'b0, 16'h0, tbe,
                            fb), 4, "storm after 300 entries with a threshold of 255");

  // One entry in the interval that follows
  cov_storm_end(THRESH);
  md_idle_check(0, dec_wait(MODE_STORM, 16'h6, cov_storm_flag(1, THRESH), 1'b0, 16'h0, tbe, fb),
                0, "storm after one entry");
  check_eq("no state lost on core 0", 0, dom_err_lost[0]);
endtask

// =============================================================================
// Test: cov_regs_status
// =============================================================================
// Registers that the other top-level tests leave alone: configuration words
// read back masked after their reset values, the current VIDs and PLL
// frequency words against the pins, and the rail temperatures against the
// highest sensor reading mapped to each rail by the reset SENSOR_MAP.
task automatic t_cov_regs_status();
  localparam logic [63:0] SENSOR_MAP_RESET = 64'h5544_3332_2211_1000;
  int          addr      [7];
  logic [31:0] mask      [7];
  logic [31:0] rst       [7];
  string       name      [7];
  logic [31:0] data;
  int          rail;
  int          temp_max  [N_RAIL];
  logic [31:0] temp_word;
  int          spent;

  wait_boot("cov_regs_status");

  // Reset values, then masked read-back
  addr[0] = R_BIN_EDGE23;
  mask[0] = 32'hFFFF_FFFF;
  rst[0]  = 32'h0080_0040;
  name[0] = "BIN_EDGE23";
  addr[1] = R_BIN_EDGE45;
  mask[1] = 32'hFFFF_FFFF;
  rst[1]  = 32'h0200_0100;
  name[1] = "BIN_EDGE45";
  addr[2] = R_TIMEOUT3;
  mask[2] = 32'hFFFF_FFFF;
  rst[2]  = 32'h0800_1000;
  name[2] = "TIMEOUT3";
  addr[3] = R_SEG_COST;
  mask[3] = 32'hFFFF_FFFF;
  rst[3]  = 32'h0808_0804;
  name[3] = "SEG_COST";
  addr[4] = R_RAIL_SLEEP1 - 4;
  mask[4] = 32'hFFFF_FFFF;
  rst[4]  = 32'h2020_2020;
  name[4] = "RAIL_SLEEP0";
  addr[5] = R_RAIL_SLEEP1;
  mask[5] = 32'h0000_FFFF;
  rst[5]  = 32'h0000_2020;
  name[5] = "RAIL_SLEEP1";
  addr[6] = R_CUR_WEIGHT + 4;
  mask[6] = 32'h0FFF_0FFF;
  rst[6]  = 32'h0FFF_0FFF;
  name[6] = "CUR_LIMIT0";
  for (int i = 0; i < 7; i++) begin
    reg_expect(addr[i], rst[i], $sformatf("%s reset value", name[i]));
    apb_rw_pattern(addr[i], mask[i], rst[i], name[i]);
  end

  // Settled VIDs against the regulators, words of enabled PLLs
  spent = 0;
  while ((o_rail_req != '0 || i_rail_ack != '0 || rail_busy != '0) && spent < 4000) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  check(spent < 4000, "every regulator settles after boot");
  for (int j = 0; j < 2; j++) begin
    reg_rd(R_RAIL_VID0 + 4 * j, data);
    for (int r = 4 * j; r < N_RAIL && r < 4 * j + 4; r++) begin
      check_eq($sformatf("RAIL_VID%0d byte of rail %0d equals its regulator output", j, r),
               rail_vout[r], data[8*(r-4*j)+:8]);
    end
  end
  for (int j = 0; j < 4; j++) begin
    reg_rd(R_RAIL_VID0 + 16 + 4 * j, data);
    for (int p = 2 * j; p < N_PLL && p < 2 * j + 2; p++) begin
      check(!o_pll_update[p], $sformatf("PLL %0d settled", p));
      check_eq($sformatf("PLL_FREQ%0d field of PLL %0d is its word when enabled, else 0", j, p),
               o_pll_en[p] ? o_pll_freq[p] : '0, data[16*(p-2*j)+:FREQ_W]);
    end
  end

  // Distinct sensor readings, reached in one sample each
  for (int s = 0; s < N_SENSOR; s++) begin
    sensor_target[s] = TEMP_W'(200 + 9 * s);
    sensor_step[s]   = TEMP_W'(512);
  end
  for (int r = 0; r < N_RAIL; r++) temp_max[r] = -1;
  for (int s = 0; s < N_SENSOR; s++) begin
    rail = int'(SENSOR_MAP_RESET[4*s+:3]);
    if (200 + 9 * s > temp_max[rail]) temp_max[rail] = 200 + 9 * s;
  end
  wait_cycles(3 * 256 + 64);
  for (int j = 0; j < 3; j++) begin
    reg_rd(R_THERM_STATUS + 4 + 4 * j, temp_word);
    for (int h = 0; h < 2; h++) begin
      check_eq($sformatf("RAIL_TEMP%0d: rail %0d reads its hottest mapped sensor", j, 2 * j + h),
               temp_max[2*j+h], temp_word[16*h+:TEMP_W]);
    end
  end
endtask

// =============================================================================
// Test: cov_pll_timeout
// =============================================================================
// The GPU PLL never locks while the GPU wakes: its enable times out
// (TO_PLL), and the GPU common domain, with every segment on, times out
// waiting for readiness (TO_READY) and holds in X_HOLD with its clock off.
// Once the PLL locks, a retry runs the exit from X_CLK to running.
task automatic t_cov_pll_timeout();
  localparam int DOM = DOM_GPU;
  localparam int PLL_LIMIT = 8;
  localparam int READY_LIMIT = 24;
  logic [31:0] data;
  int          spent;
  int          found;
  int          found_pll;
  logic        clk_seen;
  int          st;

  wait_boot("cov_pll_timeout");
  reg_wr(R_LOG_CTRL, 32'h1);
  reg_wr(R_TIMEOUT3, {16'(PLL_LIMIT), 16'h1000});
  reg_wr(R_TIMEOUT2, {16'(READY_LIMIT), 16'h0100});
  check(!o_pll_en[PLL_GPU], "GPU PLL disabled while its domains have been off since reset");

  // Wake against a PLL that never locks
  pll_stuck[PLL_GPU] = 1'b1;
  i_dev_wake[DOM-DEV_BASE] = 1'b1;
  clk_seen = 1'b0;
  spent    = 0;
  while (!(dom_pg[DOM] && o_dom_iso[DOM] && !o_dom_clk_en[DOM]) && spent < 4000) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  check(spent < 4000, "GPU common switched on, isolated, clock off");
  spent = 0;
  do begin
    reg_rd(R_DOM_FAULT, data);
    clk_seen = clk_seen | o_dom_clk_en[DOM];
    spent++;
  end while (!data[DOM] && spent < 400);
  check(data[DOM], "GPU common faulted after its readiness timeout");
  read_dom_state(DOM, st);
  check_eq("GPU common holds in X_HOLD", SEQ_X_HOLD, st);
  wait_cycles(40);
  clk_seen = clk_seen | o_dom_clk_en[DOM];
  check(!clk_seen, "GPU common clock never enabled while its PLL is unlocked");
  check(o_dom_iso[DOM] && !o_dom_rst_n[DOM], "GPU common isolated and in reset in X_HOLD");
  check(o_pll_en[PLL_GPU] && !i_pll_lock[PLL_GPU], "GPU PLL stays enabled after its lock timeout");
  cov_log_count(EVT_TO_READY, DOM, EVT_TO_PLL, EVT_SRC_PKG, found, found_pll);
  check_eq("one TO_READY logged by GPU common", 1, found);
  check(found_pll >= 1, "TO_PLL logged for the enable timeout");
  reg_wr(R_LOG_CTRL, 32'h1);

  // Lock, then a retry from X_HOLD with every segment on
  pll_stuck[PLL_GPU] = 1'b0;
  spent = 0;
  while (!i_pll_lock[PLL_GPU] && spent < 2000) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  check(i_pll_lock[PLL_GPU], "GPU PLL locks once released");
  wait_cycles(20);
  read_dom_state(DOM, st);
  check_eq("GPU common still in X_HOLD before the retry", SEQ_X_HOLD, st);
  reg_wr(R_DOM_RETRY, 32'h1 << DOM);
  wait_running_mask(N_DOM'(1) << DOM, 2000, spent);
  check(dom_running(DOM), "GPU common runs after the retry");
  reg_expect(R_DOM_FAULT, 32'h0, "no domain faulted after the retry");
  i_dev_wake[DOM-DEV_BASE] = 1'b0;
  check_eq("GPU PLL runs the word of its requested P-state 4", 12'h280, o_pll_freq[PLL_GPU]);
endtask

// =============================================================================
// Test: cov_reset_in_ack
// =============================================================================
// A control reset asserted while the always-on part acknowledges the
// handoff of a package wake. The always-on part must leave its acknowledge
// for CLEAR and return to RUN once the reset is released, so an access in
// the first cycle after the reset completes, the boot domains come up, and
// a second package sleep and wake run as the first.
task automatic t_cov_reset_in_ack();
  logic asleep;
  int   spent;

  wait_boot("cov_reset_in_ack");
  package_to_sleep("cov_reset_in_ack", asleep);

  // Wake, then the reset in the acknowledge of the handoff. The acknowledge
  // is internal to the always-on part, so the harness watches its flop to
  // place the reset.
  i_core_irq[0] = 1'b1;
  spent = 0;
  while (u_harness.u_dut.u_rst_clk.u_aon.ack_r !== 1'b1 && spent < 400) begin
    wait_ref(1);
    spent++;
  end
  check(u_harness.u_dut.u_rst_clk.u_aon.ack_r === 1'b1,
        "the always-on part acknowledges the wake handoff");
  check(o_clk_req === 1'b1 && i_clk_ready === 1'b1, "control clock runs during the acknowledge");
  i_core_irq[0] = 1'b0;
  ctl_reset_then_access(4, "reset_in_ack");
  check(o_clk_req === 1'b1, "control clock still requested after the reset");
  check_after_ctl_reset("cov_reset_in_ack");

  // The handoff runs again
  package_to_sleep("cov_reset_in_ack second sleep", asleep);
  i_core_irq[0] = 1'b1;
  wait_running_mask(N_DOM'(1), 4000, spent);
  check(dom_running(0), "core 0 runs after the second package wake");
  i_core_irq[0] = 1'b0;
  wait_cycles(10);
endtask

// =============================================================================
// Test: cov_flush_timeout
// =============================================================================
// L2 1 holds 200 dirty lines and stops flushing, so its flush makes no
// progress. The watchdog aborts the flush 16 x TIMEOUT0.FLUSH cycles after
// the request rose, the sequencer logs TO_FLUSH and leaves the L2 clock
// gated (N_WAIT with an infinite wait), powered and with its lines. A wake
// of a core brings the cluster back to running.
task automatic t_cov_flush_timeout();
  localparam int DOM = DOM_L2_0 + 1;
  localparam int FLUSH_LIMIT = 4;
  int   spent;
  int   req_at;
  int   abort_at;
  int   idle_at;
  int   found;
  int   gated;
  int   st;

  wait_boot("cov_flush_timeout");
  be_commit(coef(32'h800, 32'h100, 32'h200, 32'h10, 32'h8889, 4), coef(
            32'h4000, 32'h100, 32'h100, 32'h40, 32'h8889, 16));
  set_modes(MODE_FIXED, MODE_ALWAYS, MODE_FIXED, MODE_FIXED);
  reg_wr(R_TIMEOUT0, {16'(FLUSH_LIMIT), 16'h0100});
  cluster_up(1, "cov_flush_timeout");

  l2_dirty_lines[1]  = 16'd1;
  l2_dirty_cycles[1] = 16'd2;
  l2_dirty_max[1]    = DIRTY_W'(200);
  l2_dirty_en[1]     = 1'b1;
  wait_cycles(500);
  check_eq("L2 1 holds 200 dirty lines", 200, l2_dirty[1]);
  l2_dirty_en[1]     = 1'b0;
  l2_flush_cycles[1] = 16'd0;
  reg_wr(R_LOG_CTRL, 32'h1);

  // Entry, then a flush without progress
  core_enter_wfi(16'h00F0, idle_at);
  spent = 0;
  while (!o_l2_flush_req[1] && spent < 3000) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  check(o_l2_flush_req[1] === 1'b1, "L2 1 requests its flush after its cores power down");
  req_at = cyc;
  spent  = 0;
  while (!o_l2_flush_abort[1] && spent < 16 * FLUSH_LIMIT + 100) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  abort_at = cyc;
  check(o_l2_flush_abort[1] === 1'b1, "flush watchdog aborts the flush of L2 1");
  check_eq("abort rises 16 x TIMEOUT0.FLUSH cycles after the request", 16 * FLUSH_LIMIT,
           abort_at - req_at);
  spent = 0;
  while ((o_l2_flush_req[1] || o_l2_flush_abort[1]) && spent < 200) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  check(!o_l2_flush_req[1] && !o_l2_flush_abort[1], "flush handshake of L2 1 ends as an abort");
  wait_cycles(20);

  // Clock gated with its lines, and TO_FLUSH logged
  read_dom_state(DOM, st);
  check_eq("L2 1 left in N_WAIT", SEQ_N_WAIT, st);
  check(dom_pg[DOM] && !o_dom_iso[DOM] && o_dom_rst_n[DOM] && !o_dom_clk_en[DOM],
        "L2 1 powered, out of reset and not isolated, with its clock stopped");
  check_eq("L2 1 keeps its 200 dirty lines", 200, l2_dirty[1]);
  wait_cycles(16 * FLUSH_LIMIT * 3);
  check(!o_l2_flush_req[1], "no second flush while the L2 waits");
  cov_log_count(EVT_TO_FLUSH, DOM, EVT_GATED, DOM, found, gated);
  check_eq("one TO_FLUSH logged by L2 1", 1, found);
  check_eq("L2 1 not logged as gated", 0, gated);

  // A wake of core 5 brings the L2 and the core back
  l2_flush_cycles[1] = 16'd2;
  i_core_irq[5] = 1'b1;
  wait_running_mask((N_DOM'(1) << DOM) | (N_DOM'(1) << 5), 3000, spent);
  check(spent < 3000, "L2 1 and core 5 run again after a wake");
  i_core_irq[5] = 1'b0;
  wait_cycles(10);
  check_eq("no state lost on L2 1", 0, dom_err_lost[DOM]);
  reg_expect(R_DOM_FAULT, 32'h0, "no domain faulted");
endtask

// =============================================================================
// Test: cov_restore_timeout
// =============================================================================
// Core 5 powers down with its state saved, and its retention never
// acknowledges the restore of the exit. The restore times out after
// 16 x TIMEOUT1.RESTORE cycles: TO_RESTORE is logged and the core holds in
// X_HOLD, isolated, in reset and with its clock stopped. After a retry the
// restore runs again from a fresh domain reset and the core runs with its
// state, restored once.
task automatic t_cov_restore_timeout();
  localparam int DOM = 5;
  localparam int RESTORE_LIMIT = 4;
  logic [31:0] data;
  logic [15:0] restores;
  int          spent;
  int          idle_at;
  int          found;
  int          running;
  int          req_at;
  int          st;

  wait_boot("cov_restore_timeout");
  set_modes(MODE_FIXED, MODE_ALWAYS, MODE_FIXED, MODE_FIXED);
  reg_wr(R_TIMEOUT1, {16'(RESTORE_LIMIT), 16'h0100});
  cluster_up(1, "cov_restore_timeout");
  core_enter_wfi(N_CORE'(1) << DOM, idle_at);
  wait_off(DOM, 3000, spent);
  check(dom_is_off(DOM), "core 5 powers down");
  restores                = dom_restores[DOM];
  dom_restore_stuck[DOM] = 1'b1;
  reg_wr(R_LOG_CTRL, 32'h1);

  // Exit with a restore that is never acknowledged
  i_core_irq[DOM] = 1'b1;
  spent = 0;
  while (!o_dom_restore_req[DOM] && spent < 3000) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  check(o_dom_restore_req[DOM] === 1'b1, "core 5 requests its restore");
  req_at = cyc;
  spent  = 0;
  while (o_dom_restore_req[DOM] && spent < 16 * RESTORE_LIMIT + 100) begin
    @(posedge i_clk);
    #1;
    check(o_dom_iso[DOM], "core 5 isolated while its restore is owed");
    spent++;
  end
  check(!o_dom_restore_req[DOM], "restore request of core 5 withdrawn at its timeout");
  check_le("restore request withdrawn within 16 x TIMEOUT1.RESTORE cycles and 2",
           16 * RESTORE_LIMIT + 2, cyc - req_at);
  wait_cycles(4);
  read_dom_state(DOM, st);
  check_eq("core 5 holds in X_HOLD", SEQ_X_HOLD, st);
  check(o_dom_iso[DOM] && !o_dom_rst_n[DOM] && !o_dom_clk_en[DOM],
        "core 5 isolated, in reset and with its clock stopped in X_HOLD");
  reg_rd(R_DOM_FAULT, data);
  check(data[DOM], "core 5 reported faulted");
  cov_log_count(EVT_TO_RESTORE, DOM, EVT_RUNNING, DOM, found, running);
  check_eq("one TO_RESTORE logged by core 5", 1, found);
  check_eq("core 5 not logged as running", 0, running);
  wait_cycles(100);
  check(!o_dom_restore_req[DOM] && !o_dom_clk_en[DOM], "core 5 stays held without a retry");

  // Retry with a working retention
  dom_restore_stuck[DOM] = 1'b0;
  reg_wr(R_DOM_RETRY, 32'h1 << DOM);
  wait_running_mask(N_DOM'(1) << DOM, 3000, spent);
  check(dom_running(DOM), "core 5 runs after the retry");
  i_core_irq[DOM] = 1'b0;
  wait_cycles(10);
  check_eq("core 5 restored once", restores + 16'd1, dom_restores[DOM]);
  check_eq("no state lost on core 5", 0, dom_err_lost[DOM]);
  check_eq("no reset state of core 5 seen outside isolation", 0, dom_err_exposed[DOM]);
  reg_expect(R_DOM_FAULT, 32'h0, "no domain faulted after the retry");
endtask

// =============================================================================
// Test: cov_unwind_quiesce_timeout
// =============================================================================
// Core 0 waits clock gated in never mode and is woken while its quiesce
// acknowledge takes 300 cycles to fall. The unwind withdraws the quiesce
// request, times out after 16 x TIMEOUT0.QUIESCE cycles with TO_QUIESCE and
// leaves the core running with its clock on. The core then idles and wakes
// as before.
task automatic t_cov_unwind_quiesce_timeout();
  localparam int DOM = 0;
  localparam int QUIESCE_LIMIT = 4;
  int spent;
  int idle_at;
  int drop_at;
  int found;
  int aborts;
  int st;

  wait_boot("cov_unwind_quiesce_timeout");
  set_modes(MODE_NEVER, MODE_FIXED, MODE_FIXED, MODE_FIXED);
  reg_wr(R_TIMEOUT0, {16'h0400, 16'(QUIESCE_LIMIT)});
  core_enter_wfi(N_CORE'(1) << DOM, idle_at);
  wait_core_gated(DOM, 400, spent);
  check(core_is_gated(DOM), "core 0 clock gated in never mode");
  wait_cycles(100);
  core_qdelay[DOM] = 16'd300;
  reg_wr(R_LOG_CTRL, 32'h1);

  // Wake with a slow acknowledge
  i_core_irq[DOM] = 1'b1;
  spent = 0;
  while (o_core_quiesce_req[DOM] && spent < 200) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  check(!o_core_quiesce_req[DOM], "quiesce request of core 0 withdrawn on the wake");
  check(o_dom_clk_en[DOM], "core 0 clock on when its quiesce request falls");
  drop_at = cyc;
  wait_cycles(16 * QUIESCE_LIMIT + 8);
  check(i_core_quiesce_ack[DOM], "quiesce acknowledge of core 0 still high");
  read_dom_state(DOM, st);
  check_eq("core 0 in RUN after the unwind timeout", SEQ_RUN, st);
  check(o_dom_clk_en[DOM] && !o_core_quiesce_req[DOM], "core 0 clock on, quiesce released");
  i_core_irq[DOM] = 1'b0;
  spent = 0;
  while (i_core_quiesce_ack[DOM] && spent < 400) begin
    @(posedge i_clk);
    #1;
    check(!o_core_quiesce_req[DOM], "no quiesce request while the old acknowledge is high");
    spent++;
  end
  measure("cov_unwind_ack_fall_cycles", cyc - drop_at);
  cov_log_count(EVT_TO_QUIESCE, DOM, EVT_ABORT, DOM, found, aborts);
  check_eq("one TO_QUIESCE logged by core 0", 1, found);

  // The next idle event runs as usual
  core_qdelay[DOM] = 16'd4;
  wait_cycles(20);
  md_short_event(DOM, "idle event after the unwind timeout");
  check_eq("no state lost on core 0", 0, dom_err_lost[DOM]);
endtask
