// =============================================================================
// tests_faults_dec.svh : unstarted cores, table writes, break-even storms
// =============================================================================

// =============================================================================
// Log capture
// =============================================================================
// The whole log is popped once, so that several domains can be compared
// against the sequence model from one read of the FIFO.
localparam int FD_LOG_N = 16;

int fd_log_code [N_DOM][FD_LOG_N];
int fd_log_n    [N_DOM];

task automatic fd_log_pop();
  logic [31:0] data;
  int          n;
  int          src;
  for (int d = 0; d < N_DOM; d++) fd_log_n[d] = 0;
  n = 0;
  do begin
    reg_rd(R_LOG_DATA, data);
    src = int'(data[22:18]);
    if (data[31] && src < N_DOM) begin
      if (fd_log_n[src] < FD_LOG_N) fd_log_code[src][fd_log_n[src]] = int'(data[27:23]);
      fd_log_n[src]++;
    end
    n++;
  end while (data[31] && n < 40);
endtask

task automatic fd_log_expect(input int d, input int scen, input string what);
  int    ne;
  logic  ok;
  string s;
  ne = 0;
  while (ne < 3 && exp_event(scen, 0, ne) != EVT_NONE) ne++;
  ok = (fd_log_n[d] == ne);
  for (int i = 0; i < ne && i < fd_log_n[d]; i++)
    if (fd_log_code[d][i] != exp_event(scen, 0, i)) ok = 1'b0;
  if (!ok) begin
    s = "";
    for (int i = 0; i < fd_log_n[d] && i < FD_LOG_N; i++) s = {s, $sformatf(" %0d", fd_log_code[d][i])};
    $display("  dom %0d expected codes %0d %0d %0d (0 = none), seen:%s", d, exp_event(scen, 0, 0),
             exp_event(scen, 0, 1), exp_event(scen, 0, 2), s);
  end
  check(ok, $sformatf("%s: dom %0d event log matches the sequence model", what, d));
endtask

// =============================================================================
// Cluster context from the pins
// =============================================================================
// The core flags and off levels of the decision model are followed from the
// pins, with the domain pins standing for the sequencer's awake and down
// levels, and the cluster rule of the model is applied to them. The wake of
// each L2 is its DOM_ON bit, followed at the APB pins, or the wake of one of
// its cores. No pin tells an L2 in RUN from one in N_HOLD, so its RUN is read
// from the sequencer state that DOM_STATE reports.
logic [   N_CORE-1:0] fd_flag;
logic [   N_CORE-1:0] fd_down_q;
logic [   N_CORE-1:0] fd_off;
logic [N_CLUSTER-1:0] fd_cluster;
logic [N_CLUSTER-1:0] fd_l2_on;
logic [N_CLUSTER-1:0] fd_l2_on_nxt;
logic [N_CLUSTER-1:0] fd_l2_wake;
logic [N_CLUSTER-1:0] fd_l2_run;

