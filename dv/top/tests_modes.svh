// =============================================================================
// tests_modes.svh : idle policy modes, mode changes, coefficient commit
// =============================================================================

// =============================================================================
// Helpers
// =============================================================================
// Full wake of a core through its interrupt line
task automatic md_wake(input int c, input string what);
  int r0;
  int spent;
  raise_irq(c, r0);
  wait_running_mask(N_DOM'(1) << c, 3000, spent);
  check(spent < 3000, $sformatf("%s: interrupt brings core %0d back to running", what, c));
  wait_cycles(10);
  i_core_irq[c] = 1'b0;
  wait_cycles(10);
endtask

// One idle event of core c, its pre-flush wait checked against the model
// wait as t_core_e2e observes it, then a wake. An infinite wait holds the
// core clock gated for hold_ticks before the wake.
task automatic md_idle_check(input int c, input logic [15:0] wexp, input int hold_ticks,
                             input string what);
  int idle_at;
  rec_clear_all();
  core_enter_wfi(N_CORE'(1) << c, idle_at);
  md_wait_check(c, wexp, hold_ticks, 0, what);
endtask

// Wait check of an idle event already entered. A finite wait leaves the core
// off for off_ticks before the wake.
task automatic md_wait_check(input int c, input logic [15:0] wexp, input int hold_ticks,
                             input int off_ticks, input string what);
  int spent;
  int c_gate;
  int c_save;
  int ticks;
  int st;
  if (wexp == WAIT_INF) begin
    wait_core_gated(c, 400, spent);
    check(core_is_gated(c), $sformatf("%s: core %0d clock gated", what, c));
    wait_cycles(hold_ticks * tick_cycles());
    check(core_is_gated(c) && dom_pg[c] && rec_find(c, 0, ST_CLK_1, 0) < 0, $sformatf(
          "%s: infinite wait keeps core %0d clock gated and powered for %0d ticks",
          what,
          c,
          hold_ticks
          ));
    read_dom_state(c, st);
    check_eq($sformatf("%s: DOM_STATE of core %0d reads N_WAIT", what, c), SEQ_N_WAIT, st);
  end else begin
    wait_off(c, (int'(wexp) + 4) * tick_cycles() + 2000, spent);
    check(dom_is_off(c), $sformatf("%s: core %0d reaches off after its wait", what, c));
    wait_cycles(4);
    c_gate = rec_find(c, 0, ST_CLK_0, 0);
    c_save = rec_find(c, 0, ST_CLK_1, 0);
    ticks  = rec_ticks_between(c, ST_CLK_0, 0, ST_CLK_1, 0);
    if (wexp == 0) begin
      check(c_gate >= 0 && c_save - c_gate >= 1 && c_save - c_gate <= 2, $sformatf(
            "%s: wait 0 passes the clock-gated step in one cycle (expected 1 to 2, seen %0d)",
            what,
            c_save - c_gate
            ));
    end else begin
      check(ticks >= int'(wexp) - 1 && ticks <= int'(wexp) + 1, $sformatf(
            "%s: clock-gated time is the model wait of %0d ticks (seen %0d)", what, wexp, ticks));
    end
    wait_cycles(off_ticks * tick_cycles());
  end
  md_wake(c, what);
endtask

// Short idle event: clock gate, then an interrupt at once
task automatic md_short_event(input int c, input string what);
  int idle_at;
  int spent;
  int r0;
  int at;
  core_enter_wfi(N_CORE'(1) << c, idle_at);
  wait_core_gated(c, 400, spent);
  check(core_is_gated(c), $sformatf("%s: core %0d clock gated", what, c));
  raise_irq(c, r0);
  wait_clk_en(c, 50, at);
  wait_running_mask(N_DOM'(1) << c, 200, spent);
  check(spent < 200, $sformatf("%s: core %0d running again", what, c));
  wait_cycles(2);
  i_core_irq[c] = 1'b0;
  wait_cycles(4);
endtask

// Pattern table entry after training, section Training at exit
function automatic logic [4:0] md_trained(input logic [4:0] record, input logic [2:0] actual);
  if (actual == record[4:2])
    return {record[4:2], (record[1:0] == 2'd3) ? 2'd3 : record[1:0] + 2'd1};
  if (record[1:0] != 2'd0) return {record[4:2], record[1:0] - 2'd1};
  return {actual, 2'd0};
endfunction

// =============================================================================
// Test: modes_all
// =============================================================================
// Core 0 in cluster 0 goes through all six modes. Cores 1 to 3 stay off, so
// the cluster context never idles and only core 0 touches table 0.
task automatic t_modes_all();
  be_coef_t        c0;
  be_coef_t        c1;
  logic     [15:0] tbe;
  logic     [15:0] fb;
  logic     [15:0] wexp;
  logic     [15:0] edges   [  7];
  logic     [ 4:0] table0  [512];
  logic     [ 8:0] hist;
  logic     [ 4:0] record;
  logic            present;
  logic     [15:0] pred;
  int              k0;
  int              spent;
  chooser_t        chooser;
  table_case_e     tcase;

  wait_boot("modes_all");
  c0 = coef(32'h100, 32'h100, 32'h100, 32'h10, 32'h8889, 3);
  c1 = coef(32'h4000, 32'h100, 32'h100, 32'h40, 32'h8889, 16);
  be_commit(c0, c1);
  tbe = be_tbe(c0, 0);
  check_eq("model break-even of the core set", 4, tbe);

  // Bin 2 holds 4 to 63 ticks, so every training event below lands in it
  edges[0] = 16'd2;
  edges[1] = 16'd4;
  edges[2] = 16'h40;
  edges[3] = 16'h80;
  edges[4] = 16'h100;
  edges[5] = 16'h200;
  edges[6] = 16'h400;
  reg_wr(R_BIN_EDGE01, {edges[1], edges[0]});

  // Table: fallback factor 0 (infinite), ring of 32 never full here. The
  // table mode waits the fixed delay of 6 ticks unless the entry predicts at
  // least T_be and the chooser trusts it. The chooser score starts at 0,
  // untrusted, so the first event with a confident entry (event 6) still
  // waits 6 ticks, and its exit, a saving because the event outlasts T_be,
  // earns the trust with which event 7 gates at once.
  reg_wr(R_POLICY_CTRL, 32'h0020_0022);
  reg_wr(R_POLICY_DELAY, 32'h0080_0006);
  fb = be_fallback(tbe, 8'h00);
  set_modes(MODE_TABLE, MODE_FIXED, MODE_FIXED, MODE_FIXED);
  for (int i = 0; i < 512; i++) table0[i] = '0;
  hist = '0;
  chooser = mdl_chooser_reset();
  for (int ev = 0; ev < 8; ev++) begin
    record  = table0[hist];
    present = (record[1:0] >= 2'd2);
    pred    = (record[4:2] == 3'd0) ? 16'd0 : edges[record[4:2]-1];
    tcase   = mdl_chooser_case({present, pred}, 1'b0, chooser);
    wexp    = mdl_src_wait(mdl_table_src(tcase, {present, pred}, tbe), 16'd6);
    note($sformatf(
         "table event %0d: hist %03o entry {%0d,%0d} model wait %0d",
         ev,
         hist,
         record[4:2],
         record[1:0],
         wexp
         ));
    if (ev == 6)
      check(present && pred >= tbe && wexp == 6,
            "model: entry trained to the threshold, chooser not yet trusted, wait 6");
    if (ev == 7) check(wexp == 0, "model: chooser trusted after one saving, wait 0");
    md_idle_check(0, wexp, 6, $sformatf("table event %0d", ev));

    // Every event here outlasts T_be (4 ticks) by its wait or its power-down,
    // so a scored exit saves and clears the short bit
    chooser = mdl_chooser_entry(chooser, 1'b1, tcase);
    if (tcase != CASE_B) chooser = mdl_chooser_result(chooser, {present, pred}, tbe);
    chooser = mdl_chooser_exit(chooser, tbe, 1'b0, 16'd7, 16'd6);
    table0[hist] = md_trained(record, 3'd2);
    hist         = {hist[5:0], 3'd2};
  end

  // Same history in moving-average mode: no average yet, so the fallback
  set_modes(MODE_MAVG, MODE_FIXED, MODE_FIXED, MODE_FIXED);
  wexp = dec_wait(MODE_MAVG, 16'h40, 1'b0, 1'b0, 16'h0, tbe, fb);
  md_idle_check(0, wexp, 4, "moving average without a full ring");

  // Moving average with a finite fallback
  reg_wr(R_POLICY_CTRL, 32'h0020_2022);
  fb   = be_fallback(tbe, 8'h20);
  wexp = dec_wait(MODE_MAVG, 16'h40, 1'b0, 1'b0, 16'h0, tbe, fb);
  check_eq("model: fallback wait of 2 x T_be", 8, wexp);
  md_idle_check(0, wexp, 4, "moving average fallback");

  // Never, always, fixed delay
  set_modes(MODE_NEVER, MODE_FIXED, MODE_FIXED, MODE_FIXED);
  md_idle_check(0, dec_wait(MODE_NEVER, 16'h40, 1'b0, 1'b0, 16'h0, tbe, fb), 6, "mode never");
  set_modes(MODE_ALWAYS, MODE_FIXED, MODE_FIXED, MODE_FIXED);
  md_idle_check(0, dec_wait(MODE_ALWAYS, 16'h40, 1'b0, 1'b0, 16'h0, tbe, fb), 0, "mode always");
  reg_wr(R_POLICY_DELAY, 32'h0080_0006);
  set_modes(MODE_FIXED, MODE_FIXED, MODE_FIXED, MODE_FIXED);
  md_idle_check(0, dec_wait(MODE_FIXED, 16'h6, 1'b0, 1'b0, 16'h0, tbe, fb), 0, "mode fixed");

  // Storm: an interval of 1 ends on every tick, which aligns the interval
  // counter; then 48-tick intervals with a threshold of 4 entries.
  set_modes(MODE_NEVER, MODE_FIXED, MODE_FIXED, MODE_FIXED);
  reg_wr(R_STORM, 32'h0004_0001);
  wait_cycles(3 * tick_cycles());
  k0 = model_ticks;
  while (model_ticks == k0) @(posedge i_clk);
  reg_wr(R_STORM, 32'h0004_0030);
  k0 = model_ticks;
  for (int i = 0; i < 8; i++) md_short_event(0, $sformatf("storm burst event %0d", i));
  measure("modes_all_storm_burst_ticks", model_ticks - k0);
  check_le("storm burst fits well inside one interval", 24, model_ticks - k0);
  set_modes(MODE_STORM, MODE_FIXED, MODE_FIXED, MODE_FIXED);
  md_idle_check(0, dec_wait(MODE_STORM, 16'h6, 1'b0, 1'b0, 16'h0, tbe, fb), 0,
                "storm, burst interval, not demoted");
  check_le("storm check event inside the burst interval", 40, model_ticks - k0);
  while (model_ticks < k0 + 48 + 4) @(posedge i_clk);
  md_idle_check(0, dec_wait(MODE_STORM, 16'h6, 1'b1, 1'b0, 16'h0, tbe, fb), 6,
                "storm, next interval, demoted");
  check_le("storm demoted event inside the next interval", 48 + 40, model_ticks - k0);
  check_eq("no state lost on core 0", 0, dom_err_lost[0]);
endtask

// =============================================================================
// Test: table_choice
// =============================================================================
// Core 0 alone in table mode, with T_be 4 ticks, a fixed delay of 6 ticks, a
// ring of 8 durations and a confidence threshold of 3. The waits and cases
// come from the model's chooser, which the test steps through the events;
// the score and short-bit steps are worked out in the comments. The quiesce
// request latency of a case B or D event must equal that of a fixed-delay
// event, because both are ready in e + 2. A case A or C event waits for its
// result: with an idle break-even unit a core result comes 11 cycles after
// the request in e + 3, so its decision is out 12 cycles later than one
// decided at once.
localparam logic [15:0] TC_TBE = 16'd4;
localparam logic [15:0] TC_DELAY = 16'd6;

// Idle event of core 0 with its quiesce latency, the wait checked against
// wexp, and off_ticks off before the wake
task automatic tc_event(input logic [15:0] wexp, input int off_ticks, input string what,
                        output int lat);
  int idle_at;
  rec_clear_all();
  core_enter_wfi(16'h0001, idle_at);
  lat = -1;
  for (int i = 0; i < 400 && lat < 0; i++) begin
    @(posedge i_clk);
    #1;
    if (o_core_quiesce_req[0]) lat = cyc - idle_at;
  end
  check(lat >= 0, $sformatf("%s: quiesce request seen", what));
  md_wait_check(0, wexp, 2, off_ticks, what);
endtask

// One table-mode event: the model's case and wait from the prediction, the
// event at the pins, then the chooser stepped through the result and the
// exit with the duration class the stimulus gives it
task automatic tc_table_event(input logic [16:0] pred, input logic exact, input int off_ticks,
                              input logic [15:0] dur, input int lat_fixed,
                              inout chooser_t chooser, input table_case_e want,
                              input string what);
  table_case_e     tcase;
  logic     [15:0] wexp;
  int              lat;
  tcase = mdl_chooser_case(pred, exact, chooser);
  wexp  = mdl_src_wait(mdl_table_src(tcase, pred, TC_TBE), TC_DELAY);
  note($sformatf("%s: chooser s %0d h %0d, case %s, model wait %0d", what, chooser.s, chooser.h,
                 (tcase == CASE_A) ? "A" : (tcase == CASE_B) ? "B" : (tcase == CASE_C) ? "C" : "D",
                 wexp));
  check_eq($sformatf("%s: model case", what), want, tcase);
  tc_event(wexp, off_ticks, what, lat);
  if (mdl_case_waits(tcase)) begin
    measure($sformatf("table_choice_result_lat_%0d", int'(tcase)), lat);
    check_eq($sformatf("%s: decision after the result, cycles later than at once", what), 12,
             lat - lat_fixed);
  end else begin
    check_eq($sformatf("%s: decision at once, quiesce latency as in fixed-delay mode", what),
             lat_fixed, lat);
  end
  chooser = mdl_chooser_entry(chooser, 1'b1, tcase);
  if (mdl_case_requests(tcase)) chooser = mdl_chooser_result(chooser, pred, TC_TBE);
  chooser = mdl_chooser_exit(chooser, TC_TBE, exact, dur, TC_DELAY);
endtask

task automatic t_table_choice();
  be_coef_t        c0;
  be_coef_t        c1;
  chooser_t        chooser;
  score_t          score_before;
  logic     [15:0] edges   [7];
  logic     [31:0] now;
  logic     [16:0] pred_table;
  logic     [16:0] pred_ma;
  logic     [16:0] pred_absent;
  logic            powered;
  logic            gated;
  int              lat_fixed;
  int              lat;
  int              r0;
  int              spent;

  wait_boot("table_choice");
  c0 = coef(32'h100, 32'h100, 32'h100, 32'h10, 32'h8889, 3);
  c1 = coef(32'h4000, 32'h100, 32'h100, 32'h40, 32'h8889, 16);
  be_commit(c0, c1);
  check_eq("model break-even of the core set", TC_TBE, be_tbe(c0, 0));

  // Bin 2 holds 4 to 63 ticks; every long event below lands in it, so the
  // history of core 0 is 0o222 from its fourth event on
  edges[0] = 16'd2;
  edges[1] = 16'd4;
  reg_wr(R_BIN_EDGE01, {edges[1], edges[0]});
  reg_wr(R_POLICY_CTRL, 32'h0000_0030);
  reg_wr(R_POLICY_DELAY, {16'h0080, TC_DELAY});
  pred_absent = {1'b0, 16'd0};
  pred_table  = {1'b1, edges[1]};
  chooser     = mdl_chooser_reset();

  // Event 0, fixed delay: the latency of a decision made without break-even
  set_modes(MODE_FIXED, MODE_FIXED, MODE_FIXED, MODE_FIXED);
  tc_event(TC_DELAY, 0, "fixed-delay event", lat_fixed);
  measure("table_choice_at_once_lat", lat_fixed);

  // Events 1 to 6: the ring is not full and no entry reaches confidence 3,
  // so there is no prediction (case B). The entry at 0o222 is trained by
  // events 3 to 6 up to {2, 3}.
  set_modes(MODE_TABLE, MODE_FIXED, MODE_FIXED, MODE_FIXED);
  for (int ev = 1; ev <= 6; ev++)
    tc_table_event(pred_absent, 1'b0, 0, 16'd8, lat_fixed, chooser, CASE_B, $sformatf(
                   "event %0d, no prediction", ev));

  // Event 7: {2, 3} predicts 4 ticks, at least T_be, but the score starts
  // at 0, untrusted, so the fixed delay at once (case D). Its result still
  // arrives, and the event, longer than D, saves D: s 6, h 0.
  tc_table_event(pred_table, 1'b0, 0, 16'd8, lat_fixed, chooser, CASE_D,
                 "event 7, untrusted chooser");
  check(chooser.s == 12'sd6 && !chooser.h, "model: one saving of D makes the chooser trusted");

  // Event 8: trusted, so it waits for T_be and gates at once (case C). Ten
  // ticks off make it save D again: s 12.
  tc_table_event(pred_table, 1'b0, 10, 16'd12, lat_fixed, chooser, CASE_C,
                 "event 8, trusted chooser");

  // Event 9, start of a storm: gated at once, and woken as soon as its
  // quiesce request rises, so it ends below T_be, at about 2 ticks. Its exit
  // costs T_be - T (s about 10, still trusted) and sets the short bit.
  begin
    table_case_e tcase;
    tcase = mdl_chooser_case(pred_table, 1'b0, chooser);
    check_eq("event 9: model case", CASE_C, tcase);
    rec_clear_all();
    core_enter_wfi(16'h0001, r0);
    lat = -1;
    for (int i = 0; i < 400 && lat < 0; i++) begin
      @(posedge i_clk);
      #1;
      if (o_core_quiesce_req[0]) lat = cyc - r0;
    end
    check_eq("event 9: decision after the result", 12, lat - lat_fixed);
    md_wake(0, "event 9, storm start");
    chooser = mdl_chooser_entry(chooser, 1'b1, tcase);
    chooser = mdl_chooser_result(chooser, pred_table, TC_TBE);
    chooser = mdl_chooser_exit(chooser, TC_TBE, 1'b0, 16'd2, TC_DELAY);
    check(int'(chooser.s) >= SCORE_TRUST && chooser.h,
          "model: short event leaves a trusting score with the short bit set");
  end

  // Event 10: the new history 0o220 or 0o221 is untrained, so the
  // prediction is the moving average of the full ring, at least 6 ticks.
  // The score alone would trust it, but the short bit vetoes the immediate
  // gate: the fixed delay at once (case D). The event outlasts D, but a
  // vetoed event adds no saving, so s stays, and the short bit clears.
  pred_ma = {1'b1, 16'd6};
  score_before = chooser.s;
  tc_table_event(pred_ma, 1'b0, 0, 16'd8, lat_fixed, chooser, CASE_D,
                 "event 10, short bit vetoes");
  check(chooser.s == score_before && !chooser.h, "model: vetoed event keeps the score, h 0");

  // Event 11: an armed timer 40 ticks ahead makes the event exact with a
  // prediction above T_be (case A), decided on its result
  reg_rd(R_NOW, now);
  reg_wr(R_TIMER_DL, now + 32'd40);
  reg_wr(R_TIMER_ARM, 32'h1);
  tc_table_event({1'b1, 16'd39}, 1'b1, 0, 16'd8, lat_fixed, chooser, CASE_A,
                 "event 11, exact, deadline beyond T_be");
  reg_wr(R_TIMER_DISARM, 32'h1);

  // Event 12: with T_be raised to 20 ticks, a timer 12 ticks ahead is below
  // it, so the event can never pay back power gating and stays clock gated
  // (case A, WAIT_INF), where a wait of 0 or 6 ticks would have powered it
  // down. The interrupt ends it after 9 ticks, before the timer fires.
  c0.t_restore = 16'd19;
  be_commit(c0, c1);
  check_eq("model break-even of the raised core set", 20, be_tbe(c0, 0));
  reg_rd(R_NOW, now);
  reg_wr(R_TIMER_DL, now + 32'd12);
  reg_wr(R_TIMER_ARM, 32'h1);
  check_eq("event 12: model case", CASE_A, mdl_chooser_case({1'b1, 16'd11}, 1'b1, chooser));
  check_eq("event 12: model wait", WAIT_INF, mdl_src_wait(
           mdl_table_src(CASE_A, {1'b1, 16'd11}, 16'd20), TC_DELAY));
  rec_clear_all();
  core_enter_wfi(16'h0001, r0);
  lat = -1;
  powered = 1'b1;
  gated = 1'b0;
  for (int i = 0; i < 9 * tick_cycles(); i++) begin
    @(posedge i_clk);
    #1;
    if (lat < 0 && o_core_quiesce_req[0]) lat = cyc - r0;
    if (core_is_gated(0)) gated = 1'b1;
    else if (gated) powered = 1'b0;
    if (!dom_pg[0]) powered = 1'b0;
  end
  check_eq("event 12: decision after the result", 12, lat - lat_fixed);
  check(gated, "event 12: core 0 clock gated");
  check(powered, "event 12: exact event below T_be keeps core 0 clock gated and powered for 9 ticks");
  check(rec_find(0, 0, ST_CLK_1, 0) < 0, "event 12: no pre-flush wait of core 0 ends in 9 ticks");
  md_wake(0, "event 12");
  reg_wr(R_TIMER_DISARM, 32'h1);
  check_eq("no state lost on core 0", 0, dom_err_lost[0]);
endtask

// =============================================================================
// Test: policy_change
// =============================================================================
// A mode write during a running pre-flush wait leaves that wait alone; the
// next idle event takes the new mode.
task automatic t_policy_change();
  int          idle_at;
  int          spent;
  int          st;
  int          ticks;
  logic        left_gate;
  logic [15:0] wexp;

  wait_boot("policy_change");

  // Fixed delay of 20 ticks, switched to always 5 ticks into the wait
  reg_wr(R_POLICY_DELAY, 32'h0080_0014);
  set_modes(MODE_FIXED, MODE_FIXED, MODE_FIXED, MODE_FIXED);
  wexp = dec_wait(MODE_FIXED, 16'd20, 1'b0, 1'b0, 16'h0, 16'h0, 16'h0);
  rec_clear_all();
  core_enter_wfi(16'h0001, idle_at);
  wait_core_gated(0, 400, spent);
  check(core_is_gated(0), "fixed to always: core 0 clock gated");
  wait_cycles(5 * tick_cycles());
  read_dom_state(0, st);
  check_eq("fixed to always: core 0 in its pre-flush wait (N_WAIT)", SEQ_N_WAIT, st);
  set_modes(MODE_ALWAYS, MODE_FIXED, MODE_FIXED, MODE_FIXED);
  wait_cycles(2 * tick_cycles());
  check(core_is_gated(0) && rec_find(0, 0, ST_CLK_1, 0) < 0,
        "fixed to always: running wait not cut short by the mode write");
  wait_off(0, (int'(wexp) + 4) * tick_cycles() + 2000, spent);
  check(dom_is_off(0), "fixed to always: core 0 reaches off after its wait");
  ticks = rec_ticks_between(0, ST_CLK_0, 0, ST_CLK_1, 0);
  measure("policy_change_fixed_wait_ticks", ticks);
  check(ticks >= int'(wexp) - 1 && ticks <= int'(wexp) + 1, $sformatf(
        "fixed to always: clock-gated time is the old decision's %0d ticks (seen %0d)", wexp, ticks
        ));
  md_wake(0, "fixed to always");
  md_idle_check(0, dec_wait(MODE_ALWAYS, 16'd20, 1'b0, 1'b0, 16'h0, 16'h0, 16'h0), 0,
                "next event under always");

  // Never, switched to fixed delay of 6 ticks during the infinite wait
  set_modes(MODE_NEVER, MODE_FIXED, MODE_FIXED, MODE_FIXED);
  reg_wr(R_POLICY_DELAY, 32'h0080_0006);
  rec_clear_all();
  core_enter_wfi(16'h0001, idle_at);
  wait_core_gated(0, 400, spent);
  check(core_is_gated(0), "never to fixed: core 0 clock gated");
  wait_cycles(2 * tick_cycles());
  set_modes(MODE_FIXED, MODE_FIXED, MODE_FIXED, MODE_FIXED);
  left_gate = 1'b0;
  for (int i = 0; i < 12 * tick_cycles(); i++) begin
    @(posedge i_clk);
    #1;
    if (!core_is_gated(0) || !dom_pg[0]) left_gate = 1'b1;
  end
  check(!left_gate, "never to fixed: core 0 stays clock gated and powered for 12 ticks");
  read_dom_state(0, st);
  check_eq("never to fixed: DOM_STATE of core 0 reads N_WAIT", SEQ_N_WAIT, st);
  md_wake(0, "never to fixed");
  md_idle_check(0, dec_wait(MODE_FIXED, 16'd6, 1'b0, 1'b0, 16'h0, 16'h0, 16'h0), 0,
                "next event under fixed delay");
  check_eq("no state lost on core 0", 0, dom_err_lost[0]);
endtask

// =============================================================================
// Test: commit_burst
// =============================================================================
// All 16 cores idle in one cycle in moving-average mode with no average, so
// every decision is the fallback wait of its context's T_be. A commit of a
// new coefficient set is written a few cycles after the idle pins rise.
// Every core and L2 wait must equal the model wait of the old or the new set.
task automatic t_commit_burst();
  be_coef_t        core_set[2];
  be_coef_t        l2_set  [2];
  logic     [15:0] w_core  [2];
  logic     [15:0] w_l2    [2];
  int              delay   [3];
  int              cur;
  int              idle_at;
  int              spent;
  int              ticks;
  int              n_old;
  int              n_new;
  logic     [31:0] data;
  logic            done;
  logic     [15:0] w_old;
  logic     [15:0] w_new;
  be_coef_t        nc;
  be_coef_t        nl;

  wait_boot("commit_burst");
  core_set[0] = coef(32'h100, 32'h100, 32'h100, 32'h10, 32'h8889, 3);
  core_set[1] = coef(32'h100, 32'h100, 32'h100, 32'h10, 32'h8889, 11);
  l2_set[0]   = coef(32'h1000, 32'h100, 32'h100, 32'h40, 32'h8889, 8);
  l2_set[1]   = coef(32'h1000, 32'h100, 32'h200, 32'h40, 32'h8889, 8);
  delay[0]    = 2;
  delay[1]    = 10;
  delay[2]    = 20;
  be_commit(core_set[0], l2_set[0]);
  cur = 0;
  reg_wr(R_POLICY_CTRL, 32'h0010_1022);
  set_modes(MODE_MAVG, MODE_MAVG, MODE_MAVG, MODE_MAVG);
  reg_wr(R_DOM_ON, 32'h000F_0000);
  wake_cores(16'hFFFE, "commit_burst");

  // Release the software hold so the L2s can follow their clusters down
  reg_wr(R_DOM_OFF, 32'h000F_0000);

  for (int round = 0; round < 3; round++) begin
    for (int s = 0; s < 2; s++) begin
      w_core[s] = be_fallback(be_tbe(core_set[s], 0), 8'h10);
      w_l2[s]   = be_fallback(be_tbe(l2_set[s], 0), 8'h10);
    end
    note($sformatf(
         "round %0d: core waits old %0d new %0d, L2 waits old %0d new %0d",
         round,
         w_core[cur],
         w_core[1-cur],
         w_l2[cur],
         w_l2[1-cur]
         ));
    for (int l = 0; l < N_CLUSTER; l++)
    check_eq($sformatf("round %0d: L2 %0d dirty count 0", round, l), 0, l2_dirty[l]);

    // New shadow sets, then idle pins and commit in one window
    nc = core_set[1-cur];
    nl = l2_set[1-cur];
    reg_wr(R_BE_E_FIXED, {8'h0, nc.e_fixed});
    reg_wr(R_BE_ENERGY, {nc.recip, nc.e_line});
    reg_wr(R_BE_FLUSH, {8'h0, nc.c_line, nc.k_tick});
    reg_wr(R_BE_RESTORE, {16'h0, nc.t_restore});
    reg_wr(R_BE_E_FIXED + 16, {8'h0, nl.e_fixed});
    reg_wr(R_BE_ENERGY + 16, {nl.recip, nl.e_line});
    reg_wr(R_BE_FLUSH + 16, {8'h0, nl.c_line, nl.k_tick});
    reg_wr(R_BE_RESTORE + 16, {16'h0, nl.t_restore});
    rec_clear_all();
    fork
      core_enter_wfi(16'hFFFF, idle_at);
      begin
        wait_cycles(delay[round]);
        reg_wr(R_BE_COMMIT, 32'h1);
      end
    join
    spent = 0;
    do begin
      reg_rd(R_BE_COMMIT, data);
      spent++;
    end while (data[0] && spent < 50);
    check(!data[0], $sformatf("round %0d: BE_COMMIT clears", round));

    // Every core and L2 back on its clock after its wait
    spent = 0;
    do begin
      wait_cycles(16);
      spent += 16;
      done = 1'b1;
      for (int d = 0; d < DOM_LLC; d++) if (rec_find(d, 0, ST_CLK_1, 0) < 0) done = 1'b0;
    end while (!done && spent < 80 * tick_cycles());
    check(done, $sformatf("round %0d: every core and L2 ends its pre-flush wait", round));

    n_old = 0;
    n_new = 0;
    for (int d = 0; d < DOM_LLC; d++) begin
      w_old = (d < N_CORE) ? w_core[cur] : w_l2[cur];
      w_new = (d < N_CORE) ? w_core[1-cur] : w_l2[1-cur];
      ticks = rec_ticks_between(d, ST_CLK_0, 0, ST_CLK_1, 0);
      if (ticks >= int'(w_old) - 1 && ticks <= int'(w_old) + 1) n_old++;
      else if (ticks >= int'(w_new) - 1 && ticks <= int'(w_new) + 1) n_new++;
      else
        check(1'b0, $sformatf(
              "round %0d: dom %0d wait %0d ticks matches neither set (old %0d, new %0d)",
              round,
              d,
              ticks,
              w_old,
              w_new
              ));
    end
    measure($sformatf("commit_burst_round%0d_old", round), n_old);
    measure($sformatf("commit_burst_round%0d_new", round), n_new);
    check(n_old + n_new == DOM_LLC, $sformatf(
          "round %0d: all 20 waits match exactly one coefficient set", round));

    // Everything off, then back up for the next round
    spent = 0;
    do begin
      wait_cycles(16);
      spent += 16;
      done = 1'b1;
      for (int d = 0; d < DOM_LLC; d++) if (!dom_is_off(d)) done = 1'b0;
    end while (!done && spent < 6000);
    check(done, $sformatf("round %0d: all cores and L2s off", round));
    wake_cores(16'hFFFF, $sformatf("commit_burst round %0d", round));
    cur = 1 - cur;
  end

  for (int d = 0; d < N_CORE; d++)
    check_eq($sformatf("no state lost on core %0d", d), 0, dom_err_lost[d]);
endtask

// =============================================================================
// Test: tag_three_events
// =============================================================================
// Cluster 1 has three idle events within one decision latency: core 7 wakes
// and idles again twice while its three siblings stay idle. A monitor on the
// idle monitor's context flag and the predictor's decision output checks that
// the cluster context gets exactly one decision, during its third event, with
// the wait of the model.
logic        tt_on;
logic        tt_idle_q;
int          tt_rise      [4];
int          tt_n_rise;
int          tt_n_dec;
int          tt_dec_at;
int          tt_dec_event;
logic [15:0] tt_dec_wait;

initial tt_on = 1'b0;

always @(posedge i_clk) begin
  if (tt_on) begin
    if (u_harness.u_dut.u_idle_mon.o_ctx_idle[N_CORE+1] && !tt_idle_q) begin
      if (tt_n_rise < 4) tt_rise[tt_n_rise] = cyc;
      tt_n_rise++;
    end
    if (u_harness.u_dut.u_predict.o_dec_valid && u_harness.u_dut.u_predict.o_dec_ctx == CTX_W'(N_CORE + 1)) begin
      tt_n_dec++;
      tt_dec_at    = cyc;
      tt_dec_wait  = u_harness.u_dut.u_predict.o_dec_wait;
      tt_dec_event = u_harness.u_dut.u_idle_mon.o_ctx_idle[N_CORE+1] ? tt_n_rise : 0;
    end
  end
  tt_idle_q = u_harness.u_dut.u_idle_mon.o_ctx_idle[N_CORE+1];
end

task automatic tt_clear();
  tt_n_rise    = 0;
  tt_n_dec     = 0;
  tt_dec_at    = -1;
  tt_dec_event = -1;
  tt_dec_wait  = '0;
  for (int i = 0; i < 4; i++) tt_rise[i] = -1;
endtask

// Core 7 leaves WFI on an interrupt and enters it again at once
task automatic tt_bounce(input string what);
  int r0;
  int spent;
  raise_irq(7, r0);
  wait_running_mask(N_DOM'(1) << 7, 200, spent);
  check(spent < 200, $sformatf("%s: core 7 wakes", what));
  // The interrupt stays up until the core executes, which is also when it
  // can take WFI again
  spent = 0;
  while (!core_executing[7] && spent < 200) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  check(spent < 200, $sformatf("%s: core 7 executes", what));
  i_core_irq[7] = 1'b0;
  core_enter_wfi(16'h0080, r0);
endtask

task automatic t_tag_three_events();
  be_coef_t    c0;
  be_coef_t    c1;
  logic [15:0] wexp;
  int          idle_at;
  int          latency;
  int          spent;

  wait_boot("tag_three_events");
  c0 = coef(32'h1800, 32'h100, 32'h300, 32'h10, 32'h8889, 3);
  c1 = coef(32'h4000, 32'h100, 32'h100, 32'h40, 32'h8889, 16);
  be_commit(c0, c1);
  // Cores wait forever, so core 7 wakes from clock gate; the L2 factor is 0.25
  reg_wr(R_POLICY_CTRL, 32'h0004_0020);
  set_modes(MODE_FIXED, MODE_MAVG, MODE_FIXED, MODE_FIXED);
  cluster_up(1, "tag_three_events");
  wexp = be_fallback(be_tbe(c1, 0), 8'h04);
  note($sformatf("model: L2 fallback wait %0d ticks at a dirty count of 0", wexp));

  // Lone cluster event: decision latency from the cluster idle flag
  tt_clear();
  tt_on = 1'b1;
  core_enter_wfi(16'h00F0, idle_at);
  wait_cycles(200);
  check_eq("lone event: one cluster decision", 1, tt_n_dec);
  check_eq("lone event: decision during the event", 1, tt_dec_event);
  check_eq("lone event: wait of the model", wexp, tt_dec_wait);
  latency = tt_dec_at - tt_rise[0];
  measure("tag_three_events_latency", latency);
  tt_on = 1'b0;
  cluster_up(1, "tag_three_events lone event");

  // Three events: the second and the third start before the first event's
  // decision could land
  tt_clear();
  tt_on = 1'b1;
  core_enter_wfi(16'h00F0, idle_at);
  while (tt_n_rise == 0 && cyc < idle_at + 200) @(posedge i_clk);
  tt_bounce("first bounce");
  while (tt_n_rise < 2 && cyc < tt_rise[0] + 200) @(posedge i_clk);
  tt_bounce("second bounce");
  while (tt_n_rise < 3 && cyc < tt_rise[0] + 200) @(posedge i_clk);
  check_eq("three cluster events", 3, tt_n_rise);
  measure("tag_three_events_span", tt_rise[2] - tt_rise[0]);
  check(tt_rise[2] - tt_rise[0] < latency, $sformatf(
        "third event starts %0d cycles after the first, inside the decision latency of %0d",
        tt_rise[2] - tt_rise[0],
        latency
        ));
  wait_cycles(200);
  check_eq("three events: one cluster decision", 1, tt_n_dec);
  check_eq("three events: the decision lands on the third event", 3, tt_dec_event);
  check_eq("three events: wait of the model", wexp, tt_dec_wait);
  check_eq("dirty count of L2 1 stayed 0", 0, l2_dirty[1]);
  tt_on = 1'b0;
  spent = 0;
  while (!o_l2_flush_req[1] && spent < (int'(wexp) + 8) * tick_cycles() + 3000) begin
    @(posedge i_clk);
    spent++;
  end
  check(o_l2_flush_req[1] === 1'b1, "L2 1 starts its flush after the wait of its third event");
  for (int c = 4; c < 8; c++) check_eq($sformatf("no state lost on core %0d", c), 0, dom_err_lost[c]);
  check_eq("no state lost on L2 1", 0, dom_err_lost[DOM_L2_0+1]);
endtask
