// =============================================================================
// tests_soak.svh : random mix of every traffic kind
// =============================================================================

// =============================================================================
// Thermal ceiling follower
// =============================================================================
// The sensor readings are kept per cycle from the pins, and each interval
// end steps the range of ceiling P-states that a rail may hold with the
// reference model's thermal step. The front end scans one sensor per cycle
// and loads the rail maxima every 16 cycles, so the temperature used at an
// end mixes readings of the last 34 cycles or so. The range therefore takes
// every rail temperature between the largest of the sensors' lowest
// readings and the largest of their highest readings within TF_BEFORE
// cycles before and TF_AFTER cycles after the tick of the end. The test
// writes THERM_CTRL only at the quiet middle of a tick, so the tick of every
// interval end is known.
localparam int TF_BEFORE = 44;
localparam int TF_AFTER = 8;
localparam int TF_N = 4096;
localparam int SN_HIST = 256;
localparam int TF_CRIT = 420;
localparam int TF_FROZEN = 16'hFFFF;

logic                tf_on;
int                  tf_hot;
int                  tf_hyst;
int                  tf_next;
int                  tf_step;
int                  tf_n;
int                  tf_end_cyc  [TF_N];
int                  tf_cur_lo   [N_RAIL];
int                  tf_cur_hi   [N_RAIL];
int                  tf_lo_at    [TF_N] [N_RAIL];
int                  tf_hi_at    [TF_N] [N_RAIL];
int                  tf_sure_moves;
int                  tf_step_base;
logic [N_SENSOR-1:0] sn_seen;
int                  sn_val      [N_SENSOR];
int                  sn_hist     [N_SENSOR] [SN_HIST];

initial begin
  tf_on   = 1'b0;
  tf_next = -1;
  tf_n    = 0;
  sn_seen = '0;
end

function automatic int sensor_rail(input int s);
  if (s < 3) return 0;
  if (s < 6) return 1;
  if (s < 9) return 2;
  if (s < 12) return 3;
  if (s < 14) return 4;
  return 5;
endfunction

// Range of thermal P-states after one step from lo to hi, with a rail
// temperature anywhere from t_lo to t_hi; unsure adds a rail without a
// usable reading, which keeps its P-state
task automatic tf_range(input int t_lo, input int t_hi, input logic unsure, inout int lo,
                        inout int hi);
  int cand [4];
  int v;
  int n_lo;
  int n_hi;
  cand[0] = t_lo;
  cand[1] = t_hi;
  cand[2] = (tf_hot - tf_hyst >= t_lo && tf_hot - tf_hyst <= t_hi) ? tf_hot - tf_hyst : t_lo;
  cand[3] = (tf_hot - 1 >= t_lo && tf_hot - 1 <= t_hi) ? tf_hot - 1 : t_hi;
  n_lo    = PSTATE_TOP;
  n_hi    = 0;
  for (int p = lo; p <= hi; p++) begin
    for (int i = 0; i < 4; i++) begin
      v = mdl_therm_step(p, 1'b0, 1'b1, cand[i], tf_hot, tf_hyst);
      if (v < n_lo) n_lo = v;
      if (v > n_hi) n_hi = v;
    end
    if (unsure) begin
      if (p < n_lo) n_lo = p;
      if (p > n_hi) n_hi = p;
    end
  end
  lo = n_lo;
  hi = n_hi;
endtask

