// =============================================================================
// tests_grant.svh : uncore follow limit and multi-kind rush grants
// =============================================================================

localparam int R_RAIL_VID_SOC = 12'h424;
localparam int R_PLL_FREQ_UNCORE = 12'h438;
localparam int R_PLL_CEIL_UNCORE = 12'h448;

// =============================================================================
// Follow limit expectations
// =============================================================================
// Tables as firmware writes them: the uncore table of this test, entry e at
// word 0x060 x (e + 1) and VID 0x30 + 5e, and the reset table of every other
// PLL, entry e at word 0x080 x (e + 1) and VID 0x30 + 8e.
function automatic logic [FREQ_W-1:0] low_word(input int e);
  return FREQ_W'(12'h060 * (e + 1));
endfunction

function automatic logic [VID_W-1:0] low_vid(input int e);
  return VID_W'(8'h30 + 5 * e);
endfunction

function automatic logic [FREQ_W-1:0] reset_word(input int e);
  return FREQ_W'(12'h080 * (e + 1));
endfunction

// Need of a word in the uncore table: the lowest entry whose word is at
// least the word, entry 7 when none is
function automatic logic [VID_W-1:0] low_need(input logic [FREQ_W-1:0] w);
  for (int e = 0; e < N_PSTATE; e++) if (low_word(e) >= w) return low_vid(e);
  return low_vid(N_PSTATE - 1);
endfunction

// Uncore word with LLC_FOLLOW set and no ceiling: the fastest cluster with a
// domain not off, limited to entry 7 of the uncore table, and at least the
// uncore's own vote
function automatic logic [FREQ_W-1:0] follow_low_word(input int own);
  logic [FREQ_W-1:0] w;
  logic              on;
  w = '0;
  for (int c = 0; c < N_CLUSTER; c++) begin
    on = 1'b0;
    for (int d = 0; d < N_DOM; d++) if (dom_pll(d) == PLL_CL0 + c && !dom_is_off(d)) on = 1'b1;
    if (on && reset_word(pst_req[c]) > w) w = reset_word(pst_req[c]);
  end
  if (w > low_word(N_PSTATE - 1)) w = low_word(N_PSTATE - 1);
  if (low_word(own) > w) w = low_word(own);
  return w;
endfunction

// =============================================================================
// Test: dvfs_follow_low
// =============================================================================
// The uncore table lies below the cluster tables and LLC_FOLLOW is set. The
// LLC and fabric must run at the follow word limited to entry 7 of their own
// table, and the SOC rail must be asked for the VID of that word in the
// uncore table and never above entry 7. Every SOC request and every uncore
// PLL update is recorded at its rising edge.
int follow_soc_n;
logic [VID_W-1:0] follow_soc_vid[16];
int follow_soc_at[16];
int follow_pll_n;
logic [FREQ_W-1:0] follow_pll_word[16];
int follow_pll_at[16];
logic [VID_W-1:0] follow_soc_max;
logic [FREQ_W-1:0] follow_word_max;
logic follow_watch;

task automatic follow_monitor();
  logic req_q;
  logic upd_q;
  req_q = o_rail_req[RAIL_SOC];
  upd_q = o_pll_update[PLL_UNCORE];
  while (follow_watch) begin
    @(posedge i_clk);
    #1;
    if (o_rail_req[RAIL_SOC] && !req_q) begin
      if (follow_soc_n < 16) begin
        follow_soc_vid[follow_soc_n] = o_rail_vid[RAIL_SOC];
        follow_soc_at[follow_soc_n]  = cyc;
      end
      follow_soc_n++;
    end
    if (o_rail_req[RAIL_SOC] && o_rail_vid[RAIL_SOC] > follow_soc_max)
      follow_soc_max = o_rail_vid[RAIL_SOC];
    if (o_pll_update[PLL_UNCORE] && !upd_q) begin
      if (follow_pll_n < 16) begin
        follow_pll_word[follow_pll_n] = o_pll_freq[PLL_UNCORE];
        follow_pll_at[follow_pll_n]   = cyc;
      end
      follow_pll_n++;
    end
    if (o_pll_en[PLL_UNCORE] && o_pll_freq[PLL_UNCORE] > follow_word_max)
      follow_word_max = o_pll_freq[PLL_UNCORE];
    req_q = o_rail_req[RAIL_SOC];
    upd_q = o_pll_update[PLL_UNCORE];
  end
endtask

task automatic follow_clear();
  follow_soc_n = 0;
  follow_pll_n = 0;
endtask

