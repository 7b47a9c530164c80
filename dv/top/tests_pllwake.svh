// =============================================================================
// tests_pllwake.svh : PLL enables after a package sleep
// =============================================================================

// =============================================================================
// PLL enable watch
// =============================================================================
// Armed at the clock stop of a package sleep, when every PLL is disabled. A
// PLL stays armed until the test raises a wake for one of its domains, and
// an enable seen while it is armed fails the round. Times are free-running
// control cycles.
localparam int PW_FABRIC = 10;

logic [N_PLL-1:0] pw_armed;
logic [N_PLL-1:0] pw_bad;
logic [N_PLL-1:0] pw_reported;
int               pw_bad_fcyc  [N_PLL];
logic [N_PLL-1:0] pw_en_q;
logic [N_PLL-1:0] pw_lock_q;
logic [N_DOM-1:0] pw_clk_q;
int               pw_en_fcyc   [N_PLL];
int               pw_lock_fcyc [N_PLL];
logic [VID_W-1:0] pw_en_vout   [N_PLL];
logic [FREQ_W-1:0] pw_en_word  [N_PLL];
logic [N_PLL-1:0] pw_en_lock;
int               pw_clk_fcyc  [N_DOM];

initial begin
  pw_armed  = '0;
  pw_bad    = '0;
  pw_en_q   = '0;
  pw_lock_q = '0;
  pw_clk_q  = '0;
end

