// =============================================================================
// tests_core.svh : one core domain end to end
// =============================================================================

// =============================================================================
// Step order against the sequence model
// =============================================================================
// Compares the order steps recorded for domain d from index from_idx with
// the model's list for the scenario.
task automatic compare_steps(input int d, input int from_idx, input kind_e kind, input int scen,
                             input int abort_at, input logic saved, input string what);
  int    got   [64];
  int    ng;
  int    ne;
  logic  ok;
  string s_got;
  string s_exp;
  ng = 0;
  for (int i = from_idx; i < rec_n[d] && ng < 64; i++) begin
    if (is_order_step(rec_step[d][i])) begin
      got[ng] = rec_step[d][i];
      ng++;
    end
  end
  ne = exp_count(kind, scen, abort_at, saved);
  ok = (ng == ne);
  for (int i = 0; i < ne && i < ng; i++)
    if (got[i] != exp_step(kind, scen, abort_at, saved, i)) ok = 0;
  if (!ok) begin
    s_got = "";
    s_exp = "";
    for (int i = 0; i < ng; i++) s_got = {s_got, " ", step_name(got[i])};
    for (int i = 0; i < ne; i++)
    s_exp = {s_exp, " ", step_name(exp_step(kind, scen, abort_at, saved, i))};
    $display("  expected:%s", s_exp);
    $display("  seen:    %s", s_got);
  end
  check(ok, $sformatf("%s: dom %0d step order matches the sequence model (%0d steps)", what, d, ne
        ));
endtask

// Cycle of the n-th recorded occurrence of a step from index from_idx, or -1
function automatic int rec_find(input int d, input int from_idx, input int step, input int nth);
  int k;
  k = 0;
  for (int i = from_idx; i < rec_n[d]; i++) begin
    if (rec_step[d][i] == step) begin
      if (k == nth) return rec_cyc[d][i];
      k++;
    end
  end
  return -1;
endfunction

// =============================================================================
// Event log
// =============================================================================
// Pops the whole log and keeps the codes logged for one domain in order.
int log_codes[32];
int log_n;

