// =============================================================================
// tests_commit_lat.svh : decision latency with a commit and both clients
// =============================================================================

// =============================================================================
// Test: lat_decision_commit
// =============================================================================
// All 16 idle pins rise together at 480 control cycles per tick, with the
// estimation window at 16 ticks, the capping loop on all seven PLLs and every
// activity class pulsing about one cycle in eight, so that the datapath
// clients meet the burst of 20 break-even chains. Every core's timer is armed
// 2000 ticks ahead, so every context takes table case A, or the timer
// prediction in the moving-average mode, and requests break-even. BE_COMMIT
// is written at a chosen offset from the idle pins. B is the cycle in which
// NOW reaches a window boundary (1024 + 16n).
//
// A core's decision is taken as two cycles before the rise of its quiesce
// request, as in lat_decision, and an L2's at the accept cycle of the first
// DOM_STATE4 read that shows it out of RUN. The decision output of the
// predictor is recorded too, for the exact cycle of every context.
//
// The two coefficient sets alternate from commit to commit. One puts T_be far
// below the timer prediction and the other far above it, so every decision
// shows which set its chain ran on. It must be the set in force before the
// commit or the committed one, and the committed one for a commit accepted
// before the first request.
localparam int CL_REF_HALF = 20840;
localparam int CL_TICK = 480;
localparam int CL_WINDOW = 16;
localparam int CL_TIMER = 2000;
localparam int CL_BUDGET = 96;
localparam int CL_WATCH = 130;
localparam int CL_SETTLE = 1500;
localparam int CL_WRITE_LEAD = 100;

// A commit accepted this many cycles after the idle pins or earlier loads
// before the first break-even request (cycle 9 of the decision budget)
localparam int CL_EARLY_COMMIT = 4;

localparam logic [15:0] CL_MODE_TABLE = 16'h5555;
localparam logic [15:0] CL_MODE_MAVG = 16'h4444;
localparam logic [7:0] CL_FACTOR = 8'h04;

// =============================================================================
// Pin and port monitor
// =============================================================================
logic                     cl_on;
int                       cl_b_want;
int                       cl_b;
int                       cl_p;
logic                     cl_p_one;
int                       cl_q            [   N_CORE];
int                       cl_dec          [    N_CTX];
logic [        DUR_W-1:0] cl_wait         [    N_CTX];
logic                     cl_deep         [    N_CTX];
int                       cl_accept;
int                       cl_seen;
int                       cl_pulse;
int                       cl_pulses;
int                       cl_est_n;
int                       cl_cap_n;
int                       cl_est_lo;
int                       cl_est_hi;
int                       cl_cap_lo;
int                       cl_cap_hi;
int                       cl_now_val;
int                       cl_now_cyc;
logic [       N_CORE-1:0] cl_idle_q;
logic [       N_CORE-1:0] cl_qreq_q;
logic                     cl_commit_q;

initial begin
  cl_on      = 1'b0;
  cl_now_val = -1;
  cl_now_cyc = 0;
end

