// =============================================================================
// tests_est.svh : power estimation energy totals at the top level
// =============================================================================

import pnc_model_est_pkg::*;

// =============================================================================
// Window bookkeeping
// =============================================================================
// Events are taken at the pins (activity, one cycle late for the block's
// activity register) and at the estimation unit's tick and domain-state
// inputs, counted in the sweep that drains them, and grouped
// into windows by the boundary and flip rules of the specification. Window
// energies come from the reference model's arithmetic with the weights and
// leakage entries that the test wrote. Cycle 0 is the first cycle with the
// unit's reset released.
localparam int EM_SWEEPS = 512;
localparam int EM_WINS = 16;

int              em_cyc;
int              em_acc        [EM_SWEEPS][N_DOM][N_SLOT];
int              em_tick_count;
int              em_tick_win;
int              em_drain_win;
int              em_report_win;
int              em_code       [EM_WINS];
int              em_boundary   [EM_WINS];
int              em_start      [EM_WINS];
int              em_flip       [EM_WINS];
logic [VID_W-1:0] em_vid       [EM_WINS][N_RAIL];
logic [TEMP_W-1:0] em_temp     [EM_WINS][N_RAIL];
logic            em_tvalid     [EM_WINS][N_RAIL];
int              em_deferred;
int              em_bad;
int              em_strobes;

// Test-side copies of what firmware wrote
logic [WEIGHT_W-1:0] em_weight[N_KIND][N_CLASS];
logic [LEAK_W-1:0]   em_leak  [256];

// Model results
longint unsigned em_energy [N_DOM];
longint unsigned em_run    [N_DOM];
longint unsigned em_pkg_run;
longint unsigned em_power;
longint unsigned em_win_energy_total;
longint unsigned em_flip_energy[EM_WINS][N_DOM];
longint unsigned em_flip_power [EM_WINS];

initial begin
  em_cyc      = -1;
  em_bad      = 0;
  em_strobes  = 0;
  em_deferred = 0;
  for (int k = 0; k < N_KIND; k++) for (int c = 0; c < N_CLASS; c++) em_weight[k][c] = 12'h010;
  for (int a = 0; a < 256; a++) em_leak[a] = '0;
end

task automatic em_reset();
  for (int j = 0; j < EM_SWEEPS; j++)
  for (int d = 0; d < N_DOM; d++) for (int s = 0; s < N_SLOT; s++) em_acc[j][d][s] = 0;
  for (int d = 0; d < N_DOM; d++) em_run[d] = 0;
  em_pkg_run     = 0;
  em_power       = 0;
  em_tick_count  = 0;
  em_tick_win    = 0;
  em_drain_win   = 0;
  em_report_win  = 0;
  em_code[0]     = mdl_window_code(u_harness.u_dut.u_power_est.i_window_log2);
  em_boundary[0] = -1;
  em_start[0]    = 0;
endtask

// The monitor runs in every test, but only est_energy keeps the copies of
// the weights and the leakage table, so only it reports mismatches.
logic em_on;

initial em_on = 1'b0;

task automatic em_fail(input string what);
  if (!em_on) return;
  em_bad = em_bad + 1;
  if (em_bad < 20) $display("%0t FAIL [cycle %0d] estimation model: %s", $time, cyc, what);
endtask

