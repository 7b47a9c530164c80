// =============================================================================
// tb_util.svh : harness tasks, register map and check helpers
// =============================================================================

// =============================================================================
// Register map
// =============================================================================
localparam int R_ID = 12'h000;
localparam int R_IRQ_STATUS = 12'h004;
localparam int R_IRQ_ENABLE = 12'h008;
localparam int R_LOG_DATA = 12'h010;
localparam int R_LOG_STATUS = 12'h014;
localparam int R_LOG_CTRL = 12'h018;
localparam int R_NOW = 12'h040;
localparam int R_NOW_STATUS = 12'h044;
localparam int R_TIMER_ARM = 12'h048;
localparam int R_TIMER_DISARM = 12'h04C;
localparam int R_TIMER_DL = 12'h080;
localparam int R_POLICY_MODE = 12'h100;
localparam int R_POLICY_CTRL = 12'h104;
localparam int R_POLICY_DELAY = 12'h108;
localparam int R_STORM = 12'h10C;
localparam int R_BIN_EDGE01 = 12'h110;
localparam int R_BIN_EDGE23 = 12'h114;
localparam int R_BIN_EDGE45 = 12'h118;
localparam int R_BIN_EDGE6 = 12'h11C;
localparam int R_BE_E_FIXED = 12'h140;
localparam int R_BE_ENERGY = 12'h144;
localparam int R_BE_FLUSH = 12'h148;
localparam int R_BE_RESTORE = 12'h14C;
localparam int R_BE_COMMIT = 12'h160;
localparam int R_DOM_ON = 12'h180;
localparam int R_DOM_OFF = 12'h184;
localparam int R_DOM_RETRY = 12'h188;
localparam int R_DOM_FAULT = 12'h18C;
localparam int R_DOM_STATE0 = 12'h1A0;
localparam int R_TIMEOUT0 = 12'h1C0;
localparam int R_TIMEOUT1 = 12'h1C4;
localparam int R_TIMEOUT2 = 12'h1C8;
localparam int R_TIMEOUT3 = 12'h1CC;
localparam int R_RUSH_BUDGET = 12'h1D0;
localparam int R_SEG_COST = 12'h1D4;
localparam int R_L2_DIRTY = 12'h200;
localparam int R_PSTATE_REQ = 12'h400;
localparam int R_IDLE_PSTATE = 12'h404;
localparam int R_RAIL_FLOOR0 = 12'h408;
localparam int R_RAIL_SLEEP1 = 12'h414;
localparam int R_DVFS_CTRL = 12'h418;
localparam int R_RAIL_VID0 = 12'h420;
localparam int R_PLL_FREQ0 = 12'h430;
localparam int R_PSTATE_TBL = 12'h500;
localparam int R_EST_CTRL = 12'h600;
localparam int R_PKG_POWER = 12'h604;
localparam int R_ACT_WEIGHT = 12'h620;
localparam int R_CAP_CTRL = 12'h700;
localparam int R_CAP_LIMIT = 12'h704;
localparam int R_THERM_LEVEL = 12'h720;
localparam int R_SENSOR_MAP0 = 12'h728;
localparam int R_SENSOR_MAP1 = 12'h72C;
localparam int R_THERM_STATUS = 12'h730;
localparam int R_CUR_WEIGHT = 12'h740;
localparam int R_CUR_HYST = 12'h74C;
localparam int R_LEAK = 12'hC00;
localparam int R_TIMEOUT4 = 12'h1D8;
localparam int R_RET_CTRL = 12'h300;
localparam int R_RET_TBE = 12'h304;
localparam int R_RET_TX = 12'h308;
localparam int R_RET_X = 12'h30C;
localparam int R_RET_PROMO = 12'h310;

