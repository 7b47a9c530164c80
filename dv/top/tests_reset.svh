// =============================================================================
// tests_reset.svh : control and always-on resets in mid-traffic
// =============================================================================

// =============================================================================
// Helpers
// =============================================================================
// Wakes the four cores of a cluster (the L2 comes up first as their parent)
task automatic cluster_up(input int cl, input string what);
  logic [N_CORE-1:0] m;
  m = N_CORE'(16'hF << (4 * cl));
  wake_cores(m, what);
endtask

// Control reset with an APB read started in the first cycle after the pin
// rises; the read must wait for initialisation and return the reset value.
task automatic ctl_reset_then_access(input int hold_cycles, input string what);
  logic [31:0] data;
  logic        err;
  ctl_reset(hold_cycles);
  apb_do(1'b0, R_RUSH_BUDGET, 32'h0, 4'h0, data, err);
  check(!err, $sformatf("%s: access in the first cycle after reset completes", what));
  check_eq($sformatf("%s: that access reads the reset value of RUSH_BUDGET", what), 32'h10, data);
  check(u_apb.last_wait > 0, $sformatf("%s: PREADY held low until initialisation ends", what));
  measure($sformatf("%s_init_wait_cycles", what), u_apb.last_wait);
endtask

// After a control reset every domain outside the boot mask is off and the
// boot domains run; the first exit after reset has nothing to restore.
task automatic check_after_ctl_reset(input string what);
  logic [15:0] restores[N_DOM];
  for (int d = 0; d < N_DOM; d++) restores[d] = dom_restores[d];
  wait_boot(what);
  for (int d = 0; d < N_DOM; d++) begin
    if (BOOT_MASK[d])
      check_eq($sformatf("%s: boot of domain %0d runs no restore", what, d), restores[d],
               dom_restores[d]);
  end
  reg_expect(R_DOM_FAULT, 32'h0, $sformatf("%s: no domain faulted", what));
endtask

// =============================================================================
// Test: reset_ctl_flush
// =============================================================================
// Cluster 1 idles in always mode; its L2 is flushing 300 dirty lines at one
// line per 8 cycles when the control reset asserts alone.
task automatic t_reset_ctl_flush();
  int spent;
  int r0;
  int idle_at;
  assumption(
      "the control reset is the cold reset of the domains: dirty lines and unsaved state are discarded by definition while it is asserted");
  wait_boot("reset_ctl_flush");
  be_commit(coef(32'h800, 32'h100, 32'h200, 32'h10, 32'h8889, 4), coef(
            32'h4000, 32'h100, 32'h100, 32'h40, 32'h8889, 16));
  set_modes(MODE_FIXED, MODE_ALWAYS, MODE_FIXED, MODE_FIXED);
  cluster_up(1, "reset_ctl_flush");

  l2_dirty_lines[1]  = 16'd1;
  l2_dirty_cycles[1] = 16'd2;
  l2_dirty_max[1]    = DIRTY_W'(300);
  l2_flush_lines[1]  = 16'd1;
  l2_flush_cycles[1] = 16'd8;
  l2_dirty_en[1]     = 1'b1;
  wait_cycles(700);
  check_eq("L2 1 holds 300 dirty lines", 300, l2_dirty[1]);
  l2_dirty_en[1] = 1'b0;

  core_enter_wfi(16'h00F0, idle_at);
  spent = 0;
  while (!o_l2_flush_req[1] && spent < 3000) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  check(o_l2_flush_req[1] === 1'b1, "L2 1 starts its flush after its cores power down");
  wait_cycles(400);
  check(l2_dirty[1] > 0 && o_l2_flush_req[1], "L2 1 still flushing when the reset asserts");
  note($sformatf("control reset asserted with %0d dirty lines left in L2 1", l2_dirty[1]));

  ctl_reset_then_access(6, "reset_mid_flush");
  check_after_ctl_reset("reset_mid_flush");
  for (int d = 4; d < 8; d++) check(dom_is_off(d), $sformatf("core %0d off after the reset", d));
  check(dom_is_off(DOM_L2_0 + 1), "L2 1 off after the reset");
  check(!o_l2_flush_req[1] && !o_l2_flush_abort[1], "flush request and abort low after reset");

  // The cluster comes back with a plain exit: nothing was saved since reset
  rec_clear_all();
  raise_irq(5, r0);
  wait_running_mask(N_DOM'(1) << 5, 3000, spent);
  check(spent < 3000, "core 5 runs again after the reset");
  i_core_irq[5] = 1'b0;
  wait_cycles(10);
  compare_steps(DOM_L2_0 + 1, 0, KIND_L2, SC_EXIT, 0, 1'b0, "L2 1 exit after reset");
  compare_steps(5, 0, KIND_CORE, SC_EXIT, 0, 1'b0, "core 5 exit after reset");
endtask

// =============================================================================
// Test: reset_ctl_handshake
// =============================================================================
// The control reset cuts four handshakes at once: a restore of core 5 whose
// acknowledge is pending, a save of core 6 whose acknowledge has risen and
// falls 1500 cycles after its request, a switch-on of core 9 with slow
// acknowledges, and a quiesce of core 7 whose acknowledge is pending. No
// request may rise again while its acknowledge is still high (checked on
// every port), which core 6's next entry exercises.
task automatic t_reset_ctl_handshake();
  int spent;
  int at;
  int idle_at;
  wait_boot("reset_ctl_handshake");
  set_modes(MODE_FIXED, MODE_ALWAYS, MODE_ALWAYS, MODE_FIXED);
  cluster_up(1, "reset_ctl_handshake");
  i_core_irq[8] = 1'b1;
  wait_running_mask(N_DOM'(1) << 8, 3000, spent);
  i_core_irq[8] = 1'b0;

  // Core 5 powered down so that its next exit restores
  core_enter_wfi(16'h0020, idle_at);
  wait_off(5, 3000, spent);
  check(dom_is_off(5), "core 5 off before the reset");

  dom_restore_delay[5] = 16'd200;
  dom_release_delay[5] = 16'd60;
  dom_save_delay[6]    = 16'd10;
  dom_release_delay[6] = 16'd1500;
  core_qdelay[7]       = 16'd300;
  for (int s = 0; s < N_SEG; s++) dom_on_delay[9][s] = 16'd80;

  // Start the four handshakes
  i_core_irq[5] = 1'b1;
  i_core_irq[9] = 1'b1;
  core_enter_wfi(16'h0040, idle_at);
  wait_cycles(1);
  core_enter_wfi(16'h0080, idle_at);
  spent = 0;
  while (!(o_dom_restore_req[5] && i_dom_save_ack[6] && o_core_quiesce_req[7]
           && o_dom_seg_en[9][0]) && spent < 3000) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  check(o_dom_restore_req[5] && !i_dom_restore_ack[5], "core 5 restore pending at the reset");
  check(i_dom_save_ack[6] === 1'b1, "core 6 save acknowledged at the reset");
  check(o_core_quiesce_req[7] && !i_core_quiesce_ack[7], "core 7 quiesce pending at the reset");
  check(o_dom_seg_en[9][0] && !i_dom_seg_ack[9][0], "core 9 switch-on pending at the reset");
  i_core_irq[5] = 1'b0;
  i_core_irq[9] = 1'b0;

  ctl_reset_then_access(4, "reset_mid_handshake");
  check_after_ctl_reset("reset_mid_handshake");
  for (int d = 4; d < 12; d++) check(dom_is_off(d), $sformatf("core %0d off after the reset", d));

  // The cut handshakes must not confuse the next exits
  harness_defaults();
  dom_release_delay[6] = 16'd1500;
  rec_clear_all();
  for (int c = 5; c < 10; c++) i_core_irq[c] = 1'b1;
  wait_running_mask(N_DOM'(16'h03E0), 4000, spent);
  check(spent < 4000, "cores 5-9 run again after the reset");
  for (int c = 5; c < 10; c++) i_core_irq[c] = 1'b0;
  wait_cycles(10);
  compare_steps(5, 0, KIND_CORE, SC_EXIT, 0, 1'b0, "core 5 exit after reset");
  compare_steps(6, 0, KIND_CORE, SC_EXIT, 0, 1'b0, "core 6 exit after reset");
  compare_steps(9, 0, KIND_CORE, SC_EXIT, 0, 1'b0, "core 9 exit after reset");

  // Core 6's save acknowledge from before the reset is still high: its next
  // entry must hold the save request until the acknowledge has fallen
  check(i_dom_save_ack[6] === 1'b1, "core 6 save acknowledge from before the reset still high");
  set_modes(MODE_FIXED, MODE_ALWAYS, MODE_FIXED, MODE_FIXED);
  rec_clear_all();
  core_enter_wfi(16'h0040, idle_at);
  wait_off(6, 3000, spent);
  check(dom_is_off(6), "core 6 powers off once the late acknowledge has fallen");
  compare_steps(6, 0, KIND_CORE, SC_ENTRY, 0, 1'b0, "core 6 entry after a late acknowledge");
  measure("late_ack_save_hold_cycles", rec_find(6, 0, ST_SAVE_1, 0) - rec_find(6, 0, ST_CLK_1, 0));
  check(rec_find(6, 0, ST_SAVE_1, 0) - rec_find(6, 0, ST_CLK_1, 0) > 10,
        "core 6 save request held back while the late acknowledge is high");
endtask

// =============================================================================
// Test: reset_aon
// =============================================================================
// Always-on reset alone while cores 4 and 5 are clock gated, core 8 is off,
// core 0 runs and APB reads run back to back. Every armed timer must fire
// (wakes), the time base must restart, and AON_RST must be raised.
task automatic t_reset_aon();
  logic [31:0] now;
  logic [31:0] data;
  logic        err;
  logic        seen_invalid;
  int          spent;
  int          idle_at;
  int          rel_tick;
  int          c4_on;
  int          c5_on;
  int          c8_on;
  assumption("LOG_DATA.SOURCE of the AON_RESET event is 27 (package)");
  assumption(
      "NOW_STATUS.VALID may read either value in the first cycle after the always-on reset pin rises; only its fall during the restart and the restarted NOW are checked");
  wait_boot("reset_aon");
  reg_wr(R_LOG_CTRL, 32'h1);
  reg_wr(R_IRQ_STATUS, 32'h7F);
  reg_wr(R_IRQ_ENABLE, 32'h1 << IRQ_AON_RST);
  set_modes(MODE_FIXED, MODE_NEVER, MODE_ALWAYS, MODE_FIXED);
  cluster_up(1, "reset_aon");
  i_core_irq[8] = 1'b1;
  wait_running_mask(N_DOM'(1) << 8, 3000, spent);
  i_core_irq[8] = 1'b0;

  // Timers far ahead on cores 0, 4, 5 and 8
  reg_rd(R_NOW, now);
  check(now > 0, "time base counting before the always-on reset");
  reg_wr(R_TIMER_DL + 4 * 0, now + 32'd5000);
  reg_wr(R_TIMER_DL + 4 * 4, now + 32'd5000);
  reg_wr(R_TIMER_DL + 4 * 5, now + 32'd5000);
  reg_wr(R_TIMER_DL + 4 * 8, now + 32'd5000);
  reg_wr(R_TIMER_ARM, 32'h0131);
  reg_expect(R_TIMER_ARM, 32'h0131, "timers 0, 4, 5 and 8 armed");

  core_enter_wfi(16'h0130, idle_at);
  wait_core_gated(4, 600, spent);
  wait_core_gated(5, 600, spent);
  wait_off(8, 3000, spent);
  check(core_is_gated(4) && core_is_gated(5), "cores 4 and 5 clock gated before the reset");
  check(dom_is_off(8), "core 8 off before the reset");

  // Reset pin low for about six reference cycles while NOW_STATUS is read
  // back to back, then an access in the first cycle after the pin rises.
  rec_clear_all();
  seen_invalid = 1'b0;
  #(ref_half / 2 + 211);
  i_ref_rst_n = 1'b0;
  for (int i = 0; i < 30; i++) begin
    apb_do(1'b0, R_NOW_STATUS, 32'h0, 4'h0, data, err);
    check(!err, "NOW_STATUS read during the always-on reset completes");
    if (!data[0]) seen_invalid = 1'b1;
  end
  #(CLK_HALF / 3);
  i_ref_rst_n = 1'b1;
  rel_tick    = model_ticks;
  apb_do(1'b0, R_NOW_STATUS, 32'h0, 4'h0, data, err);
  check(!err && u_apb.last_wait == 0,
        "access in the first cycle after the always-on reset completes with no wait");
  note($sformatf("NOW_STATUS in the first cycle after the always-on reset: %0d", data[0]));

  spent = 0;
  do begin
    reg_rd(R_NOW_STATUS, data);
    if (!data[0]) seen_invalid = 1'b1;
    spent++;
  end while (!data[0] && spent < 500);
  check(seen_invalid, "NOW_STATUS.VALID reads 0 during the restart");
  check(data[0] === 1'b1, "NOW_STATUS.VALID returns to 1 after the restart");
  reg_rd(R_NOW, now);
  check(now <= 32'(model_ticks - rel_tick + 2), $sformatf(
        "NOW restarted from 0 (reads %0d, %0d ticks since release)", now, model_ticks - rel_tick));

  // Every armed timer fired
  wait_cycles(100);
  reg_expect(R_TIMER_ARM, 32'h0, "every armed timer fired and cleared its arm bit");
  c4_on = rec_find(4, 0, ST_CLK_1, 0);
  c5_on = rec_find(5, 0, ST_CLK_1, 0);
  c8_on = rec_find(8, 0, ST_SEG_ON, 0);
  check(c4_on >= 0, "timer 4 fire woke core 4 from clock gate");
  check(c5_on >= 0, "timer 5 fire woke core 5 from clock gate");
  check(c8_on >= 0, "timer 8 fire woke core 8 from off");

  // Interrupt and log
  reg_rd(R_IRQ_STATUS, data);
  check(data[IRQ_AON_RST] === 1'b1, "IRQ_STATUS.AON_RST set by the always-on reset");
  check(o_irq === 1'b1, "o_irq raised for AON_RST");
  log_collect(27);
  check(log_n >= 1 && log_codes[0] == EVT_AON_RESET, $sformatf(
        "AON_RESET event logged for the package (%0d package entries, first code %0d)",
        log_n,
        (log_n > 0) ? log_codes[0] : 0
        ));
  reg_wr(R_IRQ_STATUS, 32'h1 << IRQ_AON_RST);
  wait_cycles(2);
  check(o_irq === 1'b0, "o_irq falls once AON_RST is cleared");
endtask

// =============================================================================
// Package sleep
// =============================================================================
// Every domain is taken off: cluster 0 idles in always mode (the other
// clusters are off since boot), the LLC follows, the I/O domain is released
// and the fabric follows. The package sleep sequence must then drop the
// control clock request. Waits run on the reference clock, because the
// control clock stops.
task automatic wait_ref(input int n);
  repeat (n) @(posedge i_ref_clk);
endtask

task automatic package_to_sleep(input string what, output logic asleep);
  int spent;
  int idle_at;
  set_modes(MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS);
  reg_wr(R_POLICY_DELAY, 32'h0002_0040);
  reg_wr(R_PKG_CTRL, 32'h1);
  wake_cores(16'h000E, what);
  core_enter_wfi(16'h000F, idle_at);
  wait_off(DOM_LLC, 8000, spent);
  check(dom_is_off(DOM_LLC), $sformatf("%s: LLC off once every cluster is off", what));
  reg_wr(R_DOM_OFF, 32'h1 << DOM_IO);
  spent = 0;
  while (!(o_clk_req === 1'b0 && i_clk_ready === 1'b0) && spent < 600) begin
    wait_ref(1);
    spent++;
  end
  for (int d = 0; d < N_DOM; d++) check(dom_is_off(d), $sformatf("%s: domain %0d off", what, d));
  asleep = (o_clk_req === 1'b0 && i_clk_ready === 1'b0);
  check(asleep, $sformatf(
        "%s: package sleep drops the control clock request and the clock stops", what));
  measure($sformatf("%s_sleep_ref_cycles", what), spent);
  wait_ref(20);
endtask

// Control reset alone while the package sleeps, with no wake pending: the
// control clock must be requested again and the boot domains brought up.
task automatic t_pkg_sleep_reset();
  logic asleep;
  int   spent;
  wait_boot("pkg_sleep_reset");
  package_to_sleep("pkg_sleep_reset", asleep);
  #(ref_half / 2 + 113);
  i_rst_n = 1'b0;
  wait_ref(3);
  #(ref_half / 3);
  i_rst_n = 1'b1;
  spent   = 0;
  while (!(o_clk_req === 1'b1 && i_clk_ready === 1'b1) && spent < 500) begin
    wait_ref(1);
    spent++;
  end
  check(o_clk_req === 1'b1 && i_clk_ready === 1'b1,
        "control reset during package sleep raises the control clock request");
  wait_boot("boot after a control reset in package sleep");
  check_after_ctl_reset("pkg_sleep_reset");
endtask

// APB read of ID while the package sleeps: PSEL is a wake for the always-on
// part, and the transfer must complete with the right data once the clock
// runs again.
task automatic t_pkg_sleep_apb();
  logic        asleep;
  logic [31:0] data;
  logic        err;
  wait_boot("pkg_sleep_apb");
  package_to_sleep("pkg_sleep_apb", asleep);
  apb_do(1'b0, R_ID, 32'h0, 4'h0, data, err);
  check(!err, "read during package sleep completes without PSLVERR");
  check_eq("read during package sleep returns ID", 32'h504E_0100, data);
  measure("pkg_sleep_apb_wait_cycles", u_apb.last_wait);
  check(o_clk_req === 1'b1, "the read woke the package (clock requested)");
endtask
