// =============================================================================
// tests_pkg.svh : package sleep entry, wake and races
// =============================================================================

import pnc_model_pkgslp_pkg::*;

// =============================================================================
// Free-running cycle count and package step recorder
// =============================================================================
// The control clock stops in package sleep, so package steps are recorded on
// the ungated clock. Each entry keeps the free cycle, the gated cycle count
// (cyc, comparable with the domain step recorder) and the harness tick.
localparam int PREC_N = 2048;
localparam int PS_ALL_OFF = 20;
localparam int PS_ANY_ON = 21;

int               fcyc;
int               prec_kind     [PREC_N];
int               prec_idx      [PREC_N];
int               prec_val      [PREC_N];
int               prec_fcyc     [PREC_N];
int               prec_gcyc     [PREC_N];
int               prec_tick     [PREC_N];
int               prec_n;
logic             prec_full;
logic [N_PLL-1:0] prec_en_q;
logic [N_PLL-1:0] prec_lock_q;
logic [N_RAIL-1:0] prec_req_q;
logic [N_RAIL-1:0] prec_ack_q;
logic             prec_creq_q;
logic             prec_rdy_q;
logic             prec_run_q;
logic             prec_off_q;

// Set by a test whose clock controller may keep the clock running through
// an accepted handoff, so that the entry and exit checks take the request
// fall in place of the clock stop
logic pk_kept_ok;

initial pk_kept_ok = 1'b0;

// PLL enables and rail VIDs when every domain was last seen off
logic [N_PLL-1:0]              off_pll_en;
logic [N_RAIL-1:0][VID_W-1:0]  off_rail_vid;
int                            off_fcyc;

initial begin
  fcyc        = 0;
  prec_n      = 0;
  prec_full   = 1'b0;
  prec_en_q   = '0;
  prec_lock_q = '0;
  prec_req_q  = '0;
  prec_ack_q  = '0;
  prec_creq_q = 1'b1;
  prec_rdy_q  = 1'b0;
  prec_run_q  = 1'b1;
  prec_off_q  = 1'b0;
  off_fcyc    = -1;
end

task automatic prec_push(input int kind, input int idx, input int val);
  if (prec_n < PREC_N) begin
    prec_kind[prec_n] = kind;
    prec_idx[prec_n]  = idx;
    prec_val[prec_n]  = val;
    prec_fcyc[prec_n] = fcyc;
    prec_gcyc[prec_n] = cyc;
    prec_tick[prec_n] = model_ticks;
    prec_n            = prec_n + 1;
  end else begin
    prec_full = 1'b1;
  end
endtask

// Sweeps start each run on an empty recorder, since no check looks back
// past the start of its own run
task automatic prec_clear();
  prec_n    = 0;
  prec_full = 1'b0;
endtask

// Every check that searches the recorder fails once it has dropped a step.
// Tests that never search it may fill it.
task automatic prec_check_room(input string what);
  check(!prec_full, $sformatf("%s: package step recorder holds every step (%0d)", what, PREC_N));
endtask

function automatic logic all_dom_off();
  for (int d = 0; d < N_DOM; d++) if (!dom_is_off(d)) return 1'b0;
  return 1'b1;
endfunction

