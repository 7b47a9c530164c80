// =============================================================================
// tests_ret.svh : partial-state retention sequences at the top level
// =============================================================================

// =============================================================================
// Registers and pin views
// =============================================================================
localparam int R_RET_VID0 = 12'h314;
localparam int R_RET_VID1 = 12'h318;
localparam int R_RET_COUNT0 = 12'h340;
localparam int R_PKG_CTRL_RET = 12'h1E0;

// Retention probes, after the numbers of tests_cluster.svh
localparam int P_RET = 9;
localparam int P_RET_ACK = 10;

// In R at the pins: request and acknowledge high, isolated, in reset, off
function automatic logic dom_in_ret(input int d);
  return o_dom_ret_req[d] && i_dom_ret_ack[d] && o_dom_iso[d] && !o_dom_rst_n[d]
      && dom_is_off(d);
endfunction

function automatic logic ret_probe(input int p, input int d);
  if (p == P_RET) return o_dom_ret_req[d];
  if (p == P_RET_ACK) return i_dom_ret_ack[d];
  return probe(p, d);
endfunction

task automatic wait_ret_probe(input int p, input int d, input logic val, input int max_cycles,
                              output int at);
  int n;
  n  = 0;
  at = -1;
  while (n < max_cycles) begin
    @(posedge i_clk);
    #1;
    n++;
    if (ret_probe(p, d) === val) begin
      at = cyc;
      break;
    end
  end
endtask

task automatic wait_in_ret(input logic [N_DOM-1:0] mask, input int max_cycles, output int spent);
  logic all_in;
  spent = 0;
  forever begin
    all_in = 1'b1;
    for (int d = 0; d < N_RET; d++) if (mask[d] && !dom_in_ret(d)) all_in = 1'b0;
    if (all_in || spent >= max_cycles) break;
    @(posedge i_clk);
    #1;
    spent++;
  end
endtask

