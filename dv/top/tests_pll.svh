// =============================================================================
// tests_pll.svh : PLL lock timeouts on a cluster PLL
// =============================================================================

// =============================================================================
// Helpers
// =============================================================================
localparam int PLL_TEST_LIMIT = 8;
localparam int PLL_TEST_CLUSTER = 1;
localparam int PLL_TEST_PLL = PLL_CL0 + PLL_TEST_CLUSTER;
localparam int PLL_TEST_RAIL = RAIL_CL0 + PLL_TEST_CLUSTER;
localparam int PLL_TEST_L2 = DOM_L2_0 + PLL_TEST_CLUSTER;

// Update high with the lock low until the timeout drops it: two synchronizer
// cycles, the PLL_ACK cycle that sees the lock low, and 16 x L + 1 cycles
// of PLL_LOCK
localparam int PLL_TEST_UPDATE_WAIT = 16 * PLL_TEST_LIMIT + 4;

// Enable rise to the rail request that the engine raises from IDLE after
// EN_LOCK has timed out
localparam int PLL_TEST_ENABLE_TO_RAIL = 16 * PLL_TEST_LIMIT + 2;

// Lock rise at the pin to the update that follows, through two synchronizer
// cycles and the IDLE step
localparam int PLL_TEST_LOCK_TO_UPDATE = 3;

// Lock rise after an update to the update fall and to the lowering request
localparam int PLL_TEST_LOCK_TO_DROP = 3;
localparam int PLL_TEST_LOCK_TO_LOWER = 4;

// Pin watch of the rest of the die while one PLL fails
logic pll_watch_on;
logic [N_DOM-1:0] pll_watch_keep;
logic [N_DOM-1:0] pll_watch_dropped;
logic [N_DOM-1:0] pll_watch_clk_seen;
logic [N_PLL-1:0] pll_watch_update;
logic [N_PLL-1:0] pll_watch_en_fell;
logic [N_RAIL-1:0] pll_watch_request;
logic [15:0] pll_watch_relocks[N_PLL];

task automatic pll_watch_clear();
  pll_watch_dropped  = '0;
  pll_watch_clk_seen = '0;
  pll_watch_update   = '0;
  pll_watch_en_fell  = '0;
  pll_watch_request  = '0;
  for (int p = 0; p < N_PLL; p++) pll_watch_relocks[p] = pll_relocks[p];
endtask

task automatic pll_watch_run();
  logic [N_PLL-1:0] en_q;
  pll_watch_clear();
  en_q = o_pll_en;
  while (pll_watch_on) begin
    @(posedge i_clk);
    #1;
    pll_watch_dropped  = pll_watch_dropped | (pll_watch_keep & ~o_dom_clk_en);
    pll_watch_clk_seen = pll_watch_clk_seen | o_dom_clk_en;
    pll_watch_update   = pll_watch_update | o_pll_update;
    pll_watch_en_fell  = pll_watch_en_fell | (en_q & ~o_pll_en);
    pll_watch_request  = pll_watch_request | o_rail_req;
    en_q               = o_pll_en;
  end
endtask

// Waits for a pin to reach a level; at is the first cycle at that level, or -1
task automatic pll_wait_lock(input int p, input logic level, input int max_cycles, output int at);
  int n;
  n = 0;
  while (i_pll_lock[p] !== level && n < max_cycles) begin
    @(posedge i_clk);
    #1;
    n++;
  end
  at = (i_pll_lock[p] === level) ? cyc : -1;
endtask

task automatic pll_wait_update(input int p, input logic level, input int max_cycles, output int at);
  int n;
  n = 0;
  while (o_pll_update[p] !== level && n < max_cycles) begin
    @(posedge i_clk);
    #1;
    n++;
  end
  at = (o_pll_update[p] === level) ? cyc : -1;
endtask

// Word of PLL p in the PLL_FREQ registers
task automatic pll_read_word(input int p, output logic [FREQ_W-1:0] word);
  logic [31:0] data;
  reg_rd(R_PLL_FREQ0 + 4 * (p / 2), data);
  word = (p % 2 == 1) ? data[16+:FREQ_W] : data[0+:FREQ_W];
endtask

// VID of rail r in the RAIL_VID registers
task automatic pll_read_vid(input int r, output logic [VID_W-1:0] vid);
  logic [31:0] data;
  reg_rd(R_RAIL_VID0 + 4 * (r / 4), data);
  vid = data[8*(r%4)+:VID_W];
endtask

