// =============================================================================
// tests_dvfs.svh : P-state changes against idle entries and exits
// =============================================================================

// =============================================================================
// Helpers
// =============================================================================
logic [N_PLL-1:0][PSTATE_W-1:0] pst_req;

function automatic logic [FREQ_W-1:0] pst_word(input int p, input int e);
  return tbl_word_u[p][e];
endfunction

task automatic pstate_write(input string what);
  logic [31:0] data;
  data = '0;
  for (int p = 0; p < N_PLL; p++) data[4*p+:PSTATE_W] = pst_req[p];
  reg_wr(R_PSTATE_REQ, data);
endtask

// Waits until PLL p runs at word w with no update open
task automatic wait_pll_word(input int p, input logic [FREQ_W-1:0] w, input int max_cycles,
                             output int spent);
  spent = 0;
  while (!(o_pll_freq[p] == w && !o_pll_update[p] && i_pll_lock[p] && o_pll_en[p])
         && spent < max_cycles) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
endtask

// Fixed delay mode in every cluster, with the given wait in ticks
task automatic set_fixed_wait(input int ticks);
  reg_wr(R_POLICY_DELAY, {16'h0080, 16'(ticks)});
  set_modes(MODE_FIXED, MODE_FIXED, MODE_FIXED, MODE_FIXED);
endtask

// Order of the first rail request and PLL update seen on a rail after a
// P-state write; -1 for none
int dvfs_rail_at;
int dvfs_rail_vid;
int dvfs_pll_at;
logic dvfs_watch;

task automatic watch_order(input int r, input int p);
  dvfs_rail_at  = -1;
  dvfs_pll_at   = -1;
  dvfs_rail_vid = -1;
  while (dvfs_watch) begin
    @(posedge i_clk);
    #1;
    if (dvfs_rail_at < 0 && o_rail_req[r]) begin
      dvfs_rail_at  = cyc;
      dvfs_rail_vid = int'(o_rail_vid[r]);
    end
    if (dvfs_pll_at < 0 && o_pll_update[p]) dvfs_pll_at = cyc;
  end
endtask