// =============================================================================
// Configuration
// =============================================================================
// R for each kind with its default depth (1 = OFF), promotion disable and
// promotion constant, and the retention timeouts. Every coefficient set is
// committed again, so the retention fields of the active set are the ones
// written here.
task automatic ret_cfg(input logic en_core, input logic en_l2, input logic depth_core,
                       input logic depth_l2, input logic dis_core, input logic dis_l2,
                       input logic [15:0] promo_core, input logic [15:0] promo_l2);
  reg_wr(R_RET_PROMO, {promo_l2, promo_core});
  reg_wr(R_RET_CTRL, r_ctrl_word(en_core, en_l2, depth_core, depth_l2, 4'h2, 4'h2, dis_core,
                                 dis_l2));
  reg_wr(R_TIMEOUT4, 32'h0010_0010);
endtask

task automatic ret_timeouts(input logic [15:0] retain, input logic [15:0] rrestore);
  reg_wr(R_TIMEOUT4, {rrestore, retain});
endtask

// Cluster 1 running with its four cores, policy mode m for the cluster and
// a fixed delay of fd ticks
task automatic ret_start(input string what, input mode_e m, input logic [15:0] fd);
  wait_boot(what);
  reg_wr(R_POLICY_DELAY, {16'h0002, fd});
  set_modes(MODE_FIXED, m, MODE_FIXED, MODE_FIXED);
  cluster_up(1, what);
  reg_wr(R_LOG_CTRL, 32'h1);
endtask

task automatic ret_count(input int ctx, output int entries, output int promos);
  logic [31:0] data;
  reg_rd(R_RET_COUNT0 + 4 * ctx, data);
  entries = int'(data[15:0]);
  promos  = int'(data[31:16]);
endtask

// Raises the interrupt of every core in the mask and waits until each runs
task automatic ret_wake(input logic [N_CORE-1:0] mask, input int max_cycles, input string what);
  int spent;
  for (int c = 0; c < N_CORE; c++) if (mask[c]) i_core_irq[c] = 1'b1;
  wait_running_mask(N_DOM'(mask), max_cycles, spent);
  check(spent < max_cycles, $sformatf("%s: cores 0x%04h running after their wake", what, mask));
  wait_cycles(8);
  for (int c = 0; c < N_CORE; c++) if (mask[c]) i_core_irq[c] = 1'b0;
  wait_cycles(12);
endtask

// =============================================================================
// Step matching
// =============================================================================
// True when the order steps of d from index from_idx are exactly those of
// the scenario
function automatic logic steps_are(input int d, input int from_idx, input int scen,
                                   input int abort_at, input logic saved);
  int ng;
  int ne;
  ng = 0;
  ne = exp_count(dom_kind(d), scen, abort_at, saved);
  for (int i = from_idx; i < rec_n[d]; i++) begin
    if (is_order_step(rec_step[d][i])) begin
      if (ng >= ne) return 1'b0;
      if (rec_step[d][i] != exp_step(dom_kind(d), scen, abort_at, saved, ng)) return 1'b0;
      ng++;
    end
  end
  return ng == ne;
endfunction

task automatic show_steps(input int d, input int from_idx, input string what);
  string s;
  s = "";
  for (int i = from_idx; i < rec_n[d]; i++)
  if (is_order_step(rec_step[d][i])) s = {s, " ", step_name(rec_step[d][i])};
  $display("  %s dom %0d steps:%s", what, d, s);
endtask

// Compares the steps of d with two scenarios in a row
task automatic compare_chain(input int d, input int s1, input int a1, input int s2, input int a2,
                             input string what);
  int    n1;
  int    n2;
  int    ng;
  logic  ok;
  string s_exp;
  n1 = exp_count(dom_kind(d), s1, a1, 1'b0);
  n2 = exp_count(dom_kind(d), s2, a2, 1'b0);
  ng = 0;
  ok = 1'b1;
  for (int i = 0; i < rec_n[d]; i++) begin
    if (is_order_step(rec_step[d][i])) begin
      if (ng >= n1 + n2) ok = 1'b0;
      else if (rec_step[d][i] != ((ng < n1) ? exp_step(dom_kind(d), s1, a1, 1'b0, ng)
                                            : exp_step(dom_kind(d), s2, a2, 1'b0, ng - n1)))
        ok = 1'b0;
      ng++;
    end
  end
  if (ng != n1 + n2) ok = 1'b0;
  if (!ok) begin
    s_exp = "";
    for (int i = 0; i < n1; i++)
      s_exp = {s_exp, " ", step_name(exp_step(dom_kind(d), s1, a1, 1'b0, i))};
    for (int i = 0; i < n2; i++)
      s_exp = {s_exp, " ", step_name(exp_step(dom_kind(d), s2, a2, 1'b0, i))};
    $display("  expected:%s", s_exp);
    show_steps(d, 0, what);
  end
  check(ok, $sformatf("%s: dom %0d steps match the model chain (%0d steps)", what, d, n1 + n2));
endtask

// Abort outcomes of an R entry, in the order they are tried
localparam int R_OUT_N = 10;

function automatic int r_out_scen(input int o);
  case (o)
    4:       return SC_R_WITHDRAW;
    6:       return SC_R_ABORT_ISO0;
    default: return SC_R_ABORT;
  endcase
endfunction

function automatic int r_out_state(input int o);
  case (o)
    0:       return SEQ_N_QUIESCE;
    1:       return SEQ_N_CLKGATE;
    2:       return SEQ_N_WAIT;
    3:       return SEQ_N_RETAIN;
    4:       return SEQ_N_RETAIN;
    5:       return SEQ_N_ISO;
    6:       return SEQ_N_ISO;
    7:       return SEQ_N_RST;
    8:       return SEQ_N_SWOFF;
    default: return SEQ_RET;
  endcase
endfunction

function automatic string r_out_name(input int o);
  case (o)
    0:       return "N_QUIESCE (core) or N_HOLD (L2)";
    1:       return "N_CLKGATE";
    2:       return "N_WAIT";
    3:       return "N_RETAIN, acknowledge high";
    4:       return "N_RETAIN or N_ISO before isolation, withdrawn";
    5:       return "N_ISO";
    6:       return "N_ISO, before isolation";
    7:       return "N_RST (commit cycle)";
    8:       return "N_SWOFF";
    default: return "RET";
  endcase
endfunction

// Outcome of one aborted R entry of d: the first model scenario that its
// steps match. A wake in N_RETAIN, or in N_ISO before isolation, withdraws
// the request whether or not the acknowledge was seen, so outcomes 3 and 6,
// an abort through X_RRESTORE from those steps, must match no run. A wake
// in N_CLKGATE and one in N_WAIT show the same steps, so the clock gap tells
// them apart; a wake in N_SWOFF and one after RET
// show the same steps too, so the wake pin time against the switch-off
// tells those apart: the sequencer sees the acknowledges low two cycles
// after the pins, and the wake three cycles after its pin. Returns -1 when
// nothing matches.
function automatic int r_classify(input int d, input int wake_at);
  int   gap;
  int   off_at;
  kind_e k;
  k = dom_kind(d);
  for (int o = 0; o < 9; o++) begin
    if (o == 3 || o == 6) continue;
    if (k != KIND_CORE && o == 0) begin
      if (steps_are(d, 0, SC_R_ABORT, SEQ_N_HOLD, 1'b0)) return 0;
      continue;
    end
    if (steps_are(d, 0, r_out_scen(o), r_out_state(o), 1'b0)) begin
      if (o == 1 || o == 2) begin
        gap = rec_find(d, 0, ST_CLK_1, 0) - rec_find(d, 0, ST_CLK_0, 0);
        return (gap == 1) ? 1 : 2;
      end
      if (o == 8) begin
        off_at = rec_find(d, 0, ST_OFF, 0);
        return (off_at < 0 || wake_at + 1 <= off_at) ? 8 : 9;
      end
      return o;
    end
  end
  return -1;
endfunction

// =============================================================================
// Test: ret_core_entry
// =============================================================================
// Core 5 enters R from an always-mode decision with the default depth R
// and promotion disabled, and wakes. Steps, DOM_STATE, event log, RET_COUNT
// and the state token against the model.
task automatic t_ret_core_entry();
  int   spent;
  int   idle_at;
  int   st;
  int   e0;
  int   p0;
  int   e1;
  int   p1;
  logic [15:0] checks0;
  ret_start("ret_core_entry", MODE_ALWAYS, 16'd4);
  ret_cfg(1'b1, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 16'h0200, 16'h0400);
  check(!r_mode_deep(1'b1, 1'b0), "model: always mode with DEPTH_CORE = 0 decides R");
  check_eq("model: promotion disabled gives an infinite promotion wait", WAIT_INF,
           r_mode_promo(1'b1, 16'h0200));
  log_collect(5);
  ret_count(5, e0, p0);

  rec_clear_all();
  core_enter_wfi(16'h0020, idle_at);
  wait_in_ret(N_DOM'(1) << 5, 2000, spent);
  check(dom_in_ret(5), "core 5 reaches R at the pins");
  wait_cycles(8);
  compare_steps(5, 0, KIND_CORE, SC_R_ENTRY, 0, 1'b0, "R entry");
  read_dom_state(5, st);
  check_eq("DOM_STATE of core 5 reads RET", r_final_state(SC_R_ENTRY, 0), st);
  check(o_dom_iso[DOM_L2_0+1] == 1'b0 && dom_running(DOM_L2_0 + 1), "L2 1 keeps running");
  ret_count(5, e1, p1);
  check_eq("RET_COUNT[5].ENTRIES counts the entry", e0 + 1, e1);
  check_eq("RET_COUNT[5].PROMOTIONS unchanged", p0, p1);
  check_eq("core 5 made one retention capture", 1, dom_ret_captures[5]);
  wait_cycles(6 * tick_cycles());
  check(dom_in_ret(5), "core 5 stays in R with promotion disabled");

  rec_clear_all();
  checks0 = dom_token_checks[5];
  ret_wake(16'h0020, 2000, "R exit");
  compare_steps(5, 0, KIND_CORE, SC_R_EXIT, 0, 1'b0, "R exit");
  read_dom_state(5, st);
  check_eq("DOM_STATE of core 5 reads RUN", r_final_state(SC_R_EXIT, 0), st);
  check(dom_token_checks[5] != checks0, "core 5 state token checked at its release");
  check_eq("core 5 put its retained state back once", 1, dom_ret_puts[5]);
  check_eq("core 5 ran no full restore", 0, dom_restores[5]);
  log_check(5, SC_R_ABORT, SEQ_N_SWOFF, "R entry and exit (GATED, RUNNING)");
endtask

// =============================================================================
// Test: ret_core_abort, ret_l2_abort
// =============================================================================
// A wake in every R entry step, the commit cycle included (DR15). The wake
// pin is swept over offsets from two pin anchors: the quiesce request (core)
// or clock stop (L2) for the steps before the retain step, and the
// retention request for the rest. Every run must match one model outcome
// and end in RUN, and every target step must be hit by some offset. The
// domain models check the pin order of each restore, and the checkers the
// isolation and token invariants.
task automatic ret_abort_sweep(input int d, input int wake_core, input int adom,
                               input int anchor, input int k_lo, input int k_hi,
                               inout logic [R_OUT_N-1:0] hit, input string what);
  int          idle_at;
  int          a;
  int          o;
  int          st;
  int          spent;
  int          wake_at;
  logic [N_CORE-1:0] m;
  m = (d < N_CORE) ? N_CORE'(1) << d : N_CORE'(16'h00F0);
  for (int k = k_lo; k <= k_hi; k++) begin
    rec_clear_all();
    core_enter_wfi(m, idle_at);
    wait_ret_probe(anchor, adom, (anchor == P_CLK) ? 1'b0 : 1'b1, 4000, a);
    check(a > 0, $sformatf("%s k %0d: anchor seen", what, k));
    irq_after(wake_core, k);
    wake_at = cyc;
    wait_running_mask(N_DOM'(1) << wake_core, 3000, spent);
    check(spent < 3000, $sformatf("%s k %0d: core %0d back to running", what, k, wake_core));
    wait_cycles(10);
    i_core_irq[wake_core] = 1'b0;
    wait_cycles(20);
    o = r_classify(d, wake_at);
    if (o < 0) show_steps(d, 0, $sformatf("%s k %0d", what, k));
    check(o >= 0, $sformatf("%s k %0d: dom %0d steps match one R abort outcome of the model",
                            what, k, d));
    if (o >= 0) begin
      if (!hit[o]) note($sformatf("%s: wake offset %0d lands in %s", what, k, r_out_name(o)));
      hit[o] = 1'b1;
    end
    read_dom_state(d, st);
    check_eq($sformatf("%s k %0d: DOM_STATE reads RUN", what, k), SEQ_RUN, st);
    // Cores left in R or waiting come back for the next run
    if (d >= N_CORE) ret_wake(16'h00F0, 4000, what);
  end
endtask

task automatic t_ret_core_abort();
  logic [R_OUT_N-1:0] hit;
  ret_start("ret_core_abort", MODE_FIXED, 16'd1);
  ret_cfg(1'b1, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 16'h0200, 16'h0400);
  hit = '0;
  ret_abort_sweep(5, 5, 5, P_QREQ, 0, 9, hit, "core 5 early");
  ret_abort_sweep(5, 5, 5, P_RET, 0, 14, hit, "core 5 late");
  for (int o = 0; o < R_OUT_N; o++)
  if (o != 3 && o != 6)
    check(hit[o], $sformatf("core 5: some wake offset lands in %s", r_out_name(o)));
  check_eq("core 5 ran no full restore in any abort", 0, dom_restores[5]);
endtask

task automatic t_ret_l2_abort();
  logic [R_OUT_N-1:0] hit;
  ret_start("ret_l2_abort", MODE_FIXED, 16'd1);
  ret_cfg(1'b1, 1'b1, 1'b0, 1'b0, 1'b1, 1'b1, 16'h0200, 16'h0400);
  hit = '0;
  ret_abort_sweep(DOM_L2_0 + 1, 4, 4, P_CLK, 0, 6, hit, "L2 1 early");
  ret_abort_sweep(DOM_L2_0 + 1, 4, DOM_L2_0 + 1, P_RET, 0, 14, hit, "L2 1 late");
  for (int o = 1; o < R_OUT_N; o++)
  if (o != 3 && o != 6)
    check(hit[o], $sformatf("L2 1: some wake offset lands in %s", r_out_name(o)));
  check_eq("L2 1 ran no full restore in any abort", 0, dom_restores[DOM_L2_0+1]);
endtask

// =============================================================================
// Test: ret_promo_wake
// =============================================================================
// Core 5 in R with a promotion constant of 2 ticks, its L2 running. The
// promotion powers it up as an R exit, then runs OFF's entry from the save.
// A wake is swept over offsets from the promotion's first segment enable,
// so it lands in each promotion step: the power-up (which then completes
// as an R exit), N_SAVE, N_ISO, the commit cycle, N_SWOFF and OFF.
localparam int P_OUT_N = 8;

function automatic string p_out_name(input int o);
  case (o)
    0:       return "X_SEG";
    1:       return "X_RRESTORE";
    2:       return "X_ISO";
    3:       return "N_SAVE";
    4:       return "N_ISO";
    5:       return "N_RST (commit cycle)";
    6:       return "N_SWOFF";
    default: return "OFF";
  endcase
endfunction

function automatic int p_classify(input int d, input int wake_at);
  int seen_at;
  int off_at;
  // The wake reaches the sequencer three cycles after the pin
  seen_at = wake_at + 3;
  if (steps_are(d, 0, SC_R_EXIT, 0, 1'b0)) begin
    if (seen_at <= rec_find(d, 0, ST_CLK_1, 0)) return 0;
    if (seen_at <= rec_find(d, 0, ST_RST_1, 0)) return 1;
    return 2;
  end
  if (steps_are(d, 0, SC_R_PROMO_ABORT, SEQ_N_SAVE, 1'b0)) return 3;
  if (steps_are(d, 0, SC_R_PROMO_ABORT, SEQ_N_ISO, 1'b0)) return 4;
  if (steps_are(d, 0, SC_R_PROMO_ABORT, SEQ_N_RST, 1'b0)) return 5;
  if (steps_are(d, 0, SC_R_PROMO_ABORT, SEQ_N_SWOFF, 1'b0)) begin
    off_at = rec_find(d, 0, ST_OFF, 0);
    return (off_at < 0 || wake_at + 1 <= off_at) ? 6 : 7;
  end
  return -1;
endfunction

task automatic t_ret_promo_wake();
  logic [P_OUT_N-1:0] hit;
  int                 idle_at;
  int                 spent;
  int                 a;
  int                 o;
  int                 st;
  int                 wake_at;
  int                 e0;
  int                 p0;
  int                 e1;
  int                 p1;
  ret_start("ret_promo_wake", MODE_ALWAYS, 16'd4);
  ret_cfg(1'b1, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 16'd2, 16'h0400);
  dom_save_delay[5] = 16'd8;
  for (int s = 0; s < N_SEG; s++) dom_off_delay[5][s] = 16'd8;
  check_eq("model: promotion wait of a core in always mode is RET_PROMO.CORE", 2,
           r_mode_promo(1'b0, 16'd2));
  hit = '0;

  // One promotion to OFF with no wake
  ret_count(5, e0, p0);
  rec_clear_all();
  core_enter_wfi(16'h0020, idle_at);
  wait_in_ret(N_DOM'(1) << 5, 2000, spent);
  check(dom_in_ret(5), "core 5 in R before its promotion");
  rec_clear_all();
  wait_ret_probe(P_SEG0, 5, 1'b1, 8 * tick_cycles() + 400, a);
  check(a > 0, "promotion switch-on seen");
  wait_off(5, 2000, spent);
  wait_cycles(20);
  compare_steps(5, 0, KIND_CORE, SC_R_PROMO, 0, 1'b0, "promotion to OFF");
  read_dom_state(5, st);
  check_eq("DOM_STATE of core 5 reads OFF after its promotion", r_final_state(SC_R_PROMO, 0), st);
  check(!o_dom_ret_req[5] && !i_dom_ret_ack[5], "retention handshake at rest in OFF");
  check(o_core_quiesce_req[5], "quiesce held through the promotion");
  ret_count(5, e1, p1);
  check_eq("RET_COUNT[5].PROMOTIONS counts the promotion", p0 + 1, p1);
  check_eq("RET_COUNT[5].ENTRIES counts the R entry", e0 + 1, e1);
  check_eq("core 5 saved once in its promotion", 1, dom_saves[5]);
  ret_wake(16'h0020, 2000, "exit after the promotion");

  for (int k = 0; k <= 36; k += (k < 12) ? 3 : 1) begin
    rec_clear_all();
    core_enter_wfi(16'h0020, idle_at);
    wait_in_ret(N_DOM'(1) << 5, 2000, spent);
    // The recorder logs the switch-off of the R entry after this poll
    wait_cycles(2);
    rec_clear_all();
    wait_ret_probe(P_SEG0, 5, 1'b1, 8 * tick_cycles() + 400, a);
    check(a > 0, $sformatf("promotion k %0d: switch-on seen", k));
    irq_after(5, k);
    wake_at = cyc;
    wait_running_mask(N_DOM'(1) << 5, 3000, spent);
    check(spent < 3000, $sformatf("promotion k %0d: core 5 back to running", k));
    wait_cycles(10);
    i_core_irq[5] = 1'b0;
    wait_cycles(20);
    o = p_classify(5, wake_at);
    if (o == 7 || o == 6)
      note($sformatf("promotion k %0d: wake pin in cycle %0d, power off at the pins in cycle %0d", k,
                     wake_at, rec_find(5, 0, ST_OFF, 0)));
    if (o < 0) show_steps(5, 0, $sformatf("promotion k %0d", k));
    check(o >= 0, $sformatf("promotion k %0d: steps match one model outcome", k));
    if (o >= 0) begin
      if (!hit[o]) note($sformatf("promotion: wake offset %0d lands in %s", k, p_out_name(o)));
      hit[o] = 1'b1;
    end
    read_dom_state(5, st);
    check_eq($sformatf("promotion k %0d: DOM_STATE reads RUN", k), SEQ_RUN, st);
  end
  for (int o2 = 0; o2 < P_OUT_N; o2++)
  check(hit[o2], $sformatf("promotion: some wake offset lands in %s", p_out_name(o2)));
endtask

// =============================================================================
// Test: ret_wake16
// =============================================================================
// All 16 cores in R with their L2s held on by DOM_ON, woken in one cycle.
// The arbiter stages the 32 core segments within the budget, and each core
// must run within the rush bound of the dep chapter with the retention
// restore in place of the full one. The R exit releases the reset and then,
// one cycle later, isolation, which the bound allows for with 2 cycles.
task automatic t_ret_wake16();
  int spent;
  int idle_at;
  int p;
  int n;
  int offset;
  int bound;
  int run_at [N_CORE];
  int last;
  logic done;
  logic all_in;
  wait_boot("ret_wake16");
  set_modes(MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS);
  reg_wr(R_DOM_ON, 32'h000F_0000);
  ret_cfg(1'b1, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 16'h0200, 16'h0400);
  wake_cores(16'hFFFE, "ret_wake16");
  core_enter_wfi(16'hFFFF, idle_at);
  wait_in_ret(N_DOM'(16'hFFFF), 6000, spent);
  all_in = 1'b1;
  for (int c = 0; c < N_CORE; c++) if (!dom_in_ret(c)) all_in = 1'b0;
  check(all_in, "all 16 cores in R");

  n      = rush_n(16, 4);
  offset = rush_grant_offset(31, n, (int'(dom_on_delay[0][0]) + 2) + 2);
  bound  = 2 + 1 + offset + 10 + int'(dom_on_delay[0][0]) + int'(dom_ret_rel_delay[0]) + 2;
  note($sformatf("ret_wake16: n = %0d, last grant offset %0d, bound %0d cycles", n, offset, bound));
  for (int c = 0; c < N_CORE; c++) begin
    run_at[c]     = -1;
    wake_bound[c] = bound + 2;
  end
  @(posedge i_clk);
  #(CLK_HALF / 4);
  i_core_irq = '1;
  p          = cyc;
  done       = 1'b0;
  spent      = 0;
  while (!done && spent < 3000) begin
    @(posedge i_clk);
    #1;
    spent++;
    done = 1'b1;
    for (int c = 0; c < N_CORE; c++) begin
      if (run_at[c] < 0 && dom_running(c)) run_at[c] = cyc - p;
      if (run_at[c] < 0) done = 1'b0;
    end
  end
  last = 0;
  for (int c = 0; c < N_CORE; c++) if (run_at[c] > last) last = run_at[c];
  check(done, "all 16 cores reach running from R");
  measure("ret_wake16_last_core_running_cycles", last);
  check_le("last core running from R within the rush bound", bound + 2, last);
  wait_cycles(10);
  i_core_irq = '0;
  wait_cycles(10);
  for (int c = 0; c < N_CORE; c++) begin
    check_eq($sformatf("core %0d put its retained state back", c), 1, dom_ret_puts[c]);
    wake_bound[c] = 1000;
  end
endtask

// =============================================================================
// Cluster helpers
// =============================================================================
// Puts the four cores of cluster 1 into WFI and waits for them, and with
// with_l2 for L2 1 too, to reach R. wait_all_off waits for OFF, not R.
task automatic cluster1_to_ret(input logic with_l2, input string what);
  int idle_at;
  int spent;
  logic [N_DOM-1:0] m;
  m = N_DOM'(16'h00F0);
  if (with_l2) m[DOM_L2_0+1] = 1'b1;
  rec_clear_all();
  core_enter_wfi(16'h00F0, idle_at);
  wait_in_ret(m, 20 * tick_cycles() + 4000, spent);
  for (int d = 0; d < N_RET; d++)
  if (m[d]) check(dom_in_ret(d), $sformatf("%s: dom %0d in R", what, d));
endtask

task automatic wait_all_off(input logic [N_DOM-1:0] m, input int max_cycles, output int spent);
  logic all_off;
  spent = 0;
  forever begin
    all_off = 1'b1;
    for (int d = 0; d < N_DOM; d++)
      if (m[d] && (!dom_is_off(d) || (d < N_RET && o_dom_ret_req[d]))) all_off = 1'b0;
    if (all_off || spent >= max_cycles) break;
    @(posedge i_clk);
    #1;
    spent++;
  end
endtask

// =============================================================================
// Test: ret_cluster_pkg (DR12)
// =============================================================================
// Cluster 0 with its cores and L2 in R and both promotion constants short.
// The cores' promotion waits end while their L2 is in R, so they are only
// marked; the L2's ends and runs the cluster sequence, which takes every
// domain of the cluster to OFF. The LLC, fabric and package then follow,
// and a core interrupt wakes the package.
task automatic t_ret_cluster_pkg();
  int   spent;
  int   idle_at;
  int   n;
  int   st;
  logic seen_ret;
  wait_boot("ret_cluster_pkg");
  set_modes(MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS);
  reg_wr(R_POLICY_DELAY, 32'h0002_0040);
  ret_cfg(1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 16'd2, 16'd6);
  wake_cores(16'h000E, "ret_cluster_pkg");
  reg_wr(R_PKG_CTRL_RET, 32'h1);
  reg_wr(R_DOM_OFF, 32'h1 << DOM_IO);
  rec_clear_all();
  core_enter_wfi(16'h000F, idle_at);
  seen_ret = 1'b0;
  n        = 0;
  while (n < 40 * tick_cycles() && o_clk_req !== 1'b0) begin
    @(posedge clk_free);
    #1;
    n++;
    if (dom_in_ret(DOM_L2_0) && dom_in_ret(0) && dom_in_ret(1) && dom_in_ret(2) && dom_in_ret(3))
      seen_ret = 1'b1;
  end
  check(seen_ret, "cluster 0 cores and L2 were all in R together");
  check(o_clk_req === 1'b0, "package sleep reached after the cluster promotion");
  for (int d = 0; d < N_DOM; d++) check(dom_is_off(d), $sformatf("dom %0d off in package sleep", d));
  compare_chain(DOM_L2_0, SC_R_ENTRY, 0, SC_R_PROMO, 0, "L2 0 R entry and promotion");
  for (int c = 0; c < 4; c++)
    compare_chain(c, SC_R_ENTRY, 0, SC_R_PROMO, 0, $sformatf("core %0d R entry and promotion", c));
  for (int c = 0; c < 4; c++)
    check(rec_find(c, 0, ST_SAVE_1, 0) > rec_find(DOM_L2_0, 0, ST_ISO_0, 0),
          $sformatf("core %0d promoted only after L2 0 released isolation", c));
  check(rec_find(DOM_L2_0, 0, ST_FLUSH_1, 0) > rec_find(3, 0, ST_SEG_OFF, 1)
        || rec_find(DOM_L2_0, 0, ST_FLUSH_1, 0) > rec_find(3, 0, ST_SAVE_1, 0),
        "L2 0 flushes only after its cores' promotions");
  ret_wake(16'h0001, 6000, "package wake");
  check(o_clk_req === 1'b1, "package awake after the interrupt");
  check_eq("core 0 token intact after R, promotion, OFF and package sleep", 0, dom_err_token[0]);
  read_dom_state(0, st);
  check_eq("DOM_STATE of core 0 reads RUN", SEQ_RUN, st);
endtask

// =============================================================================
// Test: ret_dr20_a, ret_dr20_b, ret_dr20_c (DR12, DR20)
// =============================================================================
// Cluster 1 with its cores in R and the L2 deciding OFF after a nonzero
// wait: the L2 leaves its wait with depth OFF, holds at the start of its
// flush, promotes its cores in R under its running self, flushes its dirty
// lines and reaches OFF with every core OFF. Variant a: moving-average mode,
// R for cores only, core promotion disabled. b: the same with promotion
// enabled. c: fixed-delay mode with default depths R for cores, OFF for L2s.
task automatic t_ret_dr20(input int variant);
  string    what;
  be_coef_t c0;
  be_coef_t c1;
  logic [15:0] tbe_l2;
  logic [15:0] fb_l2;
  logic [15:0] fr_core;
  int       spent;
  int       idle_at;
  int       st;
  int       ticks;
  what = $sformatf("ret_dr20 variant %0d", variant);
  ret_start(what, (variant == 2) ? MODE_FIXED : MODE_MAVG, 16'd6);
  c0 = coef(32'h1800, 32'h100, 32'h300, 32'h10, 32'h8889, 3);
  c1 = coef(32'h4000, 32'h100, 32'h100, 32'h40, 32'h8889, 16);
  be_commit(c0, c1);
  set_fallback(8'h10);
  l2_dirty_max[1] = DIRTY_W'(60);
  l2_dirty_en[1]  = 1'b1;
  wait_cycles(400);
  l2_dirty_en[1] = 1'b0;
  case (variant)
    0: ret_cfg(1'b1, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1, 16'h0200, 16'h0400);
    1: ret_cfg(1'b1, 1'b0, 1'b1, 1'b1, 1'b0, 1'b1, 16'h0200, 16'h0400);
    default: ret_cfg(1'b1, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 16'h0200, 16'h0400);
  endcase
  // RET_TBE of a core at its reset value, 4 ticks
  fr_core = be_fallback(16'd4, 8'h10);
  tbe_l2  = be_tbe(c1, int'(l2_dirty[1]));
  fb_l2   = be_fallback(tbe_l2, 8'h10);
  if (variant < 2)
    note($sformatf("%s: model core wait %0d ticks (R), L2 T_be %0d, L2 wait %0d ticks (OFF)", what,
                   fr_core, tbe_l2, fb_l2));
  rec_clear_all();
  // In fixed-delay mode the cores and the L2 wait equally long, so cores 5
  // to 7 go first and core 4, whose idle starts the L2's event, may meet the
  // L2's wait end and go to OFF at once
  if (variant == 2) begin
    core_enter_wfi(16'h00E0, idle_at);
    wait_in_ret(N_DOM'(16'h00E0), 20 * tick_cycles() + 2000, spent);
    check(dom_in_ret(5) && dom_in_ret(6) && dom_in_ret(7), $sformatf("%s: cores 5 to 7 in R", what));
    core_enter_wfi(16'h0010, idle_at);
  end else begin
    core_enter_wfi(16'h00F0, idle_at);
    wait_in_ret(N_DOM'(16'h00F0), 20 * tick_cycles() + 2000, spent);
    check(dom_in_ret(4) && dom_in_ret(5) && dom_in_ret(6) && dom_in_ret(7),
          $sformatf("%s: cores 4 to 7 in R", what));
  end
  if (variant < 2) begin
    ticks = rec_ticks_between(4, ST_CLK_0, 0, ST_RET_1, 0);
    check(ticks >= int'(fr_core) - 1 && ticks <= int'(fr_core) + 2, $sformatf(
          "%s: core 4 clock gated for the model wait before R, %0d ticks (seen %0d)", what,
          fr_core, ticks));
  end
  wait_all_off(N_DOM'(16'h00F0) | (N_DOM'(1) << (DOM_L2_0 + 1)), 200 * tick_cycles(), spent);
  check(dom_is_off(DOM_L2_0 + 1), $sformatf("%s: L2 1 reaches OFF", what));
  for (int c = 4; c < 8; c++) begin
    check(dom_is_off(c) && !o_dom_ret_req[c], $sformatf("%s: core %0d OFF, not R", what, c));
    read_dom_state(c, st);
    check_eq($sformatf("%s: DOM_STATE of core %0d reads OFF", what, c), SEQ_OFF, st);
    check(rec_find(c, 0, ST_SAVE_1, 0) >= 0 && rec_find(c, 0, ST_SAVE_1, 0)
          < rec_find(DOM_L2_0 + 1, 0, ST_FLUSH_1, 0),
          $sformatf("%s: core %0d promoted before the L2 flush starts", what, c));
  end
  check_eq($sformatf("%s: L2 1 flushed its 60 dirty lines", what), 60, l2_flushed[1]);
  compare_steps(DOM_L2_0 + 1, 0, KIND_L2, SC_ENTRY, 0, 1'b0, $sformatf("%s: L2 1 OFF entry", what));
  ret_wake(16'h0010, 4000, what);
  check_eq($sformatf("%s: core 4 state token intact", what), 0, dom_err_token[4]);
endtask

// =============================================================================
// Test: ret_dr16
// =============================================================================
// Moving-average mode with the cores' fallback long and the L2's short: the
// L2's wait ends first and it waits in N_WAIT, clock gated, for its cores to
// commit. Core 4 then wakes from clock gate, and its clock enable must read
// high within 6 cycles of the interrupt pin. The L2 never raises its
// retention request while a core is clock gated.
task automatic t_ret_dr16();
  int idle_at;
  int p;
  int at;
  int spent;
  int l2_ret;
  ret_start("ret_dr16", MODE_MAVG, 16'd4);
  be_commit(coef(32'h1800, 32'h100, 32'h300, 32'h10, 32'h8889, 3),
            coef(32'h4000, 32'h100, 32'h100, 32'h40, 32'h8889, 16));
  // Core factor 0xF0 (60 ticks before R), L2 factor 0x10 (16 ticks)
  reg_wr(R_POLICY_CTRL, {8'h0, 8'h10, 8'hF0, 8'h20});
  ret_cfg(1'b1, 1'b1, 1'b0, 1'b0, 1'b1, 1'b1, 16'h0200, 16'h0400);
  note($sformatf("ret_dr16: model waits, core %0d ticks, L2 %0d ticks", be_fallback(16'd4, 8'hF0),
                 be_fallback(16'd16, 8'h10)));
  rec_clear_all();
  core_enter_wfi(16'h00F0, idle_at);
  wait_cycles(30 * tick_cycles());
  check(core_is_gated(4), "core 4 clock gated in its long wait");
  check(!o_dom_clk_en[DOM_L2_0+1], "L2 1 clock gated");
  check(!o_dom_ret_req[DOM_L2_0+1], "L2 1 has not raised its retention request");
  raise_irq(4, p);
  wait_clk_en(4, 50, at);
  measure("ret_dr16_clkgate_wake_cycles", at - p);
  check_le("core 4 clock enable within 6 cycles of its interrupt", 6, at - p);
  check(o_dom_clk_en[DOM_L2_0+1] === 1'b1, "L2 1 clock on no later than core 4's");
  wait_running_mask(N_DOM'(1) << 4, 200, spent);
  wait_cycles(5);
  i_core_irq[4] = 1'b0;
  l2_ret = rec_find(DOM_L2_0 + 1, 0, ST_RET_1, 0);
  check(l2_ret < 0, "L2 1 retention request never rose with core 4 clock gated");
  ret_wake(16'h00E0, 4000, "ret_dr16 others");
endtask

// =============================================================================
// Test: ret_dr18
// =============================================================================
// Cluster 1 in R, core promotion disabled, with slow L2 segments, a slow
// L2 retention restore and a slow PLL lock that gates the L2 clock. The
// L2's promotion runs the cluster sequence. No core switch-on may start
// before the L2's clock runs (the bench check core_power_up_after_l2_clock
// of the checkers), and each core's promotion starts only after the L2 has
// released isolation.
task automatic t_ret_dr18();
  int spent;
  int l2_clk;
  int l2_iso;
  int st;
  ret_start("ret_dr18", MODE_ALWAYS, 16'd4);
  ret_cfg(1'b1, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0, 16'h0200, 16'd4);
  for (int s = 0; s < N_SEG; s++) dom_on_delay[DOM_L2_0+1][s] = 16'd30;
  dom_ret_rel_delay[DOM_L2_0+1] = 16'd40;
  pll_lock_cycles[PLL_CL0+1]    = 16'd200;
  l2_pll_gate                   = 1'b1;
  cluster1_to_ret(1'b1, "ret_dr18");
  rec_clear_all();
  wait_all_off(N_DOM'(16'h00F0) | (N_DOM'(1) << (DOM_L2_0 + 1)), 60 * tick_cycles(), spent);
  check(dom_is_off(DOM_L2_0 + 1), "L2 1 reaches OFF through the cluster sequence");
  compare_steps(DOM_L2_0 + 1, 0, KIND_L2, SC_R_PROMO, 0, 1'b0, "L2 1 promotion");
  l2_clk = rec_find(DOM_L2_0 + 1, 0, ST_CLK_1, 0);
  l2_iso = rec_find(DOM_L2_0 + 1, 0, ST_ISO_0, 0);
  for (int c = 4; c < 8; c++) begin
    compare_steps(c, 0, KIND_CORE, SC_R_PROMO, 0, 1'b0, $sformatf("core %0d promotion", c));
    check(rec_find(c, 0, ST_SEG_ON, 0) > l2_clk, $sformatf(
          "core %0d switch-on after the L2 clock runs", c));
    check(rec_find(c, 0, ST_SEG_ON, 0) > l2_iso, $sformatf(
          "core %0d promotion starts after the L2 isolation release", c));
    read_dom_state(c, st);
    check_eq($sformatf("DOM_STATE of core %0d reads OFF", c), SEQ_OFF, st);
  end
  l2_pll_gate = 1'b0;
  ret_wake(16'h0040, 6000, "ret_dr18 wake");
endtask

// =============================================================================
// Test: ret_dr19
// =============================================================================
// Fixed-delay mode with R for both kinds. Cores 5 to 7 enter R first; core
// 4 idles later with a promotion constant of pc ticks, so its promotion
// wait ends while its L2 is in a step of its own entry that depends on pc:
// its wait, its retain and isolation steps, or R itself. The core is only
// marked: it stays in R, raises no wake (the L2 never turns its clock back
// on before R), and is promoted later by the L2's cluster sequence.
task automatic dr19_run(input int pc, input int lag, input string what);
  int idle_at;
  int spent;
  int l2_ret;
  int l2_clk_on;
  int core_on;
  ret_cfg(1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 16'(pc), 16'd10);
  rec_clear_all();
  core_enter_wfi(16'h00E0, idle_at);
  wait_in_ret(N_DOM'(16'h00E0), 20 * tick_cycles(), spent);
  wait_cycles(lag);
  core_enter_wfi(16'h0010, idle_at);
  wait_in_ret(N_DOM'(1) << (DOM_L2_0 + 1), 40 * tick_cycles(), spent);
  check(dom_in_ret(DOM_L2_0 + 1), $sformatf("%s: L2 1 reaches R", what));
  l2_ret    = rec_find(DOM_L2_0 + 1, 0, ST_RET_1, 0);
  l2_clk_on = rec_find(DOM_L2_0 + 1, 0, ST_CLK_1, 0);
  core_on   = rec_find(4, 0, ST_SEG_ON, 0);
  check(l2_clk_on < 0, $sformatf("%s: L2 1 clock never restarted during its entry", what));
  check(core_on < 0, $sformatf("%s: core 4 not powered up before its L2 reached R", what));
  check(dom_in_ret(4), $sformatf("%s: core 4 still in R", what));
  measure($sformatf("ret_dr19_pc%0d_core4_ret_to_l2_ret_cycles", pc),
          l2_ret - rec_find(4, 0, ST_RET_1, 0));
  wait_all_off(N_DOM'(16'h00F0) | (N_DOM'(1) << (DOM_L2_0 + 1)), 60 * tick_cycles(), spent);
  check(dom_is_off(4) && !o_dom_ret_req[4], $sformatf("%s: core 4 promoted to OFF by its L2", what));
  check(dom_is_off(DOM_L2_0 + 1), $sformatf("%s: L2 1 reaches OFF", what));
  ret_wake(16'h00F0, 6000, what);
endtask

task automatic t_ret_dr19();
  ret_start("ret_dr19", MODE_FIXED, 16'd3);
  // L2 wait of 3 ticks from core 4's idle: core 4's promotion wait of 1
  // tick ends in the L2's wait, of 3 near its retain step, of 4 and 5 in R
  dr19_run(1, 0, "pc 1");
  dr19_run(3, 0, "pc 3");
  dr19_run(4, 0, "pc 4");
  dr19_run(5, 0, "pc 5");
endtask

// =============================================================================
// Test: ret_dr21_wake, ret_dr21_save_to
// =============================================================================
// Cluster 1 in R, core promotion disabled, L2 promotion constant 4 ticks.
// A wake of core 4 + (k mod 4), or of the L2 through core 4, is swept over
// offsets from the L2's promotion switch-on, so that it lands in the L2's
// power-up, its hold with the cores promoting, its flush and its own OFF
// entry. The L2 must complete an ordinary exit to RUN (or, woken after its
// commit point, an exit from OFF), the waking core runs, and every other
// core settles in OFF or R.
task automatic t_ret_dr21_wake();
  int a;
  int spent;
  int st;
  int wc;
  int n_settled;
  ret_start("ret_dr21_wake", MODE_ALWAYS, 16'd4);
  ret_cfg(1'b1, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0, 16'h0200, 16'd4);
  for (int k = 0; k <= 66; k += 6) begin
    wc = 4 + (k / 6) % 4;
    cluster1_to_ret(1'b1, $sformatf("ret_dr21_wake k %0d", k));
    rec_clear_all();
    wait_ret_probe(P_SEG0, DOM_L2_0 + 1, 1'b1, 12 * tick_cycles(), a);
    check(a > 0, $sformatf("k %0d: L2 1 promotion switch-on seen", k));
    irq_after(wc, k);
    wait_running_mask((N_DOM'(1) << wc) | (N_DOM'(1) << (DOM_L2_0 + 1)), 4000, spent);
    check(spent < 4000, $sformatf("k %0d: core %0d and L2 1 running after the wake", k, wc));
    wait_cycles(10);
    i_core_irq[wc] = 1'b0;
    wait_cycles(300);
    read_dom_state(DOM_L2_0 + 1, st);
    check_eq($sformatf("k %0d: DOM_STATE of L2 1 reads RUN", k), SEQ_RUN, st);
    n_settled = 0;
    for (int c = 4; c < 8; c++) begin
      read_dom_state(c, st);
      if (c == wc) check_eq($sformatf("k %0d: woken core %0d RUN", k, c), SEQ_RUN, st);
      else if (st == SEQ_OFF || st == SEQ_RET || st == SEQ_RUN) n_settled++;
    end
    check_eq($sformatf("k %0d: every other core settled in OFF, RET or RUN", k), 3, n_settled);
    ret_wake(16'h00F0, 6000, $sformatf("k %0d", k));
  end
endtask

task automatic t_ret_dr21_save_to();
  int          spent;
  int          st;
  logic [31:0] status;
  logic        seen;
  ret_start("ret_dr21_save_to", MODE_ALWAYS, 16'd4);
  ret_cfg(1'b1, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0, 16'h0200, 16'd4);
  set_timeouts(16'h0400, 16'h0004, 16'h1000);
  dom_save_stuck[5] = 1'b1;
  cluster1_to_ret(1'b1, "ret_dr21_save_to");
  log_collect(5);
  rec_clear_all();
  wait_cycles(20 * tick_cycles());
  read_dom_state(5, st);
  check_eq("core 5 left clock gated after its promotion save timeout", SEQ_N_WAIT, st);
  check(o_core_quiesce_req[5] && !o_dom_clk_en[5], "core 5 quiesced with its clock off");
  read_dom_state(DOM_L2_0 + 1, st);
  check_eq("L2 1 stopped clock gated in N_WAIT", SEQ_N_WAIT, st);
  check(!o_dom_clk_en[DOM_L2_0+1] && dom_pg[DOM_L2_0+1], "L2 1 powered with its clock off");
  check(o_l2_flush_req[1] == 1'b0 && rec_find(DOM_L2_0 + 1, 0, ST_FLUSH_1, 0) < 0,
        "L2 1 never started its flush");
  for (int c = 4; c < 8; c++) begin
    if (c != 5) begin
      read_dom_state(c, st);
      check(st == SEQ_OFF || st == SEQ_RET, $sformatf("core %0d in OFF or RET (%0d)", c, st));
    end
  end
  log_collect(5);
  seen = 1'b0;
  for (int i = 0; i < log_n; i++) if (log_codes[i] == EVT_TO_SAVE) seen = 1'b1;
  check(seen, "core 5 logged TO_SAVE");
  reg_rd(R_IRQ_STATUS, status);
  check(status[IRQ_TIMEOUT], "TIMEOUT interrupt raised");
  dom_save_stuck[5] = 1'b0;
  ret_wake(16'h00F0, 6000, "ret_dr21_save_to recovery");
endtask

// =============================================================================
// Test: ret_pstate_flush
// =============================================================================
// L2 1 in R with 200 retained dirty lines, flushed slowly in the cluster
// sequence; a P-state request for cluster 1 lands in the middle of the
// flush. The flush completes, every line is written back, and the cluster
// reaches OFF.
task automatic t_ret_pstate_flush();
  int          spent;
  int          f_at;
  logic [31:0] pst;
  ret_start("ret_pstate_flush", MODE_ALWAYS, 16'd4);
  ret_cfg(1'b1, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0, 16'h0200, 16'd4);
  l2_dirty_max[1] = DIRTY_W'(200);
  l2_dirty_en[1]  = 1'b1;
  wait_cycles(1000);
  l2_dirty_en[1] = 1'b0;
  check_eq("L2 1 holds 200 dirty lines", 200, l2_dirty[1]);
  l2_flush_cycles[1] = 16'd8;
  cluster1_to_ret(1'b1, "ret_pstate_flush");
  check_eq("L2 1 keeps its 200 dirty lines in R", 200, l2_dirty[1]);
  wait_probe(P_FLUSH, DOM_L2_0 + 1, 1'b1, 20 * tick_cycles(), f_at);
  check(f_at > 0, "L2 1 starts its flush in the cluster sequence");
  wait_cycles(400);
  reg_rd(R_PSTATE_REQ, pst);
  reg_wr(R_PSTATE_REQ, (pst & ~32'h0000_00F0) | 32'h0000_0060);
  wait_all_off(N_DOM'(16'h00F0) | (N_DOM'(1) << (DOM_L2_0 + 1)), 8000, spent);
  check(dom_is_off(DOM_L2_0 + 1), "L2 1 reaches OFF after the flush");
  check_eq("L2 1 wrote back all 200 lines", 200, l2_flushed[1]);
  reg_wr(R_PSTATE_REQ, pst);
  ret_wake(16'h0010, 6000, "ret_pstate_flush wake");
endtask

// =============================================================================
// Test: ret_trip, ret_ctl_reset, ret_aon_reset
// =============================================================================
// Core 5 in R under a running L2 with RET_VID of rail 1 above the lowest
// P-state VID, and then core 5 in its promotion; in each a thermal trip, a
// control reset or an always-on reset lands. A trip drops every ceiling to
// P-state 0, and rail 1 must stay at or above its RET_VID while core 5 is
// retained. After an always-on reset the R exit and the promotion carry on.
// After a control reset every domain is cold and boots again, and a new R
// entry and exit work.
task automatic ret_disturb(input int kind, input logic in_promo, input string what);
  int idle_at;
  int spent;
  int a;
  int st;
  rec_clear_all();
  core_enter_wfi(16'h0020, idle_at);
  wait_in_ret(N_DOM'(1) << 5, 2000, spent);
  check(dom_in_ret(5), $sformatf("%s: core 5 in R", what));
  if (in_promo) begin
    wait_ret_probe(P_SEG0, 5, 1'b1, 12 * tick_cycles(), a);
    check(a > 0, $sformatf("%s: promotion switch-on seen", what));
    wait_cycles(6);
  end else wait_cycles(200);
  case (kind)
    0: begin
      for (int s = 3; s < 5; s++) begin
        sensor_period[s] = 16'd4;
        sensor_step[s]   = TEMP_W'(400);
        sensor_target[s] = TEMP_W'(1000);
      end
      wait_cycles(300);
      check(o_thermal_trip === 1'b1, $sformatf("%s: trip raised", what));
    end
    1: begin
      ctl_reset(20);
      wait_boot(what);
      for (int d = 0; d < N_RET; d++)
        check(!o_dom_ret_req[d], $sformatf("%s: dom %0d retention request low after reset", what, d));
      wait_cycles(20);
      for (int d = 0; d < N_RET; d++)
        check(!i_dom_ret_ack[d], $sformatf("%s: dom %0d retention acknowledge at rest", what, d));
      set_modes(MODE_FIXED, MODE_ALWAYS, MODE_FIXED, MODE_FIXED);
      ret_cfg(1'b1, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 16'h0200, 16'h0400);
      reg_wr(R_RET_VID0, 32'h3048_3030);
      cluster_up(1, what);
      rec_clear_all();
      core_enter_wfi(16'h0020, idle_at);
      wait_in_ret(N_DOM'(1) << 5, 2000, spent);
      check(dom_in_ret(5), $sformatf("%s: core 5 in R again after the reset", what));
    end
    default: begin
      aon_reset(6);
      wait_cycles(200);
    end
  endcase
  if (!in_promo || kind == 1) begin
    ret_wake(16'h0020, 4000, what);
  end else begin
    wait_off(5, 4000, spent);
    check(dom_is_off(5), $sformatf("%s: promotion reaches OFF", what));
    ret_wake(16'h0020, 4000, what);
  end
  read_dom_state(5, st);
  check_eq($sformatf("%s: DOM_STATE of core 5 reads RUN", what), SEQ_RUN, st);
endtask

task automatic t_ret_disturb(input int kind);
  string name;
  name = (kind == 0) ? "ret_trip" : (kind == 1) ? "ret_ctl_reset" : "ret_aon_reset";
  ret_start(name, MODE_ALWAYS, 16'd4);
  // Rail 1 kept at 0x48 or above while a domain on it is retained
  reg_wr(R_RET_VID0, 32'h3048_3030);
  ret_cfg(1'b1, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 16'h0200, 16'h0400);
  ret_disturb(kind, 1'b0, {name, " in R"});
  if (kind == 0) begin
    // The trip is sticky until a control reset
    ctl_reset(20);
    wait_boot(name);
    set_modes(MODE_FIXED, MODE_ALWAYS, MODE_FIXED, MODE_FIXED);
    reg_wr(R_RET_VID0, 32'h3048_3030);
    cluster_up(1, name);
    for (int s = 3; s < 5; s++) sensor_target[s] = TEMP_W'(300);
  end
  ret_cfg(1'b1, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 16'd3, 16'h0400);
  ret_disturb(kind, 1'b1, {name, " in promotion"});
endtask

// =============================================================================
// Test: ret_dr13
// =============================================================================
// Core 5 commits an R entry with segment 1 stuck on, so its switch-off
// times out and it faults after the commit point with its retained state.
// It keeps the request and acknowledge high and is not off. Once the
// segment is freed a wake runs the R exit with the retention restore, never
// the full restore, and the domain model checks that the token comes back.
task automatic t_ret_dr13();
  int          idle_at;
  int          spent;
  int          st;
  logic [15:0] checks0;
  ret_start("ret_dr13", MODE_ALWAYS, 16'd4);
  ret_cfg(1'b1, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 16'h0200, 16'h0400);
  set_timeouts(16'h0400, 16'h0100, 16'h0004);
  dom_stuck_off[5][1] = 1'b1;
  log_collect(5);
  rec_clear_all();
  core_enter_wfi(16'h0020, idle_at);
  wait_cycles(400);
  read_dom_state(5, st);
  check_eq("core 5 faulted after its R commit", r_final_state(SC_R_SWFAULT, 0), st);
  check(o_dom_ret_req[5] && i_dom_ret_ack[5], "retention request and acknowledge stay high");
  check(o_dom_iso[5] && !o_dom_rst_n[5], "core 5 isolated and in reset");
  compare_steps(5, 0, KIND_CORE, SC_R_SWFAULT, 0, 1'b0, "R entry with switch-off timeout");
  log_check(5, SC_R_SWFAULT, 0, "switch-off timeout");
  dom_stuck_off[5][1] = 1'b0;
  wait_cycles(20);
  rec_clear_all();
  checks0 = dom_token_checks[5];
  ret_wake(16'h0020, 4000, "ret_dr13 wake");
  compare_steps(5, 0, KIND_CORE, SC_R_EXIT, 0, 1'b0, "exit after the fault");
  check_eq("core 5 ran no full restore", 0, dom_restores[5]);
  check_eq("core 5 put its retained state back", 1, dom_ret_puts[5]);
  check(dom_token_checks[5] != checks0 && dom_err_token[5] == 0,
        "core 5 resumed with its retained token");
endtask

// =============================================================================
// Test: ret_lost_ret, ret_lost_iso, ret_lost_xseg
// =============================================================================
// The retention acknowledge of core 5 falls unasked in RET, in N_ISO and in
// X_SEG. The sequencer goes to R_LOST, logs RET_LOST, raises UNCORR and
// ignores wakes. A retry moves it to OFF, and its next wake is a cold exit
// with no restore. The model dropped the state, so the token it resumes
// with is a lost one, which the domain model accepts.
task automatic t_ret_lost(input int where);
  string       what;
  int          idle_at;
  int          spent;
  int          st;
  int          a;
  logic [31:0] status;
  logic        seen;
  what = (where == 0) ? "ret_lost_ret" : (where == 1) ? "ret_lost_iso" : "ret_lost_xseg";
  ret_start(what, MODE_ALWAYS, 16'd4);
  ret_cfg(1'b1, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 16'h0200, 16'h0400);
  reg_wr(R_IRQ_ENABLE, 32'h1 << IRQ_UNCORR);
  log_collect(5);
  rec_clear_all();
  core_enter_wfi(16'h0020, idle_at);
  case (where)
    0: begin
      wait_in_ret(N_DOM'(1) << 5, 2000, spent);
      wait_cycles(50);
    end
    1: begin
      wait_probe(P_ISO, 5, 1'b1, 2000, a);
      check(a > 0, $sformatf("%s: isolation rises", what));
    end
    default: begin
      wait_in_ret(N_DOM'(1) << 5, 2000, spent);
      i_core_irq[5] = 1'b1;
      wait_ret_probe(P_SEG0, 5, 1'b1, 200, a);
      check(a > 0, $sformatf("%s: switch-on seen", what));
    end
  endcase
  dom_ret_drop[5] = 1'b1;
  wait_cycles(2);
  dom_ret_drop[5] = 1'b0;
  wait_cycles(60);
  read_dom_state(5, st);
  check_eq($sformatf("%s: DOM_STATE reads R_LOST", what), SEQ_R_LOST, st);
  check(!o_dom_ret_req[5] && o_dom_iso[5] && !o_dom_rst_n[5] && !o_dom_clk_en[5],
        $sformatf("%s: request low, isolated, in reset, clock off", what));
  check((o_dom_seg_en[5] & seg_mask(5)) == '0, $sformatf("%s: segments off", what));
  reg_rd(R_IRQ_STATUS, status);
  check(status[IRQ_UNCORR], $sformatf("%s: UNCORR interrupt status set", what));
  check(o_irq === 1'b1, $sformatf("%s: interrupt pin high", what));
  log_collect(5);
  seen = 1'b0;
  for (int i = 0; i < log_n; i++) if (log_codes[i] == EVT_RET_LOST) seen = 1'b1;
  check(seen, $sformatf("%s: RET_LOST logged for core 5", what));
  i_core_irq[5] = 1'b1;
  wait_cycles(300);
  check(!dom_running(5) && dom_is_off(5), $sformatf("%s: wake ignored in R_LOST", what));
  i_core_irq[5] = 1'b0;
  reg_wr(R_DOM_RETRY, 32'h1 << 5);
  wait_cycles(20);
  read_dom_state(5, st);
  check_eq($sformatf("%s: retry moves core 5 to OFF", what), SEQ_OFF, st);
  rec_clear_all();
  ret_wake(16'h0020, 4000, what);
  compare_steps(5, 0, KIND_CORE, SC_EXIT, 0, 1'b0, $sformatf("%s: cold exit", what));
  check_eq($sformatf("%s: no full restore after the loss", what), 0, dom_restores[5]);
  reg_wr(R_IRQ_STATUS, 32'h1 << IRQ_UNCORR);
endtask

// =============================================================================
// Test: ret_dr14_late, ret_dr14_stuck, ret_dr14_l2
// =============================================================================
// A retention acknowledge that does not rise within TIMEOUT4.RETAIN puts
// the domain in R_FAULT with TO_RETAIN, its clock off and quiesce held.
// A wake during the fault is kept: the domain runs only after the late
// acknowledge has risen and fallen, or after a retry with the acknowledge
// stuck low. For L2 1 a core wake during the L2's fault cannot run the core
// until the L2 leaves it.
task automatic t_ret_dr14(input int variant);
  string       what;
  int          idle_at;
  int          spent;
  int          a;
  int          st;
  int          run_at;
  int          d;
  int          wc;
  logic        seen;
  logic [31:0] status;
  what = (variant == 0) ? "ret_dr14_late" : (variant == 1) ? "ret_dr14_stuck" : "ret_dr14_l2";
  d    = (variant == 2) ? DOM_L2_0 + 1 : 5;
  wc   = (variant == 2) ? 4 : 5;
  ret_start(what, MODE_ALWAYS, 16'd4);
  ret_cfg(1'b1, variant == 2, 1'b0, 1'b0, 1'b1, 1'b1, 16'h0200, 16'h0400);
  ret_timeouts(16'h0004, 16'h0010);
  if (variant == 0) dom_ret_delay[d] = 16'd200;
  else dom_ret_stuck_low[d] = 1'b1;
  log_collect(d);
  rec_clear_all();
  core_enter_wfi((variant == 2) ? 16'h00F0 : 16'h0020, idle_at);
  wait_ret_probe(P_RET, d, 1'b1, 20 * tick_cycles(), a);
  check(a > 0, $sformatf("%s: retention request rises", what));
  wait_cycles(16 * 4 + 20);
  read_dom_state(d, st);
  check_eq($sformatf("%s: DOM_STATE reads R_FAULT", what), r_final_state(SC_R_TO_RETAIN, 0), st);
  check(o_dom_ret_req[d] && !o_dom_clk_en[d], $sformatf("%s: request high, clock off", what));
  log_collect(d);
  seen = 1'b0;
  for (int i = 0; i < log_n; i++) if (log_codes[i] == EVT_TO_RETAIN) seen = 1'b1;
  check(seen, $sformatf("%s: TO_RETAIN logged", what));
  reg_rd(R_IRQ_STATUS, status);
  check(status[IRQ_TIMEOUT], $sformatf("%s: TIMEOUT interrupt status set", what));

  // Wake during the fault
  i_core_irq[wc] = 1'b1;
  wait_cycles(40);
  check(!dom_running(wc), $sformatf("%s: core %0d not running during the fault", what, wc));
  check(!o_dom_clk_en[d], $sformatf("%s: faulted domain clock stays off", what));
  if (variant == 1 || variant == 2) begin
    wait_cycles(100);
    check(!dom_running(wc), $sformatf("%s: still not running with the acknowledge stuck", what));
    dom_ret_stuck_low[d] = 1'b0;
    reg_wr(R_DOM_RETRY, 32'h1 << d);
  end
  wait_running_mask(N_DOM'(1) << wc, 3000, spent);
  run_at = cyc;
  check(dom_running(wc), $sformatf("%s: core %0d runs after the fault clears", what, wc));
  if (variant == 0) begin
    check(rec_find(d, 0, ST_RET_ACK_1, 0) > 0 && rec_find(d, 0, ST_RET_ACK_0, 0) > 0
          && rec_find(d, 0, ST_RET_ACK_0, 0) < run_at,
          $sformatf("%s: running only after a full rise and fall of the acknowledge", what));
  end
  wait_cycles(10);
  i_core_irq[wc] = 1'b0;
  wait_cycles(20);
  read_dom_state(d, st);
  check_eq($sformatf("%s: DOM_STATE reads RUN", what), SEQ_RUN, st);
  if (variant == 2) ret_wake(16'h00E0, 4000, what);
endtask

// =============================================================================
// Test: ret_rrestore_stuck
// =============================================================================
// Core 5 in R with its retention acknowledge stuck high: the wake's restore
// times out, TO_RRESTORE is logged and the domain holds in X_HOLD,
// isolated, in reset and faulted. Once the acknowledge is freed a retry
// completes the restore and the exit.
task automatic t_ret_rrestore_stuck();
  int          idle_at;
  int          spent;
  int          st;
  logic        seen;
  logic [31:0] data;
  ret_start("ret_rrestore_stuck", MODE_ALWAYS, 16'd4);
  ret_cfg(1'b1, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 16'h0200, 16'h0400);
  ret_timeouts(16'h0010, 16'h0004);
  core_enter_wfi(16'h0020, idle_at);
  wait_in_ret(N_DOM'(1) << 5, 2000, spent);
  dom_ret_stuck_high[5] = 1'b1;
  log_collect(5);
  rec_clear_all();
  i_core_irq[5] = 1'b1;
  wait_cycles(300);
  read_dom_state(5, st);
  check_eq("DOM_STATE of core 5 reads X_HOLD", r_final_state(SC_R_TO_RRESTORE, 0), st);
  check(o_dom_iso[5] && !o_dom_rst_n[5] && !o_dom_clk_en[5],
        "core 5 isolated, in reset, clock stopped");
  compare_steps(5, 0, KIND_CORE, SC_R_TO_RRESTORE, 0, 1'b0, "restore timeout");
  reg_rd(R_DOM_FAULT, data);
  check(data[5], "DOM_FAULT shows core 5 faulted");
  log_collect(5);
  seen = 1'b0;
  for (int i = 0; i < log_n; i++) if (log_codes[i] == EVT_TO_RRESTORE) seen = 1'b1;
  check(seen, "TO_RRESTORE logged");
  dom_ret_stuck_high[5] = 1'b0;
  wait_cycles(20);
  reg_wr(R_DOM_RETRY, 32'h1 << 5);
  wait_running_mask(N_DOM'(1) << 5, 3000, spent);
  check(dom_running(5), "core 5 runs after the retry");
  wait_cycles(10);
  i_core_irq[5] = 1'b0;
  wait_cycles(20);
  check_eq("core 5 put its retained state back", 1, dom_ret_puts[5]);
endtask

// =============================================================================
// Test: ret_lat_exit
// =============================================================================
// R exit of core 5 with its L2 running and with its L2 also in R, each run
// with every model delay D = 1 and D = 2 as lat_exit does: the controller
// overhead is 2 T(1) - T(2) and must be at most 40 cycles. The R exit's
// total at D = 1 is measured beside the OFF exit's with the same models.
task automatic ret_exit_time(input string name, output int total);
  int p;
  int spent;
  raise_irq(5, p);
  spent = 0;
  while (!dom_running(5) && spent < 3000) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  total = cyc - p;
  check(dom_running(5), $sformatf("%s: core 5 reaches running", name));
  wait_cycles(5);
  i_core_irq[5] = 1'b0;
  wait_cycles(10);
endtask

task automatic t_ret_lat_exit();
  int idle_at;
  int spent;
  int t1;
  int t2;
  int t_off;
  int t_ret;
  string name;
  ret_start("ret_lat_exit", MODE_ALWAYS, 16'd4);
  note("rail floors set to 0xFF: exits do not wait on regulator slew");
  reg_wr(R_RAIL_FLOOR0, 32'hFFFF_FFFF);
  reg_wr(R_RAIL_FLOOR0 + 4, 32'h0000_FFFF);
  for (int depth = 0; depth < 2; depth++) begin
    name = (depth == 0) ? "l2_running" : "l2_ret";
    ret_cfg(1'b1, depth == 1, 1'b0, 1'b0, 1'b1, 1'b1, 16'h0200, 16'h0400);
    for (int dly = 1; dly <= 2; dly++) begin
      set_model_delay(dly);
      for (int d = 0; d < N_RET; d++) begin
        dom_ret_delay[d]     = 16'(dly);
        dom_ret_rel_delay[d] = 16'(dly);
      end
      if (depth == 0) begin
        core_enter_wfi(16'h0020, idle_at);
        wait_in_ret(N_DOM'(1) << 5, 2000, spent);
      end else begin
        cluster1_to_ret(1'b1, name);
      end
      check(dom_in_ret(5), $sformatf("%s: core 5 in R", name));
      wait_cycles(10);
      if (dly == 1) ret_exit_time(name, t1);
      else ret_exit_time(name, t2);
      if (depth == 1) ret_wake(16'h00D0, 4000, name);
    end
    measure($sformatf("ret_lat_exit_%s_d1_cycles", name), t1);
    measure($sformatf("ret_lat_exit_%s_d2_cycles", name), t2);
    measure($sformatf("ret_lat_exit_%s_overhead_cycles", name), 2 * t1 - t2);
    check_le($sformatf("%s: controller overhead of the R exit within 40 cycles", name), 40,
             2 * t1 - t2);
    if (depth == 0) t_ret = t1;
  end

  // OFF exit of core 5 with its L2 running, the same models at D = 1
  ret_cfg(1'b1, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1, 16'h0200, 16'h0400);
  set_model_delay(1);
  core_enter_wfi(16'h0020, idle_at);
  wait_off(5, 3000, spent);
  check(dom_is_off(5) && !o_dom_ret_req[5], "core 5 OFF with its default depth OFF");
  wait_cycles(10);
  ret_exit_time("off", t_off);
  measure("ret_lat_exit_off_l2_running_d1_cycles", t_off);
  measure("ret_lat_exit_r_l2_running_d1_cycles", t_ret);
  note($sformatf("R exit %0d cycles beside the OFF exit's %0d with the same models", t_ret, t_off));
endtask
