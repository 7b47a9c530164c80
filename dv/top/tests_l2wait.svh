// =============================================================================
// tests_l2wait.svh : L2 clock while it waits for clock-gated cores
// =============================================================================

import pnc_qual_energy_pkg::*;

localparam int LW_CLUSTER = 1;
localparam int LW_L2 = DOM_L2_0 + LW_CLUSTER;
localparam int LW_WINDOW = 400;

// Waits until the L2 reads N_ISO; returns the cycle of the read, or -1
task automatic lw_wait_iso(input int max_reads, output int at);
  int st;
  int n;
  n = 0;
  do begin
    read_dom_state(LW_L2, st);
    n++;
  end while (st != SEQ_N_ISO && n < max_reads);
  at = (st == SEQ_N_ISO) ? cyc : -1;
endtask

// Window of the wait: the L2 is powered, out of isolation and clock
// stopped in every cycle, its cores stay clock gated, and the energy meter
// charges the window at the clock-gated rate of the L2
task automatic lw_check_wait(input int core, input string what);
  longint run0;
  longint cg0;
  longint off0;
  int     n_clk;
  int     n_bad;
  int     st;
  real    charged;
  real    expected;
  longint run1;
  longint cg1;
  longint off1;
  @(posedge clk_free);
  #1;
  run0  = u_qmeter.cyc_run[LW_L2];
  cg0   = u_qmeter.cyc_cg[LW_L2];
  off0  = u_qmeter.cyc_off[LW_L2];
  n_clk = 0;
  n_bad = 0;
  repeat (LW_WINDOW) begin
    @(posedge clk_free);
    #1;
    if (o_dom_clk_en[LW_L2] !== 1'b0) n_clk++;
    if (!dom_pg[LW_L2] || o_dom_iso[LW_L2] || o_dom_save_req[LW_L2] || o_l2_flush_req[LW_CLUSTER])
      n_bad++;
    for (int c = 4 * LW_CLUSTER; c < 4 * LW_CLUSTER + 4; c++) if (!core_is_gated(c)) n_bad++;
  end
  run1 = u_qmeter.cyc_run[LW_L2];
  cg1  = u_qmeter.cyc_cg[LW_L2];
  off1 = u_qmeter.cyc_off[LW_L2];
  check_eq($sformatf("%s: L2 %0d clock enable low in every cycle of the wait", what, LW_CLUSTER),
           0, n_clk);
  check_eq($sformatf("%s: L2 powered, not isolated, no save or flush, cores clock gated", what), 0,
           n_bad);
  read_dom_state(LW_L2, st);
  check_eq($sformatf("%s: L2 still in N_ISO after the window", what), SEQ_N_ISO, st);

  // Energy of the window by the model's accounting
  check_eq($sformatf("%s: meter counts no running cycle of the L2", what), 0, run1 - run0);
  check_eq($sformatf("%s: meter counts no off cycle of the L2", what), 0, off1 - off0);
  charged = (p_run(CLASS_L2) * real'(run1 - run0) + p_cg(CLASS_L2) * real'(cg1 - cg0))
      / real'(CLK_PER_TICK);
  expected = cost_cg(CLASS_L2, real'(LW_WINDOW) / real'(CLK_PER_TICK));
  measure($sformatf("l2wait_clock_core%0d_window_meu", core), int'(1000.0 * charged));
  check(charged > expected - 0.001 && charged < expected + 0.001, $sformatf(
        "%s: the wait is charged %0.3f eu, the model's clock-gated charge is %0.3f eu", what,
        charged, expected));
endtask

// =============================================================================
// Test: l2wait_clock
// =============================================================================
// Cluster 1 runs in moving-average mode with a core fallback factor of 0
// (infinite) and an L2 factor of 1/16, so its cores stay clock gated while
// the L2 flushes, saves and waits in N_ISO for them. The L2 clock must stay
// off over the wait, which the energy meter must charge at the L2's
// clock-gated rate. Each core in turn is then woken from clock gate, and
// its clock enable must rise within 6 cycles of its interrupt at the pin,
// with the L2's at or before it.
task automatic t_l2wait_clock();
  string what;
  int    iso_at;
  int    irq_at;
  int    clk_at;
  int    l2_at;
  int    idle_at;
  int    spent;
  int    n;

  wait_boot("l2wait_clock");
  set_modes(MODE_ALWAYS, MODE_MAVG, MODE_ALWAYS, MODE_ALWAYS);
  reg_wr(R_POLICY_CTRL, 32'h0001_0020);
  cluster_up(LW_CLUSTER, "l2wait_clock");
  qmeter_en = 1'b1;

  for (int c = 4 * LW_CLUSTER; c < 4 * LW_CLUSTER + 4; c++) begin
    what = $sformatf("l2wait_clock core %0d", c);
    l2_dirty_en[LW_CLUSTER] = 1'b1;
    wait_cycles(100);
    l2_dirty_en[LW_CLUSTER] = 1'b0;
    core_enter_wfi(N_CORE'(16'hF << (4 * LW_CLUSTER)), idle_at);
    lw_wait_iso(3000, iso_at);
    check(iso_at > 0, $sformatf("%s: L2 %0d flushed, saved and waits in N_ISO", what, LW_CLUSTER));
    if (iso_at < 0) return;
    check_eq($sformatf("%s: L2 %0d holds no dirty line", what, LW_CLUSTER), 0, l2_dirty[LW_CLUSTER]);
    wait_cycles(4);
    lw_check_wait(c, what);

    // Wake of one core from clock gate
    raise_irq(c, irq_at);
    clk_at = -1;
    l2_at  = -1;
    n      = 0;
    while (clk_at < 0 && n < 50) begin
      @(posedge i_clk);
      #1;
      n++;
      if (l2_at < 0 && o_dom_clk_en[LW_L2]) l2_at = cyc;
      if (o_dom_clk_en[c]) clk_at = cyc;
    end
    check(clk_at > 0, $sformatf("%s: clock enable back after the wake", what));
    check_le($sformatf("%s: clock enable within 6 cycles of the interrupt", what), 6,
             clk_at - irq_at);
    check(l2_at > 0 && l2_at <= clk_at, $sformatf(
          "%s: L2 clock enable at cycle %0d, no later than the core's at %0d", what, l2_at,
          clk_at));
    measure($sformatf("l2wait_clock_core%0d_wake_cycles", c), clk_at - irq_at);
    wait_running_mask((N_DOM'(1) << c) | (N_DOM'(1) << LW_L2), 2000, spent);
    check(spent < 2000, $sformatf("%s: core and L2 running again", what));
    wait_cycles(8);
    i_core_irq[c] = 1'b0;

    // The other cores were never woken, so they are released for the next round
    wake_cores(N_CORE'(16'hF << (4 * LW_CLUSTER)) & ~(N_CORE'(1) << c), what);
    wait_cycles(40);
  end
  qmeter_en = 1'b0;
endtask