// Waits until the SOC engine and the uncore PLL are at rest for 32 cycles
task automatic follow_settle(input string what);
  int spent;
  int quiet;
  spent = 0;
  quiet = 0;
  while (quiet < 32 && spent < 6000) begin
    @(posedge i_clk);
    #1;
    spent++;
    if (!o_rail_req[RAIL_SOC] && !i_rail_ack[RAIL_SOC] && !rail_busy[RAIL_SOC] &&
        !o_pll_update[PLL_UNCORE] && i_pll_lock[PLL_UNCORE])
      quiet++;
    else quiet = 0;
  end
  check(quiet >= 32, $sformatf("%s: SOC rail and uncore PLL settle", what));
endtask

// One step of the test: the requests seen since follow_clear() must be
// exactly the expected rail request and PLL update, in the order that the
// direction gives, and the settled values must read back.
task automatic follow_expect(input string what, input logic [FREQ_W-1:0] word,
                             input logic [VID_W-1:0] vid, input logic rail_first,
                             input logic rail_moves, input logic pll_moves);
  logic [31:0] data;
  follow_settle(what);
  check_eq($sformatf("%s: SOC rail requests", what), rail_moves ? 1 : 0, follow_soc_n);
  check_eq($sformatf("%s: uncore PLL updates", what), pll_moves ? 1 : 0, follow_pll_n);
  if (rail_moves && follow_soc_n >= 1)
    check_eq($sformatf("%s: SOC request VID", what), vid, follow_soc_vid[0]);
  if (pll_moves && follow_pll_n >= 1)
    check_eq($sformatf("%s: uncore PLL update word", what), word, follow_pll_word[0]);
  if (rail_moves && pll_moves && follow_soc_n == 1 && follow_pll_n == 1) begin
    if (rail_first)
      check(follow_soc_at[0] < follow_pll_at[0], $sformatf(
            "%s: SOC raised (cycle %0d) before the uncore PLL update (cycle %0d)",
            what,
            follow_soc_at[0],
            follow_pll_at[0]
            ));
    else
      check(follow_pll_at[0] < follow_soc_at[0], $sformatf(
            "%s: uncore PLL update (cycle %0d) before the SOC lowering (cycle %0d)",
            what,
            follow_pll_at[0],
            follow_soc_at[0]
            ));
  end
  check_eq($sformatf("%s: uncore PLL word at the pins", what), word, o_pll_freq[PLL_UNCORE]);
  check(o_pll_en[PLL_UNCORE] && i_pll_lock[PLL_UNCORE] && !o_pll_update[PLL_UNCORE], $sformatf(
        "%s: uncore PLL enabled and locked", what));
  check_eq($sformatf("%s: SOC rail VID at the pins", what), vid, o_rail_vid[RAIL_SOC]);
  check_eq($sformatf("%s: SOC regulator output", what), vid, rail_vout[RAIL_SOC]);
  reg_rd(R_PLL_FREQ_UNCORE, data);
  check_eq($sformatf("%s: PLL_FREQ[2].FREQ4", what), word, data[11:0]);
  reg_rd(R_RAIL_VID_SOC, data);
  check_eq($sformatf("%s: RAIL_VID1.VID5", what), vid, data[15:8]);
  follow_clear();
endtask