// =============================================================================
// Checks and reports
// =============================================================================
task automatic check(input logic ok, input string what);
  if (ok === 1'b1) begin
    n_pass = n_pass + 1;
  end else begin
    n_fail = n_fail + 1;
    $display("%0t FAIL [cycle %0d] %s", $time, cyc, what);
  end
endtask

task automatic check_eq(input string what, input logic [63:0] expected, input logic [63:0] seen);
  if (seen === expected) begin
    n_pass = n_pass + 1;
  end else begin
    n_fail = n_fail + 1;
    $display("%0t FAIL [cycle %0d] %s: expected 0x%0h, seen 0x%0h", $time, cyc, what, expected,
             seen);
  end
endtask

task automatic check_le(input string what, input int limit, input int seen);
  if (seen <= limit) begin
    n_pass = n_pass + 1;
  end else begin
    n_fail = n_fail + 1;
    $display("%0t FAIL [cycle %0d] %s: expected at most %0d, seen %0d", $time, cyc, what, limit,
             seen);
  end
endtask

task automatic note(input string what);
  $display("NOTE %s", what);
endtask

task automatic assumption(input string what);
  $display("ASSUMPTION %s", what);
endtask

task automatic measure(input string name, input int value);
  $display("MEASURE %s %0d", name, value);
endtask

task automatic finish_test();
  if (!finished) begin
    finished = 1'b1;
    u_chk.report();
    if (u_chk.n_eval == 0) begin
      $display("FAIL checkers never ran");
      n_fail = n_fail + 1;
    end
    n_fail = n_fail + u_chk.n_err;
    $display("RESULT %s: %0d passed, %0d failed", test_name, n_pass, n_fail);
    $finish;
  end
endtask

// Register dump for debugging: +DUMP_LO=<addr> +DUMP_HI=<addr> (hex) prints
// every word in the range after the test body, with its PSLVERR.
task automatic dump_regs();
  int          lo;
  int          hi;
  logic [31:0] data;
  logic        err;
  if ($value$plusargs("DUMP_LO=%h", lo) && $value$plusargs("DUMP_HI=%h", hi)) begin
    for (int a = lo; a <= hi; a += 4) begin
      apb_do(1'b0, a, 32'h0, 4'h0, data, err);
      $display("DUMP 0x%03x = 0x%08h%s", a, data, err ? " PSLVERR" : "");
    end
  end
endtask

// =============================================================================
// Defaults
// =============================================================================
task automatic harness_defaults();
  core_wfi    = '0;
  l2_dirty_en = '0;
  for (int c = 0; c < N_CORE; c++) begin
    core_qdelay[c]     = 16'd4;
    core_wake_delay[c] = 16'd0;
    core_act_rate[c]   = 8'd8;
  end
  for (int l = 0; l < N_CLUSTER; l++) begin
    l2_dirty_lines[l]  = 16'd1;
    l2_dirty_cycles[l] = 16'd4;
    l2_dirty_max[l]    = DIRTY_W'(4096);
    l2_flush_lines[l]  = 16'd1;
    l2_flush_cycles[l] = 16'd2;
    l2_done_mode[l]    = pnc_bfm_pkg::DONE_NORMAL;
    l2_done_after[l]   = 16'd0;
  end
  for (int d = 0; d < N_DOM; d++) begin
    for (int s = 0; s < N_SEG; s++) begin
      dom_on_delay[d][s]  = 16'd4;
      dom_off_delay[d][s] = 16'd3;
    end
    dom_stuck_on[d]      = '0;
    dom_stuck_off[d]     = '0;
    dom_save_delay[d]    = 16'd5;
    dom_restore_delay[d] = 16'd5;
    dom_release_delay[d] = 16'd1;
    wake_bound[d]        = 1000;
    dom_ret_delay[d]      = 16'd3;
    dom_ret_rel_delay[d]  = 16'd3;
    dom_ret_drop_after[d] = 16'd0;
  end
  dom_save_stuck     = '0;
  dom_restore_stuck  = '0;
  dom_ret_stuck_low  = '0;
  dom_ret_stuck_high = '0;
  dom_ret_drop       = '0;
  dom_ret_take_late  = '0;
  promo_chk_off      = 1'b0;
  wake_chk_mask     = '0;
  for (int r = 0; r < N_RAIL; r++) begin
    rail_boot_vid[r] = 8'h30;
    rail_slew[r]     = 16'd2;
    rail_settle[r]   = 16'd4;
  end
  rail_stuck    = '0;
  rail_withhold = '0;
  for (int p = 0; p < N_PLL; p++) pll_lock_cycles[p] = 16'd40;
  pll_stuck    = '0;
  pll_withhold = '0;
  for (int s = 0; s < N_SENSOR; s++) begin
    sensor_period[s] = 16'd256;
    sensor_target[s] = TEMP_W'(300);
    sensor_step[s]   = TEMP_W'(4);
  end
  uncore_activity = '0;
  bfm_rand_en     = 1'b0;
  dec_chk_en      = 1'b0;
  l2_pll_gate     = 1'b0;
  l2_dirty_by_cores = 1'b0;
  llc_follow_on   = 1'b1;
  ccu_start_delay = 2;
  ccu_stop_delay  = 2;
  ccu_mode        = CCU_NORMAL;
  ccu_commit_lag  = 0;
  ccu_rand_en     = 1'b0;
  i_core_irq      = '0;
  i_dev_wake      = '0;
  i_ext_wake      = 1'b0;
endtask

// =============================================================================
// Resets
// =============================================================================
// Reset pins assert and release at odd offsets from the clock edges, as an
// asynchronous reset would.
task automatic power_on();
  por_n       = 1'b0;
  i_rst_n     = 1'b0;
  i_ref_rst_n = 1'b0;
  repeat (4) @(posedge i_ref_clk);
  por_n = 1'b1;
  repeat (3) @(posedge i_ref_clk);
  #(ref_half / 2 + 17);
  i_ref_rst_n = 1'b1;
  repeat (4) @(posedge i_clk);
  #(CLK_HALF / 3);
  i_rst_n = 1'b1;
endtask

task automatic ctl_reset_assert();
  #(CLK_HALF / 2 + 113);
  i_rst_n = 1'b0;
endtask

task automatic ctl_reset_release();
  #(CLK_HALF / 2 + 71);
  i_rst_n = 1'b1;
endtask

task automatic ctl_reset(input int hold_cycles);
  ctl_reset_assert();
  repeat (hold_cycles) @(posedge i_clk);
  ctl_reset_release();
endtask

task automatic aon_reset(input int hold_ref_cycles);
  #(ref_half / 2 + 211);
  i_ref_rst_n = 1'b0;
  repeat (hold_ref_cycles) @(posedge i_ref_clk);
  #(ref_half / 3 + 5);
  i_ref_rst_n = 1'b1;
endtask

// =============================================================================
// Register access
// =============================================================================
// One transfer through the APB master
task automatic apb_do(input logic wr, input int addr, input logic [31:0] wdata,
                      input logic [3:0] strb, output logic [31:0] rdata, output logic err);
  u_apb.xfer(wr, APB_ADDR_W'(addr), wdata, strb, rdata, err);
endtask

task automatic reg_rd(input int addr, output logic [31:0] data);
  logic err;
  apb_do(1'b0, addr, 32'h0, 4'h0, data, err);
  check(!err, $sformatf("read 0x%03x completes without PSLVERR", addr));
endtask

task automatic reg_wr(input int addr, input logic [31:0] data);
  logic err;
  logic [31:0] unused;
  apb_do(1'b1, addr, data, 4'hF, unused, err);
  check(!err, $sformatf("write 0x%03x completes without PSLVERR", addr));
endtask

task automatic reg_expect(input int addr, input logic [31:0] expected, input string what);
  logic [31:0] data;
  reg_rd(addr, data);
  check_eq($sformatf("%s (read 0x%03x)", what, addr), expected, data);
endtask

function automatic int dom_state_addr(input int d);
  return R_DOM_STATE0 + 4 * (d / 4);
endfunction

task automatic read_dom_state(input int d, output int state);
  logic [31:0] data;
  reg_rd(dom_state_addr(d), data);
  state = int'((data >> (8 * (d % 4))) & 32'h1F);
endtask

// Break-even coefficients: write both shadow sets and commit
task automatic be_program(
    input logic [23:0] e_fixed0, input logic [15:0] recip0, input logic [15:0] t_restore0,
    input logic [23:0] e_fixed1, input logic [15:0] recip1, input logic [15:0] e_line1,
    input logic [7:0] c_line1, input logic [15:0] k_tick1, input logic [15:0] t_restore1);
  logic [31:0] data;
  int          n;
  reg_wr(R_BE_E_FIXED, {8'h00, e_fixed0});
  reg_wr(R_BE_ENERGY, {recip0, 16'h0100});
  reg_wr(R_BE_FLUSH, {8'h00, 8'h10, 16'h8889});
  reg_wr(R_BE_RESTORE, {16'h0, t_restore0});
  reg_wr(R_BE_E_FIXED + 16, {8'h00, e_fixed1});
  reg_wr(R_BE_ENERGY + 16, {recip1, e_line1});
  reg_wr(R_BE_FLUSH + 16, {8'h00, c_line1, k_tick1});
  reg_wr(R_BE_RESTORE + 16, {16'h0, t_restore1});
  reg_wr(R_BE_COMMIT, 32'h1);
  n = 0;
  do begin
    reg_rd(R_BE_COMMIT, data);
    n++;
  end while (data[0] && n < 50);
  check(!data[0], "BE_COMMIT clears after the commit");
endtask

// =============================================================================
// Port observation
// =============================================================================
function automatic logic dom_running(input int d);
  logic r;
  r = o_dom_clk_en[d] && o_dom_rst_n[d] && !o_dom_iso[d] && dom_pg[d];
  if (d < N_CORE) r = r && !o_core_quiesce_req[d];
  return r;
endfunction

function automatic logic dom_is_off(input int d);
  return ((o_dom_seg_en[d] & seg_mask(d)) == '0) && dom_off[d];
endfunction

// Core clock gated and quiesced, still powered
function automatic logic core_is_gated(input int c);
  return !o_dom_clk_en[c] && o_core_quiesce_req[c] && i_core_quiesce_ack[c];
endfunction

// Control cycles per tick, rounded up
function automatic int tick_cycles();
  return (48 * ref_half + 2 * CLK_HALF - 1) / (2 * CLK_HALF);
endfunction

task automatic wait_cycles(input int n);
  repeat (n) @(posedge i_clk);
endtask

// Waits until every domain in the mask is running; returns the cycles spent
task automatic wait_running_mask(input logic [N_DOM-1:0] mask, input int max_cycles,
                                 output int spent);
  logic all_up;
  spent = 0;
  forever begin
    all_up = 1'b1;
    for (int d = 0; d < N_DOM; d++) if (mask[d] && !dom_running(d)) all_up = 1'b0;
    if (all_up || spent >= max_cycles) break;
    @(posedge i_clk);
    #1;
    spent++;
  end
endtask

task automatic wait_off(input int d, input int max_cycles, output int spent);
  spent = 0;
  while (!dom_is_off(
      d
  ) && spent < max_cycles) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
endtask

task automatic wait_core_gated(input int c, input int max_cycles, output int spent);
  spent = 0;
  while (!core_is_gated(
      c
  ) && spent < max_cycles) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
endtask

// Boot: APB ready after RAM clearing, boot domains running
task automatic wait_boot(input string what);
  logic [31:0] id;
  int          spent;
  reg_rd(R_ID, id);
  wait_running_mask(BOOT_MASK, 4000, spent);
  check(spent < 4000, $sformatf("%s: boot domains (mask 0x%07h) reach running", what, BOOT_MASK));
  for (int d = 0; d < N_DOM; d++) begin
    if (!BOOT_MASK[d]) check(dom_is_off(d), $sformatf("%s: domain %0d stays off at boot", what, d));
  end
endtask

// Core software entering WFI; at is the first cycle with the idle pin high
task automatic core_enter_wfi(input logic [N_CORE-1:0] mask, output int at);
  @(posedge i_clk);
  #1;
  core_wfi = mask;
  @(posedge i_clk);
  #1;
  core_wfi = '0;
  at       = cyc;
endtask

// Wake pin raised a quarter cycle after an edge; at is the cycle of the rise
task automatic raise_irq(input int c, output int at);
  @(posedge i_clk);
  #(CLK_HALF / 4);
  i_core_irq[c] = 1'b1;
  at            = cyc;
endtask

// Cycles from now until a signal condition holds, polled after each edge
task automatic wait_clk_en(input int d, input int max_cycles, output int at);
  int n;
  n = 0;
  while (!o_dom_clk_en[d] && n < max_cycles) begin
    @(posedge i_clk);
    #1;
    n++;
  end
  at = cyc;
endtask

// =============================================================================
// Sequence monitor and event log
// =============================================================================
int dec_checked;

localparam int TIME_MASK = 32'h3_FFFF;

// Package and limits entries, kept instead of failed while log_aux_en is set
localparam int LOG_AUX_N = 1024;

logic log_aux_en;
int   log_aux_n;
int   log_aux_src  [LOG_AUX_N];
int   log_aux_code [LOG_AUX_N];

initial begin
  log_aux_en = 1'b0;
  log_aux_n  = 0;
end

// Pops every log entry into the observed codes and times of its source
task automatic seq_log_drain();
  logic [31:0] data;
  int          n;
  int          src;
  n = 0;
  do begin
    reg_rd(R_LOG_DATA, data);
    if (data[31]) begin
      src = int'(data[22:18]);
      if (src < N_DOM) begin
        if (obs_evt_n[src] < EVQ_N) begin
          obs_evt[src][obs_evt_n[src]]  = int'(data[27:23]);
          obs_time[src][obs_evt_n[src]] = int'(data[17:0]);
        end
        obs_evt_n[src]++;
      end else if (log_aux_en) begin
        if (log_aux_n < LOG_AUX_N) begin
          log_aux_src[log_aux_n]  = src;
          log_aux_code[log_aux_n] = int'(data[27:23]);
        end
        log_aux_n++;
      end else begin
        check(1'b0, $sformatf("package event %0d logged by source %0d", data[27:23], src));
      end
    end
    n++;
  end while (data[31] && n < 40);
endtask

// Waits n cycles, popping the log every 100 so that it cannot fill up
task automatic wait_drain(input int n);
  for (int i = 0; i < n; i += 100) begin
    wait_cycles((n - i < 100) ? n - i : 100);
    if (seqmon_en) seq_log_drain();
  end
endtask

// Starts the monitor from the present pin state; every domain must be
// stable, running or off
task automatic seqmon_start(input string what);
  logic [31:0] data;
  seq_log_drain();
  reg_wr(R_LOG_CTRL, 32'h1);
  for (int d = 0; d < N_DOM; d++) begin
    check(dom_running(d) || dom_is_off(d), $sformatf("%s: dom %0d running or off at start", what, d
          ));
    seg_n[d]        = 0;
    seg_quiet[d]    = 0;
    seg_from_off[d] = dom_is_off(d);
    exp_evt_n[d]    = 0;
    obs_evt_n[d]    = 0;
  end
  seq_segments = 0;
  seq_bad      = 0;
  dec_checked  = 0;
  seqmon_en    = 1'b1;
endtask

// An abort may leave no step at the pins: an L2 woken in its hold step, and
// a core woken in N_QUIESCE while its request still waits for the previous
// acknowledge to fall.
function automatic logic abort_free(input int d, input int code);
  return code == EVT_ABORT && (dom_kind(d) == KIND_L2 || dom_kind(d) == KIND_CORE);
endfunction

// Waits for every segment to close, then compares the event log of each
// domain with the codes and times of its matched scenarios. An ABORT of a
// kind that may abort without a pin step, and whose time does not fit the
// next expected ABORT, is taken for such an abort.
task automatic seqmon_finish(input string what, input int max_cycles);
  logic        open;
  int          spent;
  logic [31:0] data;
  int          i;
  int          j;
  logic        ok;
  string       s_exp;
  string       s_obs;
  int          t_lo;
  int          c_hi;
  int          t_late;
  int          t_span;
  int          n_timed;
  spent   = 0;
  n_timed = 0;
  do begin
    open = 1'b0;
    for (int d = 0; d < N_DOM; d++) if (seg_n[d] > 0) open = 1'b1;
    if (open) wait_cycles(8);
    spent += 8;
  end while (open && spent < max_cycles);
  check(!open, $sformatf("%s: every domain settles, running or off", what));
  seqmon_en = 1'b0;
  wait_cycles(20);
  seq_log_drain();
  reg_rd(R_LOG_STATUS, data);
  check(data[15:8] == 0, $sformatf("%s: no event dropped from the log (DROPS %0d)", what,
                                   data[15:8]));
  check(seq_bad == 0, $sformatf("%s: %0d segments of domain steps, %0d matching no model chain",
                                what, seq_segments, seq_bad));
  note($sformatf("%s: %0d segments of domain steps matched against the sequence model", what,
                 seq_segments));
  for (int d = 0; d < N_DOM; d++) begin
    i  = 0;
    j  = 0;
    ok = (exp_evt_n[d] <= EVQ_N) && (obs_evt_n[d] <= EVQ_N);
    while (ok && (i < exp_evt_n[d] || j < obs_evt_n[d])) begin
      if (i < exp_evt_n[d] && j < obs_evt_n[d] && exp_evt[d][i] == obs_evt[d][j]) begin
        t_lo = ticks_by(exp_clo[d][i], 5);
        if (exp_chi[d][i] >= 0) c_hi = exp_chi[d][i];
        else if (i + 1 < exp_evt_n[d] && i + 1 < EVQ_N) c_hi = exp_clo[d][i+1] + LOG_ARB;
        else c_hi = cyc;
        t_late = (obs_time[d][j] - t_lo) & TIME_MASK;
        t_span = (ticks_by(c_hi, 2) - t_lo) & TIME_MASK;
      end
      if (i < exp_evt_n[d] && j < obs_evt_n[d] && exp_evt[d][i] == obs_evt[d][j] &&
          (t_late <= t_span || !abort_free(d, obs_evt[d][j]))) begin
        check(t_late <= t_span, $sformatf(
              "%s: dom %0d log entry %0d (code %0d) TIME %0d, pins allow NOW %0d to %0d (cycles %0d to %0d)",
              what, d, j, obs_evt[d][j], obs_time[d][j], t_lo & TIME_MASK,
              (t_lo + t_span) & TIME_MASK, exp_clo[d][i], c_hi));
        if (t_late <= t_span) n_timed++;
        i++;
        j++;
      end else if (j < obs_evt_n[d] && abort_free(d, obs_evt[d][j])) begin
        j++;
      end else begin
        ok = 1'b0;
      end
    end
    if (!ok) begin
      s_exp = "";
      s_obs = "";
      for (int k = 0; k < exp_evt_n[d] && k < EVQ_N; k++) s_exp = {s_exp, $sformatf(" %0d", exp_evt[d][k])};
      for (int k = 0; k < obs_evt_n[d] && k < EVQ_N; k++) s_obs = {s_obs, $sformatf(" %0d", obs_evt[d][k])};
      $display("  dom %0d events from the pins:%s", d, s_exp);
      $display("  dom %0d events in the log:   %s", d, s_obs);
    end
    check(ok, $sformatf("%s: dom %0d event log (%0d entries) matches its pin sequences", what, d,
                        obs_evt_n[d]));
  end
  note($sformatf("%s: %0d log entries matched in code, source and TIME", what, n_timed));
endtask

// Decision check of one matched scenario k, in the random test's model
task automatic seg_hook(input int d, input int k);
  if (dec_chk_en) dec_check(d, k);
endtask
