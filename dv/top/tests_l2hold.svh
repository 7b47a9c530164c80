// =============================================================================
// tests_l2hold.svh : L2 events after a firmware hold, an abort or a core fault
// =============================================================================

// =============================================================================
// Common steps
// =============================================================================
localparam int LH_CLUSTER = 1;
localparam int LH_L2 = DOM_L2_0 + LH_CLUSTER;
localparam int LH_CORE0 = 4 * LH_CLUSTER;
localparam logic [N_CORE-1:0] LH_CORES = N_CORE'(16'hF << (4 * LH_CLUSTER));

// Bound from the release to the L2 clock stop: the decision target of 96
// cycles, then one N_HOLD and one N_CLKGATE cycle before the clock enable
// reads low at the pin.
localparam int LH_CLK_STOP = 96 + 4;

// Cycle in which the clock enable of domain d reads low, or -1 if it never does
task automatic lh_wait_clk_stop(input int d, input int max_cycles, output int at);
  int n;
  n  = 0;
  at = -1;
  while (n < max_cycles) begin
    if (o_dom_clk_en[d] === 1'b0) begin
      at = cyc;
      break;
    end
    @(posedge i_clk);
    #1;
    n++;
  end
endtask

task automatic lh_expect_state(input int d, input int expected, input string what);
  int st;
  read_dom_state(d, st);
  check_eq($sformatf("%s: DOM_STATE of dom %0d reads %s", what, d, state_name(expected)), expected,
           st);
endtask

task automatic lh_print_states(input string what);
  int st;
  for (int d = LH_CORE0; d < LH_CORE0 + 4; d++) begin
    read_dom_state(d, st);
    $display("  %s: dom %0d DOM_STATE %0d", what, d, st);
  end
  read_dom_state(LH_L2, st);
  $display("  %s: dom %0d DOM_STATE %0d", what, LH_L2, st);
endtask

// Waits for domain d to reach off and checks that it did
task automatic lh_expect_off(input int d, input int max_cycles, input string what);
  int spent;
  wait_off(d, max_cycles, spent);
  check(dom_is_off(d), $sformatf("%s: dom %0d reaches off within %0d cycles", what, d, max_cycles));
endtask

// Counts the cycles of a window in which the L2 is not running with every
// segment enabled
task automatic lh_l2_window(input int n, output int bad);
  bad = 0;
  repeat (n) begin
    @(posedge i_clk);
    #1;
    if (!dom_running(LH_L2) || (o_dom_seg_en[LH_L2] & seg_mask(LH_L2)) != seg_mask(LH_L2)) bad++;
  end
endtask

// Brings the L2 down by the only other route, a wake of one of its cores
// that then idles again, so that a run can go on after an L2 left up.
task automatic lh_recover(input int c, input string what);
  int spent;
  int at;
  note($sformatf("%s: L2 %0d brought down through a wake and WFI of core %0d", what, LH_CLUSTER, c));
  i_core_irq[c] = 1'b1;
  wait_running_mask(N_DOM'(1) << c, 4000, spent);
  wait_cycles(8);
  i_core_irq[c] = 1'b0;
  wait_cycles(4);
  core_enter_wfi(N_CORE'(1) << c, at);
  wait_off(c, 4000, spent);
  wait_off(LH_L2, 6000, spent);
  check(dom_is_off(LH_L2), $sformatf("%s: L2 %0d off after the recovery", what, LH_CLUSTER));
endtask

// Core software that enters WFI as soon as the core model takes it, which
// it does only once the quiesce acknowledge of the exit has fallen
task automatic lh_wfi_now(input int c, output int at);
  int n;
  @(posedge i_clk);
  #1;
  core_wfi[c] = 1'b1;
  n           = 0;
  while (i_core_idle[c] !== 1'b1 && n < 50) begin
    @(posedge i_clk);
    #1;
    n++;
  end
  core_wfi[c] = 1'b0;
  at          = cyc;
  check(i_core_idle[c] === 1'b1, $sformatf("core %0d idle pin high after WFI", c));
endtask

// Chain of model scenarios that matches the order steps recorded for domain
// d, from running to the given end
task automatic lh_chain(input int d, input logic to_off, output logic found);
  int n;
  n = 0;
  for (int i = 0; i < rec_n[d] && n < SEG_N; i++) begin
    if (is_order_step(rec_step[d][i])) begin
      seg_step[d][n] = rec_step[d][i];
      n++;
    end
  end
  seg_from_off[d] = 1'b0;
  chain_loaded(d, n, 1'b0, to_off, found);
endtask

// =============================================================================
// Test: l2_hold_release
// =============================================================================
// Cluster 1 runs in mode 1 with L2 1 held on by DOM_ON while its four cores
// idle and power off. The held wake keeps the cluster from starting an
// event, so the L2 stays in RUN. The release must start the event in the
// cycle it takes effect, and the L2 must then power down. The same must hold
// for a release that comes while the L2 is still in its exit from off, for
// which the event starts in its first cycle of RUN. A core wake then brings
// the L2 and the core back, and the core's WFI takes both down. Last, the
// L2 is held over four cores that stay clock gated in mode 0, and its
// release must lead to its own clock-gated wait.
localparam int LH_HOLD_WINDOW = 2000;
localparam int LH_EXIT_OFFSETS = 3;

task automatic lh_release_check(input int rel_at, input string what);
  int at;
  lh_wait_clk_stop(LH_L2, LH_CLK_STOP, at);
  check(at >= 0, $sformatf("%s: L2 %0d stops its clock within %0d cycles of the release", what,
                           LH_CLUSTER, LH_CLK_STOP));
  if (at >= 0) measure($sformatf("%s_release_to_clock_stop_cycles", what), at - rel_at);
  lh_expect_off(LH_L2, 3000, what);
endtask

task automatic t_l2_hold_release();
  int    idle_at;
  int    rel_at;
  int    run_at;
  int    spent;
  int    bad;
  int    gap;
  int    at;
  string what;
  what = "l2_hold_release";
  wait_boot(what);
  set_modes(MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS);
  cluster_up(LH_CLUSTER, what);

  // Hold, then the cores idle and power off
  reg_wr(R_DOM_ON, 32'h1 << LH_L2);
  wait_cycles(50);
  core_enter_wfi(LH_CORES, idle_at);
  for (int c = LH_CORE0; c < LH_CORE0 + 4; c++) lh_expect_off(c, 4000, what);
  lh_l2_window(LH_HOLD_WINDOW, bad);
  check_eq($sformatf("%s: cycles of the hold in which L2 %0d is not running", what, LH_CLUSTER), 0,
           bad);
  lh_expect_state(LH_L2, SEQ_RUN, what);

  // Release from RUN
  reg_wr(R_LOG_CTRL, 32'h1);
  rec_clear_all();
  reg_wr(R_DOM_OFF, 32'h1 << LH_L2);
  rel_at = cyc;
  lh_release_check(rel_at, what);
  if (dom_is_off(LH_L2)) begin
    compare_steps(LH_L2, 0, KIND_L2, SC_ENTRY, 0, 1'b0, {what, ", L2 entry after the release"});

    // GATED follows the off pins by the acknowledge synchronizers and the
    // log's round robin over its sources
    wait_cycles(LOG_ARB + 8);
    log_check(LH_L2, SC_ENTRY, 0, {what, ", L2 entry after the release"});
  end else begin
    lh_print_states(what);
    lh_recover(LH_CORE0, what);
  end

  // Release during the exit of the L2 from off, at several offsets
  for (int k = 0; k < LH_EXIT_OFFSETS; k++) begin
    what = $sformatf("l2_hold_release exit offset %0d", 12 * k);
    if (!dom_is_off(LH_L2)) break;
    rec_clear_all();
    reg_wr(R_DOM_ON, 32'h1 << LH_L2);
    wait_cycles(12 * k);
    reg_wr(R_DOM_OFF, 32'h1 << LH_L2);
    rel_at = cyc;
    check(!dom_running(LH_L2), $sformatf("%s: the release lands before the L2 runs", what));
    wait_running_mask(N_DOM'(1) << LH_L2, 2000, spent);
    check(dom_running(LH_L2), $sformatf("%s: L2 %0d completes its exit", what, LH_CLUSTER));
    run_at = cyc;
    measure($sformatf("l2_hold_release_exit%0d_release_to_running_cycles", 12 * k), run_at - rel_at);
    lh_release_check(run_at, $sformatf("l2_hold_release_exit%0d", 12 * k));
    for (int c = LH_CORE0; c < LH_CORE0 + 4; c++)
      check(dom_is_off(c), $sformatf("%s: core %0d stays off", what, c));
    if (!dom_is_off(LH_L2)) begin
      lh_print_states(what);
      lh_recover(LH_CORE0, what);
    end
  end

  // A core wake brings both back, and its WFI takes both down
  what = "l2_hold_release core wake";
  rec_clear_all();
  i_core_irq[LH_CORE0] = 1'b1;
  wait_running_mask((N_DOM'(1) << LH_CORE0) | (N_DOM'(1) << LH_L2), 4000, spent);
  check(dom_running(LH_CORE0) && dom_running(LH_L2), $sformatf(
        "%s: core %0d and L2 %0d run after the interrupt", what, LH_CORE0, LH_CLUSTER));
  wait_cycles(8);
  i_core_irq[LH_CORE0] = 1'b0;
  wait_cycles(4);
  core_enter_wfi(N_CORE'(1) << LH_CORE0, idle_at);
  lh_expect_off(LH_CORE0, 4000, what);
  lh_expect_off(LH_L2, 4000, what);
  gap = rec_find(LH_L2, 0, ST_CLK_0, 0) - rec_find(LH_CORE0, 0, ST_CLK_0, 0);
  check(rec_find(LH_L2, 0, ST_CLK_0, 0) > rec_find(LH_CORE0, 0, ST_CLK_0, 0), $sformatf(
        "%s: L2 %0d gates its clock only after core %0d (gap %0d)", what, LH_CLUSTER, LH_CORE0,
        gap));

  // Hold over four cores that stay clock gated in mode 0, whose own events
  // last. The release must start the cluster event, and the L2 must then
  // clock gate with its infinite wait.
  what = "l2_hold_release gated cores";
  set_modes(MODE_ALWAYS, MODE_NEVER, MODE_ALWAYS, MODE_ALWAYS);
  wake_cores(LH_CORES, what);
  reg_wr(R_DOM_ON, 32'h1 << LH_L2);
  wait_cycles(50);
  core_enter_wfi(LH_CORES, idle_at);
  for (int c = LH_CORE0; c < LH_CORE0 + 4; c++) begin
    wait_core_gated(c, 2000, spent);
    check(core_is_gated(c), $sformatf("%s: core %0d clock gated", what, c));
  end
  lh_l2_window(LH_HOLD_WINDOW, bad);
  check_eq($sformatf("%s: cycles of the hold in which L2 %0d is not running", what, LH_CLUSTER), 0,
           bad);
  reg_wr(R_DOM_OFF, 32'h1 << LH_L2);
  rel_at = cyc;
  lh_wait_clk_stop(LH_L2, LH_CLK_STOP, at);
  check(at >= 0, $sformatf("%s: L2 %0d stops its clock within %0d cycles of the release", what,
                           LH_CLUSTER, LH_CLK_STOP));
  if (at >= 0) measure("l2_hold_release_gated_release_to_clock_stop_cycles", at - rel_at);
  wait_cycles(200);
  lh_expect_state(LH_L2, SEQ_N_WAIT, what);
  check(dom_pg[LH_L2] && !o_dom_clk_en[LH_L2], $sformatf(
        "%s: L2 %0d powered with its clock stopped", what, LH_CLUSTER));

  // Interrupts end the wait of every core and of the L2
  for (int c = LH_CORE0; c < LH_CORE0 + 4; c++) i_core_irq[c] = 1'b1;
  wait_running_mask(N_DOM'(LH_CORES) | (N_DOM'(1) << LH_L2), 2000, spent);
  check(spent < 2000, $sformatf("%s: cores and L2 %0d run after their interrupts", what,
                                LH_CLUSTER));
  wait_cycles(8);
  for (int c = LH_CORE0; c < LH_CORE0 + 4; c++) i_core_irq[c] = 1'b0;
  wait_cycles(8);
endtask

// =============================================================================
// Test: l2_unwind_reidle
// =============================================================================
// All four cores of cluster 1 idle, and core 4 is woken while L2 1 is in one
// of its entry steps, the commit cycle included, so the L2 entry aborts.
// Core 4 then goes back to WFI at once: its interrupt is a one-cycle pulse,
// or it is held until the core runs and WFI follows 0 or 4 cycles later.
// However the abort and the new event meet, the L2 must power down after
// its cores. The landing of each wake is read from the L2's pin steps
// through the sequence model's chain search.
localparam int LH_REIDLE_N = 3;

function automatic string lh_reidle_name(input int v);
  case (v)
    0:       return "pulse";
    1:       return "WFI at once";
    default: return "WFI after 4 cycles";
  endcase
endfunction

function automatic logic lh_landed(input int target, input int scen, input int abort_at,
                                   input int gap);
  if (target == SEQ_N_CLKGATE || target == SEQ_N_WAIT)
    return scen == SC_ABORT && (abort_at == SEQ_N_CLKGATE || abort_at == SEQ_N_WAIT) &&
        ((target == SEQ_N_CLKGATE) == (gap == 1));
  if (target == SEQ_N_ISO)
    return (scen == SC_ABORT || scen == SC_PARK_WAKE || scen == SC_PARK_ABORT) &&
        abort_at == SEQ_N_ISO;
  if (target == SEQ_N_FLUSH)
    return (scen == SC_ABORT || scen == SC_ABORT_FLUSHED) && abort_at == SEQ_N_FLUSH;
  return scen == SC_ABORT && abort_at == target;
endfunction

task automatic lh_unwind_run(input int target, input int variant, output logic hit);
  int    spent;
  int                idle_at;
  int                a;
  int                k;
  int                anchor;
  int                adom;
  int                c4;
  int                gap;
  int                hold_st;
  logic              val;
  logic              found;
  logic [N_CORE-1:0] down;
  string             s;
  string             what;
  c4      = LH_CORE0;
  hold_st = -1;
  what    = $sformatf("wake in %s, %s", state_name(target), lh_reidle_name(variant));
  hit     = 1'b0;

  // Cluster running
  harness_defaults();
  down = '0;
  for (int c = LH_CORE0; c < LH_CORE0 + 4; c++) down[c] = !dom_running(c);
  if (down != '0) wake_cores(down, what);
  set_modes(MODE_FIXED,
            (target == SEQ_N_WAIT || target == SEQ_N_CLKGATE) ? MODE_FIXED : MODE_ALWAYS,
            MODE_FIXED, MODE_FIXED);

  // Anchor of the wake for the target step
  adom                     = LH_L2;
  anchor                   = P_SAVE_ACK;
  val                      = 1'b1;
  k                        = 0;
  l2_dirty_max[LH_CLUSTER] = DIRTY_W'(100);
  case (target)
    SEQ_N_HOLD: begin
      for (int c = LH_CORE0; c < LH_CORE0 + 4; c++) core_qdelay[c] = 16'd120;
      adom   = LH_CORE0 + 3;
      anchor = P_QREQ;
    end
    SEQ_N_CLKGATE: begin
      core_qdelay[LH_CORE0+3] = 16'd40;
      adom                    = LH_CORE0 + 3;
      anchor                  = P_QACK;
      k                       = 2;
    end
    SEQ_N_WAIT: begin
      anchor = P_CLK;
      val    = 1'b0;
      k      = 20;
    end
    SEQ_N_FLUSH: begin
      l2_flush_cycles[LH_CLUSTER] = 16'd8;
      anchor                      = P_FLUSH;
      k                           = 50;
    end
    SEQ_N_SAVE: begin
      dom_save_delay[LH_L2] = 16'd30;
      anchor                = P_SAVE;
    end
    SEQ_N_ISO: k = 2;
    SEQ_N_RST: k = 3;
    default: ;
  endcase
  l2_dirty_en[LH_CLUSTER] = 1'b1;
  wait_cycles((target == SEQ_N_FLUSH) ? 250 : 60);
  l2_dirty_en[LH_CLUSTER] = 1'b0;

  // Idle, then the wake of core 4
  rec_clear_all();
  core_enter_wfi(LH_CORES, idle_at);
  wait_probe(anchor, adom, val, 5000, a);
  check(a > 0, $sformatf("%s: anchor seen", what));
  if (target == SEQ_N_HOLD) begin
    read_dom_state(LH_L2, hold_st);
    check_eq($sformatf("%s: L2 %0d holds for its cores before the wake", what, LH_CLUSTER),
             SEQ_N_HOLD, hold_st);
  end
  irq_after(c4, k);
  if (variant == 0) begin
    @(posedge i_clk);
    #(CLK_HALF / 4);
    i_core_irq[c4] = 1'b0;
  end
  wait_running_mask(N_DOM'(1) << c4, 4000, spent);
  check(dom_running(c4), $sformatf("%s: core %0d back to running", what, c4));
  i_core_irq[c4] = 1'b0;
  if (variant == 2) wait_cycles(4);
  if (i_core_idle[c4] !== 1'b1) lh_wfi_now(c4, idle_at);

  // Cores off, then the L2
  for (int c = LH_CORE0; c < LH_CORE0 + 4; c++) lh_expect_off(c, 6000, what);
  lh_expect_off(LH_L2, 6000, what);
  if (!dom_is_off(LH_L2)) begin
    lh_print_states(what);
    lh_recover(c4, what);
    return;
  end

  // Landing and path of the L2 from its pin steps
  lh_chain(LH_L2, 1'b1, found);
  check(found, $sformatf("%s: L2 %0d steps match a chain of model scenarios to off", what,
                         LH_CLUSTER));
  if (!found) return;
  s = "";
  for (int i = 0; i < chain_len; i++) s = {s, $sformatf(" %0d/%0d", chain_scen[i], chain_abort[i])};
  note($sformatf("%s: L2 chain (scenario/abort step):%s", what, s));
  check(chain_scen[chain_len-1] == SC_ENTRY || chain_scen[chain_len-1] == SC_PARK_ENTRY,
        $sformatf("%s: L2 %0d ends with an entry to off", what, LH_CLUSTER));

  // An abort in N_HOLD leaves no pin step, so its landing is the DOM_STATE
  // read before the wake. Aborts in N_CLKGATE and N_WAIT show the same
  // steps and differ in the gap between the clock stop and restart.
  gap = rec_find(LH_L2, 0, ST_CLK_1, 0) - rec_find(LH_L2, 0, ST_CLK_0, 0);
  if (target == SEQ_N_HOLD) hit = (hold_st == SEQ_N_HOLD) && chain_len == 1;
  else hit = chain_len >= 2 && lh_landed(target, chain_scen[0], chain_abort[0], gap);
endtask

task automatic t_l2_unwind_reidle();
  logic  hit;
  int    n_target;
  int    n_hit;
  int    target;
  if (!$test$plusargs("WATCHDOG=")) wd_limit = 400000;
  wait_boot("l2_unwind_reidle");
  reg_wr(R_POLICY_DELAY, 32'h0080_0004);
  cluster_up(LH_CLUSTER, "l2_unwind_reidle");
  n_target = 0;
  for (int i = 0; entry_state(KIND_L2, i) >= 0; i++) begin
    target = entry_state(KIND_L2, i);
    if (target == SEQ_N_SWOFF) continue;
    n_target++;
    n_hit = 0;
    for (int v = 0; v < LH_REIDLE_N; v++) begin
      lh_unwind_run(target, v, hit);
      if (hit) n_hit++;
    end
    check(n_hit > 0, $sformatf("l2_unwind_reidle: a wake lands in %s (%0d of %0d runs)",
                               state_name(target), n_hit, LH_REIDLE_N));
  end
  check_eq("l2_unwind_reidle: L2 entry steps swept", 7, n_target);
  check_eq("l2_unwind_reidle: core 4 never lost state", 0, dom_err_lost[LH_CORE0]);
  check_eq("l2_unwind_reidle: L2 1 never lost state", 0, dom_err_lost[LH_L2]);
endtask

// =============================================================================
// Test: l2_core_fault
// =============================================================================
// Cores 5 to 7 of cluster 1 stay off throughout.
//  1. Core 4 is woken with one switch acknowledge withheld, so its exit times
//     out and holds in X_HOLD with a segment on. A held core is neither down
//     nor idle, so the cluster has no event and L2 1 stays in RUN. After the
//     repair a retry brings core 4 to RUN, its WFI takes it and the L2 down,
//     and an interrupt brings both back.
//  2. Core 4 idles with its switch-off acknowledges withheld, so it faults
//     and the L2 waits in N_ISO for it. DOM_ON of the L2 aborts that wait
//     and DOM_OFF releases it in RUN. A core in FAULT counts as off, so the
//     release starts a cluster event and the L2 must enter again, wait for
//     the switch, and power off once it reports off. DOM_ON then recovers
//     core 4 with its L2, and DOM_OFF lets both power down.
localparam int LH_FAULT_WINDOW = 3000;

task automatic t_l2_core_fault();
  int          idle_at;
  int          spent;
  int          bad;
  int          st;
  int          rel_at;
  int          at;
  int          c4;
  logic [31:0] data;
  string       what;
  c4   = LH_CORE0;
  what = "l2_core_fault exit timeout";
  wait_boot(what);
  set_modes(MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS);
  reg_wr(R_TIMEOUT2, {16'h1000, 16'h0004});
  reg_wr(R_LOG_CTRL, 32'h1);

  // Exit of core 4 times out
  dom_stuck_on[c4]  = 4'b0010;
  wake_chk_mask[c4] = 1'b1;
  i_core_irq[c4]    = 1'b1;
  spent             = 0;
  do begin
    read_dom_state(c4, st);
    spent++;
  end while (st != SEQ_X_HOLD && spent < 200);
  check_eq($sformatf("%s: core %0d held in X_HOLD", what, c4), SEQ_X_HOLD, st);
  i_core_irq[c4] = 1'b0;
  wait_running_mask(N_DOM'(1) << LH_L2, 2000, spent);
  reg_expect(R_DOM_FAULT, 32'h1 << c4, {what, ": DOM_FAULT shows core 4 alone"});
  log_collect(c4);
  check(log_n >= 1 && log_codes[0] == EVT_TO_SWITCH, $sformatf("%s: core %0d logs TO_SWITCH", what,
                                                               c4));
  lh_expect_state(LH_L2, SEQ_RUN, what);
  lh_l2_window(LH_FAULT_WINDOW, bad);
  check_eq($sformatf("%s: cycles in which L2 %0d is not running under the held core", what,
                     LH_CLUSTER), 0, bad);
  lh_expect_state(c4, SEQ_X_HOLD, what);
  lh_expect_state(LH_L2, SEQ_RUN, what);
  for (int c = LH_CORE0 + 1; c < LH_CORE0 + 4; c++)
    check(dom_is_off(c), $sformatf("%s: core %0d stays off", what, c));

  // Repair and retry
  what             = "l2_core_fault retry";
  dom_stuck_on[c4] = '0;
  wait_cycles(20);
  reg_wr(R_DOM_RETRY, 32'h1 << c4);
  wait_running_mask(N_DOM'(1) << c4, 2000, spent);
  check(dom_running(c4), $sformatf("%s: core %0d reaches running after DOM_RETRY", what, c4));
  wake_chk_mask[c4] = 1'b0;
  reg_expect(R_DOM_FAULT, 32'h0, {what, ": DOM_FAULT clear"});
  check(dom_running(LH_L2), $sformatf("%s: L2 %0d running", what, LH_CLUSTER));

  // WFI of core 4 takes it and the L2 down
  rec_clear_all();
  lh_wfi_now(c4, idle_at);
  lh_expect_off(c4, 4000, what);
  lh_expect_off(LH_L2, 4000, what);
  if (dom_is_off(LH_L2)) begin
    compare_steps(LH_L2, 0, KIND_L2, SC_ENTRY, 0, 1'b0, {what, ", L2 entry"});
    check(rec_find(LH_L2, 0, ST_CLK_0, 0) > rec_find(c4, 0, ST_CLK_0, 0), $sformatf(
          "%s: L2 %0d gates its clock only after core %0d", what, LH_CLUSTER, c4));
  end else begin
    lh_print_states(what);
  end

  // An interrupt brings both back
  i_core_irq[c4] = 1'b1;
  wait_running_mask((N_DOM'(1) << c4) | (N_DOM'(1) << LH_L2), 4000, spent);
  check(dom_running(c4) && dom_running(LH_L2), $sformatf(
        "%s: core %0d and L2 %0d run after the interrupt", what, c4, LH_CLUSTER));
  wait_cycles(8);
  i_core_irq[c4] = 1'b0;
  wait_cycles(8);

  // Switch-off of core 4 times out with its acknowledges high
  what = "l2_core_fault switch-off timeout";
  reg_wr(R_LOG_CTRL, 32'h1);
  dom_stuck_off[c4] = '1;
  core_enter_wfi(N_CORE'(1) << c4, idle_at);
  spent = 0;
  do begin
    reg_rd(R_DOM_FAULT, data);
    spent++;
  end while (!data[c4] && spent < 400);
  check(data[c4] === 1'b1, $sformatf("%s: core %0d faulted", what, c4));
  lh_expect_state(c4, SEQ_FAULT, what);
  wait_cycles(500);
  check(dom_pg[LH_L2] && (o_dom_seg_en[LH_L2] & seg_mask(LH_L2)) == seg_mask(LH_L2), $sformatf(
        "%s: L2 %0d keeps every segment on while core %0d holds its switch", what, LH_CLUSTER, c4));
  lh_expect_state(LH_L2, SEQ_N_ISO, what);

  // DOM_ON of the L2 ends its wait, DOM_OFF releases it in RUN
  what = "l2_core_fault L2 release";
  reg_wr(R_DOM_ON, 32'h1 << LH_L2);
  spent = 0;
  do begin
    read_dom_state(LH_L2, st);
    spent++;
  end while (st != SEQ_RUN && spent < 50);
  check_eq($sformatf("%s: L2 %0d back in RUN under DOM_ON", what, LH_CLUSTER), SEQ_RUN, st);
  lh_expect_state(c4, SEQ_FAULT, what);
  wait_cycles(200);
  lh_expect_state(LH_L2, SEQ_RUN, what);
  rec_clear_all();
  reg_wr(R_DOM_OFF, 32'h1 << LH_L2);
  rel_at = cyc;
  lh_wait_clk_stop(LH_L2, LH_CLK_STOP, at);
  check(at >= 0, $sformatf("%s: L2 %0d stops its clock within %0d cycles of the release", what,
                           LH_CLUSTER, LH_CLK_STOP));
  if (at >= 0) measure("l2_core_fault_release_to_clock_stop_cycles", at - rel_at);
  wait_cycles(500);
  check(dom_pg[LH_L2] && (o_dom_seg_en[LH_L2] & seg_mask(LH_L2)) == seg_mask(LH_L2), $sformatf(
        "%s: L2 %0d still powered while core %0d holds its switch", what, LH_CLUSTER, c4));
  read_dom_state(LH_L2, st);
  check_eq($sformatf("%s: L2 %0d waits in N_ISO again", what, LH_CLUSTER), SEQ_N_ISO, st);

  // The switch reports off
  dom_stuck_off[c4] = '0;
  lh_expect_off(LH_L2, 200, what);
  if (!dom_is_off(LH_L2)) lh_print_states(what);
  check(dom_off[c4], $sformatf("%s: core %0d still off before its recovery", what, c4));

  // DOM_ON recovers core 4, DOM_OFF lets it enter from WFI
  what = "l2_core_fault core recovery";
  reg_wr(R_DOM_ON, 32'h1 << c4);
  wait_running_mask((N_DOM'(1) << c4) | (N_DOM'(1) << LH_L2), 4000, spent);
  check(dom_running(c4) && dom_running(LH_L2), $sformatf(
        "%s: core %0d and L2 %0d run after DOM_ON", what, c4, LH_CLUSTER));
  reg_expect(R_DOM_FAULT, 32'h0, {what, ": DOM_FAULT clear"});
  reg_wr(R_DOM_OFF, 32'h1 << c4);
  lh_expect_off(c4, 4000, what);
  lh_expect_off(LH_L2, 4000, what);
endtask