always @(posedge i_clk) begin
  int   lo;
  int   hi;
  int   c0;
  int   tc;
  int   t_lo;
  int   t_hi;
  int   s_lo;
  int   s_hi;
  logic unsure;
  #2;
  if (!i_rst_n) sn_seen = '0;
  for (int s = 0; s < N_SENSOR; s++) begin
    if (i_sensor_valid[s] === 1'b1) begin
      sn_seen[s] = 1'b1;
      sn_val[s]  = int'(i_sensor_temp[s]);
    end
    sn_hist[s][cyc%SN_HIST] = sn_seen[s] ? sn_val[s] : -1;
  end

  // Interval ends whose readings are all in
  if (tf_on && tf_next >= 0 && model_ticks >= tf_next &&
      cyc >= tick_cyc[tf_next%TICK_HIST] + TF_AFTER) begin
    tc = tick_cyc[tf_next%TICK_HIST];
    c0 = (tc - TF_BEFORE < 0) ? 0 : tc - TF_BEFORE;
    for (int r = 0; r < N_RAIL; r++) begin
      t_lo   = -1;
      t_hi   = -1;
      unsure = 1'b0;
      for (int s = 0; s < N_SENSOR; s++) begin
        if (sensor_rail(s) != r) continue;
        s_lo = 1 << 20;
        s_hi = -1;
        for (int c = c0; c <= tc + TF_AFTER; c++) begin
          if (sn_hist[s][c%SN_HIST] < 0) unsure = 1'b1;
          else begin
            if (sn_hist[s][c%SN_HIST] < s_lo) s_lo = sn_hist[s][c%SN_HIST];
            if (sn_hist[s][c%SN_HIST] > s_hi) s_hi = sn_hist[s][c%SN_HIST];
          end
        end
        if (s_hi >= 0 && s_lo > t_lo) t_lo = s_lo;
        if (s_hi > t_hi) t_hi = s_hi;
      end
      lo = tf_cur_lo[r];
      hi = tf_cur_hi[r];
      if (t_hi < 0) begin
        unsure = 1'b1;
        t_lo   = 0;
        t_hi   = 0;
      end
      tf_range(t_lo, t_hi, unsure, lo, hi);
      if (tf_cur_lo[r] == tf_cur_hi[r] && lo == hi && lo != tf_cur_lo[r]) tf_sure_moves++;
      tf_cur_lo[r] = lo;
      tf_cur_hi[r] = hi;
      if (tf_n < TF_N) begin
        tf_lo_at[tf_n][r] = lo;
        tf_hi_at[tf_n][r] = hi;
      end
    end
    if (tf_n < TF_N) tf_end_cyc[tf_n] = tc;
    tf_n++;
    tf_next += tf_step;
  end
end

function automatic logic tf_all_top();
  for (int r = 0; r < N_RAIL; r++) if (tf_cur_lo[r] != PSTATE_TOP || tf_cur_hi[r] != PSTATE_TOP) return 1'b0;
  return 1'b1;
endfunction

// Returns in a cycle at least 8 cycles after a tick's reference edge, with at
// least 12 cycles left before the next one
task automatic tf_mid_tick();
  do begin
    @(posedge i_clk);
    #1;
  end while (cyc - tick_cyc[model_ticks%TICK_HIST] < 8 ||
             cyc - tick_cyc[model_ticks%TICK_HIST] > tick_cycles() - 12);
endtask

// THERM_CTRL written at the middle of a tick; returns the tick it landed in
task automatic tf_write_ctrl(input int interval, output int k);
  tf_mid_tick();
  k = model_ticks;
  reg_wr(R_THERM_CTRL, {16'(interval), 6'h0, 10'(tf_hyst)});
  check(model_ticks == k, "THERM_CTRL written away from a tick edge");
endtask

// Restarts the interval at a known tick. INTERVAL 1 ends an interval at
// every tick from the next one, which leaves the counter at 0, and INTERVAL I
// written after that ends the intervals on the ticks k + I, k + 2I and so on,
// k being the tick in force at the write.
task automatic tf_sync(input int interval);
  int k;
  tf_write_ctrl(1, k);
  tf_step = 1;
  tf_next = k + 1;
  while (model_ticks < k + 3) @(posedge i_clk);
  tf_mid_tick();
  while (tf_next <= model_ticks) @(posedge i_clk);
  tf_write_ctrl(interval, k);
  tf_next = k + interval;
  tf_step = interval;
endtask

// No interval ends for 65535 ticks, so package sleep, which stops the tick
// count of the control domain, cannot move a rail
task automatic tf_freeze();
  int k;
  tf_write_ctrl(TF_FROZEN, k);
  while (tf_next >= 0 && tf_next <= model_ticks) @(posedge i_clk);
  tf_next = -1;
endtask

// Index of the last interval end applied before a read in cycles c0 to c1,
// -1 for none; near is set when the unit may have applied an end inside the
// read. Called at least TF_AFTER cycles after c1, so every such end is in.
task automatic tf_at(input int c0, input int c1, output int n, output logic near);
  n    = -1;
  near = 1'b0;
  for (int i = (tf_n < TF_N ? tf_n : TF_N) - 1; i >= 0; i--) begin
    if (tf_end_cyc[i] + 6 >= c0 - 2 && tf_end_cyc[i] <= c1 + 2) near = 1'b1;
    if (tf_end_cyc[i] + 6 < c0 - 2) begin
      n = i;
      break;
    end
  end
endtask

// =============================================================================
// Stability of domain pins for status reads
// =============================================================================
int mx_chg_cyc [N_DOM];

initial for (int d = 0; d < N_DOM; d++) mx_chg_cyc[d] = 0;

always @(posedge i_clk) begin
  logic [N_DOM-1:0] run_q;
  logic [N_DOM-1:0] off_q;
  #2;
  for (int d = 0; d < N_DOM; d++) begin
    if (dom_running(d) !== run_q[d] || dom_is_off(d) !== off_q[d]) mx_chg_cyc[d] = cyc;
    run_q[d] = dom_running(d);
    off_q[d] = dom_is_off(d);
  end
end

// Last acknowledged VID of every rail
logic [N_RAIL-1:0][VID_W-1:0] mx_rail_acked;

always @(posedge i_clk) begin
  for (int r = 0; r < N_RAIL; r++) if (o_rail_req[r] && i_rail_ack[r]) mx_rail_acked[r] <= o_rail_vid[r];
end

// Rises of the capping mirror's saturation
int   mx_sat_rises;
logic mx_sat_q;

always @(posedge i_clk) begin
  if (cm_on && cm_sat && !mx_sat_q) mx_sat_rises++;
  mx_sat_q <= cm_on && cm_sat;
end

// =============================================================================
// Mix state
// =============================================================================
logic        mx_cap_on;
int          mx_cap_off_cyc;
logic [31:0] mx_cap_ctrl;
logic [31:0] mx_cap_limit;
logic [31:0] mx_irq_en;
logic [31:0] mx_cur_limit [2];
int          mx_entries;
int          mx_pkg_rounds;
int          mx_pkg_slept;
int          mx_pkg_skipped;
int          mx_reads;
int          mx_skipped_reads;
int          mx_cap_writes;
int          mx_sensor_moves;

// =============================================================================
// Status and configuration reads
// =============================================================================
// Leaf domains whose state the pins fix: cores and the device domains
// without children
function automatic logic mx_leaf(input int d);
  return d < N_CORE || d == DOM_GPU_S0 || d == DOM_GPU_S1 || d == DOM_NPU || d == DOM_IO;
endfunction

task automatic mx_read_state(input int a, input string what);
  logic [31:0] data;
  int          c0;
  int          c1;
  int          d;
  int          st;
  logic        run;
  logic        off;
  c0 = cyc;
  reg_rd(R_DOM_STATE0 + 4 * a, data);
  c1 = cyc;
  wait_cycles(4);
  for (int j = 0; j < 4; j++) begin
    d = 4 * a + j;
    if (d >= N_DOM || !mx_leaf(d) || mx_chg_cyc[d] >= c0 - 8) continue;
    st  = int'(data[8*j+:5]);
    run = dom_running(d);
    off = dom_is_off(d);
    if (run)
      check(st == 7 || (d < N_CORE && st == 9), $sformatf(
            "%s: DOM_STATE of running domain %0d reads RUN (or N_QUIESCE for a core), reads %0d",
            what, d, st));
    else if (off)
      check(st == 0 || st == 1, $sformatf(
            "%s: DOM_STATE of powered-off domain %0d reads OFF (or X_SEG), reads %0d", what, d, st));
  end
endtask

task automatic mx_read_therm(input string what);
  logic [31:0] data;
  int          c0;
  int          c1;
  int          n;
  int          t;
  logic        near;
  c0 = cyc;
  reg_rd(R_THERM_PSTATE, data);
  c1 = cyc;
  wait_cycles(TF_AFTER + 4);
  tf_at(c0, c1, n, near);
  if (!tf_on || near || n < 0 || n >= TF_N) begin
    mx_skipped_reads++;
    return;
  end
  for (int r = 0; r < N_RAIL; r++) begin
    t = int'((data >> (4 * r)) & 32'h7);
    check(t >= tf_lo_at[n][r] && t <= tf_hi_at[n][r], $sformatf(
          "%s: THERM_PSTATE rail %0d reads %0d, thermal model allows %0d to %0d", what, r, t,
          tf_lo_at[n][r], tf_hi_at[n][r]));
  end
endtask

// PLL ceilings with the cap off: the thermal ceiling alone
task automatic mx_read_ceil(input int j, input string what);
  logic [31:0] data;
  int          c0;
  int          c1;
  int          n;
  int          p;
  int          r;
  int          want;
  logic        near;
  logic        ok;
  c0 = cyc;
  reg_rd(R_PLL_CEIL0 + 4 * j, data);
  c1 = cyc;
  wait_cycles(TF_AFTER + 4);
  tf_at(c0, c1, n, near);
  if (mx_cap_on || c0 < mx_cap_off_cyc + 400 || near || n < 0 || n >= TF_N) begin
    mx_skipped_reads++;
    return;
  end
  for (int h = 0; h < 2; h++) begin
    p = 2 * j + h;
    if (p >= N_PLL) continue;
    r = mdl_pll_rail(p);
    if (tf_lo_at[n][r] != tf_hi_at[n][r]) continue;
    want = (tf_lo_at[n][r] == PSTATE_TOP) ? 12'hFFF : int'(tbl_word_u[p][tf_lo_at[n][r]]);
    ok   = int'(data[16*h+:FREQ_W]) == want;
    check(ok, $sformatf("%s: PLL_CEIL of PLL %0d reads 0x%03h, thermal ceiling P-state %0d gives 0x%03h",
                        what, p, data[16*h+:FREQ_W], tf_lo_at[n][r], want));
  end
endtask

// One random register access with its expected value
task automatic mx_apb_one(input string what);
  logic [31:0] data;
  logic [31:0] want;
  logic [31:0] prior;
  logic [31:0] later;
  int          c0;
  int          lo;
  int          hi;
  int          k;
  logic        ok;
  mx_reads++;
  case (rnd(16))
    0: reg_expect(R_ID, 32'h504E_0100, $sformatf("%s: ID", what));
    1: reg_expect(R_DOM_FAULT, 32'h0, $sformatf("%s: no domain faulted", what));
    2: begin
      c0 = cyc;
      reg_rd(R_NOW, data);
      lo = ticks_by(c0, 5);
      hi = ticks_by(cyc, 2);
      check(int'(data) >= lo && int'(data) <= hi, $sformatf(
            "%s: NOW reads %0d, the reference clock gives %0d to %0d", what, data, lo, hi));
    end
    3: mx_read_state(rnd(7), what);
    4: mx_read_therm(what);
    5: mx_read_ceil(rnd(4), what);
    6: begin
      want = '0;
      for (int p = 0; p < N_PLL; p++) want[4*p+:PSTATE_W] = pst_req[p];
      reg_expect(R_PSTATE_REQ, want, $sformatf("%s: PSTATE_REQ reads back", what));
    end
    7: begin
      reg_expect(R_CAP_LIMIT, mx_cap_limit, $sformatf("%s: CAP_LIMIT reads back", what));
      reg_expect(R_CAP_CTRL, mx_cap_ctrl, $sformatf("%s: CAP_CTRL reads back", what));
    end
    8: begin
      mx_irq_en = 32'($urandom) & 32'h3FF;
      mx_irq_en[IRQ_PKG_SLEEP] = 1'b1;
      mx_irq_en[IRQ_PKG_WAKE]  = 1'b1;
      reg_wr(R_IRQ_ENABLE, mx_irq_en);
      reg_expect(R_IRQ_ENABLE, mx_irq_en, $sformatf("%s: IRQ_ENABLE reads back", what));
    end
    9: begin
      k = rnd(2);
      mx_cur_limit[k] = 32'($urandom) & 32'h0FFF_0FFF;
      reg_wr(R_CUR_LIMIT0 + 4 * k, mx_cur_limit[k]);
      reg_expect(R_CUR_LIMIT0 + 4 * k, mx_cur_limit[k], $sformatf("%s: CUR_LIMIT%0d reads back",
                                                                  what, k));
    end
    10: begin
      k = rnd(N_CLUSTER);
      c0 = cyc;
      reg_rd(R_L2_DIRTY + 4 * k, data);
      ok = 1'b0;
      for (int c = c0 - 6; c <= cyc; c++) if (data == 32'(dirty_hist[k][c%DIRTY_HIST])) ok = 1'b1;
      check(ok, $sformatf("%s: L2_DIRTY%0d reads %0d, a count the L2 held in the read", what, k,
                          data));
    end
    11: begin
      // The word of a disabled PLL reads 0
      k = rnd(4);
      prior = '0;
      for (int h = 0; h < 2; h++)
      if (2 * k + h < N_PLL && o_pll_en[2*k+h]) prior[16*h+:FREQ_W] = o_pll_freq[2*k+h];
      reg_rd(R_PLL_FREQ0 + 4 * k, data);
      later = '0;
      for (int h = 0; h < 2; h++)
      if (2 * k + h < N_PLL && o_pll_en[2*k+h]) later[16*h+:FREQ_W] = o_pll_freq[2*k+h];
      check(data == prior || data == later, $sformatf(
            "%s: PLL_FREQ%0d reads 0x%08h, the PLL pins show 0x%08h and 0x%08h", what, k, data,
            prior, later));
    end
    12: begin
      k = rnd(2);
      prior = '0;
      want   = '0;
      for (int r = 4 * k; r < 4 * k + 4 && r < N_RAIL; r++) begin
        prior[8*(r%4)+:8] = o_rail_vid[r];
        want[8*(r%4)+:8]   = mx_rail_acked[r];
      end
      reg_rd(R_RAIL_VID0 + 4 * k, data);
      ok = 1'b1;
      for (int r = 4 * k; r < 4 * k + 4 && r < N_RAIL; r++) begin
        if (data[8*(r%4)+:8] != prior[8*(r%4)+:8] && data[8*(r%4)+:8] != want[8*(r%4)+:8] &&
            data[8*(r%4)+:8] != o_rail_vid[r] && data[8*(r%4)+:8] != mx_rail_acked[r])
          ok = 1'b0;
      end
      check(ok, $sformatf("%s: RAIL_VID%0d reads 0x%08h, requested 0x%08h, acknowledged 0x%08h",
                          what, k, data, prior, want));
    end
    13: begin
      reg_expect(R_THERM_STATUS, 32'h0, $sformatf("%s: no critical trip", what));
      reg_expect(R_SENSOR_STATUS, 32'h0, $sformatf("%s: no stale sensor", what));
    end
    14: reg_expect(R_PKG_STATUS, {16'(mx_entries), 16'h0}, $sformatf(
                   "%s: PKG_STATUS counts the sleeps and reads RUN", what));
    default: begin
      reg_expect(R_POLICY_DELAY, dh_val[DH_DELAY][dh_n[DH_DELAY]-1], $sformatf(
                 "%s: POLICY_DELAY reads back", what));
      reg_expect(R_THERM_LEVEL, {6'h0, 10'(TF_CRIT), 6'h0, 10'(tf_hot)}, $sformatf(
                 "%s: THERM_LEVEL reads back", what));
    end
  endcase
endtask

// =============================================================================
// Capping and sensors
// =============================================================================
// The cap mirror compares each step 300 cycles after its strobe, so the
// mirror is stopped before the loop is disabled and restarted only after
// that time.
task automatic mx_cap_round(input string what);
  logic [31:0] data;
  int          power;
  mx_cap_writes++;
  if (mx_cap_on && rnd(3) == 0) begin
    cm_on = 1'b0;
    mx_cap_ctrl[0] = 1'b0;
    reg_wr(R_CAP_CTRL, mx_cap_ctrl);
    mx_cap_on      = 1'b0;
    mx_cap_off_cyc = cyc;
    return;
  end
  reg_rd(R_PKG_POWER, data);
  power = (int'(data) > 0 && int'(data) < 32'h8000) ? int'(data) : 2000;
  mx_cap_limit = 32'(power * (40 + rnd(90)) / 100);
  if (mx_cap_limit == 0) mx_cap_limit = 1;
  if (mx_cap_on) begin
    reg_wr(R_CAP_LIMIT, mx_cap_limit);
    return;
  end
  while (cyc < mx_cap_off_cyc + 320) @(posedge i_clk);
  reg_wr(R_CAP_PI, {4'h0, 12'(16 + rnd(240)), 4'h0, 12'(rnd(128))});
  reg_wr(R_CAP_STEP, {4'h0, 12'(1 + rnd(32)), 8'h0, 8'(rnd(256))});
  reg_wr(R_CAP_LIMIT, mx_cap_limit);
  // The mirror starts first, so that it takes the first strobe with the
  // loop enabled
  mx_cap_ctrl = {17'h0, 7'(1 + rnd(127)), 8'h01};
  cm_start();
  reg_wr(R_CAP_CTRL, mx_cap_ctrl);
  mx_cap_on = 1'b1;
endtask

// Targets of one rail's sensors between 280 and 410, below the critical
// trip, at a new rate
task automatic mx_sensor_round();
  int r;
  int t;
  int step;
  mx_sensor_moves++;
  r    = rnd(N_RAIL);
  t    = 280 + rnd(131);
  step = 2 + rnd(15);
  for (int s = 0; s < N_SENSOR; s++) begin
    if (sensor_rail(s) == r) begin
      sensor_target[s] = TEMP_W'(t);
      sensor_step[s]   = TEMP_W'(step);
    end
  end
endtask

// Every sensor cool, the cap off, and every thermal ceiling back at P-state 7
task automatic mx_limits_off(input string what);
  logic [31:0] data;
  int          spent;
  if (mx_cap_on) begin
    cm_on          = 1'b0;
    mx_cap_ctrl[0] = 1'b0;
    reg_wr(R_CAP_CTRL, mx_cap_ctrl);
    mx_cap_on      = 1'b0;
    mx_cap_off_cyc = cyc;
  end
  for (int s = 0; s < N_SENSOR; s++) begin
    sensor_target[s] = TEMP_W'(300);
    sensor_step[s]   = TEMP_W'(16);
  end
  spent = 0;
  while (!tf_all_top() && spent < 60000) begin
    wait_drain(100);
    spent += 100;
  end
  check(tf_all_top(), $sformatf("%s: the thermal model returns every rail to P-state 7", what));
  wait_drain(400);
  reg_rd(R_THERM_PSTATE, data);
  check_eq($sformatf("%s: THERM_PSTATE back at 7 on every rail", what), 32'h0077_7777,
           data & 32'h00FF_FFFF);
endtask

// =============================================================================
// Package sleep round
// =============================================================================
// Every cluster in mode always, the devices released, every running core in
// WFI. Once every domain is off the package either sleeps and is woken from
// a device or by an APB write of PKG_CTRL, or, in a quarter of the rounds,
// one of those wakes lands at a random offset in the entry. Only wakes that
// end no idle event of a core are used, because the first NOW that the
// control domain stamps after the clock restarts is not away from a tick
// edge, and a core event stamped there would leave its context unknown to
// the predictor follower.
// A wake timer of the test is armed or has yet to clear
function automatic logic mx_timer_due();
  for (int c = 0; c < N_CORE; c++) if (tm_wait[c] || model_ticks < tm_clear[c]) return 1'b1;
  return 1'b0;
endfunction

// Wakes the cores of m at the tick phase and returns once they are ready
task automatic idle_wake(input logic [N_CORE-1:0] m, input string what);
  int spent;
  pf_align(0);
  for (int c = 0; c < N_CORE; c++) if (m[c]) i_core_irq[c] = 1'b1;
  wait_log_short(6000, N_DOM'(m), spent);
  check(spent < 6000, $sformatf("%s: cores 0x%04h woken run", what, m));
  wait_cycles(8);
  spent = 0;
  while ((pf_ready_cores() & m) != m && spent < 400) begin
    for (int c = 0; c < N_CORE; c++) if (m[c] && core_executing[c]) i_core_irq[c] = 1'b0;
    @(posedge i_clk);
    #1;
    spent++;
  end
  for (int c = 0; c < N_CORE; c++) if (m[c]) i_core_irq[c] = 1'b0;
endtask

localparam int MX_PKG_DEV = 0;

// A handoff is a sleep when the clock stopped in it. With the clock
// controller drawn per sleep, ready may fall after the request rose again,
// and a handoff accepted with the clock kept running is no sleep.
function automatic logic mx_slept(input int from);
  int i_fall;
  if (!ccu_rand_en) return prec_find(from, PS_CLK_STOP, -1) >= 0;
  i_fall = prec_find(from, PS_CLK_REQ_0, -1);
  return i_fall >= 0 && handoff_slept(prec_find(i_fall, PS_READY_0, -1) >= 0);
endfunction

task automatic mx_pkg_round(input string what);
  logic [31:0]      status0;
  logic [31:0]      res0;
  logic [N_DOM-1:0] wmask;
  logic [N_DOM-1:0] saved;
  logic [N_CORE-1:0] m;
  logic [N_PLL*PSTATE_W-1:0] req_bits;
  int               src;
  int               dev;
  int               from;
  int               idle_at;
  int               stop_at;
  int               spent;
  int               race;
  int               aux0;
  int               n_sleep;
  int               n_wake;
  int               n_refused;
  logic             slept;
  logic             ok;
  string            s;

  // The package model takes no cap or thermal ceiling
  if (mx_cap_on || !tf_all_top()) begin
    mx_pkg_skipped++;
    return;
  end
  spent = 0;
  while ((mx_timer_due() || pf_ready_cores() != running_cores()) && spent < 4000) begin
    for (int c = 0; c < N_CORE; c++) if (i_core_irq[c] && core_executing[c]) i_core_irq[c] = 1'b0;
    wait_cycles(4);
    spent += 4;
  end
  if (spent >= 4000 || i_core_irq != '0 || i_dev_wake != '0 || i_ext_wake) begin
    mx_pkg_skipped++;
    return;
  end
  mx_pkg_rounds++;
  tf_freeze();
  pf_fw_slot();
  reg_wr(R_POLICY_MODE, 32'h0000_1111);
  src  = rnd(2);
  dev  = rnd(N_DEV);
  race = (rnd(4) == 0) ? 1 + rnd(260) : 0;
  s    = $sformatf("%s package round %0d (APB wake", what, mx_pkg_rounds);
  if (src == MX_PKG_DEV) s = $sformatf("%s package round %0d (device %0d wake", what, mx_pkg_rounds,
                                       dev);
  if (race > 0) s = $sformatf("%s %0d cycles after all-off)", s, race);
  else if (ccu_rand_en) s = {s, " after the request fall)"};
  else s = {s, " after the clock stop)"};
  note(s);
  pk_cfg = cfg_reset();
  for (int p = 0; p < N_PLL; p++) req_bits[p*PSTATE_W+:PSTATE_W] = pst_req[p];
  pk_cfg.pstate_req = req_bits;
  pk_cfg.llc_follow = llc_follow_on;
  mx_irq_en[IRQ_PKG_SLEEP] = 1'b1;
  mx_irq_en[IRQ_PKG_WAKE]  = 1'b1;
  reg_wr(R_IRQ_ENABLE, mx_irq_en);
  reg_wr(R_IRQ_STATUS, (32'h1 << IRQ_PKG_SLEEP) | (32'h1 << IRQ_PKG_WAKE));
  reg_rd(R_PKG_STATUS, status0);
  reg_rd(R_PKG_RESIDENCY, res0);
  seq_log_drain();
  aux0 = log_aux_n;
  prec_clear();
  from = 0;

  // With every domain already off the recorder holds no all-off step after
  // the clear, so one is taken here as the recorder would
  if (all_dom_off()) begin
    prec_push(PS_ALL_OFF, 0, 0);
    off_pll_en   = o_pll_en;
    off_rail_vid = o_rail_vid;
    off_fcyc     = fcyc;
  end
  reg_wr(R_DOM_OFF, 32'h07C0_0000);
  reg_wr(R_PKG_CTRL, 32'h1);

  // A core or L2 may wait clock gated on a decision of its old policy, so
  // every core of a cluster whose L2 is not off is brought up first. Every
  // core that runs then goes into WFI, and the log is drained until every
  // domain is off.
  m = '0;
  for (int c = 0; c < N_CORE; c++)
  if (!dom_is_off(DOM_L2_0 + c / CORES_PER_CLUSTER) && !core_executing[c]) m[c] = 1'b1;
  if (m != '0) idle_wake(m, s);
  m = running_cores();
  if (m != '0) begin
    pf_align(2);
    core_enter_wfi(m, idle_at);
  end
  spent = 0;
  while (!all_dom_off() && spent < 30000) begin
    if (spent % 24 == 0) seq_log_drain();
    @(posedge clk_free);
    #1;
    spent++;
  end
  check(all_dom_off(), $sformatf("%s: every domain reaches off", s));
  if (!all_dom_off()) begin
    pkg_dump_states(s);
    reg_wr(R_PKG_CTRL, 32'h0);
    tf_sync(tf_step_base);
    rand_policy();
    return;
  end

  // Wake
  if (race > 0) begin
    wait_free(race);
  end else if (ccu_rand_en) begin
    spent = 0;
    while (o_clk_req !== 1'b0 && spent < 6000) begin
      @(posedge clk_free);
      #1;
      spent++;
    end
    check(o_clk_req === 1'b0, $sformatf("%s: the always-on part accepts the handoff (%s)", s,
                                        ccu_name(ccu_mode, ccu_stop_delay, ccu_commit_lag)));
    wait_ref(3 * 24);
    if (prec_find(from, PS_CLK_REQ_0, -1) >= 0) pkg_check_entry(from, s);
  end else begin
    pkg_wait_stop(6000, stop_at);
    check(stop_at > 0, $sformatf("%s: the package sleeps and the control clock stops", s));
    if (stop_at > 0) pkg_check_entry(from, s);
    wait_ref(3 * 24);
  end
  slept = mx_slept(from);
  if (slept && race > 0 && !ccu_rand_en) pkg_check_entry(from, s);
  saved = dom_saved;
  rec_clear_all();
  from = prec_n;
  wmask = '0;
  if (src == MX_PKG_DEV) begin
    wmask = wake_mask(WS_DEV, dev);
    pkg_raise(WS_DEV, dev);
    pkg_wait_target(WS_DEV, dev, 20000, spent);
    check(ws_target_up(WS_DEV, dev), $sformatf("%s: the wake reaches its target", s));
    @(posedge clk_free);
    #2;
    if (prec_find(from, PS_CLK_STOP, -1) >= 0) slept = 1'b1;
    if (ccu_rand_en) slept = mx_slept(0);
    if ((slept || (ccu_rand_en && prec_find(0, PS_CLK_REQ_0, -1) >= 0))
        && prec_find(from, PS_CLK_REQ_1, -1) >= 0)
      pkg_check_exit(from, wmask, saved, s);
    reg_wr(R_PKG_CTRL, 32'h0);
  end else begin
    reg_wr(R_PKG_CTRL, 32'h0);
    if (prec_find(from, PS_CLK_STOP, -1) >= 0) slept = 1'b1;
    if (ccu_rand_en) slept = mx_slept(0);
    if (slept)
      check(prec_find(from, PS_CLK_REQ_1, -1) >= 0, $sformatf(
            "%s: the APB select raised the clock request", s));
  end
  if (slept) begin
    mx_pkg_slept++;
    mx_entries++;
  end
  wait_cycles(8);
  pkg_check_counters(0, status0, res0, slept, s);
  i_dev_wake = '0;
  wait_cycles(8);

  // Package events of the round: PKG_SLEEP and PKG_WAKE for a sleep, else
  // PKG_REFUSED or nothing
  seq_log_drain();
  n_sleep   = 0;
  n_wake    = 0;
  n_refused = 0;
  ok        = 1'b1;
  for (int i = aux0; i < log_aux_n && i < LOG_AUX_N; i++) begin
    if (log_aux_src[i] != EVT_SRC_PKG) continue;
    case (log_aux_code[i])
      EVT_PKG_SLEEP:   n_sleep++;
      EVT_PKG_WAKE:    n_wake++;
      EVT_PKG_REFUSED: n_refused++;
      default:         ok = 1'b0;
    endcase
  end
  if (slept) ok = ok && n_sleep == 1 && n_wake == 1 && n_refused == 0;
  else ok = ok && n_sleep == 0 && n_wake == 0 && n_refused <= 1 && (race > 0 || n_refused == 1);
  check(ok, $sformatf(
        "%s: package events of the round (%s): %0d PKG_SLEEP, %0d PKG_WAKE, %0d PKG_REFUSED",
        s, slept ? "slept" : "did not sleep", n_sleep, n_wake, n_refused));

  // The intervals and the policy again
  tf_sync(tf_step_base);
  rand_policy();
endtask

// =============================================================================
// Test: rand_mix
// =============================================================================
// The rounds of the general random test (idle, wake, timers, device and
// external wakes, P-states, policy, storm and coefficients), and beside
// them capping limit writes, sensor temperature moves, package sleep
// rounds and random register accesses with their expected values. Model
// delays are drawn per seed, the estimation window is the shortest, and
// the thermal interval is 6 to 16 ticks. Every checker and model of the
// general test stays on, with the capping mirror, the thermal follower and
// the package model beside them. At the end the limits are lifted, every
// domain runs, and every DOM_STATE must read RUN.
// The clock controller of each package sleep is drawn from a seed of its
// own, so the rounds draw as in the seed without it
task automatic t_rand_mix_ccu(input int seed_n);
  ccu_rand_en    = 1'b1;
  ccu_rand_state = 7919 * seed_n + 1;
  pk_kept_ok     = 1'b1;
  t_rand_mix(seed_n);
  note($sformatf("rand_mix seed %0d: %0d clock request falls, each with a drawn controller", seed_n,
                 ccu_sleeps));
endtask

task automatic t_rand_mix(input int seed_n);
  string       what;
  int          rounds;
  int          act;
  int          k;
  int          n_limit;
  int          n_sat;
  logic [31:0] data;
  logic        ok;
  // Icarus writes the new state back into the argument of $urandom, so the
  // name and the model seed are taken first
  what     = $sformatf("rand_mix seed %0d", seed_n);
  bfm_seed = 32'(seed_n);
  void'($urandom(seed_n));
  wd_limit = 4000000;
`ifdef VERILATOR
  rounds = 60;
`else
  rounds = 8;
`endif
  if ($value$plusargs("ROUNDS=%d", rounds)) note($sformatf("%s: %0d rounds", what, rounds));
  log_aux_en = 1'b1;
  log_aux_n  = 0;
  rand_start(what, 1'b0);

  // Model delays of this seed, below the tops that rand_model_ranges set
  for (int c = 0; c < N_CORE; c++) core_qdelay[c] = 16'(4 + rnd(40));
  for (int d = 0; d < N_DOM; d++) begin
    for (int s = 0; s < N_SEG; s++) begin
      dom_on_delay[d][s]  = 16'(2 + rnd(24));
      dom_off_delay[d][s] = 16'(2 + rnd(16));
    end
    dom_save_delay[d]    = 16'(2 + rnd(32));
    dom_restore_delay[d] = 16'(2 + rnd(32));
  end
  for (int r = 0; r < N_RAIL; r++) begin
    rail_slew[r]   = 16'(1 + rnd(6));
    rail_settle[r] = 16'(1 + rnd(16));
  end
  for (int p = 0; p < N_PLL; p++) pll_lock_cycles[p] = 16'(20 + rnd(180));
  for (int l = 0; l < N_CLUSTER; l++) l2_flush_cycles[l] = 16'(1 + rnd(6));
  note($sformatf("%s: model delay tops drawn, PLL 0 lock %0d, rail 0 slew %0d", what,
                 pll_lock_cycles[0], rail_slew[0]));

  // Limits setup: shortest window, cap off, thermal follower on
  mx_cap_on        = 1'b0;
  mx_cap_off_cyc   = 0;
  mx_cap_ctrl      = 32'h0000_0F00;
  mx_cap_limit     = 32'h0000_FFFF;
  mx_irq_en        = 32'h0;
  mx_cur_limit[0]  = 32'h0FFF_0FFF;
  mx_cur_limit[1]  = 32'h0FFF_0FFF;
  mx_entries       = 0;
  mx_pkg_rounds    = 0;
  mx_pkg_slept     = 0;
  mx_pkg_skipped   = 0;
  mx_reads         = 0;
  mx_skipped_reads = 0;
  mx_cap_writes    = 0;
  mx_sensor_moves  = 0;
  mx_sat_rises     = 0;
  tf_sure_moves    = 0;
  reg_wr(R_EST_CTRL, 32'h0);
  reg_rd(R_THERM_PSTATE, data);
  check_eq($sformatf("%s: THERM_PSTATE at 7 on every rail before the run", what), 32'h0077_7777,
           data & 32'h00FF_FFFF);
  tf_hot  = 340 + rnd(31);
  tf_hyst = 4 + rnd(20);
  reg_wr(R_THERM_LEVEL, {6'h0, 10'(TF_CRIT), 6'h0, 10'(tf_hot)});
  for (int r = 0; r < N_RAIL; r++) begin
    tf_cur_lo[r] = PSTATE_TOP;
    tf_cur_hi[r] = PSTATE_TOP;
  end
  tf_n         = 0;
  tf_on        = 1'b1;
  tf_step_base = 6 + rnd(11);
  tf_sync(tf_step_base);
  note($sformatf("%s: thermal interval %0d ticks, hot %0d, hysteresis %0d", what, tf_step_base,
                 tf_hot, tf_hyst));

  for (int round = 0; round < rounds; round++) begin
    act = rnd(20);
    if (act < 12) rand_action(act, what, round);
    else if (act < 14) mx_cap_round(what);
    else if (act < 16) mx_sensor_round();
    else if (act < 18) mx_pkg_round($sformatf("%s round %0d", what, round));
    else for (k = 1 + rnd(6); k > 0; k--) mx_apb_one($sformatf("%s round %0d", what, round));
    wait_drain(rnd(600));
    for (int c = 0; c < N_CORE; c++) if (i_core_irq[c] && core_executing[c]) i_core_irq[c] = 1'b0;
    seq_log_drain();
  end

  // Limits lifted, then the general test's end checks
  mx_limits_off(what);
  tf_on = 1'b0;
  rand_finish(what);
  for (int a = 0; a < 7; a++) begin
    reg_rd(R_DOM_STATE0 + 4 * a, data);
    for (int j = 0; j < 4; j++) begin
      if (4 * a + j < N_DOM)
        check(int'(data[8*j+:5]) == 7, $sformatf("%s: DOM_STATE of domain %0d reads RUN at the end (%0d)",
                                                 what, 4 * a + j, data[8*j+:5]));
    end
  end
  reg_expect(R_THERM_STATUS, 32'h0, $sformatf("%s: no critical trip", what));
  reg_expect(R_SENSOR_STATUS, 32'h0, $sformatf("%s: no stale sensor", what));
  reg_expect(R_PKG_STATUS, {16'(mx_entries), 16'h0}, $sformatf(
             "%s: PKG_STATUS counts every sleep", what));

  // Limits and package entries of the log
  seq_log_drain();
  n_limit = 0;
  n_sat   = 0;
  ok      = 1'b1;
  for (int i = 0; i < log_aux_n && i < LOG_AUX_N; i++) begin
    if (log_aux_src[i] == EVT_SRC_LIMIT) begin
      if (log_aux_code[i] == EVT_THERM_LIMIT) n_limit++;
      else if (log_aux_code[i] == EVT_CAP_SAT) n_sat++;
      else begin
        ok = 1'b0;
        $display("  limits event %0d logged", log_aux_code[i]);
      end
    end else if (log_aux_src[i] == EVT_SRC_PKG) begin
      if (log_aux_code[i] != EVT_PKG_SLEEP && log_aux_code[i] != EVT_PKG_WAKE &&
          log_aux_code[i] != EVT_PKG_REFUSED) begin
        ok = 1'b0;
        $display("  package event %0d logged", log_aux_code[i]);
      end
    end
  end
  check(log_aux_n <= LOG_AUX_N, $sformatf("%s: every package and limits entry kept", what));
  check(ok, $sformatf("%s: no trip, stale sensor, timeout or always-on reset in the log", what));
  check(tf_sure_moves == 0 || n_limit > 0, $sformatf(
        "%s: the thermal model moved a ceiling %0d times and THERM_LIMIT was logged %0d times",
        what, tf_sure_moves, n_limit));
  check(n_sat <= mx_sat_rises, $sformatf(
        "%s: CAP_SAT logged %0d times, the cap mirror saturated %0d times", what, n_sat,
        mx_sat_rises));
  check(cm_bad == 0, $sformatf("%s: every capping loop step matches the reference model (%0d steps, %0d mismatches)",
                               what, cm_steps, cm_bad));
  log_aux_en = 1'b0;
  note($sformatf("%s: %0d register accesses (%0d reads skipped near an interval end), %0d cap writes, %0d sensor moves",
                 what, mx_reads, mx_skipped_reads, mx_cap_writes, mx_sensor_moves));
  note($sformatf("%s: %0d package rounds, %0d slept, %0d skipped for a ceiling or a timer", what,
                 mx_pkg_rounds, mx_pkg_slept, mx_pkg_skipped));
  note($sformatf("%s: %0d interval ends followed, %0d sure ceiling moves, %0d THERM_LIMIT and %0d CAP_SAT entries",
                 what, tf_n, tf_sure_moves, n_limit, n_sat));
endtask