task automatic t_dvfs_follow_low();
  string              what;
  logic  [      31:0] data;
  logic  [FREQ_W-1:0] word;
  logic  [ VID_W-1:0] vid;
  logic  [ VID_W-1:0] io_vid;
  what   = "dvfs_follow_low";
  io_vid = 8'h40;
  wait_boot(what);

  // Reset state that the expectations rest on
  reg_expect(R_DVFS_CTRL, 32'h0000_0140, "DVFS_CTRL at reset: LLC_FOLLOW set, IO_VID 0x40");
  reg_rd(R_PLL_CEIL_UNCORE, data);
  check_eq("PLL_CEIL[2].CEIL4 at reset: no ceiling", 12'hFFF, data[11:0]);
  check(dom_running(DOM_CORE0) && dom_running(DOM_L2_0) && dom_running(DOM_LLC) && dom_running(
        DOM_FABRIC), "core 0, L2 0, LLC and fabric running");
  for (int d = 0; d < N_DOM; d++)
    if (!BOOT_MASK[d]) check(dom_is_off(d), $sformatf("domain %0d off", d));
  for (int k = 0; k < N_PLL; k++) pst_req[k] = 3'd4;
  follow_settle(what);

  // Uncore table written from entry 7 down, so that no write raises the need
  // of the word the uncore runs at
  follow_soc_max  = '0;
  follow_word_max = '0;
  follow_clear();
  follow_watch = 1'b1;
  fork
    follow_monitor();
  join_none
  for (int e = N_PSTATE - 1; e >= 0; e--)
    reg_wr(R_PSTATE_TBL + 32'h20 * PLL_UNCORE + 4 * e, {8'h00, low_vid(e), 4'h0, low_word(e)});
  word = follow_low_word(4);
  vid  = (low_need(word) > io_vid) ? low_need(word) : io_vid;
  note($sformatf("%s: table written, P4 everywhere: word 0x%03h, SOC VID 0x%02h", what, word, vid));
  follow_expect("uncore table below the clusters, P4 everywhere", word, vid, 1'b0, 1'b1, 1'b0);

  // P-state 7 on every PLL: the follow word is limited to entry 7
  for (int k = 0; k < N_PLL; k++) pst_req[k] = 3'd7;
  pstate_write(what);
  word = follow_low_word(7);
  vid  = (low_need(word) > io_vid) ? low_need(word) : io_vid;
  note($sformatf("%s: P7 everywhere: word 0x%03h, SOC VID 0x%02h", what, word, vid));
  follow_expect("R2: P7 everywhere", word, vid, 1'b1, 1'b1, 1'b1);

  // A cluster word below the limit becomes the follow word
  pst_req[PLL_CL0]    = 3'd4;
  pst_req[PLL_UNCORE] = 3'd2;
  pstate_write(what);
  word = follow_low_word(2);
  vid  = (low_need(word) > io_vid) ? low_need(word) : io_vid;
  note($sformatf("%s: cluster 0 at P4, uncore P2: word 0x%03h, SOC VID 0x%02h", what, word, vid));
  follow_expect("cluster 0 at P4 below the limit", word, vid, 1'b0, 1'b1, 1'b1);

  follow_watch = 1'b0;
  wait_cycles(2);
  check_le("SOC rail never asked above entry 7 of the uncore table", int'(low_vid(N_PSTATE - 1)),
           int'(follow_soc_max));
  check_le("uncore PLL never above the word of uncore entry 7", int'(low_word(N_PSTATE - 1)),
           int'(follow_word_max));
endtask

// =============================================================================
// Rush arbiter and switch-on model
// =============================================================================
// A cycle model of the rush-current arbiter of the domain tree chapter and of
// the X_SEG, X_HOLD and OFF steps of the sequencer chapter. It is stepped once
// per control cycle from the pins: the segment acknowledges as the two-flop
// synchronizers present them, the DOM_ON, DOM_OFF and DOM_RETRY writes as the
// register file presents them in the cycle after the accept, and its own
// segment enables. The enables it predicts for the next cycle are compared
// with the pins. Two copies run side by side. Copy RUSH_ALT charges every
// grant, as the arbiter did before a grant could take over a waiting charge.
localparam int RUSH_MAIN = 0;
localparam int RUSH_ALT = 1;

int rm_charged[2][N_KIND];
int rm_cost[2][N_KIND];
int rm_inflight[2];
int rm_headroom[2];
int rm_grant_ptr[2];
int rm_release_ptr[2];
logic rm_takeover[2];
logic rm_in_off[2][N_DOM];
logic rm_in_seg[2][N_DOM];
logic rm_in_hold[2][N_DOM];
logic [N_SEG-1:0] rm_en[2][N_DOM];
int rm_timer[2][N_DOM];

function automatic logic [N_SEG-1:0] rush_used(input int d);
  return N_SEG'((1 << dom_segs(d)) - 1);
endfunction

// Lowest used segment whose enable is low, -1 when every one is high
function automatic int rush_next(input int m, input int d);
  for (int s = 0; s < dom_segs(d); s++) if (!rm_en[m][d][s]) return s;
  return -1;
endfunction

function automatic logic rush_pg(input int m, input logic [N_DOM-1:0][N_SEG-1:0] sack, input int d);
  return (rm_en[m][d] & sack[d] & rush_used(d)) == rush_used(d);
endfunction

// Request of the next segment, in X_SEG with the parent powered
function automatic logic rush_req(input int m, input logic [N_DOM-1:0][N_SEG-1:0] sack,
                                  input int d);
  int               s;
  logic [N_SEG-1:0] ack;
  s   = rush_next(m, d);
  ack = sack[d];
  return rm_in_seg[m][d] && (dom_parent(
      d
  ) == DOM_NONE || rush_pg(
      m, sack, dom_parent(d)
  )) && s >= 0 && !ack[s];
endfunction

// Wake of every domain from its own wake and those of its descendants
function automatic logic [N_DOM-1:0] rush_wake(input logic [N_DOM-1:0] own);
  logic [N_DOM-1:0] w;
  int               p;
  w = '0;
  for (int d = 0; d < N_DOM; d++) begin
    if (own[d]) begin
      p = d;
      while (p != DOM_NONE) begin
        w[p] = 1'b1;
        p    = dom_parent(p);
      end
    end
  end
  return w;
endfunction

// Quiet start: nothing charged, every domain running or off at the pins
task automatic rush_init(input int m, input logic takeover, input int grant_ptr,
                         input int release_ptr, input logic [N_KIND-1:0][COST_W-1:0] seg_cost,
                         input logic [COST_W-1:0] budget);
  for (int k = 0; k < N_KIND; k++) begin
    rm_charged[m][k] = 0;
    rm_cost[m][k]    = int'(seg_cost[k]);
  end
  rm_inflight[m]    = 0;
  rm_headroom[m]    = int'(budget);
  rm_grant_ptr[m]   = grant_ptr;
  rm_release_ptr[m] = release_ptr;
  rm_takeover[m]    = takeover;
  for (int d = 0; d < N_DOM; d++) begin
    rm_en[m][d]      = o_dom_seg_en[d] & rush_used(d);
    rm_in_off[m][d]  = dom_is_off(d);
    rm_in_seg[m][d]  = 1'b0;
    rm_in_hold[m][d] = 1'b0;
    rm_timer[m][d]   = 0;
  end
endtask

// One cycle of copy m: grant, release and charge as the arbiter rules give
// them, then the steps of every sequencer
task automatic rush_step(input int m, input logic [N_DOM-1:0][N_SEG-1:0] sack,
                         input logic [N_DOM-1:0] wake, input logic [N_DOM-1:0] retry,
                         input logic [COST_W-1:0] budget,
                         input logic [N_KIND-1:0][COST_W-1:0] seg_cost, input int to_switch,
                         output int grant, output int released, output logic took);
  logic [ N_DOM-1:0] req;
  logic              idle;
  logic [N_KIND-1:0] fits;
  logic [N_KIND-1:0] can_release;
  int                in_flight   [N_KIND];
  int                d;
  int                k;
  int                gk;
  int                s;
  int                base;
  logic              charge;
  logic              all_on;
  logic              unacked;
  logic              next_high;
  logic [ N_SEG-1:0] ack;

  // Requests, fit and grant
  for (int i = 0; i < N_DOM; i++) req[i] = rush_req(m, sack, i);
  idle = 1'b1;
  for (int j = 0; j < N_KIND; j++) if (rm_charged[m][j] != 0) idle = 1'b0;
  for (int j = 0; j < N_KIND; j++) fits[j] = idle || (rm_headroom[m] >= rm_cost[m][j]);
  grant = -1;
  for (int i = 1; i <= N_DOM; i++) begin
    d = (rm_grant_ptr[m] + i) % N_DOM;
    if (grant < 0 && req[d] && fits[dom_kind(d)]) grant = d;
  end

  // Release
  for (int j = 0; j < N_KIND; j++) in_flight[j] = 0;
  for (int i = 0; i < N_DOM; i++) begin
    ack = rm_en[m][i] & ~sack[i] & rush_used(i);
    in_flight[dom_kind(i)] += $countones(ack);
  end
  for (int j = 0; j < N_KIND; j++) can_release[j] = rm_charged[m][j] > in_flight[j];
  released = -1;
  for (int i = 1; i <= N_KIND; i++) begin
    k = (rm_release_ptr[m] + i) % N_KIND;
    if (released < 0 && can_release[k]) released = k;
  end

  // Charge
  base   = rm_inflight[m] - ((released >= 0) ? rm_cost[m][released] : 0);
  gk     = (grant >= 0) ? int'(dom_kind(grant)) : -1;
  charge = (grant >= 0) && !(rm_takeover[m] && can_release[gk] && released != gk);
  took   = (grant >= 0) && !charge;
  for (int j = 0; j < N_KIND; j++) begin
    if (rm_charged[m][j] == 0 && gk != j) rm_cost[m][j] = int'(seg_cost[j]);
    if (released == j) rm_charged[m][j]--;
  end
  rm_inflight[m] = base;
  if (charge) begin
    rm_inflight[m] += rm_cost[m][gk];
    rm_charged[m][gk]++;
  end
  rm_headroom[m] = int'(budget) - rm_inflight[m];
  if (grant >= 0) rm_grant_ptr[m] = grant;
  if (released >= 0) rm_release_ptr[m] = released;

  // Sequencer steps, all from the enables of this cycle
  for (int i = 0; i < N_DOM; i++) begin
    s         = rush_next(m, i);
    all_on    = rush_pg(m, sack, i);
    unacked   = (rm_en[m][i] & ~sack[i] & rush_used(i)) != '0;
    ack       = sack[i];
    next_high = (s >= 0) && ack[s];
    if (rm_in_off[m][i]) begin
      if (wake[i]) begin
        rm_in_off[m][i] = 1'b0;
        rm_in_seg[m][i] = 1'b1;
        rm_timer[m][i]  = 0;
      end
    end else if (rm_in_hold[m][i]) begin
      if (retry[i]) begin
        rm_in_hold[m][i] = 1'b0;
        rm_in_seg[m][i]  = !all_on;
        rm_timer[m][i]   = 0;
      end
    end else if (rm_in_seg[m][i]) begin
      if (all_on) begin
        rm_in_seg[m][i] = 1'b0;
        rm_timer[m][i]  = 0;
      end else if (to_switch != 0 && rm_timer[m][i] >= 16 * to_switch && grant != i) begin
        rm_en[m][i]      = rm_en[m][i] & sack[i];
        rm_in_seg[m][i]  = 1'b0;
        rm_in_hold[m][i] = 1'b1;
        rm_timer[m][i]   = 0;
      end else begin
        if (grant == i) rm_en[m][i][s] = 1'b1;
        if (grant == i || (!unacked && !next_high)) rm_timer[m][i] = 0;
        else if (rm_timer[m][i] < 16 * 16'hFFFF) rm_timer[m][i]++;
      end
    end
  end
endtask

function automatic logic rush_idle(input int m);
  for (int k = 0; k < N_KIND; k++) if (rm_charged[m][k] != 0) return 1'b0;
  for (int d = 0; d < N_DOM; d++) if (rm_in_seg[m][d] || rm_in_hold[m][d]) return 1'b0;
  return 1'b1;
endfunction

function automatic logic rush_en_equal(input logic [N_DOM-1:0][N_SEG-1:0] en, input int m);
  for (int d = 0; d < N_DOM; d++) if (en[d] !== rm_en[m][d]) return 1'b0;
  return 1'b1;
endfunction

// =============================================================================
// Pin comparison
// =============================================================================
// rush_watch() steps both copies once per cycle while rush_watch_on is set.
// Every cycle the enables at the pins must equal the prediction of
// RUSH_MAIN.
logic rush_watch_on;
logic rush_watch_done;
logic [N_DOM-1:0] rush_sw_on;
logic [COST_W-1:0] rush_budget;
logic [N_KIND-1:0][COST_W-1:0] rush_cost;
int rush_to_switch;
int rush_mismatch;
int rush_edges;
int rush_grants;
int rush_takeovers;
int rush_take_at;
int rush_take_dom;
int rush_alt_diverge;
int rush_hold_at[N_DOM];
int rush_retry_at[N_DOM];
int rush_grant_kinds[N_KIND];
int rush_same_cycle;

task automatic rush_watch(input string what);
  logic [ N_DOM-1:0][N_SEG-1:0] ack_q1;
  logic [ N_DOM-1:0][N_SEG-1:0] ack_q2;
  logic [ N_DOM-1:0][N_SEG-1:0] en_pin;
  logic [ N_DOM-1:0][N_SEG-1:0] en_q;
  logic [ N_DOM-1:0]            retry_now;
  logic [ N_DOM-1:0]            retry_next;
  logic [ N_DOM-1:0]            sw_next;
  logic [ N_DOM-1:0]            wake;
  logic [N_KIND-1:0]            kinds;
  logic [ N_SEG-1:0]            changed;
  int                           grant;
  int                           grant_alt;
  int                           released;
  int                           released_alt;
  logic                         took;
  logic                         took_alt;
  logic                         accept;
  logic                         differ;
  ack_q1     = i_dom_seg_ack;
  ack_q2     = i_dom_seg_ack;
  retry_now  = '0;
  retry_next = '0;
  sw_next    = rush_sw_on;
  for (int d = 0; d < N_DOM; d++) begin
    en_q[d]          = rm_en[RUSH_MAIN][d];
    rush_hold_at[d]  = -1;
    rush_retry_at[d] = -1;
  end
  for (int k = 0; k < N_KIND; k++) rush_grant_kinds[k] = 0;
  rush_mismatch    = 0;
  rush_edges       = 0;
  rush_grants      = 0;
  rush_takeovers   = 0;
  rush_take_at     = -1;
  rush_take_dom    = -1;
  rush_alt_diverge = -1;
  rush_same_cycle  = 0;
  while (rush_watch_on) begin
    @(posedge i_clk);
    #1;

    // Pins against the prediction
    for (int d = 0; d < N_DOM; d++) en_pin[d] = o_dom_seg_en[d] & rush_used(d);
    if (!rush_en_equal(en_pin, RUSH_MAIN)) begin
      rush_mismatch++;
      if (rush_mismatch <= 8)
        for (int d = 0; d < N_DOM; d++)
        if (en_pin[d] !== rm_en[RUSH_MAIN][d])
          $display(
              "%0t FAIL [cycle %0d] %s: dom %0d segment enables %b, model %b",
              $time,
              cyc,
              what,
              d,
              en_pin[d],
              rm_en[RUSH_MAIN][d]
          );
    end
    for (int d = 0; d < N_DOM; d++) begin
      changed = en_pin[d] ^ en_q[d];
      rush_edges += $countones(changed);
    end
    en_q       = en_pin;

    // Register file outputs of this cycle
    rush_sw_on = sw_next;
    wake       = rush_wake(rush_sw_on);
    retry_now  = retry_next;
    for (int d = 0; d < N_DOM; d++) begin
      if (retry_now[d]) rush_retry_at[d] = cyc;
      if (rm_in_hold[RUSH_MAIN][d] && rush_hold_at[d] < 0) rush_hold_at[d] = cyc;
    end

    // Requests of several kinds in one cycle
    kinds = '0;
    for (int d = 0; d < N_DOM; d++) if (rush_req(RUSH_MAIN, ack_q2, d)) kinds[dom_kind(d)] = 1'b1;
    if ($countones(kinds) > rush_same_cycle) rush_same_cycle = $countones(kinds);

    // Both copies
    rush_step(RUSH_MAIN, ack_q2, wake, retry_now, rush_budget, rush_cost, rush_to_switch, grant,
              released, took);
    rush_step(RUSH_ALT, ack_q2, wake, retry_now, rush_budget, rush_cost, rush_to_switch, grant_alt,
              released_alt, took_alt);
    if (grant >= 0) begin
      rush_grants++;
      rush_grant_kinds[dom_kind(grant)]++;
    end
    if (took) begin
      rush_takeovers++;
      if (rush_take_at < 0) begin
        rush_take_at  = cyc;
        rush_take_dom = grant;
      end
    end
    differ = 1'b0;
    for (int d = 0; d < N_DOM; d++) if (rm_en[RUSH_ALT][d] !== rm_en[RUSH_MAIN][d]) differ = 1'b1;
    if (rush_alt_diverge < 0 && differ) rush_alt_diverge = cyc + 1;

    // Writes accepted in this cycle reach the register outputs in the next.
    // The master drives its pins at the falling edge, so PENABLE reads high
    // only after the accept cycle, while PREADY, the address and the data
    // read as accepted.
    accept     = i_psel && o_pready && i_pwrite && !o_pslverr;
    retry_next = '0;
    if (accept && int'(i_paddr) == R_DOM_ON) sw_next = sw_next | i_pwdata[N_DOM-1:0];
    if (accept && int'(i_paddr) == R_DOM_OFF) sw_next = sw_next & ~i_pwdata[N_DOM-1:0];
    if (accept && int'(i_paddr) == R_DOM_RETRY) retry_next = i_pwdata[N_DOM-1:0];
    if (accept && (int'(i_paddr) == R_RUSH_BUDGET || int'(i_paddr) == R_SEG_COST ||
                   int'(i_paddr) == R_TIMEOUT2))
      check(1'b0, $sformatf("%s: rush settings written while the model runs", what));

    ack_q2 = ack_q1;
    ack_q1 = i_dom_seg_ack;
  end
  rush_watch_done = 1'b1;
endtask

// Starts the model at a quiet point, with the pointers left by the last
// exit that ran alone
task automatic rush_start(input string what, input logic [N_DOM-1:0] sw_on, input int grant_ptr,
                          input int release_ptr);
  logic [31:0] data;
  reg_rd(R_DOM_FAULT, data);
  check_eq($sformatf("%s: no domain faulted at the model start", what), 32'h0, data);
  reg_expect(R_DOM_ON, 32'(sw_on), $sformatf("%s: DOM_ON at the model start", what));
  rush_sw_on = sw_on;
  wait_cycles(20);
  #1;
  for (int d = 0; d < N_DOM; d++) begin
    check(dom_running(d) || dom_is_off(d), $sformatf(
          "%s: dom %0d running or off at the start", what, d));
    check((o_dom_seg_en[d] & rush_used(d)) == (i_dom_seg_ack[d] & rush_used(d)), $sformatf(
          "%s: dom %0d switches at rest at the start", what, d));
  end
  rush_init(RUSH_MAIN, 1'b1, grant_ptr, release_ptr, rush_cost, rush_budget);
  rush_init(RUSH_ALT, 1'b0, grant_ptr, release_ptr, rush_cost, rush_budget);
  rush_watch_on   = 1'b1;
  rush_watch_done = 1'b0;
  fork
    rush_watch(what);
  join_none
  @(posedge i_clk);
  #2;
endtask

task automatic rush_stop(input string what);
  rush_watch_on = 1'b0;
  wait (rush_watch_done === 1'b1);
  check_eq($sformatf("%s: cycles whose switch enables differ from the model", what), 0,
           rush_mismatch);
  check(rush_idle(RUSH_MAIN), $sformatf("%s: model ends idle with no domain switching", what));
  note($sformatf(
       "%s: %0d enable edges matched over %0d grants (core %0d, L2 %0d, uncore %0d, device %0d), %0d take-overs, variant diverges at cycle %0d",
       what,
       rush_edges,
       rush_grants,
       rush_grant_kinds[0],
       rush_grant_kinds[1],
       rush_grant_kinds[2],
       rush_grant_kinds[3],
       rush_takeovers,
       rush_alt_diverge
       ));
endtask

// =============================================================================
// Test: rush_multi_kind
// =============================================================================
// Power-gated exits of several switch kinds, started by one DOM_ON write, at
// the reset budget of 16 units and the reset segment costs, so that the
// requests queue. Every switch enable edge at the pins is compared with the
// model, cycle by cycle.
//   1. Cores 1 to 3 (L2 0 running), core 4 with L2 1, GPU common and the
//      NPU: cores, an L2 and devices ask in the same cycle, and core 4 asks
//      once L2 1 has power good. Both switches of core 3 never acknowledge,
//      so its switch-on times out with a 16-cycle limit, and DOM_RETRY is
//      written so that its pulse lands in the first cycle of X_HOLD. The
//      acknowledge delays (3 cycles for L2 1, 2 for GPU common) make the
//      segments of other kinds leave flight then, so the core kind loses the
//      release turn and the re-grant takes over a waiting charge.
//   2. Everything below the fabric is powered down, the LLC included. Then
//      cores 1 and 5, GPU slice 0 and the NPU are woken in one write: the
//      LLC, GPU common and the NPU ask together, the L2s once the LLC has
//      power good, and the cores and the GPU slice after their parents.
// A lone NPU exit ahead of each part sets the arbiter's pointers.
localparam logic [N_DOM-1:0] RUSH_PART1 = (N_DOM'(1) << 1) | (N_DOM'(1) << 2) | (N_DOM'(1) << 3)
    | (N_DOM'(1) << 4) | (N_DOM'(1) << DOM_GPU) | (N_DOM'(1) << DOM_NPU);
localparam logic [N_DOM-1:0] RUSH_PART2 = (N_DOM'(1) << 1) | (N_DOM'(1) << 5)
    | (N_DOM'(1) << DOM_GPU_S0) | (N_DOM'(1) << DOM_NPU);
localparam logic [N_DOM-1:0] RUSH_IO = N_DOM'(1) << DOM_IO;

// Sets the retry of core 3 so that its pulse lands in the first cycle of
// X_HOLD. The last grant of core 3 comes the cycle before its segment 1
// enable rises (cycle e), the counter restarts after that grant and waits on
// the unacknowledged enables, so the timeout expires in e + 16 and X_HOLD
// starts in e + 17. A write posted in e + 15 is accepted in e + 16 and its
// pulse is seen in e + 17.
task automatic rush_retry_core3(input string what);
  int spent;
  int rise;
  spent = 0;
  while (!o_dom_seg_en[3][1] && spent < 2000) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  rise = cyc;
  check(o_dom_seg_en[3][1] === 1'b1, $sformatf("%s: core 3 segment 1 enabled", what));
  repeat (16 * rush_to_switch - 1) @(posedge i_clk);
  #1;
  note($sformatf(
       "%s: core 3 segment 1 enabled in cycle %0d, DOM_RETRY posted in cycle %0d", what, rise, cyc
       ));
  reg_wr(R_DOM_RETRY, 32'h1 << 3);
endtask

// Frees core 3's switches once the timeout has dropped their enables
task automatic rush_unstick_core3();
  int spent;
  spent = 0;
  while (!o_dom_seg_en[3][1] && spent < 2000) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  while (o_dom_seg_en[3] != '0 && spent < 4000) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  dom_stuck_on[3] = '0;
endtask

task automatic rush_power_down(input string what);
  int   spent;
  int   idle_at;
  logic all_off;
  reg_wr(R_DOM_OFF, 32'(RUSH_PART1 | RUSH_PART2));

  // Cores 5 to 7 run once before the eight cores enter WFI
  wake_cores(16'h00E0, what);
  core_enter_wfi(16'h00FF, idle_at);
  spent = 0;
  do begin
    wait_cycles(8);
    spent += 8;
    all_off = 1'b1;
    for (int d = 0; d < N_DOM; d++)
    if (d != DOM_FABRIC && d != DOM_IO && !dom_is_off(d)) all_off = 1'b0;
  end while (!all_off && spent < 20000);
  check(all_off, $sformatf("%s: every domain below the fabric but I/O off", what));
  check(dom_running(DOM_FABRIC) && dom_running(DOM_IO), $sformatf("%s: fabric and I/O running", what
        ));
endtask

// Lone NPU exit and entry, which leaves the grant pointer at the NPU and
// the release pointer at the device kind
task automatic rush_prime(input string what);
  int spent;
  reg_wr(R_DOM_ON, 32'h1 << DOM_NPU);
  wait_running_mask(N_DOM'(1) << DOM_NPU, 3000, spent);
  check(dom_running(DOM_NPU), $sformatf("%s: NPU runs after a lone exit", what));
  reg_wr(R_DOM_OFF, 32'h1 << DOM_NPU);
  wait_off(DOM_NPU, 3000, spent);
  check(dom_is_off(DOM_NPU), $sformatf("%s: NPU off again", what));
endtask

task automatic t_rush_multi_kind();
  string        what;
  int           spent;
  logic  [31:0] data;
  logic         seen;
  what = "rush_multi_kind";
  wait_boot(what);
  rush_budget    = 8'h10;
  rush_cost      = {8'h08, 8'h08, 8'h08, 8'h04};
  rush_to_switch = 1;
  reg_expect(R_RUSH_BUDGET, 32'h10, "RUSH_BUDGET at reset");
  reg_expect(R_SEG_COST, 32'h0808_0804, "SEG_COST at reset");
  reg_wr(R_TIMEOUT2, {16'h1000, 16'(rush_to_switch)});
  set_modes(MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS);
  reg_wr(R_POLICY_DELAY, {16'h0002, 16'h0002});

  rush_prime(what);
  reg_wr(R_LOG_CTRL, 32'h1);

  // Part 1
  dom_on_delay[DOM_L2_0+1] = {4{16'd3}};
  dom_on_delay[DOM_GPU]    = {4{16'd2}};
  dom_stuck_on[3]          = 4'b0011;
  rush_start({what, " part 1"}, RUSH_IO, DOM_NPU, KIND_DEVICE);
  fork
    rush_retry_core3(what);
    rush_unstick_core3();
    begin
      reg_wr(R_DOM_ON, 32'(RUSH_PART1));
      wait_running_mask(RUSH_PART1 | (N_DOM'(1) << (DOM_L2_0 + 1)), 4000, spent);
    end
  join
  check(spent < 4000, $sformatf("%s part 1: every woken domain runs", what));
  wait_cycles(40);
  rush_stop({what, " part 1"});
  check(rush_same_cycle >= 3, $sformatf(
        "%s part 1: requests of %0d kinds in one cycle", what, rush_same_cycle));
  check(rush_hold_at[3] >= 0, $sformatf("%s part 1: core 3 held after its switch-on timeout", what
        ));
  check_eq($sformatf("%s part 1: DOM_RETRY pulse in the first cycle of core 3's X_HOLD", what),
           rush_hold_at[3], rush_retry_at[3]);
  check_eq($sformatf("%s part 1: first take-over by the re-grant of core 3", what), 3,
           rush_take_dom);
  check_eq($sformatf("%s part 1: take-over in the cycle after the retry", what),
           rush_hold_at[3] + 1, rush_take_at);
  check(rush_alt_diverge >= 0, $sformatf(
        "%s part 1: charging every grant would move an enable edge (first at cycle %0d)",
        what,
        rush_alt_diverge
        ));
  reg_rd(R_DOM_FAULT, data);
  check_eq($sformatf("%s part 1: no domain faulted after the retry", what), 32'h0, data);
  log_collect(3);
  seen = 1'b0;
  for (int i = 0; i < log_n; i++) if (log_codes[i] == EVT_TO_SWITCH) seen = 1'b1;
  check(seen, $sformatf("%s part 1: core 3 logs TO_SWITCH", what));

  // Part 2
  dom_on_delay[DOM_L2_0+1] = {4{16'd4}};
  dom_on_delay[DOM_GPU]    = {4{16'd4}};
  rush_power_down(what);
  rush_prime(what);
  rush_start({what, " part 2"}, RUSH_IO, DOM_NPU, KIND_DEVICE);
  fork
    begin
      reg_wr(R_DOM_ON, 32'(RUSH_PART2));
      wait_running_mask(
          RUSH_PART2 | (N_DOM'(1) << DOM_GPU) | (N_DOM'(1) << DOM_L2_0) |
                        (N_DOM'(1) << (DOM_L2_0 + 1)) | (N_DOM'(1) << DOM_LLC),
          4000, spent);
    end
  join
  check(spent < 4000, $sformatf("%s part 2: every woken domain runs", what));
  wait_cycles(40);
  rush_stop({what, " part 2"});
  for (int k = 0; k < N_KIND; k++)
    check(rush_grant_kinds[k] > 0, $sformatf("%s part 2: grants of kind %0d", what, k));
  check(rush_same_cycle >= 2, $sformatf(
        "%s part 2: requests of %0d kinds in one cycle", what, rush_same_cycle));
  reg_rd(R_DOM_FAULT, data);
  check_eq($sformatf("%s part 2: no domain faulted", what), 32'h0, data);
endtask
