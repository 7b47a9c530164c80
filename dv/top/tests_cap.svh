// =============================================================================
// tests_cap.svh : power cap, thermal limits and current throttle
// =============================================================================

import pnc_model_cap_pkg::*;

// =============================================================================
// Registers
// =============================================================================
localparam int R_PKG_ENERGY_LO = 12'h608;
localparam int R_PKG_ENERGY_HI = 12'h60C;
localparam int R_ENERGY_SEL = 12'h610;
localparam int R_DOM_ENERGY_LO = 12'h614;
localparam int R_DOM_ENERGY_HI = 12'h618;
localparam int R_CAP_PI = 12'h708;
localparam int R_CAP_STEP = 12'h70C;
localparam int R_THERM_CTRL = 12'h724;
localparam int R_RAIL_TEMP0 = 12'h734;
localparam int R_CUR_LIMIT0 = 12'h744;
localparam int R_CAP_STATUS = 12'h750;
localparam int R_THERM_PSTATE = 12'h754;
localparam int R_SENSOR_CTRL = 12'h758;
localparam int R_SENSOR_STATUS = 12'h75C;
localparam int R_CUR_STATUS = 12'h760;

// =============================================================================
// Package power monitor
// =============================================================================
// Package power is taken at the estimation unit's own strobe, which also
// starts each step of the capping loop. Tests compare it with PKG_POWER.
localparam int PW_N = 4096;

int pw_n;
int pw_val[PW_N];
int pw_cyc[PW_N];

initial pw_n = 0;