always @(posedge clk_free) begin
  #1;
  if (por_n === 1'b1) begin
    for (int p = 0; p < N_PLL; p++) begin
      if (pw_armed[p] && o_pll_en[p] !== 1'b0 && !pw_bad[p]) begin
        pw_bad[p]      = 1'b1;
        pw_bad_fcyc[p] = fcyc;
      end
      if (!pw_en_q[p] && o_pll_en[p] === 1'b1) begin
        pw_en_fcyc[p] = fcyc;
        pw_en_vout[p] = rail_vout[pll_rail(p)];
        pw_en_word[p] = o_pll_freq[p];
        pw_en_lock[p] = i_pll_lock[p];
      end
      if (!pw_lock_q[p] && i_pll_lock[p] === 1'b1) pw_lock_fcyc[p] = fcyc;
    end
    for (int d = 0; d < N_DOM; d++)
    if (!pw_clk_q[d] && o_dom_clk_en[d] === 1'b1) pw_clk_fcyc[d] = fcyc;
  end
  pw_en_q   = o_pll_en;
  pw_lock_q = i_pll_lock;
  pw_clk_q  = o_dom_clk_en;
end

task automatic pw_arm();
  pw_bad      = '0;
  pw_reported = '0;
  pw_armed = '1;
  for (int p = 0; p < N_PLL; p++) begin
    pw_en_fcyc[p]   = -1;
    pw_lock_fcyc[p] = -1;
  end
  for (int d = 0; d < N_DOM; d++) pw_clk_fcyc[d] = -1;
endtask

task automatic pw_report(input string what);
  logic [N_PLL-1:0] fresh;
  fresh = pw_bad & ~pw_reported;
  pw_reported = pw_reported | pw_bad;
  for (int p = 0; p < N_PLL; p++)
  if (fresh[p])
    $display("  PLL %0d enabled at free cycle %0d with none of its domains woken", p,
             pw_bad_fcyc[p]);
  check_eq($sformatf("%s: no PLL enabled before a wake of one of its domains", what), '0, fresh);
endtask

// =============================================================================
// Helpers
// =============================================================================
// Domains that a round wakes, the fabric through a DOM_ON write
function automatic logic [N_DOM-1:0] pw_wake_mask(input int src, input int idx);
  if (src == PW_FABRIC) return chain_mask(DOM_FABRIC);
  return wake_mask(src, idx);
endfunction

function automatic string pw_src_name(input int src, input int idx);
  if (src == PW_FABRIC) return "fabric";
  return $sformatf("%s %0d", ws_name(src), idx);
endfunction

function automatic logic [N_DOM-1:0] pw_not_off();
  logic [N_DOM-1:0] m;
  for (int d = 0; d < N_DOM; d++) m[d] = !dom_is_off(d);
  return m;
endfunction

function automatic logic pw_all_running(input logic [N_DOM-1:0] mask);
  for (int d = 0; d < N_DOM; d++) if (mask[d] && !dom_running(d)) return 1'b0;
  return 1'b1;
endfunction

task automatic pw_wait_running(input logic [N_DOM-1:0] mask, input int max_cycles,
                               output int spent);
  spent = 0;
  while (!pw_all_running(mask) && spent < max_cycles) begin
    @(posedge clk_free);
    #1;
    spent++;
  end
endtask

// Every rail floor at one VID, in the design and in the package model
task automatic pw_floors(input logic [VID_W-1:0] vid);
  reg_wr(R_RAIL_FLOOR0, {4{vid}});
  reg_wr(R_RAIL_FLOOR1, {16'h0, vid, vid});
  pk_cfg.rail_floor = {N_RAIL{vid}};
endtask

// Raises the wake of a round. The fabric is woken by a DOM_ON write, which
// waits with PREADY low until the package has left its sleep.
task automatic pw_raise(input int src, input int idx, output int at);
  logic [31:0] data;
  logic        err;
  if (src == PW_FABRIC) begin
    @(posedge clk_free);
    at = fcyc + 1;
    apb_do(1'b1, R_DOM_ON, 32'h1 << DOM_FABRIC, 4'hF, data, err);
    check(!err, "the DOM_ON write that wakes the fabric completes without PSLVERR");
  end else begin
    pkg_raise(src, idx);
    at = fcyc;
  end
endtask

// =============================================================================
// Checks of a late wake
// =============================================================================
// Each PLL that the wake needs and that was still disabled: enabled after
// the wake with its lock low, at the model's word, with its rail's output at
// or above the need of that word, and each woken domain on it clocked only
// after its lock.
task automatic pw_check_late(input logic [N_PLL-1:0] plls, input logic [N_DOM-1:0] woken,
                             input int at, input string what);
  logic [N_DOM-1:0] on_mask;
  logic [VID_W-1:0] need;
  on_mask = pw_not_off();
  for (int p = 0; p < N_PLL; p++) begin
    if (!plls[p]) continue;
    check(pw_en_fcyc[p] >= at, $sformatf(
          "%s: PLL %0d enabled after the wake (enable at free cycle %0d, wake at %0d)", what, p,
          pw_en_fcyc[p], at));
    check(pw_en_lock[p] === 1'b0, $sformatf("%s: PLL %0d enabled with its lock low", what, p));
    check_eq($sformatf("%s: PLL %0d word at the model's", what, p), pll_word(pk_cfg, p, on_mask),
             o_pll_freq[p]);
    need = word_need(pk_cfg, p, pw_en_word[p]);
    check(pw_en_vout[p] >= need, $sformatf(
          "%s: rail %0d output 0x%0h at the enable of PLL %0d covers the need 0x%0h", what,
          pll_rail(p), pw_en_vout[p], p, need));
    check(pw_lock_fcyc[p] > pw_en_fcyc[p], $sformatf("%s: PLL %0d locked after its enable", what, p));
    for (int d = 0; d < N_DOM; d++) begin
      if (!woken[d] || dom_pll(d) != p) continue;
      check(pw_clk_fcyc[d] > pw_lock_fcyc[p], $sformatf(
            "%s: domain %0d clocked at free cycle %0d, after the lock of PLL %0d at %0d", what, d,
            pw_clk_fcyc[d], p, pw_lock_fcyc[p]));
    end
  end
endtask

// =============================================================================
// One round
// =============================================================================
// Takes the package down, checks the entry, wakes it from src and checks the
// exit against the package model. Every PLL that the woken domains do not
// need must stay disabled while the window runs. The late wake then brings
// up a domain of a PLL that is still disabled, which must follow the normal
// readiness path. Returns the free cycles from each wake to its target.
task automatic pw_round(input int src, input int idx, input int late_src, input int late_idx,
                        input int window, input string what, output int t_exit,
                        output int t_late);
  logic [31:0]      status0;
  logic [31:0]      res0;
  logic [N_DOM-1:0] wmask;
  logic [N_DOM-1:0] lmask;
  logic [N_DOM-1:0] late_new;
  logic [N_DOM-1:0] saved;
  logic [N_PLL-1:0] needed;
  logic [N_PLL-1:0] late_plls;
  int               from;
  int               entry_from;
  int               off_at;
  int               stop_at;
  int               wake_at;
  int               late_at;
  int               spent;

  wmask  = pw_wake_mask(src, idx);
  lmask  = pw_wake_mask(late_src, late_idx);
  t_exit = -1;
  t_late = -1;
  reg_rd(R_PKG_STATUS, status0);
  reg_rd(R_PKG_RESIDENCY, res0);
  reg_wr(R_DOM_OFF, 32'h1 << DOM_FABRIC);
  reg_wr(R_LOG_CTRL, 32'h1);
  reg_wr(R_IRQ_STATUS, 32'h3FF);

  // Entry
  from = prec_n;
  pkg_all_off(what, off_at);
  pkg_wait_stop(6000, stop_at);
  check(stop_at > 0, $sformatf("%s: the package sleeps and the control clock stops", what));
  if (stop_at < 0) return;
  pkg_check_entry(from, what);
  pw_arm();

  // Wake
  saved      = dom_saved;
  entry_from = from;
  rec_clear_all();
  from = prec_n;
  wait_ref(3 * 24);
  needed   = plls_after_sleep(wmask);
  pw_armed = pw_armed & ~needed;
  pw_raise(src, idx, wake_at);
  pw_wait_running(wmask, 20000, spent);
  t_exit = fcyc - wake_at;
  check(pw_all_running(wmask), $sformatf("%s: the woken domains 0x%07h reach running", what,
                                         wmask));
  @(posedge clk_free);
  #2;
  pkg_check_exit(from, wmask, saved, what);

  // Window with the other PLLs off
  wait_free(window);
  for (int p = 0; p < N_PLL; p++)
  if (!needed[p])
    check(o_pll_en[p] === 1'b0, $sformatf("%s: PLL %0d still disabled %0d cycles after the exit",
                                          what, p, window));
  pw_report(what);

  // Late wake of a domain whose PLL is still disabled
  late_new  = lmask & ~pw_not_off();
  late_plls = plls_after_sleep(late_new) & ~needed;
  check(late_plls != '0, $sformatf("%s: the late wake needs a PLL that is still disabled", what));
  rec_clear_all();
  pw_armed = pw_armed & ~late_plls;
  pw_raise(late_src, late_idx, late_at);
  pw_wait_running(lmask, 20000, spent);
  t_late = fcyc - late_at;
  check(pw_all_running(lmask), $sformatf("%s: the late wake reaches running", what));
  @(posedge clk_free);
  #2;
  pw_check_late(late_plls, late_new, late_at, $sformatf("%s, late wake", what));
  for (int d = 0; d < N_DOM; d++)
  if (late_new[d])
    compare_steps(d, 0, dom_kind(d), SC_EXIT, 0, saved[d], $sformatf(
                  "%s, late wake: exit of domain %0d", what, d));
  pw_report($sformatf("%s, late wake", what));
  pw_armed = '0;

  // Counters and log of the sleep
  wait_cycles(8);
  pkg_drop_wakes();
  pkg_check_counters(entry_from, status0, res0, 1'b1, what);
  pkg_log_check(1'b1, 1'b0, what);
endtask

// =============================================================================
// Directed tests
// =============================================================================
// pllwake_fabric: the fabric alone is woken with the reset floors, so the
// SOC rail is raised for the uncore PLL and supports the NPU PLL, which must
// stay disabled until the NPU is woken. pllwake_dev and pllwake_core raise
// every floor to 0x58, above the need of P-state 4 (0x50), so every PLL
// could be enabled on its rail, and wake the GPU or core 6. The late wakes
// bring up the NPU, core 9 and the GPU.
task automatic t_pllwake(input int src, input int idx, input int late_src, input int late_idx,
                         input logic high_floor, input string name);
  int t1;
  int t2;
  int l1;
  int l2;
  wait_boot(name);
  pkg_setup();
  if (high_floor) pw_floors(8'h58);
  note($sformatf("%s: wake %s (domains 0x%07h), late wake %s (domains 0x%07h)", name,
                 pw_src_name(src, idx), pw_wake_mask(src, idx), pw_src_name(late_src, late_idx),
                 pw_wake_mask(late_src, late_idx)));

  pkg_delays(1);
  pw_round(src, idx, late_src, late_idx, 300, $sformatf("%s D=1", name), t1, l1);
  pkg_delays(2);
  pw_round(src, idx, late_src, late_idx, 300, $sformatf("%s D=2", name), t2, l2);
  measure($sformatf("%s_d1_cycles", name), t1);
  measure($sformatf("%s_d2_cycles", name), t2);
  measure($sformatf("%s_overhead_cycles", name), 2 * t1 - t2);
  measure($sformatf("%s_late_d1_cycles", name), l1);
  measure($sformatf("%s_late_d2_cycles", name), l2);
endtask

// =============================================================================
// Random test
// =============================================================================
// Random model delays and a random pair of wakes per round: the fabric, a
// device or a core first, then a domain of a PLL that the first wake left
// disabled. With the floors at 0x58 the fabric is not drawn, because its
// DOM_ON wake reaches the sequencer after DVFS has already raised SOC to
// its floor, so the rail is still above the model's target when the fabric
// runs and is lowered only later.
task automatic pw_pick_late(input logic [N_DOM-1:0] wmask, output int src, output int idx);
  logic [N_DOM-1:0] lmask;
  logic             fresh;
  int               n;
  n = 0;
  do begin
    if ($urandom_range(1, 0) == 0) begin
      src = WS_IRQ;
      idx = $urandom_range(N_CORE - 1, 0);
    end else begin
      src = WS_DEV;
      idx = $urandom_range(N_DEV - 2, 0);
    end
    lmask = wake_mask(src, idx);
    fresh = 1'b0;
    for (int p = 0; p < N_PLL; p++) if (pll_on(p, lmask) && !pll_on(p, wmask)) fresh = 1'b1;
    n++;
  end while (!fresh && n < 100);
endtask

task automatic t_pllwake_rand(input int rseed, input int rounds, input logic high_floor);
  string name;
  int    src;
  int    idx;
  int    late_src;
  int    late_idx;
  int    t1;
  int    l1;
  name = $sformatf("pllwake_rand%0d", rseed);
  void'($urandom(rseed));
  wait_boot(name);
  pkg_setup();
  if (high_floor) pw_floors(8'h58);
  bfm_rand_en = 1'b1;
  for (int k = 0; k < rounds; k++) begin
    case ($urandom_range(2, high_floor ? 1 : 0))
      0: begin
        src = PW_FABRIC;
        idx = 0;
      end
      1: begin
        src = WS_DEV;
        idx = $urandom_range(N_DEV - 2, 0);
      end
      default: begin
        src = WS_IRQ;
        idx = $urandom_range(N_CORE - 1, 0);
      end
    endcase
    pw_pick_late(pw_wake_mask(src, idx), late_src, late_idx);
    pkg_delays($urandom_range(3, 1));
    note($sformatf("%s round %0d: wake %s, late wake %s", name, k, pw_src_name(src, idx),
                   pw_src_name(late_src, late_idx)));
    pw_round(src, idx, late_src, late_idx, $urandom_range(400, 50), $sformatf("%s round %0d", name,
             k), t1, l1);
  end
endtask
