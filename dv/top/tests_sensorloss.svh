// =============================================================================
// tests_sensorloss.svh : fail-safe ceiling of a rail that lost its sensors
// =============================================================================

localparam int SL_STALE = 16;
localparam int SL_INTERVAL = 8;
localparam int SL_HOT = 360;
localparam int SL_HYST = 20;
localparam int SL_CRIT = 420;
localparam int SL_COOL = 300;
localparam int SL_PERIOD = 64;
localparam int SL_EVT_SENSOR_LOST = 21;
localparam int SL_EVT_SENSOR_STALE = 18;
localparam int SL_EVT_THERM_LIMIT = 16;
localparam int SL_SRC_LIMITS = 28;
localparam int SL_RAIL_NONE = 6;
localparam logic [63:0] SL_MAP_RESET = 64'h5544_3332_2211_1000;

// THERM_CTRL fields: INTERVAL 31:16, FAILSAFE 14:12, HYST 9:0
function automatic logic [31:0] sl_therm_ctrl(input int failsafe);
  return {16'(SL_INTERVAL), 1'b0, 3'(failsafe), 2'b00, 10'(SL_HYST)};
endfunction

// =============================================================================
// Sensor map shadow
// =============================================================================
int sl_map[N_SENSOR];

task automatic sl_map_reset();
  for (int s = 0; s < N_SENSOR; s++) sl_map[s] = int'(SL_MAP_RESET[4*s+:3]);
endtask

task automatic sl_map_write();
  logic [63:0] word;
  word = '0;
  for (int s = 0; s < N_SENSOR; s++) word[4*s+:3] = 3'(sl_map[s]);
  reg_wr(R_SENSOR_MAP0, word[31:0]);
  reg_wr(R_SENSOR_MAP1, word[63:32]);
endtask

function automatic logic [N_SENSOR-1:0] sl_rail_sensors(input int r);
  logic [N_SENSOR-1:0] m;
  m = '0;
  for (int s = 0; s < N_SENSOR; s++) if (sl_map[s] == r) m[s] = 1'b1;
  return m;
endfunction

// =============================================================================
// Log snapshot
// =============================================================================
// LOG_DATA: VALID 31, ARG 30:28, CODE 27:23, SOURCE 22:18, TIME 17:0
int sl_log_n;
int sl_log_code[40];
int sl_log_arg[40];
int sl_log_src[40];
int sl_log_time[40];

task automatic sl_log_read();
  logic [31:0] data;
  sl_log_n = 0;
  for (int i = 0; i < 40; i++) begin
    reg_rd(R_LOG_DATA, data);
    if (!data[31]) break;
    sl_log_code[sl_log_n] = int'(data[27:23]);
    sl_log_arg[sl_log_n]  = int'(data[30:28]);
    sl_log_src[sl_log_n]  = int'(data[22:18]);
    sl_log_time[sl_log_n] = int'(data[17:0]);
    note($sformatf("log entry %0d: code %0d arg %0d source %0d time %0d", sl_log_n, data[27:23],
                   data[30:28], data[22:18], data[17:0]));
    sl_log_n++;
  end
endtask

// Entries of a code at the limits source, with ARG arg or any ARG for -1
function automatic int sl_log_count(input int code, input int arg);
  int n;
  n = 0;
  for (int i = 0; i < sl_log_n; i++)
  if (sl_log_code[i] == code && sl_log_src[i] == SL_SRC_LIMITS && (arg < 0 || sl_log_arg[i] == arg))
    n++;
  return n;
endfunction

function automatic int sl_log_find(input int code, input int arg);
  for (int i = 0; i < sl_log_n; i++)
  if (sl_log_code[i] == code && sl_log_src[i] == SL_SRC_LIMITS && (arg < 0 || sl_log_arg[i] == arg))
    return i;
  return -1;
endfunction

task automatic sl_check_time(input int i, input int c_lo, input int c_hi, input string what);
  int t_lo;
  int t_span;
  int t_late;
  if (i < 0) return;
  t_lo   = ticks_by(c_lo, 5);
  t_span = (ticks_by(c_hi, 2) - t_lo) & TIME_MASK;
  t_late = (sl_log_time[i] - t_lo) & TIME_MASK;
  check(t_late <= t_span, $sformatf("%s: TIME %0d, pins allow NOW %0d to %0d (cycles %0d to %0d)",
                                    what, sl_log_time[i], t_lo & TIME_MASK,
                                    (t_lo + t_span) & TIME_MASK, c_lo, c_hi));
endtask

// =============================================================================
// Setup and sensor control
// =============================================================================
// Every sensor reports every SL_PERIOD cycles at SL_COOL, a sensor is stale
// after SL_STALE ticks, the thermal step runs every SL_INTERVAL ticks, and
// only the STALE interrupt is enabled. The log starts empty.
task automatic sl_setup(input string what);
  wait_boot(what);
  sl_map_reset();
  for (int s = 0; s < N_SENSOR; s++) begin
    sensor_period[s] = 16'(SL_PERIOD);
    sensor_target[s] = TEMP_W'(SL_COOL);
    sensor_step[s]   = TEMP_W'(16);
  end
  reg_wr(R_SENSOR_CTRL, 32'(SL_STALE));
  reg_wr(R_THERM_LEVEL, {6'h0, 10'(SL_CRIT), 6'h0, 10'(SL_HOT)});
  reg_wr(R_THERM_CTRL, sl_therm_ctrl(0));
  wait_cycles(4 * SL_PERIOD);
  reg_wr(R_LOG_CTRL, 32'h1);
  reg_wr(R_IRQ_STATUS, 32'h3FF);
  reg_wr(R_IRQ_ENABLE, 32'h1 << IRQ_STALE);
  reg_expect(R_THERM_PSTATE, 32'h0077_7777, $sformatf("%s: every rail at P-state 7", what));
  reg_expect(R_THERM_STATUS, 32'h0, $sformatf("%s: THERM_STATUS clear with every sensor up", what));
endtask

task automatic sl_set_rail_temp(input int r, input int temp);
  for (int s = 0; s < N_SENSOR; s++) if (sl_map[s] == r) sensor_target[s] = TEMP_W'(temp);
endtask

// Stops every sensor in the mask, each just after a valid reading; last is
// the cycle of the latest of those readings. A sensor of the mask that is
// already stopped gives no reading to wait for and is left out.
task automatic sl_stop_sensors(input logic [N_SENSOR-1:0] mask, output int last);
  logic [N_SENSOR-1:0] left;
  left = mask;
  last = cyc;
  for (int s = 0; s < N_SENSOR; s++) if (sensor_period[s] == 0) left[s] = 1'b0;
  while (left != '0) begin
    @(posedge i_clk);
    #1;
    for (int s = 0; s < N_SENSOR; s++) begin
      if (left[s] && i_sensor_valid[s] === 1'b1) begin
        sensor_period[s] = 16'd0;
        left[s]          = 1'b0;
        last             = cyc;
      end
    end
  end
endtask

// Polls THERM_STATUS until LOST of rail r reads the given level; at is the
// cycle of the read, or -1
task automatic sl_wait_lost(input int r, input logic level, input int max_cycles, output int at,
                            output logic [31:0] status);
  int from;
  from = cyc;
  at   = -1;
  do begin
    reg_rd(R_THERM_STATUS, status);
    if (status[8+r] === level) at = cyc;
  end while (at < 0 && cyc - from < max_cycles);
endtask

// Ceiling word of PLL p for thermal P-state tps, as the P-state table shadow
// gives it
function automatic int sl_therm_word(input int p, input int tps);
  return (tps == PSTATE_TOP) ? 12'hFFF : int'(tbl_word_u[p][tps]);
endfunction

function automatic logic [31:0] sl_ceil_addr(input int p);
  return R_PLL_CEIL0 + 4 * (p / 2);
endfunction

// PLL p reaches a word at or below its fail-safe ceiling at the pins
task automatic sl_wait_pll_at_or_below(input int p, input int word, input int max_cycles,
                                       input string what);
  int n;
  n = 0;
  while ((int'(o_pll_freq[p]) > word || o_pll_update[p]) && n < max_cycles) begin
    @(posedge i_clk);
    #1;
    n++;
  end
  check(int'(o_pll_freq[p]) <= word, $sformatf(
        "%s: PLL %0d runs at 0x%03h, at or below its ceiling 0x%03h", what, p, o_pll_freq[p], word));
  measure($sformatf("%s_pll%0d_cycles", what, p), n);
endtask

// Thermal P-state of rail r, followed for the given number of intervals
// against the model step with a fixed temperature; every change must be the
// model's and come at an interval end
task automatic sl_follow(input int r, input int temp, input int intervals, input string what,
                         output int last);
  logic [31:0] data;
  int          prev;
  int          now_tps;
  int          end_tick;
  int          model;
  int          changes;
  reg_rd(R_THERM_PSTATE, data);
  prev     = int'((data >> (4 * r)) & 32'h7);
  changes  = 0;
  end_tick = model_ticks + intervals * SL_INTERVAL;
  while (model_ticks < end_tick) begin
    reg_rd(R_THERM_PSTATE, data);
    now_tps = int'((data >> (4 * r)) & 32'h7);
    if (now_tps != prev) begin
      model = mdl_therm_step(prev, 1'b0, 1'b1, temp, SL_HOT, SL_HYST);
      check_eq($sformatf("%s: rail %0d steps from %0d as the model does", what, r, prev), model,
               now_tps);
      prev = now_tps;
      changes++;
    end
  end
  last = prev;
  measure($sformatf("%s_steps", what), changes);
endtask

// Losing every sensor of rail r: lost flag, ceiling, interrupt and events.
// tps_before is the rail's P-state at the loss, and lost_at the cycle at
// which THERM_STATUS first showed the flag.
task automatic sl_lose_rail(input int r, input int failsafe, input int tps_before,
                            input string what, output int lost_at);
  int          last;
  int          n0;
  int          n_seen;
  logic [31:0] status;
  logic [31:0] data;
  int          expected;
  int          i;

  sl_stop_sensors(sl_rail_sensors(r), last);
  n0 = ticks_by(last + 1, 2);
  note($sformatf("%s: last reading of rail %0d in cycle %0d, tick %0d", what, r, last, n0));

  // Just before the stale limit the rail is still under normal control
  while (ticks_by(cyc, 5) < ticks_by(last + 1, 5) + SL_STALE - 1) @(posedge i_clk);
  reg_rd(R_THERM_STATUS, status);
  check(status[8+r] === 1'b0, $sformatf("%s: LOST of rail %0d clear before the stale limit", what,
                                        r));

  sl_wait_lost(r, 1'b1, (SL_STALE + 4) * tick_cycles(), lost_at, status);
  check(lost_at >= 0, $sformatf("%s: THERM_STATUS.LOST of rail %0d sets", what, r));
  n_seen = ticks_by((lost_at < 0) ? cyc : lost_at, 2);
  if (lost_at >= 0) measure($sformatf("%s_lost_ticks", what), n_seen - n0);
  check(n_seen - ticks_by(last + 1, 5) >= SL_STALE, $sformatf(
        "%s: rail %0d lost no earlier than %0d ticks after its last reading", what, r, SL_STALE));
  check_le($sformatf("%s: ticks from the last reading to LOST", what), SL_STALE + 2, n_seen - n0);
  check_eq($sformatf("%s: LOST names rail %0d alone", what, r), 64'(1 << r),
           64'(status[13:8]));

  // Ceiling at the fail-safe P-state
  expected = mdl_therm_lost(tps_before, 1'b0, failsafe);
  reg_rd(R_THERM_PSTATE, data);
  check_eq($sformatf("%s: THERM_PSTATE of rail %0d at the fail-safe P-state", what, r), expected,
           (data >> (4 * r)) & 32'h7);
  reg_rd(R_IRQ_STATUS, data);
  check(data[IRQ_STALE] === 1'b1, $sformatf("%s: IRQ_STATUS.STALE set", what));
  check(o_irq === 1'b1, $sformatf("%s: o_irq raised for STALE", what));

  // One SENSOR_LOST for the rail, logged by the limits source
  wait_cycles(LOG_ARB + 8);
  sl_log_read();
  check_eq($sformatf("%s: one SENSOR_LOST with ARG %0d", what, r), 1, sl_log_count(
           SL_EVT_SENSOR_LOST, r));
  check_eq($sformatf("%s: no SENSOR_LOST of another rail", what), 1, sl_log_count(
           SL_EVT_SENSOR_LOST, -1));
  check(sl_log_count(SL_EVT_SENSOR_STALE, 0) >= 1, $sformatf(
        "%s: SENSOR_STALE logged for the stale sensors", what));
  i = sl_log_find(SL_EVT_SENSOR_LOST, r);
  sl_check_time(i, last + 1, lost_at, $sformatf("%s: SENSOR_LOST", what));
endtask

// A reading on one sensor of rail r ends the loss: LOST clears, no event,
// and the rail steps under the normal rules from start, the P-state the
// model gives it while lost
task automatic sl_recover_rail(input int r, input int s, input int temp, input int start,
                               input string what);
  logic [31:0] status;
  logic [31:0] data;
  int          at;
  int          from;
  int          tps;
  int          final_tps;

  reg_wr(R_IRQ_STATUS, 32'h1 << IRQ_STALE);
  reg_wr(R_LOG_CTRL, 32'h1);
  sensor_target[s] = TEMP_W'(temp);
  sensor_period[s] = 16'(SL_PERIOD);
  from = cyc;
  sl_wait_lost(r, 1'b0, 4 * SL_PERIOD + 64, at, status);
  check(at >= 0, $sformatf("%s: LOST of rail %0d clears after a valid reading", what, r));
  measure($sformatf("%s_recover_cycles", what), at - from);
  check_le($sformatf("%s: cycles from the reading to LOST clear", what), 4 * SL_PERIOD + 40,
           at - from);
  reg_rd(R_THERM_PSTATE, data);
  tps = int'((data >> (4 * r)) & 32'h7);
  check(tps == start || tps == mdl_therm_step(start, 1'b0, 1'b1, temp, SL_HOT, SL_HYST),
        $sformatf("%s: rail %0d restarts from its lost P-state %0d (reads %0d)", what, r, start,
                  tps));

  // Seven interval ends take any start to the end of the table
  final_tps = start;
  for (int k = 0; k < PSTATE_TOP; k++)
    final_tps = mdl_therm_step(final_tps, 1'b0, 1'b1, temp, SL_HOT, SL_HYST);
  sl_follow(r, temp, PSTATE_TOP + 2, what, tps);
  check_eq($sformatf("%s: rail %0d back under normal control", what, r), final_tps, tps);
  sl_log_read();
  check_eq($sformatf("%s: no SENSOR_LOST on recovery", what), 0, sl_log_count(
           SL_EVT_SENSOR_LOST, -1));
  reg_rd(R_IRQ_STATUS, status);
  check(status[IRQ_STALE] === 1'b0, $sformatf("%s: no STALE interrupt on recovery", what));
endtask

// =============================================================================
// Traffic
// =============================================================================
// Cores of clusters 0 and 1 go in and out of WFI, and their PLLs move
// between the requested P-state and an idle P-state. The loop makes no APB
// access, because the APB master takes one process at a time. The capping
// loop runs at a limit it never reaches.
logic sl_traffic_run;

initial sl_traffic_run = 1'b0;

task automatic sl_traffic();
  int c;
  int at;
  int gap;
  int n;
  n = 0;
  while (sl_traffic_run) begin
    gap = 100 + int'($urandom % 400);
    wait_cycles(gap);
    if (!sl_traffic_run) break;
    c = int'($urandom % 8);
    if (dom_running(c) && !core_is_gated(c)) begin
      core_enter_wfi(N_CORE'(1) << c, at);
    end else begin
      i_core_irq[c] = 1'b1;
      wait_cycles(60);
      i_core_irq[c] = 1'b0;
    end
    n++;
  end
  i_core_irq[7:0] = '0;
endtask

task automatic sl_traffic_setup(input string what);
  set_modes(MODE_ALWAYS, MODE_ALWAYS, MODE_NEVER, MODE_NEVER);
  reg_wr(R_POLICY_DELAY, 32'h0002_0040);
  cluster_up(0, what);
  cluster_up(1, what);
  reg_wr(R_PSTATE_REQ, 32'h0444_6655);
  reg_wr(R_IDLE_PSTATE, 32'h0000_00AA);
  reg_wr(R_EST_CTRL, 32'h0);
  reg_wr(R_CAP_LIMIT, 32'hFFFF);
  reg_wr(R_CAP_CTRL, 32'h0000_0F01);
endtask

// =============================================================================
// Test: sensor_lost_traffic
// =============================================================================
// Rail 1 (sensors 3 to 5, PLL 1) loses every sensor while cores of clusters
// 0 and 1 enter and leave WFI, the cluster P-states move and the capping
// loop is on, with the model delays drawn from the seed. The rail must take
// the reset fail-safe P-state 0 with LOST, STALE and one SENSOR_LOST of ARG
// 1, PLL 1 must run at or below entry 0 while the other rails stay at 7, and
// a reading on sensor 4 must return the rail to normal control.
task automatic t_sensor_lost_traffic(input int run_seed);
  localparam int R = 1;
  int          lost_at;
  logic [31:0] data;
  int          word;

  wd_limit    = 400000;
  bfm_seed    = 32'(run_seed);
  bfm_rand_en = 1'b1;
  void'($urandom(run_seed));
  sl_setup("sensor_lost_traffic");
  sl_traffic_setup("sensor_lost_traffic");
  sl_traffic_run = 1'b1;
  fork
    sl_traffic();
    begin
      wait_cycles(3000);
      reg_wr(R_LOG_CTRL, 32'h1);
      sl_lose_rail(R, 0, PSTATE_TOP, "sensor_lost_traffic", lost_at);
      reg_rd(R_THERM_PSTATE, data);
      check_eq("sensor_lost_traffic: the other rails keep P-state 7", 64'h0077_7777 & ~(64'h7 << (
               4 * R)), 64'(data) & ~(64'h7 << (4 * R)));
      word = sl_therm_word(PLL_CL0 + R, 0);
      wait_cycles(8);
      reg_rd(sl_ceil_addr(PLL_CL0 + R), data);
      check_eq("sensor_lost_traffic: PLL_CEIL of PLL 1 holds the entry-0 word", word,
               data[27:16]);
      if (o_pll_en[PLL_CL0+R])
        sl_wait_pll_at_or_below(PLL_CL0 + R, word, 4000, "sensor_lost_traffic");
      wait_cycles(2000);
      reg_rd(R_THERM_PSTATE, data);
      check_eq("sensor_lost_traffic: rail 1 stays at the fail-safe P-state", 0,
               (data >> (4 * R)) & 32'h7);
      if (o_pll_en[PLL_CL0+R])
        check(int'(o_pll_freq[PLL_CL0+R]) <= word,
              "sensor_lost_traffic: PLL 1 stays at or below entry 0 under traffic");
      sl_recover_rail(R, 4, SL_COOL, 0, "sensor_lost_traffic_recover");
      sl_traffic_run = 1'b0;
    end
  join
  reg_wr(R_CAP_CTRL, 32'h0000_0F00);
  wait_cycles(200);
endtask

// =============================================================================
// Test: sensor_lost_hot
// =============================================================================
// Rail 0 runs hot until its ceiling has stepped down, then cools into the
// hysteresis band so that it holds. Its sensors stop with FAILSAFE at its
// reset value 0, and after a recovery at a hot reading they stop again with
// FAILSAFE written to 3. Each loss must put the ceiling at the model's
// fail-safe P-state, and each recovery must step from there.
task automatic t_sensor_lost_hot();
  localparam int R = 0;
  int          tps;
  int          lost_at;
  int          spent;
  logic [31:0] data;

  wd_limit = 400000;
  sl_setup("sensor_lost_hot");
  reg_wr(R_PSTATE_REQ, 32'h0777_7777);

  // Hot until the ceiling is three steps down, then inside the band
  sl_set_rail_temp(R, SL_HOT + 10);
  spent = 0;
  do begin
    wait_cycles(64);
    reg_rd(R_THERM_PSTATE, data);
    spent += 64;
  end while (int'(data[2:0]) > 4 && spent < 12 * SL_INTERVAL * tick_cycles());
  sl_set_rail_temp(R, SL_HOT - SL_HYST / 2);
  wait_cycles(2 * SL_PERIOD + 64);
  reg_rd(R_THERM_PSTATE, data);
  tps = int'(data[2:0]);
  check(tps < PSTATE_TOP && tps > 0, $sformatf(
        "sensor_lost_hot: hot rail 0 stepped down and holds (P-state %0d)", tps));
  wait_cycles(2 * SL_INTERVAL * tick_cycles());
  reg_rd(R_THERM_PSTATE, data);
  check_eq("sensor_lost_hot: rail 0 holds inside the hysteresis band", tps, data[2:0]);

  // Loss at the reset fail-safe P-state
  reg_wr(R_LOG_CTRL, 32'h1);
  reg_wr(R_IRQ_STATUS, 32'h3FF);
  sl_lose_rail(R, 0, tps, "sensor_lost_hot_reset", lost_at);
  if (o_pll_en[PLL_CL0])
    sl_wait_pll_at_or_below(PLL_CL0, sl_therm_word(PLL_CL0, mdl_therm_lost(tps, 1'b0, 0)), 4000,
                            "sensor_lost_hot_reset");

  // Recovery at a hot reading steps down from the fail-safe P-state
  sl_recover_rail(R, 1, SL_HOT + 10, 0, "sensor_lost_hot_recover");

  // Back into the band at a middle P-state, then a loss with FAILSAFE 3
  sl_set_rail_temp(R, SL_HOT - SL_HYST - 10);
  spent = 0;
  do begin
    wait_cycles(64);
    reg_rd(R_THERM_PSTATE, data);
    spent += 64;
  end while (int'(data[2:0]) < 5 && spent < 12 * SL_INTERVAL * tick_cycles());
  sl_set_rail_temp(R, SL_HOT - SL_HYST / 2);
  wait_cycles(2 * SL_PERIOD + 64);
  reg_rd(R_THERM_PSTATE, data);
  tps = int'(data[2:0]);
  note($sformatf("sensor_lost_hot: rail 0 holds P-state %0d before the second loss", tps));
  reg_wr(R_THERM_CTRL, sl_therm_ctrl(3));
  reg_expect(R_THERM_CTRL, sl_therm_ctrl(3), "sensor_lost_hot: THERM_CTRL reads FAILSAFE 3 back");
  reg_wr(R_LOG_CTRL, 32'h1);
  reg_wr(R_IRQ_STATUS, 32'h3FF);
  sl_lose_rail(R, 3, tps, "sensor_lost_hot_written", lost_at);
  if (o_pll_en[PLL_CL0])
    sl_wait_pll_at_or_below(PLL_CL0, sl_therm_word(PLL_CL0, mdl_therm_lost(tps, 1'b0, 3)), 4000,
                            "sensor_lost_hot_written");

  // FAILSAFE is read live while the rail is lost, capped by the P-state
  // held at the loss, and logs no THERM_LIMIT
  reg_wr(R_LOG_CTRL, 32'h1);
  reg_wr(R_THERM_CTRL, sl_therm_ctrl(6));
  reg_rd(R_THERM_PSTATE, data);
  check_eq("sensor_lost_hot: a FAILSAFE write of 6 reaches the lost rail at once",
           mdl_therm_lost(tps, 1'b0, 6), data[2:0]);
  wait_cycles(LOG_ARB + 8);
  sl_log_read();
  check_eq("sensor_lost_hot: no THERM_LIMIT for a FAILSAFE change", 0, sl_log_count(
           SL_EVT_THERM_LIMIT, -1));
  sl_recover_rail(R, 2, SL_COOL, mdl_therm_lost(tps, 1'b0, 6), "sensor_lost_hot_written_recover");
endtask

// =============================================================================
// Test: sensor_lost_stepped
// =============================================================================
// Rail 0 runs hot until its ceiling is at P-state 3 or below, then holds
// inside the hysteresis band. FAILSAFE is written to 5, above that ceiling,
// and the rail's sensors stop. The lost rail must keep the lower, stepped
// ceiling at THERM_PSTATE, at PLL_CEIL and at PLL 0, and a FAILSAFE of 7
// must not lift it. A FAILSAFE of 1 then lowers it, and a reading at a cool
// temperature returns the rail to normal control from P-state 1.
task automatic t_sensor_lost_stepped();
  localparam int R = 0;
  localparam int FAILSAFE_HIGH = 5;
  localparam int FAILSAFE_LOW = 1;
  int          tps;
  int          expected;
  int          lost_at;
  int          spent;
  logic [31:0] data;

  wd_limit = 400000;
  sl_setup("sensor_lost_stepped");
  reg_wr(R_PSTATE_REQ, 32'h0777_7777);

  // Hot until the ceiling is four steps down, then inside the band
  sl_set_rail_temp(R, SL_HOT + 10);
  spent = 0;
  do begin
    wait_cycles(64);
    reg_rd(R_THERM_PSTATE, data);
    spent += 64;
  end while (int'(data[2:0]) > 3 && spent < 12 * SL_INTERVAL * tick_cycles());
  sl_set_rail_temp(R, SL_HOT - SL_HYST / 2);
  wait_cycles(2 * SL_PERIOD + 64);
  reg_rd(R_THERM_PSTATE, data);
  tps = int'(data[2:0]);
  note($sformatf("sensor_lost_stepped: rail 0 holds P-state %0d before the loss", tps));
  check(tps > 0 && tps < FAILSAFE_HIGH, $sformatf(
        "sensor_lost_stepped: hot rail 0 stepped below FAILSAFE %0d and holds (P-state %0d)",
        FAILSAFE_HIGH, tps));

  // FAILSAFE above the stepped ceiling leaves a rail that is not lost alone
  reg_wr(R_THERM_CTRL, sl_therm_ctrl(FAILSAFE_HIGH));
  wait_cycles(2 * SL_INTERVAL * tick_cycles());
  reg_rd(R_THERM_PSTATE, data);
  check_eq("sensor_lost_stepped: FAILSAFE does not move a rail that is not lost", tps,
           data[2:0]);

  // Loss: the lower of FAILSAFE and the stepped ceiling
  reg_wr(R_LOG_CTRL, 32'h1);
  reg_wr(R_IRQ_STATUS, 32'h3FF);
  expected = mdl_therm_lost(tps, 1'b0, FAILSAFE_HIGH);
  check_eq("sensor_lost_stepped: the model keeps the stepped ceiling", tps, expected);
  sl_lose_rail(R, FAILSAFE_HIGH, tps, "sensor_lost_stepped", lost_at);
  wait_cycles(8);
  reg_rd(sl_ceil_addr(PLL_CL0), data);
  check_eq("sensor_lost_stepped: PLL_CEIL of PLL 0 holds the stepped entry", sl_therm_word(
           PLL_CL0, expected), data[11:0]);
  if (o_pll_en[PLL_CL0])
    sl_wait_pll_at_or_below(PLL_CL0, sl_therm_word(PLL_CL0, expected), 4000,
                            "sensor_lost_stepped");
  wait_cycles(3 * SL_INTERVAL * tick_cycles());
  reg_rd(R_THERM_PSTATE, data);
  check_eq("sensor_lost_stepped: the lost rail stays at the stepped ceiling", expected,
           data[2:0]);
  reg_rd(R_THERM_STATUS, data);
  check(data[8+R] === 1'b1, "sensor_lost_stepped: rail 0 still lost");

  // FAILSAFE 7 while lost lifts nothing above the held ceiling
  reg_wr(R_LOG_CTRL, 32'h1);
  reg_wr(R_THERM_CTRL, sl_therm_ctrl(PSTATE_TOP));
  reg_rd(R_THERM_PSTATE, data);
  check_eq("sensor_lost_stepped: FAILSAFE 7 leaves the lost rail at its held ceiling",
           mdl_therm_lost(tps, 1'b0, PSTATE_TOP), data[2:0]);
  if (o_pll_en[PLL_CL0])
    check(int'(o_pll_freq[PLL_CL0]) <= sl_therm_word(PLL_CL0, expected),
          "sensor_lost_stepped: PLL 0 stays at or below the held ceiling with FAILSAFE 7");

  // FAILSAFE below the held ceiling lowers it at once
  reg_wr(R_THERM_CTRL, sl_therm_ctrl(FAILSAFE_LOW));
  reg_rd(R_THERM_PSTATE, data);
  expected = mdl_therm_lost(tps, 1'b0, FAILSAFE_LOW);
  check_eq("sensor_lost_stepped: FAILSAFE 1 lowers the lost rail", FAILSAFE_LOW, expected);
  check_eq("sensor_lost_stepped: THERM_PSTATE follows FAILSAFE 1", expected, data[2:0]);
  if (o_pll_en[PLL_CL0])
    sl_wait_pll_at_or_below(PLL_CL0, sl_therm_word(PLL_CL0, expected), 4000,
                            "sensor_lost_stepped_low");
  wait_cycles(LOG_ARB + 8);
  sl_log_read();
  check_eq("sensor_lost_stepped: no THERM_LIMIT for the FAILSAFE changes", 0, sl_log_count(
           SL_EVT_THERM_LIMIT, -1));

  // Sensors back at a cool reading: normal control from P-state 1
  sl_recover_rail(R, 1, SL_COOL, expected, "sensor_lost_stepped_recover");
endtask

// =============================================================================
// Test: sensor_lost_unmapped
// =============================================================================
// SENSOR_MAP moves sensors 12 and 13 off rail 4 (GFX) to no rail, so the
// rail has no mapped sensor at all. It must take the fail-safe P-state, here
// written to 2, with LOST and one SENSOR_LOST of ARG 4. Mapping sensor 12
// back returns the rail to normal control. A stale limit of 0 then keeps an
// unmapped rail from being lost, and a trip on rail 0 holds the lost rail at
// P-state 0 over a FAILSAFE write.
task automatic t_sensor_lost_unmapped();
  localparam int R = 4;
  logic [31:0] status;
  logic [31:0] data;
  int          at;
  int          from;
  int          tps;

  wd_limit = 300000;
  sl_setup("sensor_lost_unmapped");
  reg_wr(R_THERM_CTRL, sl_therm_ctrl(2));
  reg_wr(R_LOG_CTRL, 32'h1);

  sl_map[12] = SL_RAIL_NONE;
  sl_map[13] = SL_RAIL_NONE + 1;
  from = cyc;
  sl_map_write();
  sl_wait_lost(R, 1'b1, (SL_STALE + 4) * tick_cycles(), at, status);
  check(at >= 0, "sensor_lost_unmapped: LOST of rail 4 sets with no sensor mapped to it");
  measure("sensor_lost_unmapped_cycles", at - from);
  check_eq("sensor_lost_unmapped: LOST names rail 4 alone", 64'(1 << R), 64'(status[13:8]));
  reg_rd(R_THERM_PSTATE, data);
  check_eq("sensor_lost_unmapped: rail 4 at FAILSAFE 2", mdl_therm_lost(PSTATE_TOP, 1'b0, 2),
           (data >> (4 * R)) & 32'h7);
  reg_rd(R_IRQ_STATUS, data);
  check(data[IRQ_STALE] === 1'b1, "sensor_lost_unmapped: IRQ_STATUS.STALE set");
  wait_cycles(LOG_ARB + 8);
  sl_log_read();
  check_eq("sensor_lost_unmapped: one SENSOR_LOST with ARG 4", 1, sl_log_count(
           SL_EVT_SENSOR_LOST, R));
  check_eq("sensor_lost_unmapped: no other SENSOR_LOST", 1, sl_log_count(SL_EVT_SENSOR_LOST, -1));
  sl_check_time(sl_log_find(SL_EVT_SENSOR_LOST, R), from, at, "sensor_lost_unmapped: SENSOR_LOST");
  reg_rd(R_SENSOR_STATUS, data);
  check_eq("sensor_lost_unmapped: no sensor is stale", 0, data[15:0]);
  if (o_pll_en[PLL_GPU])
    sl_wait_pll_at_or_below(PLL_GPU, sl_therm_word(PLL_GPU, 2), 4000, "sensor_lost_unmapped");

  // Sensor 12 mapped back to rail 4
  reg_wr(R_IRQ_STATUS, 32'h3FF);
  reg_wr(R_LOG_CTRL, 32'h1);
  sl_map[12] = R;
  from = cyc;
  sl_map_write();
  sl_wait_lost(R, 1'b0, 4 * SL_PERIOD + 64, at, status);
  check(at >= 0, "sensor_lost_unmapped: LOST of rail 4 clears once sensor 12 is mapped back");
  measure("sensor_lost_unmapped_recover_cycles", at - from);
  sl_follow(R, SL_COOL, 8, "sensor_lost_unmapped_recover", tps);
  check_eq("sensor_lost_unmapped: rail 4 climbs back to P-state 7", PSTATE_TOP, tps);
  sl_log_read();
  check_eq("sensor_lost_unmapped: no SENSOR_LOST on recovery", 0, sl_log_count(
           SL_EVT_SENSOR_LOST, -1));

  // A stale limit of 0 turns the fail-safe off
  reg_wr(R_SENSOR_CTRL, 32'h0);
  sl_map[12] = SL_RAIL_NONE;
  sl_map_write();
  wait_cycles(80);
  reg_rd(R_THERM_STATUS, status);
  check_eq("sensor_lost_unmapped: no rail lost with SENSOR_CTRL.STALE 0", 0, status[13:8]);
  reg_expect(R_THERM_PSTATE, 32'h0077_7777,
             "sensor_lost_unmapped: every rail at P-state 7 with the fail-safe off");

  // After a trip a lost rail stays at P-state 0 whatever FAILSAFE is
  reg_wr(R_SENSOR_CTRL, 32'(SL_STALE));
  reg_wr(R_THERM_CTRL, sl_therm_ctrl(5));
  sl_wait_lost(R, 1'b1, 200, at, status);
  check(at >= 0, "sensor_lost_unmapped: rail 4 lost again with the stale limit back");
  reg_rd(R_THERM_PSTATE, data);
  check_eq("sensor_lost_unmapped: rail 4 at FAILSAFE 5", mdl_therm_lost(PSTATE_TOP, 1'b0, 5),
           (data >> (4 * R)) & 32'h7);
  sensor_step[0]   = TEMP_W'(200);
  sensor_target[0] = TEMP_W'(SL_CRIT + 4);
  from = 0;
  while (o_thermal_trip !== 1'b1 && from < 4 * SL_PERIOD) begin
    @(posedge i_clk);
    #1;
    from++;
  end
  check(o_thermal_trip === 1'b1, "sensor_lost_unmapped: rail 0 trips at the critical level");
  wait_cycles(4);
  reg_expect(R_THERM_PSTATE, 32'h0, "sensor_lost_unmapped: every rail at 0 after the trip");
  reg_wr(R_THERM_CTRL, sl_therm_ctrl(6));
  reg_rd(R_THERM_PSTATE, data);
  check_eq("sensor_lost_unmapped: lost rail 4 stays at 0 after the trip", mdl_therm_lost(
           PSTATE_TOP, 1'b1, 6), (data >> (4 * R)) & 32'h7);
endtask

// =============================================================================
// Test: sensor_lost_boot
// =============================================================================
// After a control reset every sensor is silent, and all but those of rail 2
// start reporting 200 ticks later, inside the reset stale limit of 256
// ticks. No rail may be lost, logged or stepped while the sensors are
// waited for. The sensors of rail 2 never report, so that rail alone must
// take the fail-safe P-state once they turn stale 256 ticks after the reset.
task automatic t_sensor_lost_boot();
  localparam int R = 2;
  localparam int BOOT_STALE = 256;
  logic [31:0] status;
  logic [31:0] data;
  int          rst_tick;
  int          at;

  wd_limit = 600000;
  wait_boot("sensor_lost_boot");
  sl_map_reset();
  for (int s = 0; s < N_SENSOR; s++) sensor_period[s] = 16'd0;
  wait_cycles(4);
  ctl_reset(8);
  rst_tick = model_ticks;
  wait_boot("sensor_lost_boot after reset");
  reg_wr(R_IRQ_ENABLE, 32'h1 << IRQ_STALE);

  while (model_ticks < rst_tick + 200) begin
    wait_cycles(200);
    reg_rd(R_THERM_STATUS, status);
    check_eq("sensor_lost_boot: no rail lost while the sensors are waited for", 0, status[13:8]);
  end
  for (int s = 0; s < N_SENSOR; s++) begin
    sensor_target[s] = TEMP_W'(SL_COOL);
    if (sl_map[s] != R) sensor_period[s] = 16'(SL_PERIOD);
  end
  wait_cycles(4 * SL_PERIOD);
  reg_expect(R_THERM_PSTATE, 32'h0077_7777, "sensor_lost_boot: every rail at P-state 7");
  reg_rd(R_IRQ_STATUS, data);
  check(data[IRQ_STALE] === 1'b0, "sensor_lost_boot: no STALE interrupt while the sensors start");
  sl_log_read();
  check_eq("sensor_lost_boot: no SENSOR_LOST at boot", 0, sl_log_count(SL_EVT_SENSOR_LOST, -1));
  check_eq("sensor_lost_boot: no SENSOR_STALE at boot", 0, sl_log_count(SL_EVT_SENSOR_STALE, -1));

  // Rail 2 never reads
  sl_wait_lost(R, 1'b1, (BOOT_STALE - 200 + 8) * tick_cycles(), at, status);
  check(at >= 0, "sensor_lost_boot: rail 2, never read, is lost at the stale limit");
  check(ticks_by(at, 2) - rst_tick >= BOOT_STALE, $sformatf(
        "sensor_lost_boot: rail 2 lost no earlier than %0d ticks after the reset", BOOT_STALE));
  measure("sensor_lost_boot_lost_ticks", ticks_by(at, 2) - rst_tick);
  check_eq("sensor_lost_boot: LOST names rail 2 alone", 64'(1 << R), 64'(status[13:8]));
  reg_rd(R_THERM_PSTATE, data);
  check_eq("sensor_lost_boot: rail 2 at the reset fail-safe P-state, the others at 7",
           64'h0077_7777 & ~(64'h7 << (4 * R)) | (64'(mdl_therm_lost(PSTATE_TOP, 1'b0, 0)) << (4 * R)),
           64'(data));
  wait_cycles(LOG_ARB + 8);
  sl_log_read();
  check_eq("sensor_lost_boot: one SENSOR_LOST with ARG 2", 1, sl_log_count(SL_EVT_SENSOR_LOST, R));
  check_eq("sensor_lost_boot: no SENSOR_LOST of another rail", 1, sl_log_count(
           SL_EVT_SENSOR_LOST, -1));
endtask

// =============================================================================
// Test: sensor_lost_sleep
// =============================================================================
// The package sleeps for four stale limits with every sensor stopped by the
// clock stop. The control domain sees one tick for the whole sleep, so no
// sensor may turn stale and no rail may be lost after the wake.
task automatic t_sensor_lost_sleep();
  localparam int SLEEP_TICKS = 4 * SL_STALE;
  logic [31:0] status;
  logic [31:0] data;
  int          off_at;
  int          stop_at;
  int          spent;
  int          idx;

  wd_limit = 400000;
  sl_setup("sensor_lost_sleep");
  pkg_setup();
  reg_wr(R_IRQ_ENABLE, 32'h1 << IRQ_STALE);
  pkg_all_off("sensor_lost_sleep", off_at);
  pkg_wait_stop(20000, stop_at);
  check(stop_at >= 0, "sensor_lost_sleep: the control clock stops");
  repeat (24 * SLEEP_TICKS) @(posedge i_ref_clk);
  idx = DOM_NPU - DEV_BASE;
  pkg_raise(WS_DEV, idx);
  pkg_wait_target(WS_DEV, idx, 20000, spent);
  check(ws_target_up(WS_DEV, idx), "sensor_lost_sleep: the NPU wakes the package");
  pkg_drop_wakes();
  wait_cycles(8);
  for (int k = 0; k < 6; k++) begin
    reg_rd(R_THERM_STATUS, status);
    check_eq("sensor_lost_sleep: no rail lost after the wake", 0, status[13:8]);
    reg_rd(R_SENSOR_STATUS, data);
    check_eq("sensor_lost_sleep: no sensor stale after the wake", 0, data[15:0]);
    wait_cycles(SL_STALE * tick_cycles() / 4);
  end
  reg_expect(R_THERM_PSTATE, 32'h0077_7777, "sensor_lost_sleep: every rail at P-state 7");
  reg_rd(R_IRQ_STATUS, data);
  check(data[IRQ_STALE] === 1'b0, "sensor_lost_sleep: no STALE interrupt across the sleep");
  sl_log_read();
  check_eq("sensor_lost_sleep: no SENSOR_LOST", 0, sl_log_count(SL_EVT_SENSOR_LOST, -1));
  check_eq("sensor_lost_sleep: no SENSOR_STALE", 0, sl_log_count(SL_EVT_SENSOR_STALE, -1));
endtask