always @(posedge clk_free) begin
  logic all_off;
  fcyc = fcyc + 1;
  #1;
  if (por_n === 1'b1) begin
    for (int p = 0; p < N_PLL; p++) begin
      if (prec_en_q[p] && !o_pll_en[p]) prec_push(PS_PLL_EN_0, p, 0);
      if (!prec_en_q[p] && o_pll_en[p]) prec_push(PS_PLL_EN_1, p, int'(o_pll_freq[p]));
      if (!prec_lock_q[p] && i_pll_lock[p]) prec_push(PS_PLL_LOCK, p, 0);
    end
    for (int r = 0; r < N_RAIL; r++) begin
      if (!prec_req_q[r] && o_rail_req[r]) prec_push(PS_RAIL_REQ, r, int'(o_rail_vid[r]));
      if (!prec_ack_q[r] && i_rail_ack[r]) prec_push(PS_RAIL_ACK, r, int'(o_rail_vid[r]));
    end
    if (prec_creq_q && o_clk_req === 1'b0) prec_push(PS_CLK_REQ_0, 0, 0);
    if (!prec_creq_q && o_clk_req === 1'b1) prec_push(PS_CLK_REQ_1, 0, 0);
    if (prec_rdy_q && i_clk_ready === 1'b0) prec_push(PS_READY_0, 0, 0);
    if (!prec_rdy_q && i_clk_ready === 1'b1) prec_push(PS_READY_1, 0, 0);
    if (prec_run_q && clk_gate === 1'b0) prec_push(PS_CLK_STOP, 0, 0);
    if (!prec_run_q && clk_gate === 1'b1) prec_push(PS_CLK_RUN, 0, 0);
    all_off = all_dom_off();
    if (!prec_off_q && all_off) begin
      prec_push(PS_ALL_OFF, 0, 0);
      off_pll_en   = o_pll_en;
      off_rail_vid = o_rail_vid;
      off_fcyc     = fcyc;
    end
    if (prec_off_q && !all_off) prec_push(PS_ANY_ON, 0, 0);
    prec_off_q = all_off;
  end
  prec_en_q   = o_pll_en;
  prec_lock_q = i_pll_lock;
  prec_req_q  = o_rail_req;
  prec_ack_q  = i_rail_ack;
  prec_creq_q = (o_clk_req !== 1'b0);
  prec_rdy_q  = (i_clk_ready === 1'b1);
  prec_run_q  = (clk_gate !== 1'b0);
end

// Index of the first step of a kind (and index, -1 for any) at or after
// from, or -1
function automatic int prec_find(input int from, input int kind, input int idx);
  for (int i = from; i < prec_n; i++)
  if (prec_kind[i] == kind && (idx < 0 || prec_idx[i] == idx)) return i;
  return -1;
endfunction

function automatic int prec_find_last(input int from, input int to, input int kind, input int idx);
  int k;
  k = -1;
  for (int i = from; i < to && i < prec_n; i++)
  if (prec_kind[i] == kind && (idx < 0 || prec_idx[i] == idx)) k = i;
  return k;
endfunction

function automatic string prec_name(input int kind);
  string s;
  if (kind == PS_ALL_OFF) s = "all_off";
  else if (kind == PS_ANY_ON) s = "any_on";
  else s = ps_name(kind);
  return s;
endfunction

task automatic prec_dump(input int from, input int to);
  for (int i = from; i < to && i < prec_n; i++)
  $display("  step %0d: %s idx %0d val 0x%0h at free cycle %0d (cycle %0d, tick %0d)", i,
           prec_name(prec_kind[i]), prec_idx[i], prec_val[i], prec_fcyc[i], prec_gcyc[i],
           prec_tick[i]);
endtask

// Sequencer states of every domain, printed when a wait fails
task automatic pkg_dump_states(input string what);
  logic [31:0] data;
  string       s;
  s = "";
  for (int a = 0; a < 7; a++) begin
    reg_rd(R_DOM_STATE0 + 4 * a, data);
    for (int j = 0; j < 4; j++) if (4 * a + j < N_DOM) s = {s, $sformatf(" %0d", data[8*j+:5])};
  end
  $display("  %s: DOM_STATE 0..26:%s", what, s);
endtask

// =============================================================================
// Waits on the free-running clock
// =============================================================================
// A sweep adds a budget per run to the default watchdog, unless +WATCHDOG
// sets the limit
task automatic pkg_watchdog_runs(input int n_runs);
  if (!$test$plusargs("WATCHDOG=")) wd_limit = wd_limit + 2000 * n_runs;
endtask

task automatic wait_free(input int n);
  repeat (n) @(posedge clk_free);
endtask

task automatic wait_free_until_fcyc(input int target);
  while (fcyc < target) @(posedge clk_free);
endtask

// Domain, APB or boot target of a wake source has been reached
function automatic logic ws_target_up(input int src, input int idx);
  case (src)
    WS_IRQ, WS_TIMER: return dom_running(idx);
    WS_DEV:           return dom_running(DEV_BASE + idx);
    WS_EXT:           return dom_running(DOM_CORE0);
    WS_RESET: begin
      for (int d = 0; d < N_DOM; d++) if (BOOT_MASK[d] && !dom_running(d)) return 1'b0;
      return 1'b1;
    end
    default:          return 1'b1;
  endcase
endfunction

// =============================================================================
// Model settings and register helpers
// =============================================================================
pkgslp_cfg_t pk_cfg;

localparam int R_PKG_CTRL = 12'h1E0;
localparam int R_PKG_STATUS = 12'h1E4;
localparam int R_PKG_RESIDENCY = 12'h1E8;
localparam int R_RAIL_FLOOR1 = 12'h40C;
localparam int R_RAIL_SLEEP0 = 12'h410;
localparam int R_THERM_LEVEL_CRIT = 12'h720;
localparam int R_PLL_CEIL0 = 12'h440;

// Package codes of the log, taken from the whole log (LOG_DATA.CODE 27:23)
int pk_log_codes[32];
int pk_log_n;
int pk_log_all;

task automatic pkg_log_collect();
  logic [31:0] data;
  int          n;
  pk_log_n   = 0;
  pk_log_all = 0;
  n          = 0;
  do begin
    reg_rd(R_LOG_DATA, data);
    if (data[31]) pk_log_all++;
    if (data[31] && int'(data[22:18]) == EVT_SRC_PKG && pk_log_n < 32) begin
      pk_log_codes[pk_log_n] = int'(data[27:23]);
      pk_log_n++;
    end
    n++;
  end while (data[31] && n < 40);
endtask

// Checks the package codes of one handoff against the model. any_ok lets a
// refused entry that never reached a port step log nothing.
task automatic pkg_log_check(input logic slept, input logic none_ok, input string what);
  int    ne;
  logic  ok;
  string s;
  pkg_log_collect();
  ne = 0;
  while (ne < 2 && exp_pkg_event(slept, ne) != EVT_NONE) ne++;
  ok = (pk_log_n == ne) || (none_ok && pk_log_n == 0);
  for (int i = 0; i < ne && i < pk_log_n; i++) if (pk_log_codes[i] != exp_pkg_event(slept, i)) ok = 0;
  if (!ok) begin
    s = "";
    for (int i = 0; i < pk_log_n; i++) s = {s, $sformatf(" %0d", pk_log_codes[i])};
    $display("  expected package codes: %0d %0d (0 = none)%s, seen:%s", exp_pkg_event(slept, 0),
             exp_pkg_event(slept, 1), none_ok ? " or none" : "", s);
  end
  check(ok, $sformatf("%s: package events in the log match the model", what));
endtask

// Common setup: package sleep permitted, every cluster in always mode, short
// uncore delay, the I/O domain released and the package interrupts enabled.
task automatic pkg_setup();
  pk_cfg = cfg_reset();
  set_modes(MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS);
  reg_wr(R_POLICY_DELAY, 32'h0002_0040);
  reg_wr(R_IRQ_ENABLE, (32'h1 << IRQ_PKG_SLEEP) | (32'h1 << IRQ_PKG_WAKE));
  reg_wr(R_PKG_CTRL, 32'h1);
  reg_wr(R_DOM_OFF, 32'h1 << DOM_IO);
endtask

// Puts every core that is not off into WFI, releases the device domains,
// and waits until every domain is off. Woken domains are left up between
// runs and released only here, after a run has read its starting counters,
// so that no sleep starts while those reads are in flight. off_at is the free cycle at which
// the ports first showed every domain off.
task automatic pkg_all_off(input string what, output int off_at);
  logic [N_CORE-1:0] m;
  int                n;
  logic [N_CORE-1:0] up;
  // Every core of a cluster whose L2 is on is brought up first and then
  // put into WFI, so each such core goes through a gated entry of its own.
  m  = '0;
  up = '0;
  for (int c = 0; c < N_CORE; c++) begin
    if (!dom_is_off(DOM_L2_0 + c / CORES_PER_CLUSTER)) begin
      m[c] = 1'b1;
      if (dom_is_off(c)) up[c] = 1'b1;
    end
  end
  reg_wr(R_DOM_OFF, 32'h07C0_0000);
  if (up != '0) wake_cores(up, what);
  if (m != '0) core_enter_wfi(m, n);
  n = 0;
  while (!all_dom_off() && n < 30000) begin
    @(posedge clk_free);
    #1;
    n++;
  end
  check(all_dom_off(), $sformatf("%s: every domain reaches off", what));
  if (!all_dom_off()) pkg_dump_states(what);
  off_at = fcyc;
endtask

// Waits until the control clock has stopped; returns the free cycle
task automatic pkg_wait_stop(input int max_cycles, output int stop_at);
  int n;
  n = 0;
  while (clk_gate !== 1'b0 && n < max_cycles) begin
    @(posedge clk_free);
    #1;
    n++;
  end
  stop_at = (clk_gate === 1'b0) ? fcyc : -1;
  // Let the step recorder sample the stop before it is looked up
  @(posedge clk_free);
  #2;
endtask

// Waits for the target of a wake; returns free cycles spent
task automatic pkg_wait_target(input int src, input int idx, input int max_cycles,
                               output int spent);
  spent = 0;
  while (!ws_target_up(src, idx) && spent < max_cycles) begin
    @(posedge clk_free);
    #1;
    spent++;
  end
endtask

// Raises a level wake source a quarter cycle after a free clock edge
task automatic pkg_raise(input int src, input int idx);
  @(posedge clk_free);
  #(CLK_HALF / 4);
  case (src)
    WS_IRQ:  i_core_irq[idx] = 1'b1;
    WS_DEV:  i_dev_wake[idx] = 1'b1;
    WS_EXT:  i_ext_wake = 1'b1;
    default: ;
  endcase
endtask

// A device wake still seen high keeps its DOM_ON bit set against a DOM_OFF
// write in the same cycle, so the synchronized wakes are let fall before
// the caller goes on to release the domains.
task automatic pkg_drop_wakes();
  i_core_irq = '0;
  i_dev_wake = '0;
  i_ext_wake = 1'b0;
  wait_free(8);
endtask

// =============================================================================
// Entry check against the model
// =============================================================================
// Steps from the last all-off before the clock stop. The entry begins with
// its first PLL disable or rail request at a sleep VID, neither of which
// happens outside package sleep, and must follow the dwell. A rail may still
// be on its way to the floor when the entry begins. Then: every PLL enabled
// at the start is disabled once and none is enabled, each PLL before any
// rail request at a sleep VID; each rail is requested once at its sleep VID
// unless it has settled there; the clock request falls after the last rail
// acknowledge and the APB hold lead; rails and PLLs hold while stopped.
task automatic pkg_check_entry(input int from, input string what);
  int               i_off;
  int               i_creq;
  int               i_stop;
  int               first_step;
  int               last_ack;
  int               first_sleep_req;
  int               n_sleep   [N_RAIL];
  int               n_off     [N_PLL];
  logic [N_PLL-1:0] en;
  logic [N_PLL-1:0] en_start;
  logic [VID_W-1:0] settled   [N_RAIL];
  logic [VID_W-1:0] vid_pre   [N_RAIL];
  logic             is_sleep;
  logic             ok;
  prec_check_room(what);
  i_stop = prec_find(from, PS_CLK_STOP, -1);
  i_off  = prec_find_last(from, (i_stop < 0) ? prec_n : i_stop, PS_ALL_OFF, -1);
  i_creq = (i_off < 0) ? -1 : prec_find(i_off, PS_CLK_REQ_0, -1);
  if (pk_kept_ok && i_stop < 0) i_stop = prec_n;
  check(i_off >= 0 && i_creq >= 0 && i_stop > i_creq, $sformatf(
        "%s: every domain off, then the clock request falls and the clock stops", what));
  if (!(i_off >= 0 && i_creq >= 0 && i_stop > i_creq)) prec_dump(from, prec_n);
  if (i_off < 0 || i_creq < 0) return;

  ok              = 1'b1;
  first_step      = -1;
  first_sleep_req = -1;
  last_ack        = -1;
  en              = off_pll_en;
  en_start        = off_pll_en;
  for (int r = 0; r < N_RAIL; r++) begin
    n_sleep[r] = 0;
    settled[r] = off_rail_vid[r];
    vid_pre[r]  = off_rail_vid[r];
  end
  for (int p = 0; p < N_PLL; p++) n_off[p] = 0;
  for (int i = i_off + 1; i < i_creq; i++) begin
    is_sleep = prec_kind[i] == PS_RAIL_REQ && prec_val[i] == int'(cfg_sleep(pk_cfg, prec_idx[i]));
    if (first_step < 0 && (prec_kind[i] == PS_PLL_EN_0 || is_sleep)) begin
      first_step = i;
      en_start   = en;
    end
    case (prec_kind[i])
      PS_PLL_EN_0: begin
        en[prec_idx[i]] = 1'b0;
        n_off[prec_idx[i]]++;
        if (first_sleep_req >= 0 && prec_gcyc[i] > prec_gcyc[first_sleep_req]) begin
          ok = 1'b0;
          $display("  PLL %0d disabled after the first rail request at a sleep VID", prec_idx[i]);
        end
      end
      PS_PLL_EN_1: begin
        en[prec_idx[i]] = 1'b1;
        if (first_step >= 0) begin
          ok = 1'b0;
          $display("  PLL %0d enabled during the entry", prec_idx[i]);
        end
      end
      PS_RAIL_REQ: begin
        if (is_sleep) begin
          if (n_sleep[prec_idx[i]] == 0) vid_pre[prec_idx[i]] = settled[prec_idx[i]];
          n_sleep[prec_idx[i]]++;
          if (first_sleep_req < 0) first_sleep_req = i;
          for (int p = 0; p < N_PLL; p++)
          if (pll_rail(p) == prec_idx[i] && en[p]) begin
            ok = 1'b0;
            $display("  rail %0d moved to its sleep VID while its PLL %0d was enabled",
                     prec_idx[i], p);
          end
        end else if (prec_val[i] != int'(cfg_floor(pk_cfg, prec_idx[i])) || n_sleep[prec_idx[i]] > 0)
        begin
          ok = 1'b0;
          $display("  rail %0d requested VID 0x%0h after all-off (floor 0x%0h, sleep 0x%0h)",
                   prec_idx[i], prec_val[i], cfg_floor(pk_cfg, prec_idx[i]),
                   cfg_sleep(pk_cfg, prec_idx[i]));
        end
      end
      PS_RAIL_ACK: begin
        settled[prec_idx[i]] = 8'(prec_val[i]);
        if (prec_val[i] == int'(cfg_sleep(pk_cfg, prec_idx[i]))) last_ack = i;
      end
      default: ;
    endcase
  end
  for (int p = 0; p < N_PLL; p++)
  if (n_off[p] != (en_start[p] ? 1 : 0)) begin
    ok = 1'b0;
    $display("  PLL %0d: enabled when the entry began %0d, disabled %0d times", p, en_start[p],
             n_off[p]);
  end
  for (int r = 0; r < N_RAIL; r++)
  if (n_sleep[r] != (entry_moves_rail(pk_cfg, r, vid_pre[r]) ? 1 : 0)) begin
    ok = 1'b0;
    $display("  rail %0d: settled VID 0x%0h before the entry, sleep VID 0x%0h, %0d requests", r,
             vid_pre[r], cfg_sleep(pk_cfg, r), n_sleep[r]);
  end
  if (!ok) prec_dump(i_off, i_stop + 1);
  check(ok, $sformatf("%s: PLL and rail steps of the entry match the model", what));
  if (first_step >= 0)
    check(prec_fcyc[first_step] - prec_fcyc[i_off] >= DWELL_CYCLES, $sformatf(
          "%s: the first entry step follows the %0d-cycle dwell (%0d cycles after all-off)",
          what,
          DWELL_CYCLES,
          prec_fcyc[first_step] - prec_fcyc[i_off]
          ));
  if (last_ack >= 0)
    check(prec_fcyc[i_creq] - prec_fcyc[last_ack] >= HOLD_LEAD_CYCLES, $sformatf(
          "%s: the clock request falls at least %0d cycles after the last rail acknowledge (%0d)",
          what,
          HOLD_LEAD_CYCLES,
          prec_fcyc[i_creq] - prec_fcyc[last_ack]
          ));
  for (int r = 0; r < N_RAIL; r++)
  check_eq($sformatf("%s: rail %0d at its sleep VID while the clock is stopped", what, r),
           cfg_sleep(pk_cfg, r), o_rail_vid[r]);
  check(o_pll_en == '0, $sformatf("%s: every PLL disabled while the clock is stopped", what));
endtask

// =============================================================================
// Exit check against the model
// =============================================================================
// Called in the first cycle in which the wake's target is up. from is the
// recorder index at the wake. Checks: the request rises before the clock
// runs and ready rises; every PLL enabled after the wake at a rail VID that
// supports its word; every woken domain's clock after its PLL has locked and
// its switch-on after its parent's power good; rails and PLLs of the woken
// domains at the model's targets; the woken domains are the model's.
task automatic pkg_check_exit(input int from, input logic [N_DOM-1:0] wmask,
                              input logic [N_DOM-1:0] saved, input string what);
  int               i_req1;
  int               i_run;
  int               i_rdy;
  int               i_en;
  int               i_ack;
  int               i_lock;
  int               c_clk;
  int               c_seg;
  int               c_pg;
  int               q;
  logic [N_DOM-1:0] seen_on;
  logic             ok;
  logic             used;
  prec_check_room(what);
  i_req1 = prec_find(from, PS_CLK_REQ_1, -1);
  i_run  = prec_find(from, PS_CLK_RUN, -1);
  i_rdy  = prec_find(from, PS_READY_1, -1);
  if (pk_kept_ok && prec_find(0, PS_READY_0, -1) < 0 && prec_find(0, PS_CLK_STOP, -1) < 0)
    check(i_req1 >= 0, $sformatf("%s: the clock request rises on the kept clock", what));
  else
    check(i_req1 >= 0 && i_run > i_req1 && i_rdy > i_req1, $sformatf(
          "%s: the clock request rises, then the clock runs and ready rises", what));

  // PLL enables at a supported VID
  ok = 1'b1;
  for (int p = 0; p < N_PLL; p++) begin
    i_en = prec_find(from, PS_PLL_EN_1, p);
    if (i_en >= 0) begin
      i_ack = prec_find_last(from, i_en, PS_RAIL_ACK, pll_rail(p));
      if (i_ack < 0 || prec_val[i_ack] < int'(word_need(pk_cfg, p, 12'(prec_val[i_en])))) begin
        ok = 1'b0;
        $display("  PLL %0d enabled at word 0x%0h (need 0x%0h) before its rail %0d settled there",
                 p, prec_val[i_en], word_need(pk_cfg, p, 12'(prec_val[i_en])), pll_rail(p));
      end
    end
  end
  check(ok, $sformatf("%s: every PLL enabled after its rail supports its word", what));

  // Domains: clock after the PLL lock, switch-on after the parent's power good
  ok = 1'b1;
  for (int d = 0; d < N_DOM; d++) begin
    if (!wmask[d]) continue;
    c_clk = rec_find(d, 0, ST_CLK_1, 0);
    c_seg = rec_find(d, 0, ST_SEG_ON, 0);
    if (dom_pll(d) != PLL_NONE) begin
      i_lock = prec_find(from, PS_PLL_LOCK, dom_pll(d));
      if (i_lock < 0 || c_clk < 0 || c_clk < prec_gcyc[i_lock]) begin
        ok = 1'b0;
        $display("  domain %0d clock enabled at cycle %0d, its PLL %0d locked at %0d", d, c_clk,
                 dom_pll(d), (i_lock < 0) ? -1 : prec_gcyc[i_lock]);
      end
    end
    q = dom_parent(d);
    if (q != DOM_NONE && wmask[q]) begin
      c_pg = rec_find(q, 0, ST_PG, 0);
      if (c_pg < 0 || c_seg < c_pg) begin
        ok = 1'b0;
        $display("  domain %0d switched on at cycle %0d, parent %0d power good at %0d", d, c_seg, q,
                 c_pg);
      end
    end
  end
  check(ok, $sformatf("%s: domains wake in tree order, each clocked after its PLL locks", what));

  // Woken set, rails and PLLs against the model
  seen_on = '0;
  for (int d = 0; d < N_DOM; d++) if (!dom_is_off(d)) seen_on[d] = 1'b1;
  check_eq($sformatf("%s: domains woken match the model's wake mask", what), 64'(wmask),
           64'(seen_on));
  for (int r = 0; r < N_RAIL; r++) begin
    used = 1'b0;
    for (int p = 0; p < N_PLL; p++) if (pll_rail(p) == r && pll_on(p, wmask)) used = 1'b1;
    if (r == RAIL_SOC && wmask[DOM_IO]) used = 1'b1;
    if (used)
      check_eq($sformatf("%s: rail %0d VID at the model's target", what, r),
               pnc_model_pkgslp_pkg::rail_target(pk_cfg, r, wmask), o_rail_vid[r]);
  end
  for (int p = 0; p < N_PLL; p++) begin
    if (pll_on(p, wmask)) begin
      check(o_pll_en[p] === 1'b1, $sformatf("%s: PLL %0d enabled", what, p));
      check_eq($sformatf("%s: PLL %0d word at the model's", what, p), pll_word(pk_cfg, p, wmask),
               o_pll_freq[p]);
    end
  end

  // Sequencer steps of each woken domain
  for (int d = 0; d < N_DOM; d++)
  if (wmask[d])
    compare_steps(d, 0, dom_kind(d), SC_EXIT, 0, saved[d], $sformatf("%s: exit of domain %0d", what,
                  d));
endtask

// =============================================================================
// Counters and interrupts
// =============================================================================
// The clock request was low for lo ticks and the window from its fall to
// ready's rise spans hi ticks.
task automatic pkg_check_counters(input int from, input logic [31:0] status0,
                                  input logic [31:0] res0, input logic slept, input string what);
  logic [31:0] status;
  logic [31:0] res;
  logic [31:0] irq;
  int          i0;
  int          i1;
  int          i2;
  int          lo;
  int          hi;
  prec_check_room(what);
  reg_rd(R_PKG_STATUS, status);
  reg_rd(R_PKG_RESIDENCY, res);
  check_eq($sformatf("%s: PKG_STATUS.ENTRIES counts the sleep", what),
           16'(status0[31:16] + (slept ? 1 : 0)), status[31:16]);
  if (slept) begin
    i0 = prec_find(from, PS_CLK_REQ_0, -1);
    i1 = (i0 < 0) ? -1 : prec_find(i0, PS_CLK_REQ_1, -1);
    i2 = (i1 < 0) ? -1 : prec_find(i1, PS_READY_1, -1);
    if (i2 >= 0) begin
      lo = prec_tick[i1] - prec_tick[i0];
      hi = prec_tick[i2] - prec_tick[i0];
      check(residency_ok(int'(res - res0), lo, hi), $sformatf(
            "%s: PKG_RESIDENCY grows by %0d ticks (clock request low for %0d, window %0d)",
            what,
            int'(res - res0),
            lo,
            hi
            ));
    end else check(1'b0, $sformatf("%s: clock request fall and rise recorded", what));
    reg_rd(R_IRQ_STATUS, irq);
    check(irq[IRQ_PKG_SLEEP] && irq[IRQ_PKG_WAKE], $sformatf(
          "%s: IRQ_STATUS.PKG_SLEEP and PKG_WAKE set", what));
    check(o_irq === 1'b1, $sformatf("%s: o_irq raised for the package interrupts", what));
  end else begin
    check_eq($sformatf("%s: PKG_RESIDENCY unchanged without a sleep", what), res0, res);
    reg_rd(R_IRQ_STATUS, irq);
    check(!irq[IRQ_PKG_SLEEP] && !irq[IRQ_PKG_WAKE], $sformatf(
          "%s: no package interrupt without a sleep", what));
  end
  reg_wr(R_IRQ_STATUS, (32'h1 << IRQ_PKG_SLEEP) | (32'h1 << IRQ_PKG_WAKE));
endtask

// =============================================================================
// One sleep and one wake
// =============================================================================
// Takes the package down, checks the entry, wakes it from one source and
// checks the exit, the log and the counters. Returns the free cycles from
// the wake to its target, or -1.
task automatic pkg_sleep_wake(input int src, input int idx, input string what, output int t_exit);
  logic [31:0]      status0;
  logic [31:0]      res0;
  logic [31:0]      data;
  logic             err;
  logic [N_DOM-1:0] wmask;
  logic [N_DOM-1:0] saved;
  int               from;
  int               entry_from;
  int               off_at;
  int               stop_at;
  int               wake_at;
  int               spent;
  int               deadline;
  wmask = wake_mask(src, idx);
  reg_rd(R_PKG_STATUS, status0);
  reg_rd(R_PKG_RESIDENCY, res0);
  reg_wr(R_LOG_CTRL, 32'h1);
  reg_wr(R_IRQ_STATUS, 32'h3FF);

  // A timer far enough ahead for the package to go down first
  if (src == WS_TIMER) begin
    reg_rd(R_NOW, data);
    deadline = int'(data) + 150;
    reg_wr(R_TIMER_DL + 4 * idx, 32'(deadline));
    reg_wr(R_TIMER_ARM, 32'h1 << idx);
  end

  from = prec_n;
  pkg_all_off(what, off_at);
  pkg_wait_stop(6000, stop_at);
  check(stop_at > 0, $sformatf("%s: the package sleeps and the control clock stops", what));
  t_exit = -1;
  if (stop_at < 0) return;
  pkg_check_entry(from, what);
  if (src == WS_TIMER)
    check(model_ticks < deadline, $sformatf("%s: asleep before the timer deadline", what));

  // Wake
  saved      = dom_saved;
  entry_from = from;
  rec_clear_all();
  from = prec_n;
  if (src == WS_TIMER) begin
    while (model_ticks < deadline) begin
      @(posedge i_ref_clk);
      #1;
    end
    wake_at = fcyc;
  end else begin
    wait_ref(3 * 24);
    if (src == WS_APB) begin
      @(posedge clk_free);
      wake_at = fcyc + 1;
      apb_do(1'b0, R_PKG_STATUS, 32'h0, 4'h0, data, err);
      t_exit = fcyc - wake_at;
      check(!err, $sformatf("%s: the waking read completes without PSLVERR", what));
      check_eq($sformatf("%s: the waking read returns the updated ENTRIES", what),
               16'(status0[31:16] + 1), data[31:16]);
      check(int'(data[3:0]) == PKG_RUN || int'(data[3:0]) == PKG_RELEASE, $sformatf(
            "%s: the waking read sees the sequence in RUN or RELEASE (reads %0d)", what, data[3:0]));
      // No domain woke, so the NPU is woken at once to keep the package up
      // for the checks that follow
      i_dev_wake[DOM_NPU-DEV_BASE] = 1'b1;
      pkg_wait_target(WS_DEV, DOM_NPU - DEV_BASE, 20000, spent);
    end else if (src == WS_RESET) begin
      wake_at = fcyc;
      #(ref_half / 2 + 113);
      i_rst_n = 1'b0;
      wait_ref(3);
      #(ref_half / 3);
      i_rst_n = 1'b1;
    end else begin
      pkg_raise(src, idx);
      wake_at = fcyc;
    end
  end

  if (src != WS_APB) begin
    pkg_wait_target(src, idx, 20000, spent);
    t_exit = fcyc - wake_at;
    check(ws_target_up(src, idx), $sformatf("%s: the wake reaches its target", what));
    // Let the step recorders sample the cycle in which the target came up
    @(posedge clk_free);
    #2;
  end
  // A timer or external wake leaves the core in WFI, so its interrupt keeps
  // it up while the checks read registers
  if (src == WS_TIMER) i_core_irq[idx] = 1'b1;
  if (src == WS_EXT) i_core_irq[DOM_CORE0] = 1'b1;
  if (src == WS_RESET) begin
    check_after_ctl_reset(what);
    reg_expect(R_PKG_STATUS, 32'h0, $sformatf("%s: the control reset clears PKG_STATUS", what));
    reg_expect(R_PKG_RESIDENCY, 32'h0, $sformatf("%s: the control reset clears PKG_RESIDENCY",
                                                 what));
    reg_expect(R_PKG_CTRL, 32'h0, $sformatf("%s: the control reset clears PKG_CTRL", what));
    pkg_drop_wakes();
    return;
  end
  if (src != WS_APB) pkg_check_exit(from, wmask, saved, what);
  else
    check(prec_find(from, PS_CLK_REQ_1, -1) >= 0, $sformatf(
          "%s: APB select raised the clock request", what));
  if (src == WS_TIMER) reg_expect(R_TIMER_ARM, 32'h0, $sformatf("%s: the timer fired", what));
  wait_cycles(8);
  pkg_drop_wakes();
  pkg_check_counters(entry_from, status0, res0, 1'b1, what);
  pkg_log_check(1'b1, 1'b0, what);
endtask

// =============================================================================
// Tests: one sleep and wake per source, with the exit overhead
// =============================================================================
// Every model delay on the path (switch segments, save, restore, regulator
// slew and settle, PLL lock, clock controller start) scales with D, so the
// controller overhead is 2 T(1) - T(2), with T measured in free-running
// control cycles from the wake to its target. The always-on part runs on
// the reference clock, so that overhead includes its synchronizers at 1.37
// control cycles per reference cycle and varies with the clock phase.
task automatic pkg_delays(input int dly);
  set_model_delay(dly);
  for (int r = 0; r < N_RAIL; r++) rail_settle[r] = 16'(4 * dly);
  ccu_start_delay = 2 * dly;
endtask

task automatic t_pkg_wake(input int src);
  int    idx;
  int    t1;
  int    t2;
  string name;
  idx  = (src == WS_IRQ) ? 6 : (src == WS_DEV) ? (DOM_NPU - DEV_BASE) : (src == WS_TIMER) ? 9 : 0;
  name = $sformatf("pkg_wake_%s", ws_name(src));
  wait_boot(name);
  pkg_setup();
  note($sformatf("wake source %s, index %0d: woken domains 0x%07h", ws_name(src), idx, wake_mask(
       src, idx)));
  pkg_delays(1);
  pkg_sleep_wake(src, idx, $sformatf("%s D=1", name), t1);
  if (src == WS_RESET) begin
    pkg_setup();
    pkg_delays(2);
  end else pkg_delays(2);
  pkg_sleep_wake(src, idx, $sformatf("%s D=2", name), t2);
  measure($sformatf("%s_d1_cycles", name), t1);
  measure($sformatf("%s_d2_cycles", name), t2);
  measure($sformatf("%s_overhead_cycles", name), 2 * t1 - t2);
  check(t1 > 0 && t2 > t1, $sformatf("%s: exit time grows with the model delays", name));
endtask

// =============================================================================
// Test: pkg_wake_race
// =============================================================================
// A wake in every cycle from the last domain's switch-off to the clock stop
// and a few beyond, at several reference-clock phases. The wake alternates
// between the NPU's device wake and core 0's interrupt. Each run must reach
// its target, and the log and counters must tell whether the clock stopped.
int      race_phase_bins[4];
realtime ref_rise_t;

always @(posedge i_ref_clk) ref_rise_t = $realtime;

task automatic pkg_race_run(input int k, input int phase, input int src, input int idx,
                            input string what, output logic slept);
  logic [31:0]      status0;
  logic [31:0]      res0;
  int               from;
  int               off_at;
  int               spent;
  int               i_any;
  int               bin;
  realtime          t_ref;
  logic             started;
  reg_rd(R_PKG_STATUS, status0);
  reg_rd(R_PKG_RESIDENCY, res0);
  reg_wr(R_LOG_CTRL, 32'h1);
  reg_wr(R_IRQ_STATUS, 32'h3FF);
  prec_clear();
  from = prec_n;
  pkg_all_off(what, off_at);
  wait_free_until_fcyc(off_at + k);
  #(phase * (2 * CLK_HALF) / 3 + CLK_HALF / 5);
  case (src)
    WS_IRQ:  i_core_irq[idx] = 1'b1;
    WS_DEV:  i_dev_wake[idx] = 1'b1;
    default: i_ext_wake = 1'b1;
  endcase
  t_ref = $realtime;
  bin   = int'((t_ref - ref_rise_t) * 4 / (2 * ref_half)) % 4;
  race_phase_bins[bin]++;
  pkg_wait_target(src, idx, 20000, spent);
  check(ws_target_up(src, idx), $sformatf("%s: the wake is not lost (target up after %0d cycles)",
                                          what, spent));
  // An entry that reached a port step (a PLL disabled or a rail requested
  // at its sleep VID, neither of which happens outside package sleep) and
  // did not sleep must log PKG_REFUSED; one aborted before any port step may
  // log it or not.
  prec_check_room(what);
  slept   = prec_find(from, PS_CLK_STOP, -1) >= 0;
  i_any   = prec_find_last(from, prec_n, PS_ALL_OFF, -1);
  started = 1'b0;
  for (int i = (i_any < 0) ? from : i_any; i < prec_n; i++)
  if (prec_kind[i] == PS_PLL_EN_0 || (prec_kind[i] == PS_RAIL_REQ
                                      && prec_val[i] == int'(cfg_sleep(pk_cfg, prec_idx[i]))))
    started = 1'b1;
  wait_cycles(8);
  pkg_drop_wakes();
  pkg_check_counters(from, status0, res0, slept, what);
  pkg_log_check(slept, !started, what);
endtask

task automatic t_pkg_wake_race();
  int    off_at;
  int    stop_at;
  int    span;
  int    n_phase;
  int    step;
  int    dense;
  int    k;
  int    ph;
  int    n_slept;
  int    n_runs;
  int    src;
  int    idx;
  logic  slept;
  int    dummy;
  wait_boot("pkg_wake_race");
  pkg_setup();
  // Icarus runs about 250 cycles a second here, so it takes every sixth
  // offset until 16 cycles before the calibrated stop and every offset from
  // there, one phase each, rotating the phase and the source by run.
  // The Verilator build takes every offset at 3 phases.
`ifdef VERILATOR
  step    = 1;
  n_phase = 3;
`else
  step    = 6;
  n_phase = 1;
`endif
  dense = 16;
  void'($value$plusargs("RACE_STEP=%d", step));
  void'($value$plusargs("RACE_PHASES=%d", n_phase));
  void'($value$plusargs("RACE_DENSE=%d", dense));
  note($sformatf("wake offsets every %0d cycles, every cycle from %0d before the stop, %0d phases",
                 step, dense, n_phase));
  pkg_watchdog_runs((200 / step + dense + 8) * n_phase);
  for (int b = 0; b < 4; b++) race_phase_bins[b] = 0;

  // Calibration: cycles from all-off to the clock stop with no wake
  pkg_all_off("pkg_wake_race calibration", off_at);
  pkg_wait_stop(6000, stop_at);
  check(stop_at > 0, "pkg_wake_race: calibration sleep reached");
  span = stop_at - off_at;
  measure("pkg_entry_alloff_to_stop_cycles", span);
  pkg_raise(WS_DEV, DOM_NPU - DEV_BASE);
  pkg_wait_target(WS_DEV, DOM_NPU - DEV_BASE, 20000, dummy);
  wait_cycles(8);
  pkg_drop_wakes();

  n_slept = 0;
  n_runs  = 0;
  k       = 0;
  while (k <= span + 6) begin
    for (int p = 0; p < n_phase; p++) begin
      if (n_phase == 1) begin
        ph  = n_runs % 3;
        src = ((n_runs / 3) % 2 == 0) ? WS_DEV : WS_IRQ;
      end else begin
        ph  = p % 3;
        src = ((k + p) % 2 == 0) ? WS_DEV : WS_IRQ;
      end
      idx = (src == WS_DEV) ? DOM_NPU - DEV_BASE : 0;
      pkg_race_run(k, ph, src, idx, $sformatf("race k=%0d phase %0d %s", k, ph, ws_name(src)),
                   slept);
      n_runs++;
      if (slept) n_slept++;
      if (src == WS_IRQ) begin
        wait_cycles(4);
      end
    end
    k = (k + step > span - dense) ? k + 1 : k + step;
  end
  measure("pkg_wake_race_runs", n_runs);
  measure("pkg_wake_race_slept_runs", n_slept);
  for (int b = 0; b < 4; b++) measure($sformatf("pkg_wake_race_ref_phase_bin%0d_runs", b),
                                      race_phase_bins[b]);
  check(n_slept > 0 && n_slept < n_runs, "pkg_wake_race: both refused and slept outcomes reached");
endtask

// =============================================================================
// Test: pkg_refuse
// =============================================================================
// With every other domain off, package sleep must not start while one core
// keeps running, while firmware holds a domain on with DOM_ON, or while
// PKG_CTRL.EN is clear. Each case is watched for 3000 cycles; the release at
// the end must then let the package sleep.
task automatic pkg_refuse_watch(input string what);
  int          from;
  logic [31:0] status;
  logic        moved;
  from = prec_n;
  wait_cycles(3000);
  prec_check_room(what);
  check(prec_find(from, PS_CLK_REQ_0, -1) < 0 && o_clk_req === 1'b1, $sformatf(
        "%s: the clock request stays high", what));
  moved = 1'b0;
  for (int i = from; i < prec_n; i++)
  if (prec_kind[i] == PS_RAIL_REQ && prec_val[i] == int'(cfg_sleep(pk_cfg, prec_idx[i])))
    moved = 1'b1;
  check(!moved, $sformatf("%s: no rail moves to its sleep VID", what));
  check(prec_find(from, PS_PLL_EN_0, -1) < 0, $sformatf("%s: no PLL is disabled", what));
  reg_rd(R_PKG_STATUS, status);
  check_eq($sformatf("%s: PKG_STATUS reads RUN and no entry", what), 32'h0, status);
  pkg_log_collect();
  check(pk_log_n == 0, $sformatf("%s: no package event logged (%0d)", what, pk_log_n));
endtask

task automatic t_pkg_refuse();
  int off_at;
  int stop_at;
  int spent;
  wait_boot("pkg_refuse");
  pkg_setup();
  reg_wr(R_LOG_CTRL, 32'h1);

  // Core 0 keeps running, everything else off
  reg_wr(R_DOM_OFF, 32'h07C0_0000);
  wait_off(DOM_IO, 3000, spent);
  check(dom_is_off(DOM_IO), "pkg_refuse: I/O off");
  check(dom_running(DOM_CORE0), "pkg_refuse: core 0 running");
  pkg_refuse_watch("pkg_refuse core 0 running");

  // The GPU held on by DOM_ON, every core off
  reg_wr(R_DOM_ON, 32'h1 << DOM_GPU);
  wait_running_mask(N_DOM'(1) << DOM_GPU, 3000, spent);
  wake_cores(16'h000E, "pkg_refuse");
  core_enter_wfi(16'h000F, spent);
  wait_off(DOM_LLC, 8000, spent);
  check(dom_is_off(DOM_LLC), "pkg_refuse: LLC off");
  if (!dom_is_off(DOM_LLC)) pkg_dump_states("pkg_refuse");
  check(dom_running(DOM_GPU) && dom_running(DOM_FABRIC), "pkg_refuse: GPU and fabric running");
  pkg_refuse_watch("pkg_refuse GPU held by DOM_ON");

  // Every domain off with PKG_CTRL.EN clear
  reg_wr(R_PKG_CTRL, 32'h0);
  reg_wr(R_DOM_OFF, 32'h1 << DOM_GPU);
  wait_off(DOM_FABRIC, 8000, spent);
  check(all_dom_off(), "pkg_refuse: every domain off");
  pkg_refuse_watch("pkg_refuse PKG_CTRL.EN clear");

  // Permitted: the package sleeps
  reg_wr(R_PKG_CTRL, 32'h1);
  pkg_wait_stop(6000, stop_at);
  check(stop_at > 0, "pkg_refuse: the package sleeps once PKG_CTRL.EN is set");
  pkg_raise(WS_IRQ, 0);
  pkg_wait_target(WS_IRQ, 0, 20000, spent);
  check(dom_running(0), "pkg_refuse: core 0 wakes the package");
  pkg_drop_wakes();
endtask

// =============================================================================
// Test: pkg_apb_stop
// =============================================================================
// A read of PKG_STATUS and a write of TIMER_DL[15] (never armed here) whose
// setup phase starts at every offset of a window around the handoff: a
// transfer done before the APB hold, one in flight when the hold starts, the
// hold, the handoff decision, the fall of the clock request, the clock stop
// and the first cycles after it. An offset counts free cycles from F, the
// first free cycle with the clock request low, measured in the run when the
// request fell and predicted from the calibration sleeps when it did not.
// A select just before or after F wakes the package before the bench clock
// controller drops ready, so that controller keeps the clock and the
// handoff is refused although the request fell.

// APB pins on the free clock: setup phases, completions, and completions in
// a cycle without a control clock edge
int apb_setup_fcyc;
int apb_done_fcyc;
int apb_done_n;
int apb_early_n;

initial begin
  apb_setup_fcyc = -1;
  apb_done_fcyc  = -1;
  apb_done_n     = 0;
  apb_early_n    = 0;
end

always @(posedge clk_free) begin
  logic setup;
  logic done;
  logic ctl_edge;
  setup    = i_psel === 1'b1 && i_penable === 1'b0;
  done     = i_psel === 1'b1 && i_penable === 1'b1 && o_pready === 1'b1;
  ctl_edge = clk_gate === 1'b1;
  #1;
  if (setup) apb_setup_fcyc = fcyc;
  if (done) begin
    apb_done_fcyc = fcyc;
    apb_done_n    = apb_done_n + 1;
    if (!ctl_edge) apb_early_n = apb_early_n + 1;
  end
end

task automatic pkg_apb_wake_npu(input string what);
  int spent;
  pkg_raise(WS_DEV, DOM_NPU - DEV_BASE);
  pkg_wait_target(WS_DEV, DOM_NPU - DEV_BASE, 20000, spent);
  check(dom_running(DOM_NPU), $sformatf("%s: NPU wakes", what));
  wait_cycles(8);
  pkg_drop_wakes();
endtask

// One sleep from every domain off: free cycles from all-off to F and from F
// to the clock stop
task automatic pkg_apb_calibrate(input string what, output int to_fall, output int to_stop);
  int off_at;
  int stop_at;
  int i_fall;
  int i_stop;
  prec_clear();
  pkg_all_off(what, off_at);
  pkg_wait_stop(6000, stop_at);
  i_fall = prec_find(0, PS_CLK_REQ_0, -1);
  i_stop = prec_find(0, PS_CLK_STOP, -1);
  check(i_fall >= 0 && i_stop > i_fall, $sformatf(
        "%s: the clock request falls and the clock stops", what));
  to_fall = (i_fall < 0) ? -1 : prec_fcyc[i_fall] - off_at;
  to_stop = (i_fall < 0 || i_stop < 0) ? -1 : prec_fcyc[i_stop] - prec_fcyc[i_fall];
  pkg_apb_wake_npu(what);
endtask

// A rail request at another VID after one at its sleep VID
function automatic logic pkg_rails_back();
  logic to_sleep;
  to_sleep = 1'b0;
  for (int i = 0; i < prec_n; i++) begin
    if (prec_kind[i] == PS_RAIL_REQ) begin
      if (prec_val[i] == int'(cfg_sleep(pk_cfg, prec_idx[i]))) to_sleep = 1'b1;
      else if (to_sleep) return 1'b1;
    end
  end
  return 1'b0;
endfunction

// One transfer at offset o from the predicted F. Returns the offsets of its
// setup phase from the predicted F and, when the request fell, from the
// measured one (else APB_NO_FALL), and whether the transfer spanned the
// stop: 1 pending when the clock stopped, 2 started while it was stopped,
// 3 when the request fell and the clock was kept.
localparam int APB_NO_FALL = -1000;

task automatic pkg_apb_stop_run(input int o, input logic wr, input int to_fall, input int jitter,
                                input int lead, input logic [31:0] value, input string what,
                                output int o_nom, output int o_act, output int span);
  logic [31:0] status0;
  logic [31:0] res0;
  logic [31:0] data;
  logic        err;
  logic        slept;
  logic        accepted;
  int          ctl_ps;
  int          ref_ps;
  int          stop_edges;
  int          off_at;
  int          fall_pred;
  int          setup_at;
  int          done_at;
  int          done0;
  int          early0;
  int          wait_n;
  int          i_fall;
  int          i_stop;
  int          i_run;
  int          i_rise;
  int          fall_at;
  int          stop_at;
  int          run_at;
  int          outcome;
  int          state;
  int          dummy;
  ctl_ps     = 2 * CLK_HALF;
  ref_ps     = 2 * ref_half;
  stop_edges = ccu_stop_delay + 1;
  reg_rd(R_PKG_STATUS, status0);
  reg_rd(R_PKG_RESIDENCY, res0);
  reg_wr(R_LOG_CTRL, 32'h1);
  reg_wr(R_IRQ_STATUS, 32'h3FF);

  // The step recorder holds fewer steps than a sweep makes, so every run
  // restarts it
  prec_clear();
  wait_free(lead);
  pkg_all_off(what, off_at);
  fall_pred = off_at + to_fall;
  check(fcyc < fall_pred + o - 1, $sformatf("%s: the offset lies after all-off", what));

  // Setup phase in free cycle fall_pred + o
  while (fcyc < fall_pred + o - 1) begin
    @(posedge clk_free);
    #1;
  end
  done0  = apb_done_n;
  early0 = apb_early_n;
  apb_do(wr, wr ? R_TIMER_DL + 4 * 15 : R_PKG_STATUS, value, 4'hF, data, err);
  wait_n = u_apb.last_wait;
  #2;
  setup_at = apb_setup_fcyc;
  done_at  = apb_done_fcyc;

  // A transfer done before the hold leaves the entry to go on to the sleep.
  // The NPU is woken once the request falls, or once a refusal sends a rail
  // back from its sleep VID, before a second entry can start. A transfer
  // that completes after the fall has already seen the handoff end, so the
  // stop is awaited only while the request is still low, or the wait would
  // run into the next entry after a kept clock.
  while (prec_find(0, PS_CLK_REQ_0, -1) < 0 && !pkg_rails_back() && fcyc <= fall_pred + jitter + 2)
  begin
    @(posedge clk_free);
    #1;
  end
  i_fall = prec_find(0, PS_CLK_REQ_0, -1);
  if (i_fall >= 0 && prec_find(i_fall, PS_CLK_REQ_1, -1) < 0 && prec_find(0, PS_CLK_STOP, -1) < 0)
    pkg_wait_stop(200, dummy);
  pkg_apb_wake_npu(what);

  i_fall   = prec_find(0, PS_CLK_REQ_0, -1);
  i_rise   = (i_fall < 0) ? -1 : prec_find(i_fall, PS_CLK_REQ_1, -1);
  i_stop   = prec_find(0, PS_CLK_STOP, -1);
  i_run    = (i_stop < 0) ? -1 : prec_find(i_stop, PS_CLK_RUN, -1);
  accepted = i_fall >= 0;
  slept    = i_stop >= 0;
  fall_at  = (i_fall < 0) ? -1 : prec_fcyc[i_fall];
  stop_at  = (i_stop < 0) ? -1 : prec_fcyc[i_stop];
  run_at   = (i_run < 0) ? -1 : prec_fcyc[i_run];
  o_nom    = setup_at - fall_pred;
  o_act    = accepted ? setup_at - fall_at : APB_NO_FALL;
  check(!slept || (accepted && i_stop > i_fall), $sformatf(
        "%s: the clock stops only after its request falls", what));
  check_eq($sformatf("%s: setup phase in the intended free cycle", what), 64'(fall_pred + o),
           64'(setup_at));

  // Outcome against the specification, from the predicted fall and, when
  // the request fell, from the measured one
  outcome = apb_stop_outcome(o_nom, jitter, ctl_ps, ref_ps, stop_edges);
  if (outcome != APB_EITHER)
    check(slept == (outcome == APB_SLEEPS), $sformatf(
          "%s: the handoff %s (setup %0d cycles from the predicted fall)",
          what,
          (outcome == APB_SLEEPS) ? "sleeps" : "is refused",
          o_nom
          ));
  if (accepted) begin
    outcome = apb_stop_outcome(o_act, 0, ctl_ps, ref_ps, stop_edges);
    if (outcome != APB_EITHER)
      check(slept == (outcome == APB_SLEEPS), $sformatf(
            "%s: the handoff %s (setup %0d cycles from the measured fall)",
            what,
            (outcome == APB_SLEEPS) ? "sleeps" : "is refused",
            o_act
            ));
  end
  if (accepted && !slept && done_at > fall_at)
    check(i_rise >= 0 && prec_fcyc[i_rise] < done_at, $sformatf(
          "%s: a kept handoff ends with the request raised again before the transfer completes",
          what));
  if (accepted && done_at > fall_at)
    check(setup_at - fall_at >= sel_slept_first(ctl_ps, ref_ps), $sformatf(
          "%s: a transfer pending at an accepted handoff was selected too late to be seen (%0d)",
          what,
          setup_at - fall_at
          ));

  // The transfer itself
  check(!err, $sformatf("%s: completes without PSLVERR", what));
  check_eq($sformatf("%s: exactly one completion on the bus", what), 64'd1, 64'(apb_done_n - done0));
  check_eq($sformatf("%s: no PREADY in a cycle without a control clock edge", what), 64'd0,
           64'(apb_early_n - early0));
  span = (accepted && !slept) ? 3 : 0;
  if (slept && done_at > stop_at) begin
    span = (setup_at <= stop_at) ? 1 : 2;
    check(run_at >= 0 && run_at < done_at, $sformatf(
          "%s: a transfer that spans the stop completes after the clock runs again", what));
  end
  if (accepted && done_at <= (slept ? stop_at : fall_at))
    check(wait_n == 0 && done_at <= fall_at + hold_refuse_sure(ctl_ps, ref_ps), $sformatf(
          "%s: a transfer done before the stop was accepted before the hold (%0d waits, done %0d cycles from the fall)",
          what,
          wait_n,
          done_at - fall_at
          ));
  if (!wr) begin
    check_eq($sformatf("%s: the read returns ENTRIES as updated at its acceptance", what),
             64'(status0[31:16] + ((slept && done_at > fall_at) ? 1 : 0)), 64'(data[31:16]));
    check_eq($sformatf("%s: the read returns 0 in the reserved bits", what), 64'd0,
             64'(data[15:4]));
    state = int'(data[3:0]);
    if (wait_n > 0)
      check(state == PKG_RUN || state == PKG_RELEASE, $sformatf(
            "%s: a held read returns the state after the hold (RUN or RELEASE, reads %0d)", what,
            state));
    else
      check(state == PKG_RUN || state == PKG_PLL_OFF || state == PKG_RAIL || state == PKG_RELEASE,
            $sformatf("%s: the read returns a state firmware can see (reads %0d)", what, state));
  end else begin
    reg_expect(R_TIMER_DL + 4 * 15, value, $sformatf("%s: the write landed", what));
  end
  pkg_check_counters(0, status0, res0, slept, what);
  pkg_log_check(slept, 1'b0, what);
endtask

localparam int APB_COV_N = 64;

task automatic t_pkg_apb_stop();
  int          ctl_ps;
  int          ref_ps;
  int          to_fall;
  int          to_stop;
  int          fall_min;
  int          fall_max;
  int          stop_max;
  int          jitter;
  int          o_lo;
  int          o_hi;
  int          o_nom;
  int          o_act;
  int          act_lo;
  int          span;
  int          n_runs;
  int          n_span       [2];
  int          n_stopped    [2];
  int          n_kept       [2];
  int          cov_nom      [2][APB_COV_N];
  int          cov_act      [2][APB_COV_N];
  logic [31:0] value;
  logic        missing;
  wait_boot("pkg_apb_stop");
  pkg_setup();
  ctl_ps = 2 * CLK_HALF;
  ref_ps = 2 * ref_half;

  // The first sleep starts from the boot state, the calibration sleeps from
  // the state every run starts from
  pkg_apb_calibrate("pkg_apb_stop warm-up", to_fall, to_stop);
  fall_min = 1 << 30;
  fall_max = -1;
  stop_max = -1;
  for (int i = 0; i < 4; i++) begin
    pkg_apb_calibrate($sformatf("pkg_apb_stop calibration %0d", i), to_fall, to_stop);
    if (to_fall < fall_min) fall_min = to_fall;
    if (to_fall > fall_max) fall_max = to_fall;
    if (to_stop > stop_max) stop_max = to_stop;
  end
  check(fall_min > 0 && stop_max > 0, "pkg_apb_stop: calibration sleeps reached");
  if (!(fall_min > 0 && stop_max > 0)) return;
  jitter = fall_max - fall_min + 1;
  o_lo   = hold_refuse_first(ctl_ps, ref_ps) - 1 - jitter;
  o_hi   = stop_max + 3;
  void'($value$plusargs("APB_LO=%d", o_lo));
  void'($value$plusargs("APB_HI=%d", o_hi));
  measure("pkg_apb_stop_alloff_to_fall_min_cycles", fall_min);
  measure("pkg_apb_stop_alloff_to_fall_max_cycles", fall_max);
  measure("pkg_apb_stop_fall_to_stop_max_cycles", stop_max);
  note($sformatf("offsets %0d to %0d from the fall, prediction jitter %0d", o_lo, o_hi, jitter));
  check(o_hi - o_lo < APB_COV_N, "pkg_apb_stop: the window fits the coverage table");
  if (o_hi - o_lo >= APB_COV_N) return;
  pkg_watchdog_runs(4 * (o_hi - o_lo + 1));

  for (int k = 0; k < 2; k++) begin
    n_span[k]    = 0;
    n_stopped[k] = 0;
    n_kept[k]    = 0;
    for (int i = 0; i < APB_COV_N; i++) begin
      cov_nom[k][i] = 0;
      cov_act[k][i] = 0;
    end
  end
  n_runs  = 0;

  // Every offset of the window from the predicted fall, then passes over
  // the offsets after the fall that no run reached from the measured one.
  // The prediction takes the earliest fall, so a miss is retried aimed up to
  // jitter cycles later, each pass after a lead of its own number of cycles
  // to move the reference clock phase.
  act_lo = sel_refuse_last(ctl_ps, ref_ps) + 1;
  for (int pass = 0; pass < 1 + 4 * (jitter + 1); pass++) begin
    for (int o = o_lo; o <= o_hi; o++) begin
      for (int wr = 0; wr < 2; wr++) begin
        if (pass > 0 && cov_nom[wr][o-o_lo] > 0 && (o < act_lo || cov_act[wr][o-o_lo] > 0))
          continue;
        value = 32'hC0DE_0000 | 32'(n_runs);
        pkg_apb_stop_run(o + ((pass == 0) ? 0 : (pass - 1) % (jitter + 1)), wr[0], fall_min, jitter,
                         pass, value, $sformatf("pkg_apb_stop %s at %0d pass %0d",
                                          (wr != 0) ? "write" : "read", o, pass), o_nom, o_act,
                         span);
        n_runs++;
        if (span == 1) n_span[wr]++;
        if (span == 2) n_stopped[wr]++;
        if (span == 3) n_kept[wr]++;
        if (o_nom >= o_lo && o_nom <= o_hi) cov_nom[wr][o_nom-o_lo]++;
        if (o_act >= o_lo && o_act <= o_hi) cov_act[wr][o_act-o_lo]++;
      end
    end
  end

  // Coverage of the window: every offset from the predicted fall, and every
  // offset from the measured fall from the first at which the decision can
  // no longer see the select
  missing = 1'b0;
  for (int wr = 0; wr < 2; wr++)
  for (int o = o_lo; o <= o_hi; o++) begin
    if (cov_nom[wr][o-o_lo] == 0) begin
      missing = 1'b1;
      $display("  no %s with its setup phase %0d cycles from the predicted fall",
               (wr != 0) ? "write" : "read", o);
    end
    if (o >= act_lo && cov_act[wr][o-o_lo] == 0) begin
      missing = 1'b1;
      $display("  no %s with its setup phase %0d cycles from the measured fall",
               (wr != 0) ? "write" : "read", o);
    end
  end
  check(!missing, $sformatf(
        "pkg_apb_stop: a read and a write start in every cycle from %0d to %0d around the fall",
        o_lo,
        o_hi
        ));
  measure("pkg_apb_stop_runs", n_runs);
  measure("pkg_apb_stop_reads_pending_at_the_stop", n_span[0]);
  measure("pkg_apb_stop_writes_pending_at_the_stop", n_span[1]);
  measure("pkg_apb_stop_reads_started_while_stopped", n_stopped[0]);
  measure("pkg_apb_stop_writes_started_while_stopped", n_stopped[1]);
  check(n_span[0] > 0 && n_span[1] > 0, "pkg_apb_stop: a read and a write were pending when the clock stopped");
  check(n_stopped[0] > 0 && n_stopped[1] > 0,
        "pkg_apb_stop: a read and a write started while the clock was stopped");
  measure("pkg_apb_stop_reads_kept_clock", n_kept[0]);
  measure("pkg_apb_stop_writes_kept_clock", n_kept[1]);
  check(n_kept[0] > 0 && n_kept[1] > 0,
        "pkg_apb_stop: a read and a write kept the clock after the request fell");
endtask

// =============================================================================
// Test: pkg_reset_apb_first
// =============================================================================
// A control reset alone while the package sleeps, with a transfer whose setup
// phase is in the first free cycle after the reset pin rises: a read of
// PKG_STATUS, then a write of RUSH_BUDGET. A third round asserts the reset
// while a read that woke the package is still waiting for the clock. Each
// transfer waits for the post-reset clearing and is carried out on the reset
// state, and none completes in a cycle without a control clock edge.
task automatic pkg_reset_asleep(input string what);
  int off_at;
  int stop_at;
  pkg_setup();
  reg_wr(R_RUSH_BUDGET, 32'h0000_0033);
  pkg_all_off(what, off_at);
  pkg_wait_stop(6000, stop_at);
  check(stop_at > 0, $sformatf("%s: the package sleeps and the control clock stops", what));
  wait_ref(4);
endtask

// Pin low for three reference cycles, released a little after a free edge
task automatic pkg_reset_pulse();
  #(ref_half / 2 + 113);
  i_rst_n = 1'b0;
  wait_ref(3);
  @(posedge clk_free);
  #(CLK_HALF / 2 + 71);
  i_rst_n = 1'b1;
endtask

task automatic t_pkg_reset_apb_first();
  logic [31:0] data;
  logic        err;
  int          done0;
  int          early0;
  int          rise_at;
  int          wait_n;
  string       what;
  wait_boot("pkg_reset_apb_first");
  for (int round = 0; round < 3; round++) begin
    what = (round == 0) ? "pkg_reset_apb_first read" :
        (round == 1) ? "pkg_reset_apb_first write" : "pkg_reset_apb_first read across the reset";
    pkg_reset_asleep(what);
    done0  = apb_done_n;
    early0 = apb_early_n;
    if (round < 2) begin
      pkg_reset_pulse();
      rise_at = fcyc;
      apb_do(round == 1, (round == 1) ? R_RUSH_BUDGET : R_PKG_STATUS, 32'h0000_0021, 4'hF, data,
             err);
      wait_n = u_apb.last_wait;
      #2;
      check_eq($sformatf("%s: setup phase in the first free cycle after the reset pin rises", what),
               64'(rise_at + 1), 64'(apb_setup_fcyc));
    end else begin
      // The read wakes the package, and the reset asserts before the clock
      // can restart, so the read is accepted after the reset
      fork
        apb_do(1'b0, R_PKG_STATUS, 32'h0, 4'h0, data, err);
        begin
          wait_free(2);
          pkg_reset_pulse();
        end
      join
      wait_n = u_apb.last_wait;
      #2;
    end
    check(!err, $sformatf("%s: completes without PSLVERR", what));
    check(wait_n > 0, $sformatf("%s: PREADY held low until the clearing ends (%0d waits)", what,
                                wait_n));
    check_eq($sformatf("%s: exactly one completion on the bus", what), 64'd1,
             64'(apb_done_n - done0));
    check_eq($sformatf("%s: no PREADY in a cycle without a control clock edge", what), 64'd0,
             64'(apb_early_n - early0));
    if (round != 1)
      check_eq($sformatf("%s: the read returns PKG_STATUS as reset (no entry, RUN)", what), 64'd0,
               64'(data));
    check_after_ctl_reset(what);
    reg_expect(R_RUSH_BUDGET, (round == 1) ? 32'h0000_0021 : 32'h0000_0010, $sformatf(
               "%s: RUSH_BUDGET holds %s", what, (round == 1) ? "the held write" : "its reset value"));
    reg_expect(R_PKG_STATUS, 32'h0, $sformatf("%s: the reset cleared PKG_STATUS", what));
    reg_expect(R_PKG_RESIDENCY, 32'h0, $sformatf("%s: the reset cleared PKG_RESIDENCY", what));
    reg_expect(R_PKG_CTRL, 32'h0, $sformatf("%s: the reset cleared PKG_CTRL", what));
  end
endtask

// =============================================================================
// Test: pkg_trip_entry
// =============================================================================
// A critical thermal trip raised at several points of the package entry:
// during the dwell, while the rails move, in the APB hold and while the
// clock is stopped. The entry must complete or be refused cleanly, the trip
// stays sticky, every ceiling is the lowest P-state, and after the wake the
// PLLs are enabled at the lowest word.
task automatic t_pkg_trip_entry();
  int          off_at;
  int          stop_at;
  int          span;
  int          dummy;
  int          at;
  logic [31:0] data;
  int          offsets[4];
  wait_boot("pkg_trip_entry");
  pkg_setup();

  pkg_all_off("pkg_trip_entry calibration", off_at);
  pkg_wait_stop(6000, stop_at);
  check(stop_at > 0, "pkg_trip_entry: calibration sleep reached");
  span = stop_at - off_at;
  pkg_raise(WS_DEV, DOM_NPU - DEV_BASE);
  pkg_wait_target(WS_DEV, DOM_NPU - DEV_BASE, 20000, dummy);
  wait_cycles(8);
  pkg_drop_wakes();

  offsets[0] = 10;
  offsets[1] = DWELL_CYCLES + 4;
  offsets[2] = span - 15;
  offsets[3] = span + 4;
  for (int i = 0; i < 4; i++) begin
    pkg_all_off($sformatf("pkg_trip_entry %0d", i), off_at);
    wait_free_until_fcyc(off_at + offsets[i]);
    if (i == 0) begin
      // First trip: every sensor of rail 5 jumps above the critical level
      for (int s = 14; s < 16; s++) begin
        sensor_period[s] = 16'd4;
        sensor_step[s]   = TEMP_W'(400);
        sensor_target[s] = TEMP_W'(1000);
      end
    end
    pkg_wait_stop(3000, stop_at);
    note($sformatf("trip %0d at %0d cycles after all-off: clock %s", i, offsets[i],
                   (stop_at > 0) ? "stopped" : "kept running"));
    pkg_raise(WS_DEV, DOM_NPU - DEV_BASE);
    pkg_wait_target(WS_DEV, DOM_NPU - DEV_BASE, 20000, dummy);
    check(dom_running(DOM_NPU), $sformatf("pkg_trip_entry %0d: NPU wakes after the entry", i));
    wait_cycles(8);
    pkg_drop_wakes();
    check(o_thermal_trip === 1'b1, $sformatf("pkg_trip_entry %0d: o_thermal_trip high and sticky",
                                             i));
    reg_rd(R_THERM_STATUS, data);
    check(data[0] === 1'b1, $sformatf("pkg_trip_entry %0d: THERM_STATUS.TRIP set", i));
    for (int j = 0; j < 4; j++) begin
      reg_rd(R_PLL_CEIL0 + 4 * j, data);
      check_eq($sformatf("pkg_trip_entry %0d: PLL %0d ceiling at the lowest word", i, 2 * j),
               cfg_freq(pk_cfg, 2 * j, 0), data[11:0]);
      if (j < 3)
        check_eq($sformatf("pkg_trip_entry %0d: PLL %0d ceiling at the lowest word", i, 2 * j + 1),
                 cfg_freq(pk_cfg, 2 * j + 1, 0), data[27:16]);
    end
    pk_cfg.trip = 1'b1;
    for (int p = 0; p < N_PLL; p++)
    if (pll_on(p, wake_mask(WS_DEV, DOM_NPU - DEV_BASE)))
      check_eq($sformatf("pkg_trip_entry %0d: PLL %0d enabled at the lowest word", i, p),
               pll_word(pk_cfg, p, wake_mask(WS_DEV, DOM_NPU - DEV_BASE)), o_pll_freq[p]);
  end

  // The package still sleeps and wakes after the trip
  pkg_all_off("pkg_trip_entry after", off_at);
  pkg_wait_stop(6000, stop_at);
  check(stop_at > 0, "pkg_trip_entry: the package sleeps again after the trip");
  pkg_raise(WS_IRQ, 0);
  pkg_wait_target(WS_IRQ, 0, 20000, dummy);
  check(dom_running(0), "pkg_trip_entry: core 0 wakes the package after the trip");
  pkg_drop_wakes();
endtask

// =============================================================================
// Test: pkg_timer_wrap
// =============================================================================
// Two timers armed near the wrap of the time base, which the harness presets
// because no port moves it. The model picks the timer with the least time
// left, and that timer alone must wake the package, neither early nor late,
// with the entry, exit, counters and log checked as for any timer wake. The
// first run has the earliest deadline after the wrap, so the sleep spans it.
// The second is the example of the specification, with the earliest deadline
// before the wrap and the later one after it.
task automatic pkg_timer_wrap_run(input logic [31:0] now_set, input int timer_a,
                                  input logic [31:0] dl_a, input int timer_b,
                                  input logic [31:0] dl_b, input string what);
  logic [31:0]               status0;
  logic [31:0]               res0;
  logic [31:0]               now;
  logic [31:0]               arm;
  logic [N_CORE-1:0][31:0]   dl;
  logic [N_DOM-1:0]          wmask;
  logic [N_DOM-1:0]          saved;
  int                        first;
  int                        later;
  int                        tick_at_now;
  int                        dl_tick;
  int                        from;
  int                        entry_from;
  int                        off_at;
  int                        stop_at;
  int                        spent;
  int                        i_req1;
  reg_rd(R_PKG_STATUS, status0);
  reg_rd(R_PKG_RESIDENCY, res0);
  reg_wr(R_LOG_CTRL, 32'h1);
  reg_wr(R_IRQ_STATUS, 32'h3FF);

  // Time base moved near the wrap, then the two timers armed
  u_harness.preset_time_base(now_set);
  reg_rd(R_NOW, now);
  tick_at_now = model_ticks;
  check(now - now_set <= 32'd2, $sformatf("%s: NOW reads 0x%08h after the preset to 0x%08h", what,
                                          now, now_set));
  dl            = '0;
  dl[timer_a]   = dl_a;
  dl[timer_b]   = dl_b;
  reg_wr(R_TIMER_DL + 4 * timer_a, dl_a);
  reg_wr(R_TIMER_DL + 4 * timer_b, dl_b);
  reg_wr(R_TIMER_ARM, (32'h1 << timer_a) | (32'h1 << timer_b));
  first = earliest_timer(N_CORE'((32'h1 << timer_a) | (32'h1 << timer_b)), dl, now);
  later = (first == timer_a) ? timer_b : timer_a;
  wmask = wake_mask(WS_TIMER, first);
  // Harness tick at which NOW reaches the earliest deadline
  dl_tick = tick_at_now + int'(dl[first] - now);
  note($sformatf("%s: NOW 0x%08h, timer %0d at 0x%08h and timer %0d at 0x%08h, model picks %0d",
                 what, now, timer_a, dl_a, timer_b, dl_b, first));

  // Entry
  from = prec_n;
  pkg_all_off(what, off_at);
  pkg_wait_stop(6000, stop_at);
  check(stop_at > 0, $sformatf("%s: the package sleeps and the control clock stops", what));
  if (stop_at < 0) return;
  pkg_check_entry(from, what);
  check(model_ticks < dl_tick - 1, $sformatf("%s: asleep before the earliest deadline", what));

  // Wake by the earliest deadline, not before it
  saved      = dom_saved;
  entry_from = from;
  rec_clear_all();
  from = prec_n;
  pkg_wait_target(WS_TIMER, first, 30000, spent);
  check(ws_target_up(WS_TIMER, first), $sformatf("%s: timer %0d wakes core %0d", what, first,
                                                  first));
  @(posedge clk_free);
  #2;
  i_core_irq[first] = 1'b1;
  prec_check_room(what);
  i_req1 = prec_find(from, PS_CLK_REQ_1, -1);
  check(i_req1 >= 0 && prec_tick[i_req1] >= dl_tick - 1 && prec_tick[i_req1] <= dl_tick + 1,
        $sformatf(
        "%s: the clock request rises at the deadline (tick %0d, deadline at tick %0d)",
        what,
        (i_req1 < 0) ? -1 : prec_tick[i_req1],
        dl_tick
        ));
  pkg_check_exit(from, wmask, saved, what);
  reg_expect(R_TIMER_ARM, 32'h1 << later, $sformatf(
             "%s: timer %0d fired and timer %0d is still armed", what, first, later));
  reg_rd(R_NOW, now);
  check(now - dl[first] < 32'h8000_0000, $sformatf("%s: NOW 0x%08h has passed the deadline", what,
                                                   now));
  wait_cycles(8);
  pkg_drop_wakes();
  pkg_check_counters(entry_from, status0, res0, 1'b1, what);
  pkg_log_check(1'b1, 1'b0, what);
  reg_wr(R_TIMER_DISARM, 32'h1 << later);
endtask

task automatic t_pkg_timer_wrap();
  wait_boot("pkg_timer_wrap");
  pkg_setup();
  pkg_watchdog_runs(10);
  pkg_timer_wrap_run(32'hFFFF_FF00, 4, 32'h0000_0200, 9, 32'h0000_0040,
                     "pkg_timer_wrap deadline after the wrap");
  pkg_timer_wrap_run(32'hFFFF_FF00, 4, 32'h0000_0100, 9, 32'hFFFF_FFF0,
                     "pkg_timer_wrap deadline before the wrap");
endtask