// =============================================================================
// Test: dvfs_flush_{cl,unc}_{up,down}
// =============================================================================
// All four cores of cluster 1 idle in always mode with about 400 dirty lines
// in L2 1, flushed at one line per 8 clocked cycles. Once a quarter of the
// lines have gone, the P-state of the cluster PLL (or of the uncore PLL)
// moves from 1 to 7 (up) or from 7 to 1 (down). The L2 model flushes only
// while its PLL is locked, each lock takes 400 cycles, and the flush
// progress timeout is 256 cycles, so a watchdog that did not pause for the
// relock would fire. Expected: the flush completes and L2 1 reaches off
// without a flush timeout, the rail request comes before the PLL update on
// the way up and after it on the way down, and the rail checker holds.
task automatic t_dvfs_flush(input logic uncore, input logic up);
  string       what;
  int          p;
  int          r;
  int          idle_at;
  int          spent;
  int          start_lines;
  int          lines0;
  int          from;
  int          to;
  logic [31:0] data;
  string       pll_name;
  string       dir_name;
  pll_name = "cl";
  dir_name = "down";
  if (uncore) pll_name = "unc";
  if (up) dir_name = "up";
  what = {"dvfs_flush_", pll_name, "_", dir_name};
  p    = uncore ? PLL_UNCORE : PLL_CL0 + 1;
  r    = uncore ? RAIL_SOC : RAIL_CL0 + 1;
  from = up ? 1 : 7;
  to   = up ? 7 : 1;
  wait_boot(what);
  reg_wr(R_DVFS_CTRL, 32'h0000_0040);
  llc_follow_on = 1'b0;
  note($sformatf("%s: LLC follow off, so the uncore word is its own request", what));
  for (int k = 0; k < N_PLL; k++) pst_req[k] = 3'd4;
  pst_req[p] = 3'(from);
  pstate_write(what);
  cluster_up(1, what);
  wait_pll_word(p, pst_word(p, from), 4000, spent);
  check(spent < 4000, $sformatf("%s: PLL %0d at P-state %0d before the flush", what, p, from));

  // Dirty lines, slow flush, slow lock
  l2_dirty_lines[1]  = 16'd1;
  l2_dirty_cycles[1] = 16'd2;
  l2_dirty_max[1]    = DIRTY_W'(400);
  l2_dirty_en[1]     = 1'b1;
  wait_cycles(900);
  l2_dirty_en[1]     = 1'b0;
  l2_flush_lines[1]  = 16'd1;
  l2_flush_cycles[1] = 16'd8;
  l2_pll_gate        = 1'b1;
  for (int k = 0; k < N_PLL; k++) pll_lock_cycles[k] = 16'd400;
  reg_wr(R_TIMEOUT0, {16'h0010, 16'h0100});
  set_modes(MODE_NEVER, MODE_ALWAYS, MODE_NEVER, MODE_NEVER);
  seqmon_start(what);
  core_enter_wfi(16'h00F0, idle_at);

  // P-state change a quarter into the flush
  spent = 0;
  while (!o_l2_flush_req[1] && spent < 4000) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  check(o_l2_flush_req[1] === 1'b1, $sformatf("%s: L2 1 starts its flush", what));
  start_lines = int'(l2_dirty[1]);
  lines0      = int'(l2_flushed[1]);
  check(start_lines > 100, $sformatf("%s: %0d dirty lines at the flush start", what, start_lines));
  while (int'(l2_flushed[1]) - lines0 < start_lines / 4 && o_l2_flush_req[1]) wait_cycles(1);
  check(o_l2_flush_req[1] === 1'b1, $sformatf("%s: flush still running at the P-state write", what)
        );
  pst_req[p]  = 3'(to);
  dvfs_watch  = 1'b1;
  fork
    watch_order(r, p);
    begin
      pstate_write(what);
      wait_off(DOM_L2_0 + 1, 30000, spent);
      dvfs_watch = 1'b0;
    end
  join
  check(dom_is_off(DOM_L2_0 + 1), $sformatf("%s: L2 1 reaches off after the flush", what));
  check_eq($sformatf("%s: every dirty line flushed", what), start_lines,
           int'(l2_flushed[1]) - lines0);
  check(dvfs_pll_at >= 0, $sformatf("%s: PLL %0d updated during the flush", what, p));
  if (up) begin
    check(dvfs_rail_at >= 0 && dvfs_rail_at < dvfs_pll_at, $sformatf(
          "%s: rail %0d raised (cycle %0d) before the PLL update (cycle %0d)", what, r,
          dvfs_rail_at, dvfs_pll_at));
    check(dvfs_rail_vid >= int'(tbl_vid_u[p][to]), $sformatf(
          "%s: rail request VID 0x%0h covers P-state %0d", what, dvfs_rail_vid, to));
  end else begin
    check(dvfs_rail_at < 0 || dvfs_rail_at > dvfs_pll_at, $sformatf(
          "%s: rail %0d lowered (cycle %0d) only after the PLL update (cycle %0d)", what, r,
          dvfs_rail_at, dvfs_pll_at));
  end
  reg_rd(R_DOM_FAULT, data);
  check_eq($sformatf("%s: no domain faulted", what), 32'h0, data);

  // Cluster back up at the new P-state, then the log
  l2_pll_gate = 1'b0;
  cluster_up(1, what);
  wait_pll_word(p, pst_word(p, to), 6000, spent);
  check(spent < 6000, $sformatf("%s: PLL %0d completes the request for P-state %0d", what, p, to));
  seqmon_finish(what, 6000);
endtask

// Follow word: the fastest cluster word among the clusters on, limited to
// the word of entry 7 of the uncore table
function automatic logic [FREQ_W-1:0] follow_word(input logic [3:0] on);
  logic [FREQ_W-1:0] w;
  w = '0;
  for (int c = 0; c < N_CLUSTER; c++) if (on[c] && pst_word(c, pst_req[c]) > w) w = pst_word(c, pst_req[c]);
  if (w > pst_word(PLL_UNCORE, N_PSTATE - 1)) w = pst_word(PLL_UNCORE, N_PSTATE - 1);
  return w;
endfunction

// =============================================================================
// Test: dvfs_llc_follow
// =============================================================================
// With LLC_FOLLOW set, the uncore word must be the largest word of the
// cluster PLLs that have a domain not off, limited to the uncore's entry 7
// word, and at least the uncore's own request. Clusters change P-state,
// clock gate and power gate in turn.
task automatic llc_expect(input string what, input int own, input logic [3:0] on,
                          input int spent_max);
  logic [FREQ_W-1:0] w;
  int                spent;
  w = follow_word(on);
  if (pst_word(PLL_UNCORE, own) > w) w = pst_word(PLL_UNCORE, own);
  wait_pll_word(PLL_UNCORE, w, spent_max, spent);
  check_eq($sformatf("%s: uncore PLL word follows the fastest cluster (clusters on %b)", what, on),
           w, o_pll_freq[PLL_UNCORE]);
  wait_cycles(200);
  check_eq($sformatf("%s: uncore PLL word stays there", what), w, o_pll_freq[PLL_UNCORE]);
endtask

task automatic t_dvfs_llc_follow();
  string what;
  int    idle_at;
  int    spent;
  what = "dvfs_llc_follow";
  wait_boot(what);
  for (int k = 0; k < N_PLL; k++) pst_req[k] = 3'd0;
  pst_req[0] = 3'd2;
  pstate_write(what);
  llc_expect("cluster 0 at P2", 0, 4'b0001, 4000);

  set_modes(MODE_NEVER, MODE_NEVER, MODE_ALWAYS, MODE_NEVER);
  pst_req[1] = 3'd6;
  pstate_write(what);
  cluster_up(1, what);
  llc_expect("cluster 1 up at P6", 0, 4'b0011, 4000);

  core_enter_wfi(16'h00F0, idle_at);
  wait_cycles(600);
  check(!o_dom_clk_en[DOM_L2_0+1] && !dom_is_off(DOM_L2_0 + 1),
        "cluster 1 clock gated in mode never, not off");
  llc_expect("cluster 1 clock gated", 0, 4'b0011, 100);

  pst_req[2] = 3'd7;
  pstate_write(what);
  cluster_up(2, what);
  llc_expect("cluster 2 up at P7", 0, 4'b0111, 4000);
  core_enter_wfi(16'h0F00, idle_at);
  wait_off(DOM_L2_0 + 2, 8000, spent);
  check(dom_is_off(DOM_L2_0 + 2), "cluster 2 power gated in always mode");
  llc_expect("cluster 2 off", 0, 4'b0011, 4000);

  wake_cores(16'h00F0, what);
  pst_req[1] = 3'd1;
  pst_req[0] = 3'd5;
  pstate_write(what);
  llc_expect("cluster 0 at P5, cluster 1 at P1", 0, 4'b0011, 4000);
  pst_req[PLL_UNCORE] = 3'd6;
  pstate_write(what);
  llc_expect("uncore request P6 above every cluster", 6, 4'b0011, 4000);

  reg_wr(R_DVFS_CTRL, 32'h0000_0040);
  llc_follow_on = 1'b0;
  pst_req[PLL_UNCORE] = 3'd3;
  pstate_write(what);
  llc_expect("LLC_FOLLOW off: own request only", 3, 4'b0000, 4000);
endtask

// =============================================================================
// Test: dvfs_dr1
// =============================================================================
// Idle P-state 0 enabled on PLL 1, cluster 1 in fixed delay mode with a long
// wait. While cores 4 to 7 and L2 1 are clock gated in their pre-flush wait
// the PLL must not relock and the rail must not move, and a wake must reach
// its clock enable within 6 cycles. Once the waits end and the cluster is
// off or past the wait, the PLL drops to its idle word.
task automatic t_dvfs_dr1();
  string       what;
  int          idle_at;
  int          spent;
  int          p;
  int          at;
  int          worst;
  int          relocks;
  int          moves;
  logic [31:0] data;
  what = "dvfs_dr1";
  wait_boot(what);
  cluster_up(1, what);
  for (int k = 0; k < N_PLL; k++) pst_req[k] = 3'd4;
  pstate_write(what);
  reg_wr(R_IDLE_PSTATE, 32'h0000_0080);
  set_fixed_wait(16'h0200);
  wait_cycles(200);
  relocks = int'(pll_relocks[1]);
  moves   = int'(rail_moves[RAIL_CL0+1]);
  worst   = 0;
  seqmon_start(what);
  for (int i = 0; i < 4; i++) begin
    core_enter_wfi(16'h00F0, idle_at);
    spent = 0;
    while (o_dom_clk_en[DOM_L2_0+1] && spent < 3000) begin
      @(posedge i_clk);
      #1;
      spent++;
    end
    check(!o_dom_clk_en[DOM_L2_0+1], $sformatf("%s: L2 1 clock gated in its wait", what));
    wait_cycles(300 + 41 * i);
    raise_irq(4 + i, p);
    wait_clk_en(4 + i, 50, at);
    if (at - p > worst) worst = at - p;
    wait_running_mask(N_DOM'(1) << (4 + i), 200, spent);
    wait_cycles(5);
    i_core_irq[4+i] = 1'b0;
    for (int c = 4; c < 8; c++) i_core_irq[c] = 1'b1;
    wait_running_mask(N_DOM'(16'h00F0), 400, spent);
    wait_cycles(5);
    i_core_irq = '0;
    wait_cycles(20);
  end
  measure("dvfs_dr1_wake_cycles", worst);
  check_le("DR1: wake from the pre-flush wait with the idle P-state enabled, clock enable within 6 cycles",
           6, worst);
  check_eq("DR1: no relock of PLL 1 while its domains wait clock gated", relocks,
           int'(pll_relocks[1]));
  check_eq("DR1: no regulator move of rail CL1 while its domains wait clock gated", moves,
           int'(rail_moves[RAIL_CL0+1]));

  // Waits run out: the cluster powers off, the PLL takes its idle word
  set_fixed_wait(16'h0004);
  core_enter_wfi(16'h00F0, idle_at);
  wait_off(DOM_L2_0 + 1, 20000, spent);
  check(dom_is_off(DOM_L2_0 + 1), $sformatf("%s: cluster 1 powers off after a short wait", what));
  wait_pll_word(1, pst_word(1, 0), 4000, spent);
  check_eq("DR1: PLL 1 at its idle word once its domains are off", pst_word(1, 0), o_pll_freq[1]);
  reg_rd(R_RAIL_VID0, data);
  note($sformatf("%s: RAIL_VID0 0x%08h with cluster 1 off", what, data));
  cluster_up(1, what);
  wait_pll_word(1, pst_word(1, 4), 4000, spent);
  check(spent < 4000, $sformatf("%s: PLL 1 back at P4 after the wake", what));
  seqmon_finish(what, 6000);
endtask

// =============================================================================
// Test: dvfs_interleave
// =============================================================================
// P-state requests on all seven PLLs interleaved with entries and exits of
// every domain the stimulus can reach (16 cores, 4 L2s, the LLC, GPU common
// and slices, NPU and I/O), including one request written in the cycle in
// which a core's first switch segment turns on, on the rail of that core.
// Each round waits for every PLL with a domain not off to run at its
// requested word within a cycle bound, so a deadlock fails the round.
function automatic logic pll_has_on(input int p);
  for (int d = 0; d < N_DOM; d++) if (dom_pll(d) == p && !dom_is_off(d)) return 1'b1;
  return 1'b0;
endfunction

// Word a PLL must settle at: its request, and for the uncore PLL with
// LLC_FOLLOW set at least the word of every cluster with a domain not off
function automatic logic [FREQ_W-1:0] req_word(input int p);
  logic [FREQ_W-1:0] w;
  logic [       3:0] on;
  w = pst_word(p, pst_req[p]);
  for (int c = 0; c < N_CLUSTER; c++) on[c] = pll_has_on(c);
  if (p == PLL_UNCORE && llc_follow_on && follow_word(on) > w) w = follow_word(on);
  return w;
endfunction

task automatic requests_complete(input string what, input int max_cycles);
  int   spent;
  logic done;
  spent = 0;
  do begin
    done = 1'b1;
    for (int p = 0; p < N_PLL; p++) begin
      if (pll_has_on(p)) begin
        if (!(o_pll_en[p] && i_pll_lock[p] && !o_pll_update[p] && o_pll_freq[p] == req_word(p)))
          done = 1'b0;
      end
    end
    if (!done) wait_cycles(4);
    spent += 4;
  end while (!done && spent < max_cycles);
  if (!done)
    for (int p = 0; p < N_PLL; p++)
    if (pll_has_on(p))
      $display("  PLL %0d: en %b lock %b update %b word 0x%03h, request word 0x%03h", p, o_pll_en[p],
               i_pll_lock[p], o_pll_update[p], o_pll_freq[p], req_word(p));
  check(done, $sformatf("%s: every P-state request completes within %0d cycles", what, max_cycles));
endtask

task automatic t_dvfs_interleave();
  string             what;
  int                idle_at;
  int                spent;
  int                c;
  logic [N_CORE-1:0] m;
  int                rounds;
  what = "dvfs_interleave";
  // Icarus runs the first and the last round only, to keep the suite short
`ifdef VERILATOR
  rounds = 6;
`else
  rounds = 2;
`endif
  wait_boot(what);
  reg_wr(R_DVFS_CTRL, 32'h0000_0040);
  llc_follow_on = 1'b0;
  note("LLC follow off, so every PLL's word is its own request");
  reg_wr(R_POLICY_DELAY, {16'h0002, 16'h0002});
  set_modes(MODE_ALWAYS, MODE_ALWAYS, MODE_FIXED, MODE_ALWAYS);
  for (int k = 0; k < N_PLL; k++) pst_req[k] = 3'd4;
  for (int k = 0; k < N_PLL; k++) pll_lock_cycles[k] = 16'd60;
  wake_cores(16'hFFFE, what);
  reg_wr(R_DOM_ON, 32'h1 << DOM_GPU | 32'h1 << DOM_GPU_S0 | 32'h1 << DOM_GPU_S1 | 32'h1 << DOM_NPU);
  wait_running_mask(N_DOM'(32'h07C0_0000), 4000, spent);
  check(spent < 4000, $sformatf("%s: devices running", what));
  seqmon_start(what);

  for (int i = 0; i < rounds; i++) begin
    int round;
    round = (i == rounds - 1) ? 5 : i;
    // New requests on every PLL, then entries of a changing set of domains
    for (int k = 0; k < N_PLL; k++) pst_req[k] = 3'((round * 3 + k * 5) % N_PSTATE);
    pstate_write(what);
    m = (round == 5) ? 16'hFFFF : 16'hFFFF << (round % 3);
    core_enter_wfi(m, idle_at);
    wait_drain(100);
    if (round % 2 == 0) reg_wr(R_DOM_OFF, 32'h1 << DOM_GPU_S0 | 32'h1 << DOM_GPU_S1 | 32'h1 << DOM_NPU);
    else reg_wr(R_DOM_OFF, 32'h1 << DOM_GPU | 32'h1 << DOM_GPU_S0 | 32'h1 << DOM_GPU_S1 | 32'h1 << DOM_IO);
    wait_drain(300 + 97 * round);
    for (int k = 0; k < N_PLL; k++) pst_req[k] = 3'((round * 5 + k * 3 + 1) % N_PSTATE);
    pstate_write(what);

    // A request in the cycle a core's first segment turns on
    c = 4 * (round % N_CLUSTER) + 1;
    wait_off(c, 8000, spent);
    check(dom_is_off(c), $sformatf("%s round %0d: core %0d off", what, round, c));
    seq_log_drain();
    if (round == 5) begin
      wait_off(DOM_LLC, 12000, spent);
      check(dom_is_off(DOM_LLC), $sformatf("%s: LLC off with every cluster off", what));
    end
    i_core_irq[c] = 1'b1;
    spent = 0;
    while (o_dom_seg_en[c] == '0 && spent < 4000) begin
      @(posedge i_clk);
      #1;
      spent++;
    end
    check(o_dom_seg_en[c] != '0, $sformatf("%s round %0d: core %0d switch-on starts", what, round, c));
    pst_req[dom_pll(c)] = 3'((pst_req[dom_pll(c)] + 3) % N_PSTATE);
    pstate_write(what);
    wait_running_mask(N_DOM'(1) << c, 8000, spent);
    check(dom_running(c), $sformatf("%s round %0d: core %0d reaches running", what, round, c));
    i_core_irq[c] = 1'b0;

    // Exits of everything, then every request must have completed
    seq_log_drain();
    i_core_irq = '1;
    reg_wr(R_DOM_ON, 32'h1 << DOM_GPU | 32'h1 << DOM_GPU_S0 | 32'h1 << DOM_GPU_S1 | 32'h1 << DOM_NPU | 32'h1 << DOM_IO);
    wait_drain(200);
    wait_running_mask(N_DOM'(32'h07FF_FFFF), 12000, spent);
    check(spent < 12000, $sformatf("%s round %0d: every domain running again", what, round));
    seq_log_drain();
    wait_cycles(8);
    i_core_irq = '0;
    requests_complete($sformatf("%s round %0d", what, round), 12000);
  end
  seqmon_finish(what, 6000);
endtask

// =============================================================================
// Test: lat_exit_floor
// =============================================================================
// Power-gated exit of core 5 with cluster 1 off, its rail at the floor and
// PLL 1 at its idle P-state. Each model records the cycles in which a
// handshake waits on it. The test follows the exit's critical path as the
// domain tree orders it: L2 1's segments until its power good, then core
// 5's segments until its power good, then the regulator and PLL until core
// 5's clock is enabled, then core 5's restore, and L2 1's restore while L2 1
// is still isolated. Every cycle in which a model on
// that path is busy is model time, and the rest of the time from the
// interrupt pin to core 5 running is the controller overhead, which must be
// within 40 cycles.
task automatic t_lat_exit_floor();
  string            what;
  int               idle_at;
  int               spent;
  int               p;
  int               total;
  int               busy;
  logic             any;
  logic             clk_seen;
  what     = "lat_exit_floor";
  clk_seen = 1'b0;
  wait_boot(what);
  note(
      "observation: from the cycle in which i_core_irq[5] rises to the first cycle with core 5 clocked, out of reset, not isolated and its quiesce request low");
  set_modes(MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS);
  reg_wr(R_IDLE_PSTATE, 32'h0000_0080);
  for (int k = 0; k < N_RAIL; k++) rail_slew[k] = 16'd2;
  for (int k = 0; k < N_PLL; k++) pll_lock_cycles[k] = 16'd40;
  cluster_up(1, what);
  core_enter_wfi(16'h00F0, idle_at);
  wait_off(DOM_L2_0 + 1, 6000, spent);
  check(dom_is_off(DOM_L2_0 + 1), $sformatf("%s: cluster 1 off", what));
  wait_pll_word(1, pst_word(1, 0), 4000, spent);
  check_eq($sformatf("%s: PLL 1 at its idle word", what), pst_word(1, 0), o_pll_freq[1]);
  spent = 0;
  while ((rail_vout[RAIL_CL0+1] != 8'h30 || rail_busy[RAIL_CL0+1]) && spent < 4000) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  check_eq($sformatf("%s: rail CL1 at its floor", what), 8'h30, rail_vout[RAIL_CL0+1]);
  wait_cycles(20);

  raise_irq(5, p);
  busy = 0;
  while (!dom_running(5) && cyc - p < 5000) begin
    if (!dom_pg[DOM_L2_0+1]) any = dom_seg_busy[DOM_L2_0+1] != '0;
    else if (!dom_pg[5]) any = dom_seg_busy[5] != '0;
    else if (!o_dom_clk_en[5]) any = rail_busy[RAIL_CL0+1] || pll_busy[1];
    else any = dom_restore_busy[5] || (o_dom_iso[DOM_L2_0+1] && dom_restore_busy[DOM_L2_0+1]);
    if (o_dom_clk_en[5] && !clk_seen) begin
      clk_seen = 1'b1;
      note($sformatf("%s: core 5 clock enabled with PLL 1 at word 0x%03h, rail CL1 at VID 0x%02h",
                     what, o_pll_freq[1], rail_vout[RAIL_CL0+1]));
    end
    if (any) busy++;
    @(posedge i_clk);
    #1;
  end
  total = cyc - p;
  check(dom_running(5), $sformatf("%s: core 5 reaches running", what));
  measure("lat_exit_floor_total_cycles", total);
  measure("lat_exit_floor_bfm_cycles", busy);
  measure("lat_exit_floor_last_rail_response_cycles", rail_resp_last[RAIL_CL0+1]);
  measure("lat_exit_floor_last_pll_response_cycles", pll_resp_last[1]);
  measure("lat_exit_floor_overhead_cycles", total - busy);
  check(busy > 0 && busy < total, $sformatf("%s: model time (%0d) inside the exit (%0d)", what,
                                            busy, total));
  check_le("power-gated exit with the rail at its floor and the idle P-state: controller overhead within 40 cycles",
           40, total - busy);
  i_core_irq[5] = 1'b0;
endtask

// =============================================================================
// Test: fault_child_parent
// =============================================================================
// Core 5's switches never open (its acknowledges stay high), so its
// switch-off times out and it is faulted with its switch powered. Cores 4,
// 6 and 7 power off and L2 1 decides to enter in always mode. Expected: the
// fault is logged, and L2 1 never drops a segment enable while a switch
// acknowledge of core 5 is high, for 4000 cycles. Once the switch works
// again it reports off and L2 1 powers off. Firmware then recovers the core
// by setting its DOM_ON bit, which powers the cluster up, and releases it
// with DOM_OFF. Core 5 is still in WFI, so it enters again and the cluster
// powers off once core 5 is off.
task automatic t_fault_child_parent();
  string       what;
  int          idle_at;
  int          spent;
  logic        held;
  logic [31:0] data;
  what = "fault_child_parent";
  wait_boot(what);
  set_modes(MODE_NEVER, MODE_ALWAYS, MODE_NEVER, MODE_NEVER);
  cluster_up(1, what);
  reg_wr(R_TIMEOUT2, {16'h1000, 16'h0010});
  log_collect(DOM_NONE);
  dom_stuck_off[5] = '1;
  core_enter_wfi(16'h00F0, idle_at);
  spent = 0;
  do begin
    reg_rd(R_DOM_FAULT, data);
    spent++;
  end while (!data[5] && spent < 400);
  check(data[5] === 1'b1, $sformatf("%s: core 5 faulted after its switch-off timeout", what));
  check(i_dom_seg_ack[5] != '0, $sformatf("%s: core 5 switch acknowledges still high", what));

  held = 1'b1;
  for (int i = 0; i < 4000; i++) begin
    @(posedge i_clk);
    #1;
    if ((i_dom_seg_ack[5] & seg_mask(5)) != '0 && (o_dom_seg_en[DOM_L2_0+1] & seg_mask(DOM_L2_0 + 1)) != seg_mask(DOM_L2_0 + 1))
      held = 1'b0;
  end
  check(held, $sformatf(
        "%s: L2 1 keeps every segment enabled while a switch acknowledge of core 5 is high", what));
  check(dom_pg[DOM_L2_0+1], $sformatf("%s: L2 1 powered while core 5 is powered", what));
  log_collect(5);
  check(log_n >= 1 && log_codes[log_n-1] == EVT_TO_SWITCH, $sformatf(
        "%s: TO_SWITCH logged for core 5", what));

  // The switch works again: core 5 is dark and L2 1 finishes its entry. Two
  // switch-off handshakes of the models, their synchronizers and the six
  // sequencer cycles from isolation to OFF fit well within 50 cycles.
  dom_stuck_off[5] = '0;
  wait_off(DOM_L2_0 + 1, 50, spent);
  check(dom_is_off(DOM_L2_0 + 1), $sformatf("%s: L2 1 powers off once core 5's switch reports off",
                                            what));
  check(dom_off[5], $sformatf("%s: core 5 still off before the recovery", what));

  // Recovery by firmware: DOM_ON runs the full exit, DOM_OFF releases it
  reg_wr(R_DOM_ON, 32'h1 << 5);
  wait_running_mask(N_DOM'(1) << 5, 4000, spent);
  check(dom_running(5), $sformatf("%s: core 5 recovered by DOM_ON", what));
  check(dom_running(DOM_L2_0 + 1), $sformatf("%s: L2 1 running under core 5", what));
  reg_rd(R_DOM_FAULT, data);
  check(!data[5], $sformatf("%s: core 5 no longer faulted", what));
  reg_wr(R_DOM_OFF, 32'h1 << 5);
  wait_off(DOM_L2_0 + 1, 8000, spent);
  check(dom_is_off(5), $sformatf("%s: core 5 enters again from WFI once released", what));
  check(dom_is_off(DOM_L2_0 + 1), $sformatf("%s: cluster 1 powers off once core 5 is off", what));
endtask

// =============================================================================
// Test: lat_dvfs_hs
// =============================================================================
// Controller cycles of the regulator and PLL handshakes that a power-gated
// exit waits on, pin to pin, with fixed model delays. The four cores of
// cluster 2 wake it three times, each time with L2 2 and core 8 powered and
// waiting in X_CLK when the handshake ends:
//   1. first wake since reset: rail CL2 raised from its floor, then PLL 2
//      enabled and locked;
//   2. PLL 2 left at P-state 6 above the floor and lowered to P-state 4
//      while the cluster is off: rail raised, then PLL 2 updated and
//      relocked;
//   3. PLL 2 left at P-state 4 above the floor: rail raised, no PLL step.
// Expected values are the sequencer specification's, section Exit waiting
// on DVFS.
localparam int HS_ACK_TO_REQ_FALL = 3;
localparam int HS_ACK_FALL_TO_STEP = 4;
localparam int HS_ACK_TO_CLK = 5;
localparam int HS_ENABLE_LOCK_TO_CLK = 4;
localparam int HS_UPDATE_LOCK_TO_CLK = 5;
localparam int HS_CHILD_CLK = 1;

// Pin cycles of one wake, -1 where the change was not seen
int   hs_ack_rise;
int   hs_req_fall;
int   hs_ack_fall;
int   hs_step;
int   hs_lock_rise;
int   hs_parent_clk;
int   hs_child_clk;
logic hs_step_enable;
logic hs_ack_waiting;
logic hs_lock_waiting;

function automatic int hs_after(input int at, input int start);
  return (at < 0) ? -1 : at - start;
endfunction

function automatic logic hs_waiting(input int d);
  return dom_pg[d] && !o_dom_clk_en[d];
endfunction

// Raises the interrupts of core c and the other cores of its cluster and
// follows the handshakes of its rail and PLL until core c's clock enable
// reads high, then waits for the cluster's cores to run.
task automatic hs_wake(input int c, input string what);
  int   r;
  int   p;
  int   l2;
  int   at;
  int   spent;
  logic lock_low;
  logic [N_CORE-1:0] cores;
  r               = dom_rail(c);
  p               = dom_pll(c);
  l2              = dom_parent(c);
  hs_ack_rise     = -1;
  hs_req_fall     = -1;
  hs_ack_fall     = -1;
  hs_step         = -1;
  hs_lock_rise    = -1;
  hs_parent_clk   = -1;
  hs_child_clk    = -1;
  hs_step_enable  = !o_pll_en[p];
  hs_ack_waiting  = 1'b0;
  hs_lock_waiting = 1'b0;
  lock_low        = 1'b0;
  cores = N_CORE'(16'hF) << (4 * (c / 4));
  check(dom_is_off(c) && dom_is_off(l2), $sformatf("%s: core and L2 off before the wake", what));
  check(!o_rail_req[r] && !i_rail_ack[r] && !o_pll_update[p],
        $sformatf("%s: rail and PLL at rest before the wake", what));
  raise_irq(c, at);
  i_core_irq = i_core_irq | cores;
  while (!o_dom_clk_en[c] && cyc - at < 2000) begin
    @(posedge i_clk);
    #1;

    // Regulator
    if (hs_ack_rise < 0 && i_rail_ack[r]) begin
      hs_ack_rise    = cyc;
      hs_ack_waiting = hs_waiting(l2) && hs_waiting(c);
    end
    if (hs_ack_rise >= 0 && hs_req_fall < 0 && !o_rail_req[r]) hs_req_fall = cyc;
    if (hs_req_fall >= 0 && hs_ack_fall < 0 && !i_rail_ack[r]) hs_ack_fall = cyc;

    // PLL
    if (hs_step < 0 && (o_pll_update[p] || (hs_step_enable && o_pll_en[p]))) hs_step = cyc;
    if (hs_step >= 0 && !i_pll_lock[p]) lock_low = 1'b1;
    if (lock_low && hs_lock_rise < 0 && i_pll_lock[p]) begin
      hs_lock_rise    = cyc;
      hs_lock_waiting = hs_waiting(l2) && hs_waiting(c);
    end

    // Clock enables
    if (hs_parent_clk < 0 && o_dom_clk_en[l2]) hs_parent_clk = cyc;
    if (hs_child_clk < 0 && o_dom_clk_en[c]) hs_child_clk = cyc;
  end
  check(o_dom_clk_en[c], $sformatf("%s: core %0d clock enabled", what, c));
  wait_running_mask(N_DOM'(cores), 2000, spent);
  check(spent < 2000, $sformatf("%s: cores 0x%04h running", what, cores));
  note($sformatf(
       "%s: acknowledge %0d, request fall %0d, acknowledge fall %0d, PLL step %0d, lock %0d, clock enables %0d and %0d (cycles after the interrupt, -1 not seen)",
       what, hs_after(hs_ack_rise, at), hs_after(hs_req_fall, at), hs_after(hs_ack_fall, at),
       hs_after(hs_step, at), hs_after(hs_lock_rise, at), hs_after(hs_parent_clk, at),
       hs_after(hs_child_clk, at)));
endtask

// Cluster 2 off with its cores in WFI; PLL 2 stays at its word
task automatic hs_cluster_off(input string what);
  int spent;
  i_core_irq = i_core_irq & ~N_CORE'(16'h0F00);
  wait_cycles(4);
  core_enter_wfi(16'h0F00, spent);
  wait_off(DOM_L2_0 + 2, 6000, spent);
  check(dom_is_off(DOM_L2_0 + 2) && dom_is_off(8), $sformatf("%s: cluster 2 off", what));
  spent = 0;
  while ((rail_vout[RAIL_CL0+2] != 8'h30 || rail_busy[RAIL_CL0+2] || o_rail_req[RAIL_CL0+2]
          || i_rail_ack[RAIL_CL0+2]) && spent < 4000) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  check_eq($sformatf("%s: rail CL2 at its floor", what), 8'h30, rail_vout[RAIL_CL0+2]);
  wait_cycles(20);
endtask

task automatic t_lat_dvfs_hs();
  string what;
  int    spent;
  int    step;
  what = "lat_dvfs_hs";
  wait_boot(what);
  set_modes(MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS);
  for (int k = 0; k < N_RAIL; k++) begin
    rail_slew[k]   = 16'd2;
    rail_settle[k] = 16'd4;
  end
  for (int k = 0; k < N_PLL; k++) pll_lock_cycles[k] = 16'd40;
  for (int k = 0; k < N_PLL; k++) pst_req[k] = 3'd4;
  pstate_write(what);
  check(!o_pll_en[2], $sformatf("%s: PLL 2 disabled since reset", what));
  check_eq($sformatf("%s: rail CL2 at its floor", what), 8'h30, rail_vout[RAIL_CL0+2]);

  // Raise, then enable and lock
  step = 1;
  hs_wake(8, $sformatf("%s step %0d", what, step));
  check(hs_step_enable && hs_step > hs_ack_fall,
        $sformatf("%s step %0d: PLL 2 enabled after the raise", what, step));
  check(hs_ack_waiting && hs_lock_waiting, $sformatf(
        "%s step %0d: L2 2 and core 8 powered and waiting at the acknowledge and at the lock",
        what, step));
  check_eq($sformatf("%s step %0d: acknowledge rise to request fall", what, step),
           HS_ACK_TO_REQ_FALL, hs_req_fall - hs_ack_rise);
  check_eq($sformatf("%s step %0d: acknowledge fall to PLL enable", what, step),
           HS_ACK_FALL_TO_STEP, hs_step - hs_ack_fall);
  check_eq($sformatf("%s step %0d: lock rise to L2 2 clock enable", what, step),
           HS_ENABLE_LOCK_TO_CLK, hs_parent_clk - hs_lock_rise);
  check_eq($sformatf("%s step %0d: core 8 clock enable after L2 2", what, step), HS_CHILD_CLK,
           hs_child_clk - hs_parent_clk);
  measure("lat_dvfs_hs_ack_to_req_fall_cycles", hs_req_fall - hs_ack_rise);
  measure("lat_dvfs_hs_ack_fall_to_enable_cycles", hs_step - hs_ack_fall);
  measure("lat_dvfs_hs_enable_lock_to_clk_cycles", hs_parent_clk - hs_lock_rise);

  // Raise, then update and relock
  step = 2;
  pst_req[2] = 3'd6;
  pstate_write(what);
  wait_pll_word(2, pst_word(2, 6), 4000, spent);
  check_eq($sformatf("%s step %0d: PLL 2 at P-state 6", what, step), pst_word(2, 6),
           o_pll_freq[2]);
  hs_cluster_off($sformatf("%s step %0d", what, step));
  pst_req[2] = 3'd4;
  pstate_write(what);
  wait_cycles(20);
  check_eq($sformatf("%s step %0d: PLL 2 left at P-state 6 while the cluster is off", what, step),
           pst_word(2, 6), o_pll_freq[2]);
  hs_wake(8, $sformatf("%s step %0d", what, step));
  check(!hs_step_enable && hs_step > hs_ack_fall,
        $sformatf("%s step %0d: PLL 2 updated after the raise", what, step));
  check(hs_ack_waiting && hs_lock_waiting, $sformatf(
        "%s step %0d: L2 2 and core 8 powered and waiting at the acknowledge and at the lock",
        what, step));
  check_eq($sformatf("%s step %0d: acknowledge rise to request fall", what, step),
           HS_ACK_TO_REQ_FALL, hs_req_fall - hs_ack_rise);
  check_eq($sformatf("%s step %0d: acknowledge fall to PLL update", what, step),
           HS_ACK_FALL_TO_STEP, hs_step - hs_ack_fall);
  check_eq($sformatf("%s step %0d: lock rise to L2 2 clock enable", what, step),
           HS_UPDATE_LOCK_TO_CLK, hs_parent_clk - hs_lock_rise);
  check_eq($sformatf("%s step %0d: core 8 clock enable after L2 2", what, step), HS_CHILD_CLK,
           hs_child_clk - hs_parent_clk);
  check_eq($sformatf("%s step %0d: PLL 2 at P-state 4", what, step), pst_word(2, 4),
           o_pll_freq[2]);
  measure("lat_dvfs_hs_ack_fall_to_update_cycles", hs_step - hs_ack_fall);
  measure("lat_dvfs_hs_update_lock_to_clk_cycles", hs_parent_clk - hs_lock_rise);

  // Raise only
  step = 3;
  hs_cluster_off($sformatf("%s step %0d", what, step));
  hs_wake(8, $sformatf("%s step %0d", what, step));
  check(hs_step < 0, $sformatf("%s step %0d: no PLL step", what, step));
  check(hs_ack_waiting, $sformatf(
        "%s step %0d: L2 2 and core 8 powered and waiting at the acknowledge", what, step));
  check_eq($sformatf("%s step %0d: acknowledge rise to request fall", what, step),
           HS_ACK_TO_REQ_FALL, hs_req_fall - hs_ack_rise);
  check_eq($sformatf("%s step %0d: acknowledge rise to L2 2 clock enable", what, step),
           HS_ACK_TO_CLK, hs_parent_clk - hs_ack_rise);
  check_eq($sformatf("%s step %0d: core 8 clock enable after L2 2", what, step), HS_CHILD_CLK,
           hs_child_clk - hs_parent_clk);
  measure("lat_dvfs_hs_ack_to_clk_cycles", hs_parent_clk - hs_ack_rise);
  i_core_irq = '0;
endtask