always @(posedge i_clk) begin
  logic awake;
  logic down;
  logic woken;
  logic accept;
  #1;
  fd_l2_on   = fd_l2_on_nxt;
  fd_l2_wake = fd_l2_on;
  for (int c = 0; c < N_CORE; c++) begin
    awake = o_dom_clk_en[c] && o_dom_rst_n[c] && !o_dom_iso[c] && dom_pg[c];
    down  = dom_is_off(c);
    woken = i_core_irq[c] || (c == DOM_CORE0 && i_ext_wake);
    if (i_rst_n !== 1'b1) begin
      fd_flag[c]   = 1'b0;
      fd_off[c]    = 1'b0;
      fd_down_q[c] = 1'b0;
    end else begin
      fd_flag[c]   = im_core_flag(fd_flag[c], i_core_idle[c], awake, woken);
      fd_off[c]    = im_core_off(woken, down, fd_down_q[c]);
      fd_down_q[c] = down;
    end
    if (woken || (awake && !i_core_idle[c])) fd_l2_wake[c/CORES_PER_CLUSTER] = 1'b1;
  end
  for (int k = 0; k < N_CLUSTER; k++)
    fd_l2_run[k] = (int'(u_harness.u_dut.dom_state[DOM_L2_0+k]) == SEQ_RUN);
  if (i_rst_n !== 1'b1) fd_cluster = '0;
  else fd_cluster = im_cluster_idle(fd_flag, fd_off, fd_cluster, fd_l2_wake, fd_l2_run);

  // DOM_ON writes reach the register output in the next cycle
  accept = i_psel && o_pready && i_pwrite && !o_pslverr;
  if (i_rst_n !== 1'b1) fd_l2_on_nxt = '0;
  if (accept && int'(i_paddr) == R_DOM_ON)
    fd_l2_on_nxt = fd_l2_on_nxt | i_pwdata[DOM_L2_0+:N_CLUSTER];
  if (accept && int'(i_paddr) == R_DOM_OFF)
    fd_l2_on_nxt = fd_l2_on_nxt & ~i_pwdata[DOM_L2_0+:N_CLUSTER];
end

function automatic logic fd_cluster_idle(input int k);
  return fd_cluster[k];
endfunction

// Waits for domain d to reach off, failing with its DOM_STATE if it does not
task automatic fd_expect_off(input int d, input int max_cycles, input string what);
  int spent;
  int st;
  wait_off(d, max_cycles, spent);
  check(dom_is_off(d), $sformatf("%s: dom %0d reaches off within %0d cycles", what, d, max_cycles));
  if (!dom_is_off(d)) begin
    read_dom_state(d, st);
    $display("  dom %0d DOM_STATE %0d after %0d cycles", d, st, spent);
  end else begin
    measure($sformatf("%s_dom%0d_off_cycles", what, d), spent);
  end
endtask

// =============================================================================
// Test: cluster_unstarted
// =============================================================================
// Boot brings up core 0 and L2 0, and cores 1 to 3 are never started. In
// always mode core 0 idles and powers off. Its cluster then holds one idle
// core and three cores that have been off since boot, so L2 0 takes its
// decision (wait 0) and powers off. With pkg set, the I/O domain is
// released and package sleep is permitted, so the LLC and the fabric follow
// and the control clock stops. An interrupt of core 0 then wakes the
// package.
task automatic fd_unstarted(input logic pkg, input string what);
  int          idle_at;
  int          stop_at;
  int          r0;
  int          spent;
  logic [31:0] status;
  logic [15:0] wait_exp;

  wait_boot(what);
  if (pkg) begin
    pkg_setup();
    reg_wr(R_IRQ_STATUS, 32'h3FF);
  end else begin
    set_modes(MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS);
  end
  reg_wr(R_LOG_CTRL, 32'h1);
  wait_cycles(20);
  check(!fd_cluster_idle(0), $sformatf("%s: model gives cluster 0 busy while core 0 runs", what
        ));

  // Core 0 idles, cores 1 to 3 stay off
  rec_clear_all();
  core_enter_wfi(16'h0001, idle_at);
  fd_expect_off(DOM_CORE0, 3000, what);
  check(dom_is_off(1) && dom_is_off(2) && dom_is_off(3), $sformatf(
        "%s: cores 1 to 3 stay off", what));
  check(fd_cluster_idle(0), $sformatf(
        "%s: model gives cluster 0 idle with core 0 idle and cores 1 to 3 never started", what));
  wait_exp = mdl_mode_wait(MODE_ALWAYS, 16'h40, 1'b0);
  check_eq($sformatf("%s: model wait of the cluster decision in mode 1", what), 0, wait_exp);

  // L2 0 takes its decision and powers off
  fd_expect_off(DOM_L2_0, 20000, what);
  if (!dom_is_off(DOM_L2_0)) return;
  compare_steps(DOM_CORE0, 0, KIND_CORE, SC_ENTRY, 0, 1'b0, {what, ", core 0 entry"});
  compare_steps(DOM_L2_0, 0, KIND_L2, SC_ENTRY, 0, 1'b0, {what, ", L2 0 entry"});
  check(rec_find(DOM_L2_0, 0, ST_CLK_0, 0) > rec_find(DOM_CORE0, 0, ST_CLK_0, 0), $sformatf(
        "%s: L2 0 gates its clock only after core 0", what));
  check(rec_ticks_between(DOM_L2_0, ST_CLK_0, 0, ST_CLK_1, 0) <= 1, $sformatf(
        "%s: L2 0 passes its clock-gated step with the model wait of 0 ticks", what));
  check_eq($sformatf("%s: L2 0 saved once", what), 1, dom_saves[DOM_L2_0]);

  if (!pkg) begin
    fd_log_pop();
    fd_log_expect(DOM_CORE0, SC_ENTRY, what);
    fd_log_expect(DOM_L2_0, SC_ENTRY, what);
    wait_cycles(200);
    check(dom_is_off(DOM_L2_0) && dom_is_off(DOM_CORE0), $sformatf(
          "%s: core 0 and L2 0 stay off with no wake", what));
    return;
  end

  // LLC, fabric, then package sleep
  fd_expect_off(DOM_LLC, 20000, what);
  fd_expect_off(DOM_FABRIC, 20000, what);
  check(all_dom_off(), $sformatf("%s: every domain off", what));
  pkg_wait_stop(20000, stop_at);
  check(stop_at > 0, $sformatf("%s: the package sleeps and the control clock stops", what));
  if (stop_at < 0) return;

  // Interrupt of core 0 wakes the package
  wait_free(200);
  pkg_raise(WS_IRQ, 0);
  pkg_wait_target(WS_IRQ, 0, 40000, spent);
  check(dom_running(DOM_CORE0), $sformatf("%s: core 0 runs after its interrupt", what));
  wait_cycles(10);
  i_core_irq[0] = 1'b0;
  wait_cycles(10);
  reg_rd(R_PKG_STATUS, status);
  check_eq($sformatf("%s: PKG_STATUS counts one package entry", what), 1, status[31:16]);
  reg_wr(R_PKG_CTRL, 32'h0);
endtask

task automatic t_cluster_unstarted();
  fd_unstarted(1'b0, "cluster_unstarted");
endtask

task automatic t_cluster_unstarted_pkg();
  fd_unstarted(1'b1, "cluster_unstarted_pkg");
endtask

// =============================================================================
// Test: cluster_half_started
// =============================================================================
// Cores 4 and 5 of cluster 1 are started and cores 6 and 7 never are. With
// core 4 off and core 5 running, the cluster is not idle and L2 1 stays in
// RUN. Once core 5 is off too, L2 1 powers off. An interrupt of core 6, which
// has never run, then ends the cluster event: L2 1 comes up before it. When
// core 6 idles in its turn, L2 1 powers off again under three cores that are
// off.
task automatic t_cluster_half_started();
  int         idle_at;
  int         r0;
  int         spent;
  int         st;
  string      what;
  what = "cluster_half_started";
  wait_boot(what);
  set_modes(MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS);
  reg_wr(R_LOG_CTRL, 32'h1);
  wake_cores(16'h0030, what);
  check(dom_running(DOM_L2_0 + 1), $sformatf("%s: L2 1 runs under cores 4 and 5", what));
  check(dom_is_off(6) && dom_is_off(7), $sformatf("%s: cores 6 and 7 stay off", what));

  // Core 4 off, core 5 running
  core_enter_wfi(16'h0010, idle_at);
  fd_expect_off(4, 3000, what);
  check(!fd_cluster_idle(1), $sformatf("%s: model gives cluster 1 busy while core 5 runs", what
        ));
  wait_cycles(3000);
  check(dom_running(DOM_L2_0 + 1), $sformatf("%s: L2 1 stays running while core 5 runs", what));
  read_dom_state(DOM_L2_0 + 1, st);
  check_eq($sformatf("%s: DOM_STATE of L2 1 reads RUN while core 5 runs", what), SEQ_RUN, st);

  // Core 5 off, L2 1 follows
  rec_clear_all();
  core_enter_wfi(16'h0020, idle_at);
  fd_expect_off(5, 3000, what);
  check(fd_cluster_idle(1), $sformatf(
        "%s: model gives cluster 1 idle with cores 4 and 5 off and 6 and 7 never started", what));
  fd_expect_off(DOM_L2_0 + 1, 20000, what);
  if (!dom_is_off(DOM_L2_0 + 1)) return;
  compare_steps(DOM_L2_0 + 1, 0, KIND_L2, SC_ENTRY, 0, 1'b0, {what, ", L2 1 entry"});
  check(rec_find(DOM_L2_0 + 1, 0, ST_CLK_0, 0) > rec_find(5, 0, ST_CLK_0, 0), $sformatf(
        "%s: L2 1 gates its clock only after core 5", what));

  // Core 6 woken for the first time
  rec_clear_all();
  raise_irq(6, r0);
  wait_running_mask(N_DOM'(1) << 6, 3000, spent);
  check(dom_running(6), $sformatf("%s: core 6 runs after its interrupt", what));
  measure("cluster_half_started_core6_exit_cycles", cyc - r0);
  check(rec_find(6, 0, ST_SEG_ON, 0) >= rec_find(DOM_L2_0 + 1, 0, ST_PG, 0), $sformatf(
        "%s: core 6 switch-on starts only after L2 1 power good", what));
  compare_steps(DOM_L2_0 + 1, 0, KIND_L2, SC_EXIT, 0, 1'b1, {what, ", L2 1 exit"});
  wait_cycles(8);
  i_core_irq[6] = 1'b0;
  wait_cycles(20);
  check(dom_running(DOM_L2_0 + 1) && dom_running(6), $sformatf(
        "%s: L2 1 and core 6 stay running once the interrupt falls", what));
  check(dom_is_off(4) && dom_is_off(5) && dom_is_off(7), $sformatf(
        "%s: cores 4, 5 and 7 stay off", what));

  // Core 6 idles with the other three off
  rec_clear_all();
  core_enter_wfi(16'h0040, idle_at);
  fd_expect_off(6, 3000, what);
  fd_expect_off(DOM_L2_0 + 1, 20000, what);
  if (dom_is_off(DOM_L2_0 + 1))
    compare_steps(DOM_L2_0 + 1, 0, KIND_L2, SC_ENTRY, 0, 1'b0, {what, ", L2 1 second entry"});
endtask

// =============================================================================
// Test: dvfs_table_wake
// =============================================================================
// Cluster 1 is off with PLL 1 at word 0x080 and rail 1 at its floor of
// 0x30. Firmware rewrites the table of PLL 1 so that the running word 0x080
// needs 0x61, which the firmware rules permit with the domains of the PLL
// off. Core 4 is then woken. Neither L2 1 nor core 4 may have its clock
// enabled while rail 1 is below the need of the word PLL 1 runs at, in the
// table as written, and the wake ends with PLL 1 at the word of P-state 0
// of the new table (0x040) and rail 1 at its need (0x40).
function automatic int fd_need(input int p, input logic [FREQ_W-1:0] w);
  for (int e = 0; e < N_PSTATE; e++) if (tbl_word_u[p][e] >= w) return int'(tbl_vid_u[p][e]);
  return int'(tbl_vid_u[p][N_PSTATE-1]);
endfunction

task automatic t_dvfs_table_wake();
  int                idle_at;
  int                spent;
  int                r0;
  int                n_bad;
  int                n_clk;
  int                need;
  logic [FREQ_W-1:0] run_word;
  string             what;
  what = "dvfs_table_wake";
  wait_boot(what);
  set_modes(MODE_FIXED, MODE_ALWAYS, MODE_FIXED, MODE_FIXED);
  cluster_up(1, what);
  core_enter_wfi(16'h00F0, idle_at);
  fd_expect_off(DOM_L2_0 + 1, 20000, what);
  check(o_pll_en[PLL_CL0+1], $sformatf("%s: PLL 1 stays enabled with cluster 1 off", what));

  // P-state 0 of the reset table for PLL 1, rail 1 to its floor
  for (int p = 0; p < N_PLL; p++) pst_req[p] = 3'd4;
  pst_req[PLL_CL0+1] = 3'd0;
  pstate_write(what);
  wait_pll_word(PLL_CL0 + 1, 12'h080, 4000, spent);
  check(o_pll_freq[PLL_CL0+1] == 12'h080, $sformatf("%s: PLL 1 moves to word 0x080", what));
  spent = 0;
  while ((rail_vout[RAIL_CL0+1] != 8'h30 || o_rail_req[RAIL_CL0+1]) && spent < 4000) begin
    wait_cycles(1);
    spent++;
  end
  check_eq($sformatf("%s: rail 1 settles at its floor", what), 8'h30, rail_vout[RAIL_CL0+1]);
  check_eq($sformatf("%s: PLL 1 runs word 0x080", what), 12'h080, pll_freq_out[PLL_CL0+1]);

  // New table of PLL 1 with cluster 1 off
  reg_wr(R_PSTATE_TBL + 32 * (PLL_CL0 + 1), {8'h00, 8'h40, 4'h0, 12'h040});
  for (int e = 1; e < N_PSTATE; e++)
    reg_wr(R_PSTATE_TBL + 32 * (PLL_CL0 + 1) + 4 * e,
           {8'h00, 8'(8'h60 + e), 4'h0, 12'(12'h100 + 12'h020 * (e - 1))});
  check_eq($sformatf("%s: need of word 0x080 in the new table", what), 8'h61,
           fd_need(PLL_CL0 + 1, 12'h080));

  // Wake of core 4 fifty cycles after the last write
  wait_cycles(50);
  raise_irq(4, r0);
  n_bad = 0;
  n_clk = 0;
  spent = 0;
  while (!dom_running(4) && spent < 20000) begin
    @(posedge i_clk);
    #1;
    spent++;
    for (int i = 0; i < 2; i++) begin
      int d;
      d = (i == 0) ? DOM_L2_0 + 1 : 4;
      if (o_dom_clk_en[d]) begin
        n_clk++;
        run_word = pll_freq_out[PLL_CL0+1];
        need     = fd_need(PLL_CL0 + 1, run_word);
        if (int'(rail_vout[RAIL_CL0+1]) < need) begin
          if (n_bad == 0)
            check(1'b0, $sformatf(
                  "%s: dom %0d clocked, PLL 1 runs 0x%03h (need 0x%02h), rail 1 at 0x%02h", what, d,
                  run_word, 8'(need), rail_vout[RAIL_CL0+1]));
          n_bad++;
        end
      end
    end
  end
  check(dom_running(4), $sformatf("%s: core 4 runs after its interrupt", what));
  measure("dvfs_table_wake_exit_cycles", cyc - r0);
  check_eq($sformatf("%s: clocked cycles of L2 1 and core 4 below the need of the running word (%0d clocked)",
                     what, n_clk), 0, n_bad);
  i_core_irq[4] = 1'b0;

  // Settled at P-state 0 of the new table
  wait_pll_word(PLL_CL0 + 1, 12'h040, 8000, spent);
  check_eq($sformatf("%s: PLL 1 ends at word 0x040", what), 12'h040, o_pll_freq[PLL_CL0+1]);
  wait_cycles(2000);
  check_eq($sformatf("%s: PLL 1 runs word 0x040", what), 12'h040, pll_freq_out[PLL_CL0+1]);
  check_eq($sformatf("%s: rail 1 ends at the need of 0x040", what), 8'h40, rail_vout[RAIL_CL0+1]);
endtask

// =============================================================================
// Test: est_be_storm
// =============================================================================
// At 480 control cycles per tick, every core is woken and then idles and
// wakes without pause in moving-average mode with an infinite fallback, so
// every entry asks the shared datapath for a break-even chain. Weights are
// 0 and every leakage entry is 1, so a window of 16 ticks carries exactly
// the leakage of the 23 powered domains. Each window must add that energy to
// PKG_ENERGY, report its power in PKG_POWER and give the capping loop one
// step, whose fraction follows the capping model.
localparam int FD_STORM_REF_HALF = 20840;
localparam int FD_LIMIT = 10;
localparam int FD_KP = 12'h010;
localparam int FD_KI = 12'h010;

logic             fd_storm_on;
int               fd_irq_at    [N_CORE];
logic [N_CORE-1:0] fd_clk_q;
int               fd_storm_wakes;
int               fd_pwr_bad;
logic [N_DOM-1:0] fd_powered;

initial begin
  fd_storm_on    = 1'b0;
  fd_storm_wakes = 0;
end

// Storm driver. A core enters WFI as soon as it executes, its interrupt
// rises 2 to 4 cycles after its clock stops and falls once it runs out of
// WFI.
always @(posedge i_clk) begin
  #1;
  if (fd_storm_on) begin
    for (int c = 0; c < N_CORE; c++) begin
      if (fd_clk_q[c] && !o_dom_clk_en[c]) fd_irq_at[c] = cyc + 2 + $urandom_range(2);
      if (fd_irq_at[c] >= 0 && cyc >= fd_irq_at[c]) begin
        i_core_irq[c] = 1'b1;
        fd_irq_at[c]  = -1;
        fd_storm_wakes++;
      end
      if (i_core_irq[c] && dom_running(c) && !i_core_idle[c]) i_core_irq[c] = 1'b0;
      core_wfi[c] = !i_core_irq[c] && core_executing[c];
    end
    for (int d = 0; d < N_DOM; d++) if (dom_is_off(d) == fd_powered[d]) fd_pwr_bad++;
  end
  fd_clk_q = o_dom_clk_en[N_CORE-1:0];
end

task automatic fd_read_energy(output longint unsigned e);
  logic [31:0] lo;
  logic [31:0] hi;
  reg_rd(R_PKG_ENERGY_LO, lo);
  reg_rd(R_PKG_ENERGY_HI, hi);
  e = {hi, lo};
endtask

// Polls PKG_ENERGY until it moves from last
task automatic fd_wait_change(input longint unsigned last, input int max_cycles,
                              output longint unsigned e, output logic moved);
  int n;
  n     = 0;
  moved = 1'b0;
  e     = last;
  while (n < max_cycles && !moved) begin
    wait_cycles(64);
    n += 64;
    fd_read_energy(e);
    moved = (e != last);
  end
endtask

// Waits for harness tick t
task automatic fd_wait_tick(input int t);
  while (model_ticks < t) @(posedge i_clk);
endtask

task automatic t_est_be_storm();
  int                        windows;
  int                        ref_normal;
  int                        n_on;
  int                        frac_exp;
  longint                    p_prev;
  longint unsigned           e_prev;
  longint unsigned           e_now;
  longint unsigned           e_first;
  longint unsigned           due;
  longint unsigned           dom_e;
  int                        t_mid;
  logic                      moved;
  logic [31:0]               data;
  logic [N_SLOT-1:0][63:0]   count;
  pi_step_t                  step;
  string                     what;
  what = "est_be_storm";
`ifdef VERILATOR
  windows = 20;
`else
  windows = 3;
`endif
  note($sformatf("%s: %0d windows of 16 ticks at 480 cycles per tick", what, windows));
  if (!$test$plusargs("WATCHDOG=")) wd_limit = wd_limit + 24 * 16 * (windows + 4);

  wait_boot(what);

  // Moving average, infinite fallback and a break-even far above any
  // storm event
  be_commit(coef(32'h800, 32'h100, 32'h200, 32'h10, 32'h8889, 1000),
            coef(32'h4000, 32'h100, 32'h100, 32'h40, 32'h8889, 1000));
  set_fallback(8'h00);
  set_modes(MODE_MAVG, MODE_MAVG, MODE_MAVG, MODE_MAVG);

  // Weights 0, every leakage entry 1, window code 0
  for (int a = 0; a < 8; a++) reg_wr(R_ACT_WEIGHT + 4 * a, 32'h0);
  for (int a = 0; a < 256; a++) reg_wr(R_LEAK + 4 * a, 32'h1);
  reg_wr(R_EST_CTRL, 32'h0);

  // Capping on the package power with no PLL capped
  reg_wr(R_CAP_LIMIT, 32'(FD_LIMIT));
  reg_wr(R_CAP_PI, {4'h0, 12'(FD_KI), 4'h0, 12'(FD_KP)});
  reg_wr(R_CAP_STEP, 32'h0010_0000);

  // The first window after reset has the reset code of 1024 ticks, so it
  // runs out at the bench's fast tick before the tick slows to 480 cycles.
  fd_read_energy(e_prev);
  fd_wait_change(e_prev, 1100 * tick_cycles(), e_now, moved);
  check(moved, $sformatf("%s: PKG_ENERGY advances at the end of window 0", what));
  if (!moved) return;
  ref_normal = ref_half;
  ref_half   = FD_STORM_REF_HALF;
  wait_cycles(4 * 480);
  check_eq($sformatf("%s: control cycles per tick", what), 480, tick_cycles());

  // Every core woken and running
  wake_cores(16'hFFFE, what);
  fd_powered = '0;
  for (int d = 0; d < N_DOM; d++) fd_powered[d] = !dom_is_off(d);
  n_on = $countones(fd_powered);
  check_eq($sformatf("%s: domains powered (all but the GPU and NPU)", what), 23, n_on);

  // The storm. PKG_ENERGY is then read in the middle of every window, eight
  // ticks after the first update seen, and the window after that update is
  // let through before any check.
  fd_pwr_bad = 0;
  for (int c = 0; c < N_CORE; c++) fd_irq_at[c] = -1;
  fd_clk_q    = o_dom_clk_en[N_CORE-1:0];
  fd_storm_on = 1'b1;
  fd_read_energy(e_prev);
  fd_wait_change(e_prev, 3 * 16 * 480, e_now, moved);
  check(moved, $sformatf("%s: PKG_ENERGY advances in the first window of the storm", what));
  if (!moved) begin
    fd_storm_on = 1'b0;
    ref_half    = ref_normal;
    return;
  end
  t_mid = model_ticks + 8 + 16;
  fd_wait_tick(t_mid);
  fd_read_energy(e_prev);

  // Energy due per window from the estimation model
  count = '0;
  count[SLOT_LEAK] = 64'd16;
  dom_e = mdl_dom_energy(count, '0, 16'h1);
  due   = longint'(n_on) * dom_e;
  check_eq($sformatf("%s: model energy of a window", what), 368, due);

  // Capping loop from the strobe of the next window
  reg_wr(R_CAP_CTRL, 32'h0000_0001);
  frac_exp = FRAC_MAX;
  p_prev   = -1;
  e_first  = e_prev;
  for (int w = 0; w < windows; w++) begin
    fd_wait_tick(t_mid + 16 * (w + 1));
    fd_read_energy(e_now);
    check_eq($sformatf("%s: window %0d adds the leakage of 23 domains for 16 ticks", what, w), due,
             e_now - e_prev);
    reg_rd(R_PKG_POWER, data);
    check_eq($sformatf("%s: PKG_POWER of window %0d", what, w), mdl_pkg_power(due, 0), data);
    step     = mdl_pi_step(longint'(mdl_pkg_power(due, 0)), FD_LIMIT, FD_KP, FD_KI, 0, frac_exp,
                           p_prev, 1'b0);
    frac_exp = step.frac_new;
    p_prev   = step.pc;
    reg_rd(R_CAP_STATUS, data);
    check_eq($sformatf("%s: CAP_STATUS.FRAC after the step of window %0d", what, w), frac_exp,
             data[15:0]);
    e_prev = e_now;
  end
  measure("est_be_storm_wakes", fd_storm_wakes);
  measure("est_be_storm_energy", int'(e_prev - e_first));
  check_eq($sformatf("%s: cycles in which a domain changed its power", what), 0, fd_pwr_bad);

  fd_storm_on = 1'b0;
  reg_wr(R_CAP_CTRL, 32'h0000_0F00);
  i_core_irq = '0;
  core_wfi   = '0;
  ref_half   = ref_normal;
endtask