always @(posedge i_clk) begin
  if (u_harness.u_dut.u_power_est.o_pkg_power_valid === 1'b1) begin
    pw_val[pw_n%PW_N] = int'(u_harness.u_dut.u_power_est.o_pkg_power);
    pw_cyc[pw_n%PW_N] = cyc;
    pw_n          = pw_n + 1;
  end
end

// The window code in EST_CTRL applies from the next boundary, and the window
// after reset is 1024 ticks long, so a test waits for that window first.
task automatic est_first_window();
  wait_windows(1, 40 * tick_cycles() * 1024 / 32);
endtask

task automatic wait_windows(input int n, input int max_cycles);
  int start;
  int spent;
  start = pw_n;
  spent = 0;
  while (pw_n < start + n && spent < max_cycles) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  check(pw_n >= start + n, $sformatf("%0d estimation windows close within %0d cycles", n,
                                     max_cycles));
endtask

// =============================================================================
// Capping loop mirror
// =============================================================================
// Every step of the loop is replayed on the reference model from the inputs
// the unit sampled (power, limit, gains, mask, P-state table). Once the step
// has had time to end, the fraction, saturation and every ceiling must match
// the model. A held step must follow a computed step that moved a ceiling,
// and two held steps never follow each other.
logic     cm_on;
int       cm_frac;
longint   cm_power_prev;
logic     cm_floor;
logic     cm_sat;
int       cm_word       [N_PLL];
logic     cm_last_moved;
logic     cm_last_held;
int       cm_steps;
int       cm_held;
int       cm_bad;

task automatic cm_start();
  cm_frac       = FRAC_MAX;
  cm_power_prev        = -1;
  cm_floor      = 1'b0;
  cm_sat        = 1'b0;
  cm_last_moved = 1'b0;
  cm_last_held  = 1'b0;
  for (int p = 0; p < N_PLL; p++) cm_word[p] = int'(NO_CEILING);
  cm_on = 1'b1;
endtask

initial begin
  cm_on    = 1'b0;
  cm_steps = 0;
  cm_held  = 0;
  cm_bad   = 0;
end

function automatic int therm_word(input int p);
  int r;
  int tps;
  r   = mdl_pll_rail(p);
  tps = int'(u_harness.u_dut.u_cap.o_therm_pstate[r]);
  if (tps == PSTATE_TOP) return int'(NO_CEILING);
  return int'(u_harness.u_dut.u_cap.i_pstate[p][tps].freq);
endfunction

always @(posedge i_clk) begin
  logic                 held;
  longint               power;
  int                   limit;
  int                   kp;
  int                   ki;
  int                   band;
  int                   min_step;
  logic     [N_PLL-1:0] mask;
  pi_step_t             s;
  logic                 moved;
  logic                 floor_new;
  int                   scaled;
  int                   top;
  int                   low;
  int                   word;
  int                   expect_ceil;
  if (cm_on && u_harness.u_dut.u_power_est.o_pkg_power_valid === 1'b1 &&
      u_harness.u_dut.u_cap.i_cap_en === 1'b1) begin
    held     = u_harness.u_dut.u_cap.o_cap_hold;
    power    = longint'(u_harness.u_dut.u_cap.i_pkg_power);
    limit    = int'(u_harness.u_dut.u_cap.i_power_limit);
    kp       = int'(u_harness.u_dut.u_cap.i_pi_kp);
    ki       = int'(u_harness.u_dut.u_cap.i_pi_ki);
    band     = int'(u_harness.u_dut.u_cap.i_pi_band);
    mask     = u_harness.u_dut.u_cap.i_cap_pll_mask;
    min_step = int'(u_harness.u_dut.u_cap.i_cap_min_step);
    moved    = 1'b0;
    cm_steps = cm_steps + 1;
    if (held) begin
      cm_held = cm_held + 1;
      if (!cm_last_moved || cm_last_held) begin
        cm_bad = cm_bad + 1;
        $display("%0t FAIL [cycle %0d] cap mirror: held step %0d without a ceiling change in the step before",
                 $time, cyc, cm_steps);
      end
    end else begin
      s         = mdl_pi_step(power, limit, kp, ki, band, cm_frac, cm_power_prev, cm_floor);
      cm_frac   = s.frac_new;
      cm_power_prev    = s.pc;
      floor_new = (mask != '0);
      for (int p = 0; p < N_PLL; p++) begin
        if (mask[p]) begin
          top    = int'(u_harness.u_dut.u_cap.i_pstate[p][PSTATE_TOP].freq);
          low    = int'(u_harness.u_dut.u_cap.i_pstate[p][0].freq);
          scaled = mdl_scale(cm_frac, top);
          if (!(scaled <= low)) floor_new = 1'b0;
          word = mdl_cap_word(scaled, top, low, cm_word[p], min_step);
        end else begin
          word = int'(NO_CEILING);
        end
        if (word != cm_word[p] && mask[p]) moved = 1'b1;
        cm_word[p] = word;
      end
      cm_floor = floor_new;
      cm_sat   = floor_new && (s.e < 0);
    end
    cm_last_moved = moved;
    cm_last_held  = held;

    // Compare once the step has ended
    repeat (300) @(posedge i_clk);
    if (cm_on) begin
      if (int'(u_harness.u_dut.u_cap.o_cap_frac) != cm_frac) begin
        cm_bad = cm_bad + 1;
        $display("%0t FAIL [cycle %0d] cap mirror: step %0d (power %0d, limit %0d, %s) frac expected 0x%04h, seen 0x%04h",
                 $time, cyc, cm_steps, power, limit, held ? "held" : "computed", cm_frac,
                 u_harness.u_dut.u_cap.o_cap_frac);
      end
      if (u_harness.u_dut.u_cap.o_cap_sat !== cm_sat) begin
        cm_bad = cm_bad + 1;
        $display("%0t FAIL [cycle %0d] cap mirror: step %0d sat expected %0b, seen %0b", $time,
                 cyc, cm_steps, cm_sat, u_harness.u_dut.u_cap.o_cap_sat);
      end
      for (int p = 0; p < N_PLL; p++) begin
        expect_ceil = (cm_word[p] < therm_word(p)) ? cm_word[p] : therm_word(p);
        if (int'(u_harness.u_dut.u_cap.o_ceiling[p]) != expect_ceil) begin
          cm_bad = cm_bad + 1;
          $display("%0t FAIL [cycle %0d] cap mirror: step %0d ceiling of PLL %0d expected 0x%03h, seen 0x%03h",
                   $time, cyc, cm_steps, p, expect_ceil, u_harness.u_dut.u_cap.o_ceiling[p]);
        end
      end
    end
  end
end

// =============================================================================
// Setup helpers
// =============================================================================
// Leakage entry of kind k, VID bucket v and temperature bucket t used by the
// capping tests: a base per kind that grows with voltage and temperature
function automatic logic [15:0] cap_leak(input int k, input int v, input int t);
  int base[N_KIND] = '{12, 8, 6, 4};
  return 16'(base[k] + 2 * v + t);
endfunction

task automatic leak_table_write(input logic rand_en);
  logic [15:0] value;
  for (int k = 0; k < N_KIND; k++)
  for (int v = 0; v < 8; v++)
  for (int t = 0; t < 8; t++) begin
    value = rand_en ? 16'($urandom_range(0, 400)) : cap_leak(k, v, t);
    reg_wr(R_LEAK + 4 * (64 * k + 8 * v + t), {16'h0, value});
  end
endtask

task automatic act_weight_write(input int k, input logic [11:0] w0, input logic [11:0] w1,
                                input logic [11:0] w2, input logic [11:0] w3);
  reg_wr(R_ACT_WEIGHT + 8 * k, {4'h0, w1, 4'h0, w0});
  reg_wr(R_ACT_WEIGHT + 8 * k + 4, {4'h0, w3, 4'h0, w2});
endtask

// Slow regulator and PLL models, all 16 cores running, the cluster PLLs
// requested at P-state 7 and the uncore following the fastest cluster
task automatic cap_platform(input string what);
  wait_boot(what);
  for (int p = 0; p < N_PLL; p++) pll_lock_cycles[p] = 16'd100;
  for (int r = 0; r < N_RAIL; r++) begin
    rail_slew[r]   = 16'd4;
    rail_settle[r] = 16'd8;
  end
  note("models: PLL lock 100 cycles, regulator 4 cycles per VID step and 8 cycles settling");
  wake_cores(16'hFFFE, what);
  reg_wr(R_PSTATE_REQ, 32'h0000_7777);
endtask

// Plant rates: every core 128/256 per class and cycle at the top word, L2s
// 64, LLC and fabric 32; weights 4 EU (cores), 2 EU (L2, uncore) per event
task automatic cap_plant_on();
  for (int d = 0; d < N_DOM; d++) u_harness.u_plant.full_rate[d] = 8'd0;
  for (int c = 0; c < N_CORE; c++) u_harness.u_plant.full_rate[c] = 8'd128;
  for (int l = 0; l < N_CLUSTER; l++) u_harness.u_plant.full_rate[DOM_L2_0+l] = 8'd64;
  u_harness.u_plant.full_rate[DOM_LLC]    = 8'd32;
  u_harness.u_plant.full_rate[DOM_FABRIC] = 8'd32;
  u_harness.u_plant.full_word             = FREQ_W'(12'h400);
  u_harness.u_plant.enable                = 1'b1;
  act_weight_write(KIND_CORE, 12'h040, 12'h040, 12'h040, 12'h040);
  act_weight_write(KIND_L2, 12'h020, 12'h020, 12'h020, 12'h020);
  act_weight_write(KIND_UNCORE, 12'h020, 12'h020, 12'h020, 12'h020);
  act_weight_write(KIND_DEVICE, 12'h000, 12'h000, 12'h000, 12'h000);
  leak_table_write(1'b0);
endtask

// Loop settings derived from the plant: about 4540 EU per tick of dynamic
// power at the top word (16 x 263 cores, 263 L2s, 66 uncore), so a step of
// one fraction unit moves power by 0.069 EU per tick. KI = 8.0 gives an
// integral step of 0.55 of the error, KP = 1.0 a proportional part of 0.07.
// The band is the widest, 255/16384 (1.56 %), because a minimum step of 8
// words moves power by about 1 % and a relock costs about 10 % of a window.
// Window code of the capping tests. A window holds the events of whole drain
// sweeps of 108 cycles, and the testbench tick is about 33 cycles instead of
// 480, so a window of 32 ticks varies by a tenth in length from one window to
// the next and its power with it. 256 ticks bring that down to about 1 %.
// Icarus runs the shorter window and only replays the loop on the model.
`ifdef VERILATOR
localparam int CAP_WINDOW = 4;
localparam logic CAP_TARGETS = 1'b1;
`else
localparam int CAP_WINDOW = 1;
localparam logic CAP_TARGETS = 1'b0;
`endif

localparam logic [11:0] CAP_KP = 12'h010;
localparam logic [11:0] CAP_KI = 12'h080;
localparam logic [7:0] CAP_BAND = 8'hFF;
localparam logic [11:0] CAP_MIN_STEP = 12'd8;

task automatic cap_loop_on(input logic [N_PLL-1:0] mask, input int limit);
  reg_wr(R_CAP_PI, {4'h0, CAP_KI, 4'h0, CAP_KP});
  reg_wr(R_CAP_STEP, {4'h0, CAP_MIN_STEP, 8'h0, CAP_BAND});
  reg_wr(R_CAP_LIMIT, 32'(limit));
  reg_wr(R_CAP_CTRL, {17'h0, mask, 8'h01});
  cm_start();
  check_eq("capping unit sees CAP_PI.KP", 64'(CAP_KP), 64'(u_harness.u_dut.u_cap.i_pi_kp));
  check_eq("capping unit sees CAP_PI.KI", 64'(CAP_KI), 64'(u_harness.u_dut.u_cap.i_pi_ki));
  check_eq("capping unit sees CAP_STEP.BAND", 64'(CAP_BAND), 64'(u_harness.u_dut.u_cap.i_pi_band));
  check_eq("capping unit sees CAP_STEP.MIN_STEP", 64'(CAP_MIN_STEP),
           64'(u_harness.u_dut.u_cap.i_cap_min_step));
  check_eq("capping unit sees CAP_CTRL.PLL_MASK", 64'(mask),
           64'(u_harness.u_dut.u_cap.i_cap_pll_mask));
endtask

// =============================================================================
// Limit step
// =============================================================================
// Writes the limit and follows n windows. The settling count is the number of
// windows, counted from the first to close after the write, up to the first
// window from which every window is within 3 % of the limit. Overshoot is the
// largest excursion past the limit in the direction of the step, in percent
// of the limit.
task automatic cap_limit_step(input int limit, input int n, input string name,
                              output int settle);
  int     start;
  int     prior;
  logic   down;
  real    over;
  real    excursion;
  int     p;
  logic [31:0] data;
  prior = pw_val[(pw_n+PW_N-1)%PW_N];
  down   = limit < prior;
  reg_wr(R_CAP_LIMIT, 32'(limit));
  start = pw_n;
  wait_windows(n, n * 12000);
  settle = n + 1;
  for (int i = n - 1; i >= 0; i--) begin
    p = pw_val[(start+i)%PW_N];
    if (100 * (p > limit ? p - limit : limit - p) <= 3 * limit) settle = i + 1;
    else break;
  end
  over = 0.0;
  for (int i = 0; i < n; i++) begin
    p         = pw_val[(start+i)%PW_N];
    excursion = down ? real'(limit - p) : real'(p - limit);
    if (100.0 * excursion / real'(limit) > over) over = 100.0 * excursion / real'(limit);
  end
  $write("NOTE %s: limit %0d after %0d, power by window:", name, limit, prior);
  for (int i = 0; i < n; i++) $write(" %0d", pw_val[(start+i)%PW_N]);
  $write("\n");
  measure($sformatf("%s_windows_to_3pct", name), settle);
  $display("MEASURE %s_overshoot_pct %0.2f", name, over);
  if (CAP_TARGETS) begin
    check_le($sformatf("%s: power within 3 %% of the limit for good within 20 windows", name), 20,
             settle);
    check(over <= 5.0, $sformatf("%s: overshoot %0.2f %% is at most 5 %%", name, over));
  end
  reg_rd(R_PKG_POWER, data);
  check(int'(data) == pw_val[(pw_n+PW_N-1)%PW_N] || pw_n != start + n,
        $sformatf("%s: PKG_POWER reads the power of the last window", name));
endtask

task automatic cap_mirror_report(input string name);
  measure($sformatf("%s_loop_steps", name), cm_steps);
  measure($sformatf("%s_held_steps", name), cm_held);
  check(cm_steps > 0, $sformatf("%s: the loop ran its steps", name));
  check(cm_bad == 0, $sformatf("%s: every loop step matches the reference model (%0d mismatches)",
                               name, cm_bad));
endtask

// =============================================================================
// Test: cap_step
// =============================================================================
// With from_reset set, the loop runs at the reset limit 0xFFFF before the
// first step instead of at a limit just above the uncapped power.
task automatic t_cap_step(input logic from_reset);
  int settle;
  int n;
  logic [31:0] data;
  wd_limit = 4000000;
  cap_platform("cap_step");
  n = CAP_TARGETS ? 24 : 8;
  reg_wr(R_EST_CTRL, 32'(CAP_WINDOW));
  note($sformatf("estimation window code %0d, %0d windows per limit step", CAP_WINDOW, n));
  cap_plant_on();
  est_first_window();
  wait_windows(3, 40000);
  cap_loop_on(7'h0F, from_reset ? 16'hFFFF : 6000);
  wait_windows(4, 40000);
  reg_rd(R_CAP_STATUS, data);
  check_eq("uncapped loop: CAP_STATUS.FRAC at 0xFFFF", 64'hFFFF, 64'(data[15:0]));
  note($sformatf("uncapped package power %0d EU per tick, limit %0d", pw_val[(pw_n+PW_N-1)%PW_N],
                 from_reset ? 16'hFFFF : 6000));
  if (from_reset) begin
    cap_limit_step(3500, n, "cap_step_from_reset_limit_3500", settle);
    cap_mirror_report("cap_step_reset_limit");
    cm_on = 1'b0;
    return;
  end

  cap_limit_step(3500, n, "cap_step_down_3500", settle);
`ifdef VERILATOR
  cap_limit_step(2500, n, "cap_step_down_2500", settle);
  cap_limit_step(4000, n, "cap_step_up_4000", settle);
  cap_limit_step(3000, n, "cap_step_down_3000", settle);
`endif
  cap_mirror_report("cap_step");
  wait_windows(1, 12000);
  wait_cycles(400);
  reg_rd(R_CAP_STATUS, data);
  check_eq("CAP_STATUS.FRAC reads the loop's fraction", 64'(cm_frac), 64'(data[15:0]));
  cm_on = 1'b0;
endtask

// =============================================================================
// Test: cap_relock_traffic
// =============================================================================
// Cluster 3 takes its idle P-state: its cores power gate and wake in every
// window, so PLL 3 relocks twice per window for reasons of its own. The
// loop must still settle, and it may hold only after its own changes.
logic relock_run;

task automatic relock_traffic();
  int n;
  int p;
  int idle_at;
  n = pw_n;
  while (relock_run) begin
    @(posedge i_clk);
    if (pw_n != n) begin
      n = pw_n;
      wait_cycles(150);
      core_enter_wfi(16'hF000, idle_at);
      wait_cycles(350);
      for (int c = 12; c < 16; c++) i_core_irq[c] = 1'b1;
      wait_cycles(120);
      i_core_irq[15:12] = '0;
    end
  end
endtask

task automatic t_cap_relock_traffic();
  int settle;
  int n;
  int relocks0;
  int n_steps;
  wd_limit = 4000000;
  n_steps  = 1;
  cap_platform("cap_relock_traffic");
  n = CAP_TARGETS ? 24 : 8;
  set_modes(MODE_NEVER, MODE_NEVER, MODE_NEVER, MODE_ALWAYS);
  reg_wr(R_IDLE_PSTATE, 32'h0000_8000);
  note("cluster 3 in mode always with idle P-state 0 enabled on PLL 3");
  reg_wr(R_EST_CTRL, 32'(CAP_WINDOW));
  cap_plant_on();
  est_first_window();
  wait_windows(3, 40000);
  relock_run = 1'b1;
  fork
    relock_traffic();
    begin
      cap_loop_on(7'h0F, 6000);
      wait_windows(4, 40000);
      relocks0 = int'(pll_relocks[3]);
      cap_limit_step(3200, n, "cap_relock_down_3200", settle);
`ifdef VERILATOR
      cap_limit_step(2400, n, "cap_relock_down_2400", settle);
      cap_limit_step(3600, n, "cap_relock_up_3600", settle);
      n_steps = 3;
`endif
      measure("cap_relock_pll3_relocks", int'(pll_relocks[3]) - relocks0);
      check(int'(pll_relocks[3]) - relocks0 >= n_steps * n,
            "PLL 3 relocked at least once per window from its idle P-state votes");
      relock_run = 1'b0;
    end
  join
  cap_mirror_report("cap_relock_traffic");
  check(cm_held <= cm_steps / 2 + 1, "the loop holds at most every other step");
  cm_on = 1'b0;
endtask

// =============================================================================
// Event log helpers
// =============================================================================
// Drains the log; returns how many entries carry the code and source
task automatic log_count(input int code, input int source, output int found);
  logic [31:0] data;
  found = 0;
  for (int i = 0; i < 40; i++) begin
    reg_rd(R_LOG_DATA, data);
    if (!data[31]) break;
    if (int'(data[27:23]) == code && int'(data[22:18]) == source) found++;
  end
endtask

// =============================================================================
// Test: therm_hyst
// =============================================================================
localparam int TH_HOT = 360;
localparam int TH_HYST = 20;
localparam int TH_CRIT = 420;
localparam int TH_INTERVAL = 12;

function automatic int tps_of(input logic [31:0] word, input int r);
  return int'((word >> (4 * r)) & 32'h7);
endfunction

task automatic rail_target(input int r, input int temp);
  for (int s = 0; s < N_SENSOR; s++) begin
    if ((r == 0 && s < 3) || (r == 1 && s >= 3 && s < 6) || (r == 2 && s >= 6 && s < 9) ||
        (r == 3 && s >= 9 && s < 12) || (r == 4 && s >= 12 && s < 14) || (r == 5 && s >= 14))
      sensor_target[s] = TEMP_W'(temp);
  end
endtask

// Follows THERM_PSTATE of one rail for a number of intervals. Every change
// must be one step in the expected direction, an interval after the one
// before; other rails must keep their P-state.
task automatic therm_follow(input int r, input int dir, input int intervals, input string what,
                            output int last);
  logic [31:0] data;
  int          prev;
  int          now_tps;
  int          prev_tick;
  int          changes;
  int          end_tick;
  logic [31:0] others;
  reg_rd(R_THERM_PSTATE, data);
  prev      = tps_of(data, r);
  others    = data & ~(32'h7 << (4 * r));
  prev_tick = -1;
  changes   = 0;
  end_tick  = model_ticks + intervals * TH_INTERVAL;
  while (model_ticks < end_tick) begin
    reg_rd(R_THERM_PSTATE, data);
    now_tps = tps_of(data, r);
    check_eq($sformatf("%s: other rails keep their thermal P-state", what), 64'(others),
             64'(data & ~(32'h7 << (4 * r))));
    if (now_tps != prev) begin
      check(now_tps == prev + dir, $sformatf("%s: rail %0d moves one P-state %s (%0d to %0d)",
                                             what, r, dir < 0 ? "down" : "up", prev, now_tps));
      if (prev_tick >= 0) begin
        check(model_ticks - prev_tick >= TH_INTERVAL - 1 &&
                  model_ticks - prev_tick <= TH_INTERVAL + 1, $sformatf(
              "%s: one step per interval of %0d ticks (seen %0d)", what, TH_INTERVAL,
              model_ticks - prev_tick));
      end
      prev_tick = model_ticks;
      prev      = now_tps;
      changes++;
    end
  end
  last = prev;
  measure($sformatf("%s_steps", what), changes);
endtask

task automatic t_therm_hyst();
  logic [31:0] data;
  int          tps;
  int          found;
  int          spent;
  wd_limit = 1000000;
  wait_boot("therm_hyst");
  for (int p = 0; p < N_PLL; p++) pll_lock_cycles[p] = 16'd60;
  reg_wr(R_PSTATE_REQ, 32'h0777_7777);
  reg_wr(R_THERM_LEVEL, {6'h0, 10'(TH_CRIT), 6'h0, 10'(TH_HOT)});
  reg_wr(R_THERM_CTRL, {16'(TH_INTERVAL), 6'h0, 10'(TH_HYST)});
  for (int s = 0; s < N_SENSOR; s++) begin
    sensor_period[s] = 16'd64;
    sensor_step[s]   = TEMP_W'(10);
  end
  reg_wr(R_IRQ_STATUS, 32'h3FF);
  log_count(0, 0, found);

  // Rail 0 hot: one P-state down per interval to 0
  rail_target(0, TH_HOT + 8);
  wait_cycles(600);
  reg_rd(R_RAIL_TEMP0, data);
  check_eq("RAIL_TEMP0.TEMP0 reads the hottest rail 0 sensor", 64'(TH_HOT + 8), 64'(data[9:0]));
  reg_rd(R_IRQ_STATUS, data);
  check(data[IRQ_HOT], "IRQ_STATUS.HOT set when rail 0 crosses the hot threshold");
  therm_follow(0, -1, 10, "therm_hyst_down", tps);
  check_eq("hot rail 0 reaches thermal P-state 0", 0, tps);
  wait_cycles(400);
  check_eq("PLL 0 word at the pins is entry 0 of its table", 64'h080, 64'(o_pll_freq[0]));
  check_eq("PLL 0 model runs at entry 0", 64'h080, 64'(pll_freq_out[0]));
  check_eq("uncore PLL on the cool SOC rail keeps its P-state 7 word", 64'h400,
           64'(o_pll_freq[PLL_UNCORE]));
  reg_rd(R_PLL_CEIL0, data);
  check_eq("PLL_CEIL0 holds PLL 0's thermal ceiling", 64'h080, 64'(data[11:0]));
  log_count(EVT_THERM_LIMIT, EVT_SRC_LIMIT, found);
  check(found >= 1, "THERM_LIMIT events logged by the limits source");

  // Inside the hysteresis: no change
  rail_target(0, TH_HOT - TH_HYST + 5);
  wait_cycles(600);
  therm_follow(0, 1, 4, "therm_hyst_hold", tps);
  check_eq("rail 0 between hot - hyst and hot keeps P-state 0", 0, tps);

  // Below hot - hyst: one step up per interval back to 7
  rail_target(0, TH_HOT - TH_HYST - 5);
  wait_cycles(600);
  therm_follow(0, 1, 10, "therm_hyst_up", tps);
  check_eq("cool rail 0 climbs back to thermal P-state 7", 7, tps);
  wait_cycles(600);
  check_eq("PLL 0 word at the pins back at entry 7", 64'h400, 64'(o_pll_freq[0]));
  check(o_thermal_trip === 1'b0, "no trip below the critical threshold");

  // Critical trip on rail 4: sticky, every ceiling at entry 0
  reg_wr(R_IRQ_STATUS, 32'h3FF);
  log_count(0, 0, found);
  sensor_step[12]   = TEMP_W'(200);
  sensor_target[12] = TEMP_W'(TH_CRIT + 3);
  spent = 0;
  while (o_thermal_trip !== 1'b1 && spent < 2000) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  check(o_thermal_trip === 1'b1, "o_thermal_trip rises on a reading at the critical threshold");
  reg_rd(R_THERM_STATUS, data);
  check(data[0], "THERM_STATUS.TRIP set");
  reg_rd(R_THERM_PSTATE, data);
  check_eq("every rail at thermal P-state 0 after the trip", 64'h0, 64'(data[22:0]));
  reg_rd(R_IRQ_STATUS, data);
  check(data[IRQ_TRIP], "IRQ_STATUS.TRIP set by the trip");
  sensor_target[12] = TEMP_W'(300);
  rail_target(0, 300);
  wait_cycles(1200);
  for (int p = 0; p < N_PLL; p++) begin
    if (o_pll_en[p]) check_eq($sformatf("running PLL %0d at entry 0 after the trip", p), 64'h080,
                              64'(o_pll_freq[p]));
  end
  therm_follow(0, 1, 3, "therm_trip_sticky", tps);
  check_eq("trip stays sticky with every sensor cool again", 0, tps);
  check(o_thermal_trip === 1'b1, "o_thermal_trip stays high");
  log_count(EVT_THERM_TRIP, EVT_SRC_LIMIT, found);
  check_eq("one THERM_TRIP event logged by the limits source", 1, found);
endtask

// =============================================================================
// Test: throttle_lat
// =============================================================================
// The activity pins of cluster 2 are driven directly. The expected throttle
// is computed every cycle from the pins by the rule of the specification: set
// when the sum of the last 8 weighted sums is above 8 x LIM, cleared below
// 8 x (LIM - HYST), seen at the output four cycles after the activity.
localparam int TL_LIM = 20;
localparam int TL_HYST = 6;

logic           tl_on;
int             tl_hist    [8];
logic           tl_state;
logic     [3:0] tl_pipe;
int             tl_bad;

initial begin
  tl_on  = 1'b0;
  tl_bad = 0;
end

always @(posedge i_clk) begin
  int s8;
  int s;
  if (tl_on) begin
    if (o_cluster_throttle[2] !== tl_pipe[3]) begin
      tl_bad = tl_bad + 1;
      if (tl_bad < 10)
        $display("%0t FAIL [cycle %0d] throttle of cluster 2 expected %0b, seen %0b", $time, cyc,
                 tl_pipe[3], o_cluster_throttle[2]);
    end
    s = mdl_cluster_sum(i_dom_activity[N_CORE-1:0], {6'd8, 6'd4, 6'd2, 6'd1}, 2);
    for (int i = 7; i > 0; i--) tl_hist[i] = tl_hist[i-1];
    tl_hist[0] = s;
    s8 = 0;
    for (int i = 0; i < 8; i++) s8 += tl_hist[i];
    if (s8 > 8 * TL_LIM) tl_state = 1'b1;
    else if (s8 < 8 * (TL_LIM - TL_HYST)) tl_state = 1'b0;
    tl_pipe = {tl_pipe[2:0], tl_state};
  end
end

// Cluster 2 pattern with weighted sum s (weights 1, 2, 4, 8)
function automatic logic [N_DOM-1:0][N_CLASS-1:0] tl_pattern(input int s);
  logic [N_DOM*N_CLASS-1:0] a;
  int left;
  a    = '0;
  left = s;
  for (int k = 8; k < 12; k++) begin
    for (int j = 3; j >= 0; j--) begin
      if (left >= (1 << j)) begin
        a[k*N_CLASS+j] = 1'b1;
        left           = left - (1 << j);
      end
    end
  end
  return a;
endfunction

task automatic tl_drive(input int s);
  @(posedge i_clk);
  #1;
  u_harness.u_plant.direct_activity = tl_pattern(s);
endtask

task automatic tl_step(input int from, input int to, input logic expect_level, input string what);
  int at;
  int n;
  tl_drive(from);
  wait_cycles(20);
  tl_drive(to);
  at = cyc;
  n  = 0;
  while (o_cluster_throttle[2] !== expect_level && n < 40) begin
    @(posedge i_clk);
    #1;
    n++;
  end
  measure($sformatf("throttle_lat_%s_cycles", what), cyc - at);
  check_le($sformatf("%s: throttle %s within 16 cycles of the step", what,
                     expect_level ? "asserts" : "releases"), 16, cyc - at);
  wait_cycles(20);
endtask

task automatic t_throttle_lat();
  logic [31:0] data;
  wait_boot("throttle_lat");
  reg_wr(R_CUR_LIMIT0 + 4, {4'h0, 12'hFFF, 4'h0, 12'(TL_LIM)});
  reg_wr(R_CUR_HYST, 32'(TL_HYST));
  note("cluster 2 limit 20, hysteresis 6, weights 1, 2, 4, 8; cycle count from the first cycle of the new activity at the pins to the first cycle with o_cluster_throttle[2] high");
  u_harness.u_plant.direct_activity = '0;
  u_harness.u_plant.direct          = 1'b1;
  wait_cycles(16);
  for (int i = 0; i < 8; i++) tl_hist[i] = 0;
  tl_state = 1'b0;
  tl_pipe  = '0;
  tl_on    = 1'b1;

  // Quiet, then one above the limit
  tl_step(0, TL_LIM + 1, 1'b1, "quiet_to_above");
  reg_rd(R_CUR_STATUS, data);
  check_eq("CUR_STATUS shows cluster 2 throttled", 64'h4, 64'(data[3:0]));
  tl_step(TL_LIM + 1, TL_LIM - TL_HYST - 1, 1'b0, "release");
  // At the limit exactly, then one above
  tl_step(TL_LIM, TL_LIM + 1, 1'b1, "at_limit_to_above");
  // Inside the hysteresis the throttle holds
  tl_drive(TL_LIM - TL_HYST);
  wait_cycles(30);
  check(o_cluster_throttle[2] === 1'b1, "throttle holds at LIM - HYST");
  tl_step(TL_LIM - TL_HYST, TL_LIM - TL_HYST - 1, 1'b0, "hyst_edge_release");
  // Random activity around the limit, checked cycle by cycle
  for (int i = 0; i < 400; i++) tl_drive($urandom_range(TL_LIM - TL_HYST - 4, TL_LIM + 4));
  tl_drive(0);
  wait_cycles(20);
  check(o_cluster_throttle[1:0] === 2'b00 && o_cluster_throttle[3] === 1'b0,
        "other clusters never throttle");
  check(tl_bad == 0, $sformatf("throttle matched the sliding-sum rule in every cycle (%0d misses)",
                               tl_bad));
  tl_on                    = 1'b0;
  u_harness.u_plant.direct = 1'b0;
endtask

// =============================================================================
// Test: lat_decision_est
// =============================================================================
// The 16-cores-idle decision latency with estimation at window code 0 and the
// plant raising activity on every clocked domain. The idle instant is moved
// across a window in steps, so that some attempts meet the processing of a
// window on the shared datapath.
task automatic t_lat_decision_est();
  int          idle_at;
  int          q_at        [N_CORE];
  int          worst;
  int          worst_all;
  int          spent;
  int          overlap;
  int          n;
  int          attempts;
  wd_limit = 2000000;
  wait_boot("lat_decision_est");
  be_commit(coef(32'h1800, 32'h100, 32'h300, 32'h10, 32'h8889, 3), coef(
            32'h4000, 32'h100, 32'h100, 32'h40, 32'h8889, 16));
  set_fallback(8'h04);
  set_modes(MODE_MAVG, MODE_MAVG, MODE_MAVG, MODE_MAVG);
  reg_wr(R_DOM_ON, 32'(N_DOM'(1) << DOM_GPU | N_DOM'(1) << DOM_GPU_S0 |
                       N_DOM'(1) << DOM_GPU_S1 | N_DOM'(1) << DOM_NPU));
  reg_wr(R_EST_CTRL, 32'h0);
  cap_plant_on();
  for (int d = DOM_GPU; d <= DOM_NPU; d++) u_harness.u_plant.full_rate[d] = 8'd64;
  act_weight_write(KIND_DEVICE, 12'h020, 12'h020, 12'h020, 12'h020);
  note("estimation window code 0, plant activity on every clocked domain, GPU and NPU on");
  est_first_window();
  worst_all = 0;
  overlap   = 0;
  attempts = 12;
`ifndef VERILATOR
  attempts = 4;
`endif
  for (int k = 0; k < attempts; k++) begin
    wake_cores(16'hFFFF, "lat_decision_est");
    for (int c = 0; c < N_CORE; c++) q_at[c] = -1;
    n = pw_n;
    wait_windows(1, 4000);
    wait_cycles(45 * k * (12 / attempts));
    core_enter_wfi(16'hFFFF, idle_at);
    n = 0;
    spent = 0;
    while (spent < 200) begin
      @(posedge i_clk);
      #1;
      spent++;
      if (u_harness.u_dut.u_power_est.o_dp_req === 1'b1 && spent < 96) n++;
      for (int c = 0; c < N_CORE; c++)
      if (q_at[c] < 0 && o_core_quiesce_req[c]) q_at[c] = cyc - idle_at;
    end
    if (n > 0) overlap++;
    worst = 0;
    for (int c = 0; c < N_CORE; c++) begin
      check(q_at[c] >= 0, $sformatf("attempt %0d: core %0d decision seen", k, c));
      if (q_at[c] > worst) worst = q_at[c];
    end
    if (worst > worst_all) worst_all = worst;
    note($sformatf("attempt %0d: idle %0d cycles after a window strobe, estimation requests in %0d of the first 96 cycles, last decision at %0d",
                   k, 45 * k * (12 / attempts), n, worst));
    wait_cycles(100);
  end
  measure("lat_decision_est_worst_core_cycles", worst_all);
  measure("lat_decision_est_attempts_meeting_estimation", overlap);
  check(overlap > 0, "some attempts met estimation requests on the datapath");
  check_le("every core decision within 96 cycles with estimation at its highest rate", 96,
           worst_all);
endtask