always @(posedge i_clk) begin
  int   now_v;
  int   x;
  logic est_req;
  logic cap_req;
  now_v   = int'(u_harness.u_dut.now);
  est_req = u_harness.u_dut.u_power_est.o_dp_req === 1'b1;
  cap_req = u_harness.u_dut.u_cap.o_dp_req === 1'b1;
  if (now_v != cl_now_val) begin
    cl_now_val = now_v;
    cl_now_cyc = cyc;
  end
  if (cl_on) begin
    if (cl_b < 0 && now_v == cl_b_want) cl_b = cyc;

    // Idle pins, quiesce requests and decisions
    if (cl_p < 0 && i_core_idle != '0) begin
      cl_p     = cyc;
      cl_p_one = (i_core_idle == '1) && (cl_idle_q == '0);
    end
    if (cl_p >= 0) begin
      for (int c = 0; c < N_CORE; c++)
      if (cl_q[c] < 0 && o_core_quiesce_req[c] && !cl_qreq_q[c]) cl_q[c] = cyc;
      if (u_harness.u_dut.u_predict.o_dec_valid === 1'b1) begin
        x = int'(u_harness.u_dut.u_predict.o_dec_ctx);
        if (x < N_CTX && cl_dec[x] < 0) begin
          cl_dec[x]  = cyc;
          cl_wait[x] = u_harness.u_dut.u_predict.o_dec_wait;
          cl_deep[x] = u_harness.u_dut.u_predict.o_dec_deep;
        end
      end
    end

    // Commit at the APB pins and at the break-even unit
    if (cl_accept < 0 && i_psel && i_penable && o_pready && i_pwrite &&
        int'(i_paddr) == R_BE_COMMIT)
      cl_accept = cyc;
    if (cl_seen < 0 && u_harness.u_dut.u_breakeven.i_be_commit === 1'b1 && !cl_commit_q)
      cl_seen = cyc;
    if (u_harness.u_dut.u_breakeven.o_be_committed === 1'b1) begin
      cl_pulses++;
      if (cl_pulse < 0) cl_pulse = cyc;
    end

    // Datapath clients
    if (cl_p >= 0 && cyc - cl_p <= CL_BUDGET) begin
      if (est_req) cl_est_n++;
      if (cap_req) cl_cap_n++;
    end
    if (cl_b >= 0 && cyc - cl_b <= 1000) begin
      if (est_req && cl_est_lo < 0) cl_est_lo = cyc - cl_b;
      if (est_req) cl_est_hi = cyc - cl_b;
      if (cap_req && cl_cap_lo < 0) cl_cap_lo = cyc - cl_b;
      if (cap_req) cl_cap_hi = cyc - cl_b;
    end
  end
  cl_idle_q   = i_core_idle;
  cl_qreq_q   = o_core_quiesce_req;
  cl_commit_q = (u_harness.u_dut.u_breakeven.i_be_commit === 1'b1);
end

task automatic cl_arm(input int boundary_now);
  cl_b_want = boundary_now;
  cl_b      = -1;
  cl_p      = -1;
  cl_p_one  = 1'b0;
  for (int c = 0; c < N_CORE; c++) cl_q[c] = -1;
  for (int x = 0; x < N_CTX; x++) begin
    cl_dec[x]  = -1;
    cl_wait[x] = '0;
    cl_deep[x] = 1'b0;
  end
  cl_accept = -1;
  cl_seen   = -1;
  cl_pulse  = -1;
  cl_pulses = 0;
  cl_est_n  = 0;
  cl_cap_n  = 0;
  cl_est_lo = -1;
  cl_est_hi = -1;
  cl_cap_lo = -1;
  cl_cap_hi = -1;
  cl_on     = 1'b1;
endtask

// =============================================================================
// Coefficient sets and expected decisions
// =============================================================================
// Set 0 gives T_be of 75 (core) and 80 (clean L2) ticks, set 1 adds 2997 and
// 2984 ticks of restore time, so the timer prediction of about 2000 ticks
// lies far from either.
be_coef_t cl_core_set[2];
be_coef_t cl_l2_set  [2];
ret_cfg_t cl_ret;

task automatic cl_sets();
  be_coef_t c0;
  be_coef_t c1;
  for (int s = 0; s < 2; s++) begin
    c0             = coef(32'h1800, 32'h100, 32'h300, 32'h10, 32'h8889, (s == 0) ? 3 : 3000);
    c1             = coef(32'h4000, 32'h100, 32'h100, 32'h40, 32'h8889, (s == 0) ? 16 : 3000);
    c0.t_be_ret    = 16'd4;
    c0.x_fixed     = 16'd64;
    c0.x_line      = 16'd0;
    c1.t_be_ret    = 16'd16;
    c1.x_fixed     = 16'd256;
    c1.x_line      = 16'd256;
    cl_core_set[s] = c0;
    cl_l2_set[s]   = c1;
  end
endtask

// Shadow sets of set s, retention fields included, without the commit
task automatic cl_write_shadow(input int s);
  be_coef_t c0;
  be_coef_t c1;
  c0 = cl_core_set[s];
  c1 = cl_l2_set[s];
  reg_wr(R_RET_TBE, {c1.t_be_ret, c0.t_be_ret});
  reg_wr(R_RET_TX, {16'h0, c0.x_fixed});
  reg_wr(R_RET_X, {c1.x_line, c1.x_fixed});
  reg_wr(R_BE_E_FIXED, {8'h0, c0.e_fixed});
  reg_wr(R_BE_ENERGY, {c0.recip, c0.e_line});
  reg_wr(R_BE_FLUSH, {8'h0, c0.c_line, c0.k_tick});
  reg_wr(R_BE_RESTORE, {16'h0, c0.t_restore});
  reg_wr(R_BE_E_FIXED + 16, {8'h0, c1.e_fixed});
  reg_wr(R_BE_ENERGY + 16, {c1.recip, c1.e_line});
  reg_wr(R_BE_FLUSH + 16, {8'h0, c1.c_line, c1.k_tick});
  reg_wr(R_BE_RESTORE + 16, {16'h0, c1.t_restore});
endtask

// Wait and depth of context x under set s, from the decision model, for a
// timer prediction of CL_TIMER - 1 ticks (either value seen at entry gives
// the same decision with these sets)
function automatic ret_dec_t cl_expect(input logic [15:0] mode_word, input int x, input int s);
  be_coef_t         coef;
  int               kind;
  logic [DUR_W-1:0] tbe;
  logic [DUR_W-1:0] tx;
  logic [DUR_W-1:0] fallback;
  logic [DUR_W:0]   prediction;
  kind       = mdl_ctx_kind(x);
  coef       = (kind == 0) ? cl_core_set[s] : cl_l2_set[s];
  tbe        = mdl_be_tbe(coef, '0);
  tx         = mdl_tx(coef, kind, '0);
  fallback   = mdl_be_fallback(tbe, CL_FACTOR);
  prediction = {1'b1, DUR_W'(CL_TIMER - 1)};
  return mdl_ret_decide(MODE_W'(mode_word[2:0]), kind, cl_ret, mdl_ret_en(cl_ret, kind),
                        prediction, CASE_A, tbe, tx, coef.t_be_ret,
                        mdl_fr(coef.t_be_ret, CL_FACTOR), fallback, pol_fixed, '0);
endfunction

// =============================================================================
// APB during the burst
// =============================================================================
// DOM_STATE4 is read back to back until cycle stop, and the write to
// BE_COMMIT is placed so that its setup phase falls in cycle setup (none if
// negative). A read leaves two cycles, so the bus idles for one cycle when a
// read would overlap the write. The accept cycle of the first read that
// shows an L2 out of RUN goes to cl_l2_at.
int cl_l2_at[N_CLUSTER];

task automatic cl_poll(input int setup, input int p, input int stop);
  logic [31:0] data;
  logic        err;
  logic        pending;
  int          k;
  for (int l = 0; l < N_CLUSTER; l++) cl_l2_at[l] = -1;
  pending = (setup >= 0);
  while (cyc < stop) begin
    k = cyc;
    if (pending && k == setup) begin
      reg_wr(R_BE_COMMIT, 32'h1);
      #1;
      pending = 1'b0;
    end else if (pending && k + 1 >= setup) begin
      check(k < setup, $sformatf("BE_COMMIT setup phase reached in cycle %0d (planned %0d)", k,
                                 setup));
      if (k >= setup) pending = 1'b0;
      @(posedge i_clk);
      #1;
    end else begin
      apb_do(1'b0, R_DOM_STATE0 + 16, 32'h0, 4'h0, data, err);
      #1;
      for (int l = 0; l < N_CLUSTER; l++)
      if (cl_l2_at[l] < 0 && cyc - 1 >= p && int'((data >> (8 * l)) & 32'h1F) != SEQ_RUN)
        cl_l2_at[l] = cyc - 1;
    end
  end
endtask

// Waits until the current cycle (read just after an edge) is c
task automatic cl_wait_cycle(input int c);
  while (cyc < c) begin
    @(posedge i_clk);
    #1;
  end
endtask

// =============================================================================
// One burst
// =============================================================================
// The idle instant is placed at idle_off cycles after B, or with from_flip
// at idle_off cycles after the first estimation request of the window. The
// drain sweeps of the estimation unit start every 108 cycles, and its
// processing starts at the second sweep start after B, so that request
// falls on the grid of the one seen in the burst before, between B + 110
// and B + 217 at this bench's phase. The offset reached is reported.
//
// The sets in force are cur, and a commit loads 1 - cur. The worst figures
// of the burst, in cycles after the idle pins, are kept per group g (0 table,
// 1 moving average, 2 table with R for the L2s).
localparam int CL_SWEEP_CYCLES = 108;
localparam int CL_FLIP_MIN = 110;
localparam int CL_GROUPS = 3;

int cl_anchor;
int cl_worst_core     [CL_GROUPS];
int cl_worst_l2       [CL_GROUPS];
int cl_worst_dec      [CL_GROUPS];
int cl_worst_from_flip[CL_GROUPS];
int cl_worst_commit   [CL_GROUPS];
int cl_bursts         [CL_GROUPS];

initial cl_anchor = -1;

task automatic cl_burst(input int g, input logic [15:0] mode_word, input logic from_flip,
                        input int idle_off, input int commit_off, inout int cur,
                        input string label);
  int       first_est;
  int       from_est;
  int       target;
  int       b;
  int       p;
  int       setup;
  int       fig;
  int       n_old;
  int       n_new;
  int       next;
  int       last_core;
  int       last_l2;
  int       last_dec;
  logic     [31:0] now_rd;
  ret_dec_t e_old;
  ret_dec_t e_new;
  string    commit_text;

  next = 1 - cur;

  // Every core running and every L2 clean
  wake_cores(16'hFFFF, label);
  for (int l = 0; l < N_CLUSTER; l++)
  check_eq($sformatf("%s: L2 %0d dirty count 0", label, l), 0, l2_dirty[l]);

  // The next window boundary that leaves room for the register writes. A
  // tick lasts exactly 480 cycles, so B follows from the last change of NOW.
  @(posedge i_clk);
  #1;
  target = (cl_now_val / CL_WINDOW + 1) * CL_WINDOW;
  b      = cl_now_cyc + CL_TICK * (target - cl_now_val);
  do begin
    first_est = b;
    if (from_flip && cl_anchor >= 0) begin
      first_est = cl_anchor +
          CL_SWEEP_CYCLES * ((b + CL_FLIP_MIN - cl_anchor) / CL_SWEEP_CYCLES);
      if (first_est < b + CL_FLIP_MIN) first_est = first_est + CL_SWEEP_CYCLES;
    end
    p = first_est + idle_off;
    if (p - CL_WRITE_LEAD < cyc + 4) begin
      target = target + CL_WINDOW;
      b      = b + CL_TICK * CL_WINDOW;
    end
  end while (p - CL_WRITE_LEAD < cyc + 4);
  cl_arm(target);

  // Firmware: mode, timers 2000 ticks ahead, then the shadow sets
  cl_wait_cycle(p - CL_WRITE_LEAD);
  reg_wr(R_POLICY_MODE, {16'h0, mode_word});
  reg_rd(R_NOW, now_rd);
  for (int c = 0; c < N_CORE; c++) reg_wr(R_TIMER_DL + 4 * c, now_rd + 32'(CL_TIMER));
  reg_wr(R_TIMER_ARM, 32'h0000_FFFF);
  if (commit_off >= 0) cl_write_shadow(next);
  check(cyc < p - 2, $sformatf("%s: register writes done before the idle pins", label));

  // All 16 idle pins in cycle p, the commit accepted in p + commit_off
  setup = (commit_off >= 0) ? p + commit_off - 1 : -1;
  cl_wait_cycle(p - 1);
  check_eq($sformatf("%s: WFI raised in the cycle before the idle pins", label), p - 1, cyc);
  fork
    begin
      core_wfi = '1;
      @(posedge i_clk);
      #1;
      core_wfi = '0;
    end
    cl_poll(setup, p, p + CL_WATCH);
  join
  wait_cycles(CL_SETTLE);

  check_eq($sformatf("%s: NOW reaches %0d in the planned cycle B", label, target), b, cl_b);
  check_eq($sformatf("%s: idle pins rise in B + %0d", label, p - b), p, cl_p);
  check(cl_p_one, $sformatf("%s: all 16 idle pins rise in the same cycle", label));
  if (commit_off >= 0) begin
    check_eq($sformatf("%s: BE_COMMIT accepted in P + %0d", label, commit_off), p + commit_off,
             cl_accept);
    check_eq($sformatf("%s: one commit pulse", label), 1, cl_pulses);
    check_eq($sformatf(
             "%s: the commit loads in its first waiting cycle, pulse in the next (waiting from P + %0d)",
             label, cl_seen - p), cl_seen + 1, cl_pulse);
  end else begin
    check_eq($sformatf("%s: no commit pulse", label), 0, cl_pulses);
  end

  // Latency of every decision
  last_core = 0;
  last_l2   = 0;
  last_dec  = 0;
  for (int c = 0; c < N_CORE; c++) begin
    check(cl_q[c] >= 0, $sformatf("%s: core %0d quiesce request seen", label, c));
    fig = cl_q[c] - 2 - p;
    if (fig > last_core) last_core = fig;
  end
  for (int l = 0; l < N_CLUSTER; l++) begin
    check(cl_l2_at[l] >= 0, $sformatf("%s: L2 %0d seen out of RUN", label, l));
    fig = cl_l2_at[l] - p;
    if (fig > last_l2) last_l2 = fig;
  end
  for (int x = 0; x < N_CTX; x++) begin
    check(cl_dec[x] >= 0, $sformatf("%s: context %0d decision seen at the predictor", label, x));
    fig = cl_dec[x] - p;
    if (fig > last_dec) last_dec = fig;
  end
  check_le($sformatf("%s: every core decision (quiesce request - 2) within 96 cycles", label),
           CL_BUDGET, last_core);
  check_le($sformatf("%s: every L2 seen out of RUN within 96 cycles", label), CL_BUDGET, last_l2);
  check_le($sformatf("%s: every decision at the predictor within 96 cycles", label), CL_BUDGET,
           last_dec);
  from_est = (cl_est_lo >= 0) ? p - (b + cl_est_lo) : 9999;
  if (cl_est_lo >= 0) cl_anchor = b + cl_est_lo;
  if (last_dec > cl_worst_dec[g]) begin
    cl_worst_from_flip[g] = from_est;
    cl_worst_commit[g]    = commit_off;
  end
  if (last_core > cl_worst_core[g]) cl_worst_core[g] = last_core;
  if (last_l2 > cl_worst_l2[g]) cl_worst_l2[g] = last_l2;
  if (last_dec > cl_worst_dec[g]) cl_worst_dec[g] = last_dec;
  cl_bursts[g]++;

  // Set of every decision
  n_old = 0;
  n_new = 0;
  for (int x = 0; x < N_CTX; x++) begin
    e_old = cl_expect(mode_word, x, cur);
    e_new = cl_expect(mode_word, x, next);
    if (cl_dec[x] < 0) continue;
    if (cl_wait[x] == e_old.wait_ticks && cl_deep[x] == e_old.deep) begin
      n_old++;
    end else if (commit_off >= 0 && cl_wait[x] == e_new.wait_ticks && cl_deep[x] == e_new.deep)
    begin
      n_new++;
    end else begin
      check(1'b0, $sformatf(
            "%s: context %0d wait %0d deep %0b matches neither set (before the commit %0d/%0b, committed %0d/%0b)",
            label, x, cl_wait[x], cl_deep[x], e_old.wait_ticks, e_old.deep, e_new.wait_ticks,
            e_new.deep));
    end
  end
  if (commit_off >= 0 && commit_off <= CL_EARLY_COMMIT)
    check_eq($sformatf("%s: a commit before the first request applies to every decision", label),
             N_CTX, n_new);
  if (commit_off < 0)
    check_eq($sformatf("%s: every decision uses the sets of the last commit", label), N_CTX, n_old);

  // A core decided to gate at once powers off, the others stay clock gated
  for (int c = 0; c < N_CORE; c++) begin
    if (cl_dec[c] < 0) continue;
    if (cl_wait[c] == '0)
      check(dom_is_off(c), $sformatf("%s: core %0d off after a wait of 0", label, c));
    else
      check(core_is_gated(c), $sformatf("%s: core %0d clock gated after a wait of %0d", label, c,
                                        cl_wait[c]));
  end
  commit_text = "none";
  if (commit_off >= 0)
    commit_text = $sformatf(
        "at P + %0d, waiting from P + %0d, pulse at P + %0d", commit_off, cl_seen - p, cl_pulse - p);
  $display(
      "NOTE %s: B at NOW %0d, P = B + %0d = F + %0d (F the first estimation request), commit %s, last decision core %0d (quiesce %0d) L2 pin %0d predictor %0d, %0d old and %0d new, estimation requests in %0d and capping requests in %0d of the cycles P to P + 96, estimation from B + %0d to B + %0d, capping from B + %0d to B + %0d",
      label, target, p - b, from_est, commit_text, last_core, last_core + 2, last_l2, last_dec,
      n_old, n_new, cl_est_n, cl_cap_n, cl_est_lo, cl_est_hi, cl_cap_lo, cl_cap_hi);

  cl_on = 1'b0;
  if (commit_off >= 0) cur = next;
endtask

// =============================================================================
// Sweep
// =============================================================================
// Idle offsets from the first estimation request and commit offsets from the
// idle pins, per group. Icarus runs fewer points. +CL_GROUP=g runs group g
// alone, with its ranges optionally set by +CL_IDLE_LO, +CL_IDLE_HI,
// +CL_IDLE_STEP, +CL_COMMIT_LO, +CL_COMMIT_HI and +CL_COMMIT_STEP.
logic cl_group_on   [CL_GROUPS];
int   cl_idle_lo    [CL_GROUPS];
int   cl_idle_hi    [CL_GROUPS];
int   cl_idle_step  [CL_GROUPS];
int   cl_commit_step[CL_GROUPS];
int   cl_commit_lo;
int   cl_commit_hi;

function automatic string cl_group_name(input int g);
  case (g)
    0:       return "table";
    1:       return "mavg";
    default: return "table_ret";
  endcase
endfunction

// F - 40 puts the start of the estimation processing inside the burst, and
// F + 200 its end and the capping step.
task automatic cl_sweep_args();
  int one_group;
  int value;
  cl_commit_lo = 0;
  cl_commit_hi = 60;
  cl_idle_lo     = '{-40, 200, 200};
  cl_idle_hi     = '{200, 200, 200};
  cl_idle_step   = '{240, 1, 1};
`ifdef VERILATOR
  cl_commit_step = '{4, 16, 16};
`else
  cl_commit_step = '{32, 32, 32};
`endif
  for (int g = 0; g < CL_GROUPS; g++) cl_group_on[g] = 1'b1;
  if ($value$plusargs("CL_GROUP=%d", one_group)) begin
    for (int g = 0; g < CL_GROUPS; g++) cl_group_on[g] = (g == one_group);
    if ($value$plusargs("CL_IDLE_LO=%d", value)) cl_idle_lo[one_group] = value;
    if ($value$plusargs("CL_IDLE_HI=%d", value)) cl_idle_hi[one_group] = value;
    if ($value$plusargs("CL_IDLE_STEP=%d", value)) cl_idle_step[one_group] = value;
    if ($value$plusargs("CL_COMMIT_LO=%d", value)) cl_commit_lo = value;
    if ($value$plusargs("CL_COMMIT_HI=%d", value)) cl_commit_hi = value;
    if ($value$plusargs("CL_COMMIT_STEP=%d", value)) cl_commit_step[one_group] = value;
  end
endtask

task automatic t_lat_decision_commit();
  int          cur;
  int          spent;
  logic [31:0] power;
  string       what;
  what = "lat_decision_commit";
  if (!$test$plusargs("WATCHDOG=")) wd_limit = 4000000;
  wait_boot(what);
  set_model_delay(1);
  note("handshake models at their shortest: switch, save, restore and release in 1 cycle, quiesce at once");
  cl_sets();
  cl_ret = mdl_ret_cfg(RET_CTRL_RESET, RET_PROMO_RESET);
  cur = 0;
  cl_write_shadow(0);
  be_commit(cl_core_set[0], cl_l2_set[0]);
  set_fallback(CL_FACTOR);

  // Every domain active about one cycle in eight
  for (int d = 0; d < N_DOM; d++) u_harness.u_plant.full_rate[d] = 8'd32;
  u_harness.u_plant.full_word = '0;
  u_harness.u_plant.enable    = 1'b1;
  wake_cores(16'hFFFE, what);
  reg_wr(R_DOM_ON, 32'h1F << 22);
  wait_running_mask(N_DOM'(32'h1F << 22), 3000, spent);
  check(spent < 3000, $sformatf("%s: GPU, its slices, NPU and I/O running", what));
  reg_wr(R_EST_CTRL, 32'h0);
  reg_wr(R_CAP_CTRL, 32'h0000_7F01);

  // The first window of 1024 ticks at the bench's fast tick, then 480
  // cycles per tick from before NOW 1024 + 16
  power = 0;
  for (int i = 0; i < 200 && power == 0; i++) begin
    wait_cycles(500);
    reg_rd(R_PKG_POWER, power);
  end
  check(power != 0, $sformatf("%s: the power estimate closed its first window", what));
  ref_half = CL_REF_HALF;
  wait_cycles(4 * CL_TICK);
  check_eq($sformatf("%s: control cycles per tick", what), CL_TICK, tick_cycles());
  note($sformatf("%s: 480 cycles per tick from NOW %0d", what, cl_now_val));
  while (cl_now_val <= 1024 + CL_WINDOW) wait_cycles(CL_TICK);

  for (int g = 0; g < CL_GROUPS; g++) begin
    cl_worst_core[g]      = 0;
    cl_worst_l2[g]        = 0;
    cl_worst_dec[g]       = 0;
    cl_worst_from_flip[g] = 0;
    cl_worst_commit[g]    = 0;
    cl_bursts[g]          = 0;
  end

  // The two inputs of the table mode, placed from B
  cl_burst(0, CL_MODE_TABLE, 1'b0, 135, 32, cur, "table P = B + 135, commit P + 32");
  cl_burst(0, CL_MODE_TABLE, 1'b0, 133, 30, cur, "table P = B + 133, commit P + 30");

  // Sweep of the idle instant across the start of the estimation processing
  // and of the commit across the burst
  cl_sweep_args();
  for (int g = 0; g < CL_GROUPS; g++) begin
    if (!cl_group_on[g]) continue;
    if (g == 2) begin
      cl_ret = rt_cfg_of(1'b0, 1'b1, 1'b1, 1'b1);
      rt_write_cfg(cl_ret);
    end
    for (int r = cl_idle_lo[g]; r <= cl_idle_hi[g]; r += cl_idle_step[g]) begin
      for (int k = cl_commit_lo; k <= cl_commit_hi; k += cl_commit_step[g]) begin
        cl_burst(g, (g == 1) ? CL_MODE_MAVG : CL_MODE_TABLE, 1'b1, r, k, cur, $sformatf(
                 "%s P = F + %0d, commit P + %0d", cl_group_name(g), r, k));
      end
    end

    // Later decisions use the last committed sets
    cl_burst(g, (g == 1) ? CL_MODE_MAVG : CL_MODE_TABLE, 1'b1, cl_idle_lo[g], -1, cur,
             $sformatf("%s P = F + %0d, no commit", cl_group_name(g), cl_idle_lo[g]));
  end

  for (int g = 0; g < CL_GROUPS; g++) begin
    if (cl_bursts[g] == 0) continue;
    note($sformatf(
         "%s: %0d bursts, worst predictor decision %0d cycles after the idle pins, with the first estimation request at P - %0d and the commit at P + %0d",
         cl_group_name(g), cl_bursts[g], cl_worst_dec[g], cl_worst_from_flip[g],
         cl_worst_commit[g]));
    measure($sformatf("lat_decision_commit_%s_worst_core_cycles", cl_group_name(g)),
            cl_worst_core[g]);
    measure($sformatf("lat_decision_commit_%s_worst_l2_cycles", cl_group_name(g)),
            cl_worst_l2[g]);
    measure($sformatf("lat_decision_commit_%s_worst_predictor_cycles", cl_group_name(g)),
            cl_worst_dec[g]);
  end
  reg_wr(R_TIMER_DISARM, 32'h0000_FFFF);
  wake_cores(16'hFFFF, what);
  u_harness.u_plant.enable = 1'b0;
endtask