// Clock-gated wake of core c, after a WFI in mode never when enter is set;
// the clock must return within the 6-cycle target without waiting for the PLL
task automatic pll_clock_gate_wake(input int c, input logic enter, input string what);
  int idle_at;
  int irq_at;
  int clk_at;
  int spent;
  if (enter) core_enter_wfi(N_CORE'(1) << c, idle_at);
  wait_core_gated(c, 600, spent);
  check(core_is_gated(c), $sformatf("%s: core %0d clock gated", what, c));
  wait_cycles(20);
  raise_irq(c, irq_at);
  wait_clk_en(c, 50, clk_at);
  check_le($sformatf("%s: core %0d clock back within 6 cycles of its interrupt", what, c), 6,
           clk_at - irq_at);
  wait_running_mask(N_DOM'(1) << c, 100, spent);
  check(dom_running(c), $sformatf("%s: core %0d running again", what, c));
  wait_cycles(4);
  i_core_irq[c] = 1'b0;
  wait_cycles(8);
endtask

// The other clusters kept their clocks, PLLs and rails; so did the uncore
// unless follow is set, in which case it may follow the failing cluster
task automatic pll_check_others(input logic follow, input string what);
  logic [ N_PLL-1:0] others_pll;
  logic [N_RAIL-1:0] others_rail;
  others_pll  = ~(N_PLL'(1) << PLL_TEST_PLL);
  others_rail = ~(N_RAIL'(1) << PLL_TEST_RAIL);
  if (follow) begin
    others_pll[PLL_UNCORE] = 1'b0;
    others_rail[RAIL_SOC]  = 1'b0;
  end
  check_eq($sformatf("%s: no clock of the watched domains of other clusters fell", what), '0,
           pll_watch_dropped);
  check_eq($sformatf("%s: no other PLL updated", what), '0, pll_watch_update & others_pll);
  check_eq($sformatf("%s: no PLL enable fell", what), '0, pll_watch_en_fell);
  check_eq($sformatf("%s: no other rail requested", what), '0, pll_watch_request & others_rail);
  for (int p = 0; p < N_PLL; p++) begin
    if (others_pll[p])
      check_eq($sformatf("%s: PLL %0d model relock count unchanged", what, p), pll_watch_relocks[p],
               pll_relocks[p]);
  end
  for (int l = 0; l < N_PLL; l++) begin
    if (l != PLL_TEST_PLL)
      check_eq($sformatf("%s: checker saw no timeout on PLL %0d", what, l), 0,
               u_chk.pll_timeouts[l]);
  end
  for (int d = 0; d < N_DOM; d++) begin
    if (pll_watch_keep[d])
      check(dom_running(d), $sformatf("%s: domain %0d still running", what, d));
  end
endtask

// =============================================================================
// Test: pll_update_timeout
// =============================================================================
// Clusters 1 and 2 run with core activity and dirty lines. Core 6 is power
// gated and core 5 clock gated in mode never. PLL 1 is lowered from P-state
// 4 to 2 while its model withholds the lock after the update. The update
// must fall 16 x TIMEOUT3.PLL + 4 cycles after the lock fell at the pin,
// with TO_PLL logged by source 27 and the TIMEOUT interrupt. While the PLL
// is lost, cores 4 and L2 1 keep their clocks, clock-gated wakes of cores 5
// and 7 do not wait for it, the exit of core 6 waits in X_CLK, PLL_FREQ
// shows the new word, the rail is not lowered and no update is raised. Once
// the lock returns, the PLL is updated again to the same word three cycles
// after the lock rise, core 6 runs five cycles after the lock of that
// update, and the rail is lowered four cycles after it. A normal raise back
// to P-state 4 then completes. Clusters 0 and 2 and the uncore are never
// touched.
task automatic t_pll_update_timeout();
  localparam int P = PLL_TEST_PLL;
  localparam int R = PLL_TEST_RAIL;
  string              what;
  logic  [      31:0] data;
  logic  [FREQ_W-1:0] word;
  logic  [ VID_W-1:0] vid;
  int                 spent;
  int                 update_at;
  int                 fall_at;
  int                 drop_at;
  int                 lock_at;
  int                 update2_at;
  int                 lock2_at;
  int                 drop2_at;
  int                 clock_at;
  int                 lower_at;
  int                 st;
  int                 idle_at;
  int                 irq_at;
  what = "pll_update_timeout";

  wait_boot(what);
  reg_wr(R_TIMEOUT3, {16'(PLL_TEST_LIMIT), 16'h1000});
  cluster_up(1, what);
  cluster_up(2, what);
  for (int c = 4; c < 12; c++) core_act_rate[c] = 8'd64;
  l2_dirty_en[1] = 1'b1;
  l2_dirty_en[2] = 1'b1;
  for (int k = 0; k < N_PLL; k++) pst_req[k] = 3'd4;
  check(o_pll_en[P] && i_pll_lock[P] && o_pll_freq[P] == pst_word(P, 4),
        "PLL 1 enabled and locked at the word of P-state 4");
  check_eq("CL1 regulator at the need of P-state 4", tbl_vid_u[P][4], rail_vout[R]);

  // Core 6 power gated, core 5 clock gated
  set_modes(MODE_FIXED, MODE_ALWAYS, MODE_FIXED, MODE_FIXED);
  core_enter_wfi(16'h0040, idle_at);
  wait_off(6, 6000, spent);
  check(dom_is_off(6), "core 6 power gated in mode always");
  set_modes(MODE_FIXED, MODE_NEVER, MODE_FIXED, MODE_FIXED);
  core_enter_wfi(16'h0020, idle_at);
  wait_core_gated(5, 600, spent);
  check(core_is_gated(5), "core 5 clock gated in mode never");
  wait_cycles(40);

  reg_wr(R_LOG_CTRL, 32'h1);
  reg_wr(R_IRQ_STATUS, 32'h3FF);
  reg_wr(R_IRQ_ENABLE, 32'h1 << C2_IRQ_TIMEOUT);

  // A wake of core 6 has no bound while its PLL is lost
  wake_chk_mask[6] = 1'b1;
  pll_watch_keep = N_DOM'(1) << DOM_CORE0 | N_DOM'(16'h0F10) | N_DOM'(1) << DOM_L2_0
            | N_DOM'(1) << PLL_TEST_L2 | N_DOM'(1) << (DOM_L2_0 + 2) | N_DOM'(1) << DOM_LLC
            | N_DOM'(1) << DOM_FABRIC;
  pll_watch_on = 1'b1;
  fork
    pll_watch_run();
    begin
      // Update whose lock never returns
      pll_withhold[P] = 1'b1;
      pst_req[P] = 3'd2;
      pstate_write(what);
      pll_wait_update(P, 1'b1, 40, update_at);
      check(update_at >= 0, "PLL 1 update raised for P-state 2");
      check_eq("update word is the word of P-state 2", pst_word(P, 2), o_pll_freq[P]);
      pll_wait_lock(P, 1'b0, 20, fall_at);
      check(fall_at >= 0, "PLL model drops its lock for the update");
      check(pll_withheld[P] === 1'b1, "PLL model withholds the relock of this update");
      pll_wait_update(P, 1'b0, PLL_TEST_UPDATE_WAIT + 40, drop_at);
      check(drop_at >= 0, "PLL 1 update dropped without a relock");
      check_eq("update high 16 x TIMEOUT3.PLL + 4 cycles after the lock fell", PLL_TEST_UPDATE_WAIT,
               drop_at - fall_at);
      check(o_pll_en[P] === 1'b1 && i_pll_lock[P] === 1'b0,
            "PLL 1 stays enabled and unlocked after the timeout");

      // Cluster traffic while the PLL is lost
      pll_clock_gate_wake(5, 1'b0, what);
      pll_clock_gate_wake(7, 1'b1, what);
      pll_clock_gate_wake(7, 1'b1, what);
      raise_irq(6, irq_at);
      spent = 0;
      while (!dom_pg[6] && spent < 600) begin
        @(posedge i_clk);
        #1;
        spent++;
      end
      check(dom_pg[6], "core 6 switched on for its exit");
      wait_cycles(300);
      read_dom_state(6, st);
      check_eq("core 6 waits in X_CLK while PLL 1 is lost", SEQ_X_CLK, st);
      check(!pll_watch_clk_seen[6], "core 6 clock never enabled while PLL 1 is lost");
      check(o_pll_update[P] === 1'b0 && o_pll_en[P] === 1'b1,
            "no PLL 1 update while its lock is low");
      check(!pll_watch_request[R], "CL1 rail not lowered while PLL 1 is lost");
      pll_read_word(P, word);
      check_eq("PLL_FREQ shows the word of the timed-out update", pst_word(P, 2), word);
      pll_read_vid(R, vid);
      check_eq("RAIL_VID keeps CL1 at the need of P-state 4", tbl_vid_u[P][4], vid);

      // Log and interrupt of the timeout
      reg_rd(R_IRQ_STATUS, data);
      check(data[C2_IRQ_TIMEOUT] === 1'b1, "IRQ_STATUS.TIMEOUT set by TO_PLL");
      check(o_irq === 1'b1, "o_irq raised for TIMEOUT");
      c2_log_read();
      check_eq("one TO_PLL logged by source 27", 1, c2_log_count(EVT_TO_PLL, C2_SRC_PKG));
      check_eq("nothing else logged by source 27", 1, c2_log_src_count(C2_SRC_PKG));
      check_eq("no TO_READY logged by core 6", 0, c2_log_count(EVT_TO_READY, 6));
      c2_check_time(c2_log_find(EVT_TO_PLL, C2_SRC_PKG), drop_at - 2, drop_at + LOG_ARB + 4, 0,
                    "TO_PLL");
      for (int d = 0; d < N_DOM; d++) begin
        if (d == 0 || (d >= 8 && d < 12) || d == DOM_L2_0 || d == DOM_L2_0 + 2)
          check_eq($sformatf("no event of domain %0d", d), 0, c2_log_src_count(d));
      end
      check(u_chk.pll_timeouts[P] == 1, "the checker saw one PLL 1 timeout");

      // Recovery with the model back in normal mode
      pll_withhold[P] = 1'b0;
      pll_wait_lock(P, 1'b1, 2 * int'(pll_lock_cycles[P]) + 20, lock_at);
      check(lock_at >= 0, "PLL 1 locks once the model is released");
      pll_wait_update(P, 1'b1, 20, update2_at);
      check(update2_at >= 0, "lost PLL 1 updated again");
      check_eq("update raised three cycles after the lock rose", PLL_TEST_LOCK_TO_UPDATE,
               update2_at - lock_at);
      check_eq("the new update asks for the same word", pst_word(P, 2), o_pll_freq[P]);
      pll_wait_lock(P, 1'b0, 20, spent);
      pll_wait_lock(P, 1'b1, 2 * int'(pll_lock_cycles[P]) + 20, lock2_at);
      check(lock2_at >= 0, "PLL 1 relocks for the new update");
      clock_at = -1;
      drop2_at = -1;
      lower_at = -1;
      spent    = 0;
      while ((clock_at < 0 || drop2_at < 0 || lower_at < 0) && spent < 40) begin
        if (clock_at < 0 && o_dom_clk_en[6]) clock_at = cyc;
        if (drop2_at < 0 && !o_pll_update[P]) drop2_at = cyc;
        if (lower_at < 0 && o_rail_req[R]) begin
          lower_at = cyc;
          check_eq("CL1 lowered to the need of P-state 2", tbl_vid_u[P][2], o_rail_vid[R]);
        end
        @(posedge i_clk);
        #1;
        spent++;
      end
      check_eq("update falls three cycles after the relock", PLL_TEST_LOCK_TO_DROP,
               drop2_at - lock2_at);
      check_eq("core 6 clock enabled five cycles after the relock", HS_UPDATE_LOCK_TO_CLK,
               clock_at - lock2_at);
      check_eq("CL1 lowered four cycles after the relock", PLL_TEST_LOCK_TO_LOWER,
               lower_at - lock2_at);
      wait_running_mask(N_DOM'(1) << 6, 400, spent);
      check(dom_running(6), "core 6 runs after the recovery");
      i_core_irq[6] = 1'b0;
      c2_wait_rail_req(R, 1'b0, 2000, spent);
      wait_cycles(8);
      pll_read_vid(R, vid);
      check_eq("RAIL_VID shows CL1 at the need of P-state 2", tbl_vid_u[P][2], vid);

      // A normal update afterwards
      pst_req[P] = 3'd4;
      pstate_write(what);
      wait_pll_word(P, pst_word(P, 4), 3000, spent);
      check(spent < 3000, "PLL 1 raised back to P-state 4 in normal mode");
      check_eq("CL1 regulator at the need of P-state 4 again", tbl_vid_u[P][4], rail_vout[R]);
      wait_cycles(8);
      pll_watch_on = 1'b0;
    end
  join
  wake_chk_mask[6] = 1'b0;

  pll_check_others(1'b0, what);
  check_eq("the checker saw one PLL 1 timeout in all", 1, u_chk.pll_timeouts[P]);
  c2_log_read();
  check_eq("no further TO_PLL", 0, c2_log_count(EVT_TO_PLL, C2_SRC_PKG));
  check_eq("RUNNING logged by core 6 after the recovery", 1, c2_log_count(C2_EVT_RUNNING, 6));
  check_eq("no TO_READY", 0, c2_log_count(EVT_TO_READY, 6));
  reg_expect(R_DOM_FAULT, 32'h0, "no domain faulted");
  for (int c = 4; c < 12; c++) check(dom_running(c), $sformatf("core %0d running at the end", c));
  for (int c = 4; c < 12; c++) i_core_irq[c] = 1'b0;
endtask

// =============================================================================
// Test: pll_enable_timeout
// =============================================================================
// Cluster 2 runs with core activity and dirty lines while cluster 1 has been
// off since reset, with its rail at the floor and PLL 1 disabled. Core 4
// wakes while the PLL 1 model withholds the lock of its enable. The rail is
// raised, the PLL enabled, and P-state 6 is requested while the enable
// waits. EN_LOCK must time out 16 x TIMEOUT3.PLL cycles after the enable
// rose, which the pins show as the rail request for P-state 6 two cycles
// later, with TO_PLL logged and the TIMEOUT interrupt. The PLL stays enabled
// at its old word, and L2 1 and core 4 wait in X_CLK with their clocks off.
// Once the lock returns, readiness holds for one cycle before the update to
// P-state 6 is raised, so L2 1 takes its clock four cycles after the lock
// rise, and core 4 five cycles after the lock of the update. A normal
// lowering back to P-state 4 then completes. With LLC follow set, the
// uncore PLL follows the P-state 6 request of cluster 1 and returns with
// it. Clusters 0 and 2 are never touched.
task automatic t_pll_enable_timeout();
  localparam int P = PLL_TEST_PLL;
  localparam int R = PLL_TEST_RAIL;
  string              what;
  logic  [      31:0] data;
  logic  [FREQ_W-1:0] word;
  logic  [ VID_W-1:0] vid;
  int                 spent;
  int                 irq_at;
  int                 enable_at;
  int                 request_at;
  int                 lock_at;
  int                 update_at;
  int                 lock2_at;
  int                 l2_clock_at;
  int                 core_clock_at;
  int                 st;
  what = "pll_enable_timeout";

  wait_boot(what);
  reg_wr(R_TIMEOUT3, {16'(PLL_TEST_LIMIT), 16'h1000});
  cluster_up(2, what);
  for (int c = 8; c < 12; c++) core_act_rate[c] = 8'd64;
  l2_dirty_en[2] = 1'b1;
  for (int k = 0; k < N_PLL; k++) pst_req[k] = 3'd4;
  check(!o_pll_en[P], "PLL 1 disabled while cluster 1 has been off since reset");
  check(dom_is_off(PLL_TEST_L2) && dom_is_off(4), "L2 1 and core 4 off");
  wait_cycles(40);

  reg_wr(R_LOG_CTRL, 32'h1);
  reg_wr(R_IRQ_STATUS, 32'h3FF);
  reg_wr(R_IRQ_ENABLE, 32'h1 << C2_IRQ_TIMEOUT);

  // A wake of core 4 has no bound while its PLL does not lock
  wake_chk_mask[4] = 1'b1;
  pll_watch_keep = N_DOM'(1) << DOM_CORE0 | N_DOM'(16'h0F00) | N_DOM'(1) << DOM_L2_0
            | N_DOM'(1) << (DOM_L2_0 + 2) | N_DOM'(1) << DOM_LLC | N_DOM'(1) << DOM_FABRIC;
  pll_watch_on = 1'b1;
  fork
    pll_watch_run();
    begin
      // Enable whose lock never comes
      pll_withhold[P] = 1'b1;
      raise_irq(4, irq_at);
      spent = 0;
      while (!o_pll_en[P] && spent < 3000) begin
        @(posedge i_clk);
        #1;
        spent++;
      end
      enable_at = cyc;
      check(o_pll_en[P] === 1'b1, "PLL 1 enabled for the exit of core 4");
      check(!o_rail_req[R], "CL1 regulator handshake over before the enable");
      check_eq("CL1 regulator at the need of P-state 4 at the enable", tbl_vid_u[P][4],
               rail_vout[R]);
      check_eq("PLL 1 enabled at the word of P-state 4", pst_word(P, 4), o_pll_freq[P]);
      wait_cycles(2);
      check(pll_withheld[P] === 1'b1, "PLL model withholds the lock of this enable");

      // P-state 6 while the enable waits
      pst_req[P] = 3'd6;
      pstate_write(what);
      check(cyc - enable_at < PLL_TEST_ENABLE_TO_RAIL - 8, "P-state 6 written inside EN_LOCK");
      c2_wait_rail_req(R, 1'b1, PLL_TEST_ENABLE_TO_RAIL + 40, request_at);
      check(request_at >= 0, "CL1 raised after the enable timed out");
      check_eq("rail request two cycles after the EN_LOCK timeout", PLL_TEST_ENABLE_TO_RAIL,
               request_at - enable_at);
      check_eq("CL1 request asks for the need of P-state 6", tbl_vid_u[P][6], o_rail_vid[R]);
      c2_wait_rail_req(R, 1'b0, 2000, spent);
      check(!o_rail_req[R], "CL1 raise acknowledged");

      // The uncore follows the requested word of cluster 1, not its PLL
      wait_pll_word(PLL_UNCORE, follow_word(4'b0111), 3000, spent);
      check(spent < 3000, "uncore PLL follows the P-state 6 request of cluster 1");
      check(o_pll_freq[PLL_UNCORE] == pst_word(P, 6), "follow word is the word of P-state 6");

      // PLL enabled and unlocked, cluster 1 waiting
      wait_cycles(300);
      check(o_pll_en[P] === 1'b1 && i_pll_lock[P] === 1'b0 && o_pll_update[P] === 1'b0,
            "PLL 1 stays enabled, unlocked and not updated after the timeout");
      check_eq("PLL 1 word unchanged while unlocked", pst_word(P, 4), o_pll_freq[P]);
      read_dom_state(PLL_TEST_L2, st);
      check_eq("L2 1 waits in X_CLK", SEQ_X_CLK, st);
      read_dom_state(4, st);
      check_eq("core 4 waits in X_CLK", SEQ_X_CLK, st);
      check(!pll_watch_clk_seen[PLL_TEST_L2] && !pll_watch_clk_seen[4],
            "L2 1 and core 4 clocks never enabled while PLL 1 is unlocked");
      pll_read_word(P, word);
      check_eq("PLL_FREQ shows the enabled word", pst_word(P, 4), word);
      pll_read_vid(R, vid);
      check_eq("RAIL_VID shows CL1 at the need of P-state 6", tbl_vid_u[P][6], vid);

      // Log and interrupt of the timeout
      reg_rd(R_IRQ_STATUS, data);
      check(data[C2_IRQ_TIMEOUT] === 1'b1, "IRQ_STATUS.TIMEOUT set by TO_PLL");
      check(o_irq === 1'b1, "o_irq raised for TIMEOUT");
      c2_log_read();
      check_eq("one TO_PLL logged by source 27", 1, c2_log_count(EVT_TO_PLL, C2_SRC_PKG));
      check_eq("nothing else logged by source 27", 1, c2_log_src_count(C2_SRC_PKG));
      check_eq("no TO_READY", 0, c2_log_count(EVT_TO_READY, PLL_TEST_L2) + c2_log_count(
               EVT_TO_READY, 4));
      c2_check_time(c2_log_find(EVT_TO_PLL, C2_SRC_PKG), request_at - 4, request_at + LOG_ARB + 2,
                    0, "TO_PLL");
      for (int d = 0; d < N_DOM; d++) begin
        if (d == 0 || (d >= 8 && d < 12) || d == DOM_L2_0 || d == DOM_L2_0 + 2)
          check_eq($sformatf("no event of domain %0d", d), 0, c2_log_src_count(d));
      end

      // Recovery with the model back in normal mode
      pll_withhold[P] = 1'b0;
      pll_wait_lock(P, 1'b1, 2 * int'(pll_lock_cycles[P]) + 20, lock_at);
      check(lock_at >= 0, "PLL 1 locks once the model is released");
      update_at   = -1;
      l2_clock_at = -1;
      spent       = 0;
      while ((update_at < 0 || l2_clock_at < 0) && spent < 20) begin
        @(posedge i_clk);
        #1;
        spent++;
        if (update_at < 0 && o_pll_update[P]) update_at = cyc;
        if (l2_clock_at < 0 && o_dom_clk_en[PLL_TEST_L2]) l2_clock_at = cyc;
      end
      check_eq("update to P-state 6 raised three cycles after the lock rose",
               PLL_TEST_LOCK_TO_UPDATE, update_at - lock_at);
      check_eq("the update asks for the word of P-state 6", pst_word(P, 6), o_pll_freq[P]);
      check_eq("L2 1 clock enabled four cycles after the lock rose", HS_ENABLE_LOCK_TO_CLK,
               l2_clock_at - lock_at);
      check(!o_dom_clk_en[4], "core 4 still waits while PLL 1 relocks");
      pll_wait_lock(P, 1'b0, 20, spent);
      pll_wait_lock(P, 1'b1, 2 * int'(pll_lock_cycles[P]) + 20, lock2_at);
      check(lock2_at >= 0, "PLL 1 relocks for the update");
      check(!o_dom_clk_en[4], "core 4 still waits until the update completes");
      wait_clk_en(4, 40, core_clock_at);
      check_eq("core 4 clock enabled five cycles after the relock", HS_UPDATE_LOCK_TO_CLK,
               core_clock_at - lock2_at);
      wait_running_mask(N_DOM'(1) << 4 | N_DOM'(1) << PLL_TEST_L2, 400, spent);
      check(dom_running(4) && dom_running(PLL_TEST_L2), "L2 1 and core 4 run after the recovery");
      i_core_irq[4] = 1'b0;

      // A normal update afterwards
      pst_req[P] = 3'd4;
      pstate_write(what);
      wait_pll_word(P, pst_word(P, 4), 3000, spent);
      check(spent < 3000, "PLL 1 lowered back to P-state 4 in normal mode");
      c2_wait_rail_req(R, 1'b1, 200, spent);
      c2_wait_rail_req(R, 1'b0, 2000, spent);
      wait_cycles(8);
      check_eq("CL1 regulator at the need of P-state 4 again", tbl_vid_u[P][4], rail_vout[R]);
      wait_pll_word(PLL_UNCORE, follow_word(4'b0111), 3000, spent);
      check_eq("uncore PLL back at the word of P-state 4", pst_word(PLL_UNCORE, 4),
               o_pll_freq[PLL_UNCORE]);
      pll_watch_on = 1'b0;
    end
  join
  wake_chk_mask[4] = 1'b0;

  pll_check_others(1'b1, what);
  check_eq("the uncore PLL updated exactly twice, up and back", 2,
           pll_relocks[PLL_UNCORE] - pll_watch_relocks[PLL_UNCORE]);
  check_eq("the checker saw no update timeout on PLL 1", 0, u_chk.pll_timeouts[P]);
  c2_log_read();
  check_eq("no further TO_PLL", 0, c2_log_count(EVT_TO_PLL, C2_SRC_PKG));
  check_eq("RUNNING logged by L2 1", 1, c2_log_count(C2_EVT_RUNNING, PLL_TEST_L2));
  check_eq("RUNNING logged by core 4", 1, c2_log_count(C2_EVT_RUNNING, 4));
  reg_expect(R_DOM_FAULT, 32'h0, "no domain faulted");
endtask

// =============================================================================
// Test: pll_ready_timeout
// =============================================================================
// Cluster 1 runs with core 6 power gated and TIMEOUT2.READY = 24. PLL 1 is
// lowered to P-state 2 while its model withholds the lock, and the update
// times out. Core 6 then wakes, switches on and waits in X_CLK until its
// readiness timeout holds it in X_HOLD with TO_READY logged, DOM_FAULT set
// and its clock never enabled. The lock then returns and PLL 1 is updated
// again, but core 6 stays held until firmware writes DOM_RETRY, after which
// it runs. Cluster 0 is never touched.
localparam int PLL_TEST_READY_LIMIT = 24;

task automatic t_pll_ready_timeout();
  localparam int P = PLL_TEST_PLL;
  localparam int C = 6;
  string what;
  logic [31:0] data;
  int spent;
  int idle_at;
  int irq_at;
  int fall_at;
  int drop_at;
  int on_at;
  int lock_at;
  int update_at;
  int st;
  what = "pll_ready_timeout";

  wait_boot(what);
  reg_wr(R_TIMEOUT3, {16'(PLL_TEST_LIMIT), 16'h1000});
  reg_wr(R_TIMEOUT2, {16'(PLL_TEST_READY_LIMIT), 16'h0100});
  cluster_up(1, what);
  for (int c = 4; c < 8; c++) core_act_rate[c] = 8'd64;
  l2_dirty_en[1] = 1'b1;
  for (int k = 0; k < N_PLL; k++) pst_req[k] = 3'd4;
  set_modes(MODE_FIXED, MODE_ALWAYS, MODE_FIXED, MODE_FIXED);
  core_enter_wfi(N_CORE'(1) << C, idle_at);
  wait_off(C, 6000, spent);
  check(dom_is_off(C), "core 6 power gated in mode always");
  wait_cycles(40);

  reg_wr(R_LOG_CTRL, 32'h1);
  reg_wr(R_IRQ_STATUS, 32'h3FF);
  wake_chk_mask[C] = 1'b1;
  pll_watch_keep = N_DOM'(1) << DOM_CORE0 | N_DOM'(16'h00B0) | N_DOM'(1) << DOM_L2_0
      | N_DOM'(1) << PLL_TEST_L2 | N_DOM'(1) << DOM_LLC | N_DOM'(1) << DOM_FABRIC;
  pll_watch_on = 1'b1;
  fork
    pll_watch_run();
    begin
      // Timed-out update
      pll_withhold[P] = 1'b1;
      pst_req[P] = 3'd2;
      pstate_write(what);
      pll_wait_update(P, 1'b1, 40, spent);
      pll_wait_lock(P, 1'b0, 20, fall_at);
      pll_wait_update(P, 1'b0, PLL_TEST_UPDATE_WAIT + 40, drop_at);
      check(fall_at >= 0 && drop_at >= 0, "PLL 1 update times out");
      check_eq("update high 16 x TIMEOUT3.PLL + 4 cycles after the lock fell", PLL_TEST_UPDATE_WAIT,
               drop_at - fall_at);

      // Exit of core 6 against the lost PLL
      raise_irq(C, irq_at);
      spent = 0;
      while ((i_dom_seg_ack[C] & seg_mask(
          C
      )) != seg_mask(
          C
      ) && spent < 600) begin
        @(posedge i_clk);
        #1;
        spent++;
      end
      on_at = cyc;
      check(spent < 600, "core 6 switched on for its exit");
      spent = 0;
      do begin
        reg_rd(R_DOM_FAULT, data);
        spent++;
      end while (!data[C] && spent < 16 * PLL_TEST_READY_LIMIT);
      check(data[C] === 1'b1, "core 6 faulted after its readiness timeout");
      read_dom_state(C, st);
      check_eq("core 6 held in X_HOLD", SEQ_X_HOLD, st);
      check(o_dom_iso[C] && !o_dom_rst_n[C] && !o_dom_clk_en[C],
            "core 6 isolated, in reset and clock off in X_HOLD");
      check(!pll_watch_clk_seen[C], "core 6 clock never enabled while PLL 1 is lost");
      c2_log_read();
      check_eq("one TO_READY logged by core 6", 1, c2_log_count(EVT_TO_READY, C));
      check_eq("one TO_PLL logged by source 27", 1, c2_log_count(EVT_TO_PLL, C2_SRC_PKG));
      // X_CLK starts once the last acknowledge is seen through the synchronizer
      c2_check_time(c2_log_find(EVT_TO_READY, C), on_at + 16 * PLL_TEST_READY_LIMIT + 1,
                    on_at + 16 * PLL_TEST_READY_LIMIT + LOG_ARB + 8, 0, "TO_READY");

      // Recovery of the PLL does not release the held exit
      pll_withhold[P] = 1'b0;
      pll_wait_lock(P, 1'b1, 2 * int'(pll_lock_cycles[P]) + 20, lock_at);
      pll_wait_update(P, 1'b1, 20, update_at);
      check(lock_at >= 0 && update_at >= 0, "lost PLL 1 locks and is updated again");
      check_eq("update raised three cycles after the lock rose", PLL_TEST_LOCK_TO_UPDATE,
               update_at - lock_at);
      wait_pll_word(P, pst_word(P, 2), 2 * int'(pll_lock_cycles[P]) + 40, spent);
      check(o_pll_update[P] === 1'b0 && i_pll_lock[P] === 1'b1, "PLL 1 relocked at P-state 2");
      wait_cycles(100);
      read_dom_state(C, st);
      check_eq("core 6 still held in X_HOLD without a retry", SEQ_X_HOLD, st);
      check(!pll_watch_clk_seen[C], "core 6 clock still off before the retry");

      // Retry
      reg_wr(R_DOM_RETRY, 32'h1 << C);
      wait_running_mask(N_DOM'(1) << C, 200, spent);
      check(dom_running(C), "core 6 runs after the retry");
      reg_expect(R_DOM_FAULT, 32'h0, "no domain faulted after the retry");
      i_core_irq[C] = 1'b0;
      wait_cycles(8);
      pll_watch_on = 1'b0;
    end
  join
  wake_chk_mask[C] = 1'b0;

  pll_check_others(1'b0, what);
  check_eq("the checker saw one PLL 1 timeout", 1, u_chk.pll_timeouts[P]);
  c2_log_read();
  check_eq("RUNNING logged by core 6 after the retry", 1, c2_log_count(C2_EVT_RUNNING, C));
  check_eq("no further timeout", 0, c2_log_count(EVT_TO_READY, C) + c2_log_count(
           EVT_TO_PLL, C2_SRC_PKG));
endtask