// Energies of window n from its sweeps and its flip-cycle buckets
task automatic em_window(input int n);
  int                      w;
  int                      first;
  int                      last;
  int                      kind;
  int                      rail;
  longint unsigned         cnt      [N_SLOT];
  logic [N_SLOT-1:0][63:0] count;
  logic [7:0]              addr;
  w     = n % EM_WINS;
  first = em_start[w];
  last  = em_flip[w];
  em_win_energy_total = 0;
  for (int d = 0; d < N_DOM; d++) begin
    for (int s = 0; s < N_SLOT; s++) cnt[s] = 0;
    for (int j = first; j < last; j++)
    for (int s = 0; s < N_SLOT; s++) begin
      cnt[s] += longint'(em_acc[j%EM_SWEEPS][d][s]);
      em_acc[j%EM_SWEEPS][d][s] = 0;
    end
    count = {cnt[4], cnt[3], cnt[2], cnt[1], cnt[0]};
    kind  = int'(dom_kind(d));
    rail  = dom_rail(d);
    addr  = mdl_leak_addr(kind, em_vid[w][rail], em_temp[w][rail], em_tvalid[w][rail]);
    em_energy[d] = mdl_dom_energy(count, {em_weight[kind][3], em_weight[kind][2],
                                          em_weight[kind][1], em_weight[kind][0]}, em_leak[addr]);
    em_win_energy_total += em_energy[d];
    em_flip_energy[w][d] = em_energy[d];
  end
  em_power         = longint'(mdl_pkg_power(em_win_energy_total, em_code[w]));
  em_flip_power[w] = em_power;
endtask

logic [N_DOM*N_CLASS-1:0] em_act_q;