task automatic log_collect(input int d);
  logic [31:0] data;
  int          n;
  log_n = 0;
  n     = 0;
  do begin
    reg_rd(R_LOG_DATA, data);
    if (data[31])
      note($sformatf("log entry: code %0d source %0d time %0d", data[27:23], data[22:18], data[17:0]
           ));
    if (data[31] && int'(data[22:18]) == d && log_n < 32) begin
      log_codes[log_n] = int'(data[27:23]);
      log_n++;
    end
    n++;
  end while (data[31] && n < 40);
endtask

task automatic log_check(input int d, input int scen, input int abort_at, input string what);
  int    ne;
  logic  ok;
  string s;
  log_collect(d);
  ne = 0;
  while (ne < 3 && exp_event(scen, abort_at, ne) != EVT_NONE) ne++;
  ok = (ne == log_n);
  for (int i = 0; i < ne && i < log_n; i++)
    if (log_codes[i] != exp_event(scen, abort_at, i)) ok = 0;
  if (!ok) begin
    s = "";
    for (int i = 0; i < log_n; i++) s = {s, $sformatf(" %0d", log_codes[i])};
    $display("  expected codes: %0d %0d %0d (0 = none), seen:%s", exp_event(scen, abort_at, 0),
             exp_event(scen, abort_at, 1), exp_event(scen, abort_at, 2), s);
  end
  check(ok, $sformatf("%s: dom %0d event log matches the model", what, d));
endtask

// =============================================================================
// Setup helpers
// =============================================================================
task automatic set_modes(input mode_e m0, input mode_e m1, input mode_e m2, input mode_e m3);
  reg_wr(R_POLICY_MODE, {17'h0, m3, 1'b0, m2, 1'b0, m1, 1'b0, m0});
endtask

task automatic set_fallback(input logic [7:0] factor);
  reg_wr(R_POLICY_CTRL, {8'h0, factor, factor, 8'h20});
endtask

// Shadow sets written field by field, then committed
task automatic be_commit(input be_coef_t c0, input be_coef_t c1);
  logic [31:0] data;
  int          n;
  reg_wr(R_BE_E_FIXED, {8'h0, c0.e_fixed});
  reg_wr(R_BE_ENERGY, {c0.recip, c0.e_line});
  reg_wr(R_BE_FLUSH, {8'h0, c0.c_line, c0.k_tick});
  reg_wr(R_BE_RESTORE, {16'h0, c0.t_restore});
  reg_wr(R_BE_E_FIXED + 16, {8'h0, c1.e_fixed});
  reg_wr(R_BE_ENERGY + 16, {c1.recip, c1.e_line});
  reg_wr(R_BE_FLUSH + 16, {8'h0, c1.c_line, c1.k_tick});
  reg_wr(R_BE_RESTORE + 16, {16'h0, c1.t_restore});
  reg_wr(R_BE_COMMIT, 32'h1);
  n = 0;
  do begin
    reg_rd(R_BE_COMMIT, data);
    n++;
  end while (data[0] && n < 50);
  check(!data[0], "BE_COMMIT clears once the shadow sets are copied");
endtask

function automatic be_coef_t coef(input int e_fixed, input int e_line, input int recip,
                                  input int c_line, input int k_tick, input int t_restore);
  be_coef_t c;
  c.e_fixed   = E_FIXED_W'(e_fixed);
  c.e_line    = E_LINE_W'(e_line);
  c.recip     = RECIP_W'(recip);
  c.c_line    = C_LINE_W'(c_line);
  c.k_tick    = K_TICK_W'(k_tick);
  c.t_restore = DUR_W'(t_restore);
  return c;
endfunction

// Powers up a list of off cores with their interrupt lines and lets them run
task automatic wake_cores(input logic [N_CORE-1:0] mask, input string what);
  int spent;
  logic [N_DOM-1:0] dmask;
  dmask = '0;
  for (int c = 0; c < N_CORE; c++) begin
    if (mask[c]) begin
      i_core_irq[c] = 1'b1;
      dmask[c]      = 1'b1;
    end
  end
  wait_running_mask(dmask, 3000, spent);
  check(spent < 3000, $sformatf("%s: cores 0x%04h reach running", what, mask));
  wait_cycles(8);
  for (int c = 0; c < N_CORE; c++) if (mask[c]) i_core_irq[c] = 1'b0;
  wait_cycles(4);
endtask

// Waits for a core's quiesce request to rise and returns the cycle
task automatic wait_qreq(input int c, input int max_cycles, output int at);
  int n;
  n  = 0;
  at = -1;
  while (n < max_cycles) begin
    @(posedge i_clk);
    #1;
    n++;
    if (o_core_quiesce_req[c]) begin
      at = cyc;
      break;
    end
  end
endtask

// Reference ticks between the n0-th occurrence of step s0 and the n1-th of
// step s1 of domain d, from the recorder
function automatic int rec_ticks_between(input int d, input int s0, input int n0, input int s1,
                                         input int n1);
  int t0;
  int t1;
  int k0;
  int k1;
  t0 = -1;
  t1 = -1;
  k0 = 0;
  k1 = 0;
  for (int i = 0; i < rec_n[d]; i++) begin
    if (rec_step[d][i] == s0) begin
      if (k0 == n0) t0 = rec_tick[d][i];
      k0++;
    end
    if (rec_step[d][i] == s1) begin
      if (k1 == n1) t1 = rec_tick[d][i];
      k1++;
    end
  end
  if (t0 < 0 || t1 < 0) return -1;
  return t1 - t0;
endfunction

// =============================================================================
// Test: core_e2e
// =============================================================================
// Core 0 in cluster 0, moving-average mode. Three idle events:
//  1. no ring and no timer: the fallback wait T_be x factor, then power-down,
//     then an interrupt wakes the core through the full exit;
//  2. an armed timer far enough ahead: prediction >= T_be, wait 0;
//  3. mode never: clock gating only, then a wake from clock gate.
task automatic t_core_e2e();
  be_coef_t        c0;
  be_coef_t        c1;
  logic     [15:0] tbe;
  logic     [15:0] fb;
  logic     [15:0] wexp;
  logic     [31:0] now;
  int              idle_at;
  int              q_at;
  int              r0;
  int              spent;
  int              c_gate;
  int              c_save;
  int              ticks;
  int              st;
  logic     [15:0] saves0;
  logic     [15:0] restores0;

  wait_boot("core_e2e");
  reg_wr(R_LOG_CTRL, 32'h1);

  // Policy and coefficients
  c0 = coef(32'h1800, 32'h0100, 32'h0300, 32'h10, 32'h8889, 3);
  c1 = coef(32'h4000, 32'h0100, 32'h0100, 32'h40, 32'h8889, 16);
  be_commit(c0, c1);
  set_fallback(8'h08);
  set_modes(MODE_MAVG, MODE_FIXED, MODE_FIXED, MODE_FIXED);
  tbe  = be_tbe(c0, 0);
  fb   = be_fallback(tbe, 8'h08);
  wexp = dec_wait(MODE_MAVG, 16'h40, 1'b0, 1'b0, 16'h0, tbe, fb);
  note($sformatf(
       "model: core T_be = %0d ticks, fallback = %0d ticks, first wait = %0d", tbe, fb, wexp));
  check_eq("model break-even of the core set", 75, tbe);

  // Event 1: fallback wait, power-down, interrupt wake
  rec_clear_all();
  saves0    = dom_saves[0];
  restores0 = dom_restores[0];
  core_enter_wfi(16'h0001, idle_at);
  wait_qreq(0, 400, q_at);
  check(q_at > 0, "event 1: core 0 quiesce request rises after its idle entry");
  measure("core_e2e_decision_to_quiesce_cycles", q_at - idle_at);
  check_le("event 1: decision seen at the quiesce request within 96 cycles of idle", 96,
           q_at - idle_at);
  wait_off(0, (int'(wexp) + 4) * tick_cycles() + 2000, spent);
  check(dom_is_off(0), "event 1: core 0 reaches off after its wait");
  wait_cycles(4);
  compare_steps(0, 0, KIND_CORE, SC_ENTRY, 0, 1'b0, "event 1 entry");
  c_gate = rec_find(0, 0, ST_CLK_0, 0);
  c_save = rec_find(0, 0, ST_CLK_1, 0);
  ticks  = rec_ticks_between(0, ST_CLK_0, 0, ST_CLK_1, 0);
  measure("core_e2e_wait1_ticks", ticks);
  check(ticks >= int'(wexp) - 1 && ticks <= int'(wexp) + 1, $sformatf(
        "event 1: clock-gated time is the model wait of %0d ticks (seen %0d)", wexp, ticks));
  read_dom_state(0, st);
  check_eq("event 1: DOM_STATE of core 0 reads OFF", SEQ_OFF, st);
  check_eq("event 1: one save taken", saves0 + 1, dom_saves[0]);

  rec_clear_all();
  raise_irq(0, r0);
  wait_running_mask(N_DOM'(1), 2000, spent);
  check(spent < 2000, "event 1: interrupt brings core 0 back to running");
  measure("core_e2e_exit_cycles_from_pin", cyc - r0);
  wait_cycles(10);
  i_core_irq[0] = 1'b0;
  wait_cycles(10);
  compare_steps(0, 0, KIND_CORE, SC_EXIT, 0, 1'b1, "event 1 exit");
  check_eq("event 1: one restore taken", restores0 + 1, dom_restores[0]);
  check(!i_core_idle[0], "event 1: core 0 left WFI after its exit");
  read_dom_state(0, st);
  check_eq("event 1: DOM_STATE of core 0 reads RUN", SEQ_RUN, st);
  log_check(0, SC_ENTRY_EXIT, 0, "event 1");

  // Event 2: an armed timer predicts 200 ticks, above T_be, so the wait is 0
  reg_rd(R_NOW, now);
  reg_wr(R_TIMER_DL, now + 32'd200);
  reg_wr(R_TIMER_ARM, 32'h1);
  wexp = dec_wait(MODE_MAVG, 16'h40, 1'b0, 1'b1, timer_remaining(now + 32'd200, now), tbe, fb);
  check_eq("model: timer override gives wait 0", 0, wexp);
  rec_clear_all();
  core_enter_wfi(16'h0001, idle_at);
  wait_off(0, 3000, spent);
  check(dom_is_off(0), "event 2: core 0 reaches off at once");
  c_gate = rec_find(0, 0, ST_CLK_0, 0);
  c_save = rec_find(0, 0, ST_CLK_1, 0);
  check(
      c_save - c_gate >= 1 && c_save - c_gate <= 2, $sformatf(
      "event 2: wait 0 passes the clock-gated step in one cycle (seen %0d cycles)", c_save - c_gate
      ));
  compare_steps(0, 0, KIND_CORE, SC_ENTRY, 0, 1'b0, "event 2 entry");
  rec_clear_all();
  raise_irq(0, r0);
  wait_running_mask(N_DOM'(1), 2000, spent);
  check(spent < 2000, "event 2: interrupt brings core 0 back to running");
  wait_cycles(10);
  i_core_irq[0] = 1'b0;
  reg_wr(R_TIMER_DISARM, 32'h1);
  wait_cycles(10);
  compare_steps(0, 0, KIND_CORE, SC_EXIT, 0, 1'b1, "event 2 exit");
  log_check(0, SC_ENTRY_EXIT, 0, "event 2");

  // Event 3: mode never, clock gate only, then a wake from clock gate
  set_modes(MODE_NEVER, MODE_FIXED, MODE_FIXED, MODE_FIXED);
  rec_clear_all();
  core_enter_wfi(16'h0001, idle_at);
  wait_core_gated(0, 400, spent);
  check(core_is_gated(0), "event 3: core 0 clock gated");
  wait_cycles(6 * tick_cycles());
  check(core_is_gated(0) && dom_pg[0], "event 3: core 0 stays clock gated and powered");
  compare_steps(0, 0, KIND_CORE, SC_GATE, 0, 1'b0, "event 3 gate");
  read_dom_state(0, st);
  check_eq("event 3: DOM_STATE of core 0 reads N_WAIT", SEQ_N_WAIT, st);
  rec_clear_all();
  raise_irq(0, r0);
  wait_clk_en(0, 50, c_gate);
  measure("core_e2e_clkgate_wake_cycles", c_gate - r0);
  check_le("event 3: clock enable within 6 cycles of the interrupt pin", 6, c_gate - r0);
  wait_running_mask(N_DOM'(1), 200, spent);
  wait_cycles(10);
  i_core_irq[0] = 1'b0;
  wait_cycles(10);
  compare_steps(0, 0, KIND_CORE, SC_UNGATE, 0, 1'b0, "event 3 wake");
  check_eq("no state lost on core 0", 0, dom_err_lost[0]);
endtask