always @(posedge i_clk) begin
  logic [N_DOM*N_CLASS-1:0] act;
  logic                     tick_now;
  int                       sweep;
  int                       b;
  int                       close;
  int                       w;
  if (u_harness.u_dut.u_power_est.i_rst_n !== 1'b1) begin
    em_cyc   = -1;
    em_act_q = '0;
  end else begin
    em_cyc = em_cyc + 1;
    if (em_cyc == 0) em_reset();

    // Sweep start: the flip of the oldest closing window
    if (em_cyc % SWEEP_CYCLES == 0) begin
      sweep = em_cyc / SWEEP_CYCLES;
      w     = em_drain_win % EM_WINS;
      b     = em_boundary[w];
      if (em_drain_win < em_tick_win && b >= 0) begin
        close = mdl_sweep_after(b);
        if (close < em_start[w]) close = em_start[w];
        if (sweep > close) begin
          if (em_report_win < em_drain_win) begin
            if (sweep == close + 1) em_deferred = em_deferred + 1;
          end else begin
            em_flip[w] = sweep;
            for (int r = 0; r < N_RAIL; r++) begin
              em_vid[w][r]    = u_harness.u_dut.u_power_est.i_rail_vid[r];
              em_temp[w][r]   = u_harness.u_dut.u_power_est.i_rail_temp[r];
              em_tvalid[w][r] = u_harness.u_dut.u_power_est.i_rail_temp_valid[r];
            end
            em_window(em_drain_win);
            em_drain_win = em_drain_win + 1;
            em_start[em_drain_win%EM_WINS] = sweep;
          end
        end
      end
    end

    // Events of this cycle
    act      = em_act_q;
    em_act_q = i_dom_activity;
    tick_now = u_harness.u_dut.u_power_est.i_tick;
    for (int d = 0; d < N_DOM; d++) begin
      for (int c = 0; c < N_CLASS; c++)
      if (act[d*N_CLASS+c])
        em_acc[mdl_drain_sweep(em_cyc, mdl_row_pair(d, c))%EM_SWEEPS][d][c] += 1;
      if (tick_now && mdl_leaking(u_harness.u_dut.u_power_est.i_dom_state[d]))
        em_acc[mdl_drain_sweep(em_cyc, mdl_row_pair(d, SLOT_LEAK))%EM_SWEEPS][d][SLOT_LEAK] += 1;
    end

    // Ticks and boundaries
    if (tick_now) begin
      em_tick_count = em_tick_count + 1;
      if (em_tick_count == mdl_window_ticks(em_code[em_tick_win%EM_WINS])) begin
        em_boundary[em_tick_win%EM_WINS] = em_cyc;
        em_tick_win = em_tick_win + 1;
        em_code[em_tick_win%EM_WINS] = mdl_window_code(u_harness.u_dut.u_power_est.i_window_log2);
        em_boundary[em_tick_win%EM_WINS] = -1;
        em_tick_count = 0;
      end
    end

    // Power strobe: the oldest flipped window is reported and accounted
    if (u_harness.u_dut.u_power_est.o_pkg_power_valid === 1'b1) begin
      em_strobes = em_strobes + 1;
      if (em_report_win >= em_drain_win) begin
        em_fail($sformatf("power strobe for window %0d before its flip", em_report_win));
      end else begin
        em_window_account(em_report_win);
        em_report_win = em_report_win + 1;
      end
    end
  end
end

// The window's energies, computed at the flip, are added at its strobe
task automatic em_window_account(input int n);
  longint unsigned seen;
  seen = longint'(u_harness.u_dut.u_power_est.o_pkg_power);
  if (seen != em_flip_power[n%EM_WINS])
    em_fail($sformatf("window %0d (code %0d) package power expected %0d, seen %0d", n,
                      em_code[n%EM_WINS], em_flip_power[n%EM_WINS], seen));
  for (int d = 0; d < N_DOM; d++) begin
    em_run[d]  = em_run[d] + em_flip_energy[n%EM_WINS][d];
    em_pkg_run = em_pkg_run + em_flip_energy[n%EM_WINS][d];
  end
endtask

// =============================================================================
// Firmware side
// =============================================================================
task automatic em_write_weights(input int k);
  logic [WEIGHT_W-1:0] w[N_CLASS];
  for (int c = 0; c < N_CLASS; c++) w[c] = WEIGHT_W'($urandom);
  act_weight_write(k, w[0], w[1], w[2], w[3]);
  for (int c = 0; c < N_CLASS; c++) em_weight[k][c] = w[c];
endtask

task automatic em_write_leak(input int addr, input logic [LEAK_W-1:0] value);
  reg_wr(R_LEAK + 4 * addr, {16'h0, value});
  em_leak[addr] = value;
endtask

task automatic em_check_pkg(input string what);
  logic [31:0] lo;
  logic [31:0] hi;
  reg_rd(R_PKG_ENERGY_LO, lo);
  reg_rd(R_PKG_ENERGY_HI, hi);
  check_eq($sformatf("%s: PKG_ENERGY", what), em_pkg_run, {hi, lo});
  reg_rd(R_PKG_POWER, lo);
  check_eq($sformatf("%s: PKG_POWER", what), em_flip_power[(em_report_win+EM_WINS-1)%EM_WINS],
           64'(lo));
endtask

task automatic em_check_dom(input int d, input string what);
  logic [31:0] sel;
  logic [31:0] lo;
  logic [31:0] hi;
  int          n;
  reg_wr(R_ENERGY_SEL, 32'(d));
  n = 0;
  do begin
    reg_rd(R_ENERGY_SEL, sel);
    n++;
  end while (!sel[31] && n < 10);
  check(sel[31] === 1'b1, $sformatf("%s: ENERGY_SEL.VALID rises for domain %0d", what, d));
  reg_rd(R_DOM_ENERGY_LO, lo);
  reg_rd(R_DOM_ENERGY_HI, hi);
  check_eq($sformatf("%s: running energy of domain %0d", what, d),
           (d < N_DOM) ? em_run[d] : 64'h0, {hi, lo});
endtask

// Waits for the next strobe, then leaves 40 cycles for the package update
task automatic em_after_strobe();
  wait_windows(1, 40 * tick_cycles() * 1024 / 32);
  wait_cycles(8);
endtask

// =============================================================================
// Test: est_energy
// =============================================================================
// Random weights and leakage table, cores gating and waking during windows,
// sensors moving across temperature buckets and going stale, P-state
// requests moving the rails across VID buckets. Every window's package power
// is compared at the estimation strobe, and in the gap after a strobe the
// package energy and the snapshots of a rotating set of domains are read.
task automatic t_est_energy();
  int   seed;
  int   n_win;
  int   next_dom;
  int   idle_at;
  logic stop;
  wd_limit = 4000000;
  if (!$value$plusargs("SEED=%d", seed)) seed = 5;
  note($sformatf("seed %0d", seed));
  void'($urandom(seed));
  n_win = 40;
`ifndef VERILATOR
  n_win = 16;
`endif
  em_on = 1'b1;
  wait_boot("est_energy");
  next_dom = 0;
  reg_wr(R_THERM_LEVEL, 32'h03FF_03FF);
  reg_wr(R_SENSOR_CTRL, 32'd40);
  note("thermal thresholds at 1023 so that no ceiling moves with temperature; sensors stale after 40 ticks");
  note($sformatf("%0d windows after the reset window", n_win));
  for (int k = 0; k < N_KIND; k++) em_write_weights(k);
  for (int a = 0; a < 256; a++) em_write_leak(a, LEAK_W'($urandom));
  reg_wr(R_EST_CTRL, 32'h1);
  set_modes(MODE_ALWAYS, MODE_NEVER, MODE_ALWAYS, MODE_NEVER);
  wake_cores(16'hFFFE, "est_energy");
  reg_wr(R_DOM_ON, 32'(N_DOM'(1) << DOM_NPU));
  u_harness.u_plant.enable = 1'b1;
  for (int d = 0; d < N_DOM; d++) u_harness.u_plant.full_rate[d] = 8'($urandom_range(0, 250));

  stop = 1'b0;
  fork
    // Cores sleep and wake at random points of the windows
    while (!stop) begin
      wait_cycles($urandom_range(100, 1500));
      core_enter_wfi(16'($urandom) & 16'hFFFE, idle_at);
      wait_cycles($urandom_range(100, 1500));
      i_core_irq = 16'($urandom) | 16'h0101;
      wait_cycles(60);
      i_core_irq = '0;
    end
    // Sensors: new targets, and sensor 9 stops reporting for a while
    while (!stop) begin
      for (int s = 0; s < N_SENSOR; s++) begin
        sensor_target[s] = TEMP_W'($urandom_range(100, 1000));
        sensor_step[s]   = TEMP_W'($urandom_range(5, 120));
      end
      sensor_period[9] = $urandom_range(0, 1) ? 16'd0 : 16'd256;
      wait_cycles($urandom_range(2000, 6000));
    end
    begin
      em_after_strobe();
      for (int i = 0; i < n_win && !stop; i++) begin
        em_after_strobe();
        em_check_pkg($sformatf("window %0d", em_report_win - 1));
        for (int j = 0; j < 4; j++) begin
          em_check_dom(next_dom, $sformatf("window %0d", em_report_win - 1));
          next_dom = (next_dom + 1) % 32;
        end
        case ($urandom_range(0, 5))
          0: em_write_weights($urandom_range(0, N_KIND - 1));
          1: em_write_leak($urandom_range(0, 255), LEAK_W'($urandom));
          2: reg_wr(R_PSTATE_REQ, $urandom & 32'h0777_7777);
          3: reg_wr(R_EST_CTRL, 32'($urandom_range(1, 2)));
          4: if (i > n_win / 2) begin
            reg_wr(R_EST_CTRL, 32'h101);
            for (int d = 0; d < N_DOM; d++) em_run[d] = 0;
            em_pkg_run = 0;
            em_check_pkg("after EST_CTRL.CLEAR");
          end
          default: ;
        endcase
      end
      stop = 1'b1;
    end
  join

  // Every domain once more, then the totals
  em_after_strobe();
  for (int d = 0; d < N_DOM; d++) begin
    if (d % 8 == 0) em_after_strobe();
    em_check_dom(d, "final");
  end
  em_after_strobe();
  em_check_pkg("final");
  measure("est_energy_windows_checked", em_report_win);
  measure("est_energy_flip_deferrals", em_deferred);
  check(em_report_win >= n_win, "the estimate reported every window");
  check(em_bad == 0, $sformatf("every window's package power matched the model (%0d mismatches)",
                               em_bad));
  u_harness.u_plant.enable = 1'b0;
endtask
