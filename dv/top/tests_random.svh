// =============================================================================
// tests_random.svh : random top-level regression on named seeds
// =============================================================================

// =============================================================================
// Wake bound per wake
// =============================================================================
// While wb_en is set, the bound of every wake is rebuilt in each cycle from
// the exit latency table of the sequencer specification (RUN from the pin at
// the reset rush budget: 17 cycles for one level, 8 more for each further
// level that was off when the wake began) plus the cycles the wake spent
// waiting on the models: switch, save and restore acknowledges and quiesce of
// the domain and its ancestors, regulator climbs and PLL locks of their rails
// and PLLs, and rush staging, that is cycles in which a level of the chain
// is not yet powered while other domains' segments are switching on, plus one
// cycle for every grant to another domain in that time. Each regulator or
// PLL handshake the chain waits on adds WB_DVFS_HS controller cycles, the
// most that the sequencer specification gives per handshake in section Exit
// waiting on DVFS (a regulator handshake followed by a PLL step).
localparam int WB_LEVEL = 17;
localparam int WB_EXTRA = 8;
localparam int WB_DVFS_HS = 7;
localparam int WB_SLACK = 2;

logic             wb_en;
logic [N_DOM-1:0] wb_active;
int               wb_levels    [N_DOM];
int               wb_busy      [N_DOM];
int               wb_grants    [N_DOM];
int               wb_hs        [N_DOM];
int               wb_max_over;
logic [N_DOM-1:0][N_SEG-1:0] wb_seg_en_q;
logic [N_RAIL-1:0] wb_rail_busy_q;
logic [N_PLL-1:0]  wb_pll_busy_q;

initial wb_en = 1'b0;

function automatic logic [N_DOM-1:0] wb_chain(input int d);
  logic [N_DOM-1:0] m;
  int               a;
  m = '0;
  a = d;
  while (a != DOM_NONE) begin
    m[a] = 1'b1;
    a    = dom_parent(a);
  end
  return m;
endfunction

function automatic logic wb_src(input int d);
  if (d < N_CORE) return i_core_irq[d] || (d == DOM_CORE0 && i_ext_wake);
  if (d >= DEV_BASE && d < DEV_BASE + N_DEV) return i_dev_wake[d-DEV_BASE];
  return 1'b0;
endfunction

always @(posedge i_clk) begin
  logic [N_DOM-1:0] chain;
  logic             model_wait;
  logic             unpowered;
  logic             others_on;
  int               grants;
  int               hs;
  logic [N_RAIL-1:0] rails;
  logic [N_PLL-1:0]  plls;
  #3;
  if (wb_en) begin
    for (int d = 0; d < N_DOM; d++) begin
      if (!chk_en || !wb_src(d) || dom_running(d)) begin
        wb_active[d] = 1'b0;
        continue;
      end
      chain = wb_chain(d);
      if (!wb_active[d]) begin
        wb_active[d] = 1'b1;
        wb_busy[d]   = 0;
        wb_grants[d] = 0;
        wb_hs[d]     = 0;
        wb_levels[d] = 0;
        for (int a = 0; a < N_DOM; a++) if (chain[a] && dom_is_off(a)) wb_levels[d]++;
        if (wb_levels[d] == 0) wb_levels[d] = 1;
      end
      model_wait = 1'b0;
      unpowered  = 1'b0;
      others_on  = 1'b0;
      grants     = 0;
      hs         = 0;
      rails = '0;
      plls  = '0;
      for (int a = 0; a < N_DOM; a++) begin
        if (chain[a]) begin
          if (dom_seg_busy[a] != '0 || dom_save_busy[a] || dom_restore_busy[a]) model_wait = 1'b1;
          if (a < N_CORE && core_busy[a]) model_wait = 1'b1;
          rails[dom_rail(a)] = 1'b1;
          if (dom_pll(a) != PLL_NONE) plls[dom_pll(a)] = 1'b1;
          if (!dom_pg[a] || (o_dom_seg_en[a] & seg_mask(a)) != seg_mask(a)) unpowered = 1'b1;
        end else begin
          if ((o_dom_seg_en[a] & ~i_dom_seg_ack[a] & seg_mask(a)) != '0) others_on = 1'b1;
          if ((o_dom_seg_en[a] & ~wb_seg_en_q[a] & seg_mask(a)) != '0) grants++;
        end
      end
      if ((rails & rail_busy) != '0 || (plls & pll_busy) != '0) model_wait = 1'b1;
      for (int r = 0; r < N_RAIL; r++) if (rails[r] && rail_busy[r] && !wb_rail_busy_q[r]) hs++;
      for (int p = 0; p < N_PLL; p++) if (plls[p] && pll_busy[p] && !wb_pll_busy_q[p]) hs++;
      if (model_wait || (unpowered && others_on)) wb_busy[d]++;
      if (unpowered) wb_grants[d] += grants;
      wb_hs[d] += hs;
      wake_bound[d] = WB_LEVEL + WB_EXTRA * (wb_levels[d] - 1) + wb_busy[d] + wb_grants[d] +
          WB_DVFS_HS * wb_hs[d] + WB_SLACK;
    end
  end
  wb_seg_en_q    = o_dom_seg_en;
  wb_rail_busy_q = rail_busy;
  wb_pll_busy_q  = pll_busy;
end

// =============================================================================
// Decision check
// =============================================================================
// Firmware writes that steer a decision are kept with the cycle from which
// they drive the block (the PREADY cycle of the write). A decision reads
// them in a window of cycles before its quiesce request, so a write that
// lands in that window leaves both the old and the new value possible, and
// the check accepts the outcome of either.
localparam int DH_N = 256;
localparam int DH_MODE = 0;
localparam int DH_CTRL = 1;
localparam int DH_DELAY = 2;
localparam int DH_REGS = 3;

// A decision reads the policy between its event's entry and its issue.
// Modes 0 to 3 issue within 30 cycles of the pins and modes 4 and 5 within
// 71 (the decision budget of the predictor specification), so the window
// reaches 100 cycles back from the quiesce request.
localparam int DEC_WINDOW = 100;

// A commit copies the shadow sets once no break-even request is in flight,
// which the test sees as BE_COMMIT reading 0 within a few polls.
localparam int COMMIT_SPAN = 40;

int          dh_cyc     [DH_REGS] [DH_N];
logic [31:0] dh_val     [DH_REGS] [DH_N];
int          dh_n       [DH_REGS];
int          be_cyc     [DH_N];
be_coef_t    be_core    [DH_N];
be_coef_t    be_l2      [DH_N];
int          be_n;
be_coef_t    sh_core;
be_coef_t    sh_l2;
int          tm_arm_cyc [N_CORE];
logic [31:0] tm_dl      [N_CORE];
logic [31:0] tm_arm_dl  [N_CORE];
int          dec_unsure;
int          dec_exact;

function automatic be_coef_t be_reset_set(input int k);
  return (k == 0) ? coef(32'h800, 32'h100, 32'h200, 32'h10, 32'h8889, 4) :
      coef(32'h4000, 32'h100, 32'h100, 32'h40, 32'h8889, 16'h10);
endfunction

task automatic dh_clear();
  dh_n[DH_MODE]        = 1;
  dh_cyc[DH_MODE][0]   = 0;
  dh_val[DH_MODE][0]   = 32'h0000_2222;
  dh_n[DH_CTRL]        = 1;
  dh_cyc[DH_CTRL][0]   = 0;
  dh_val[DH_CTRL][0]   = 32'h0020_2020;
  dh_n[DH_DELAY]       = 1;
  dh_cyc[DH_DELAY][0]  = 0;
  dh_val[DH_DELAY][0]  = 32'h0080_0040;
  be_n                 = 1;
  be_cyc[0]            = 0;
  be_core[0]           = be_reset_set(0);
  be_l2[0]             = be_reset_set(1);
  sh_core              = be_reset_set(0);
  sh_l2                = be_reset_set(1);
  for (int c = 0; c < N_CORE; c++) begin
    tm_arm_cyc[c] = -1;
    tm_dl[c]      = '0;
    tm_arm_dl[c]  = '0;
  end
endtask

initial dh_clear();

task automatic dh_push(input int r, input logic [31:0] v);
  if (dh_n[r] < DH_N) begin
    dh_cyc[r][dh_n[r]] = cyc;
    dh_val[r][dh_n[r]] = v;
    dh_n[r]++;
  end
endtask

// Firmware writes seen at the APB pins; the control reset restores the
// reset values
always @(posedge clk_free) begin
  int          a;
  logic [31:0] w;
  if (!i_rst_n) begin
    dh_clear();
  end else if (i_psel && i_penable && o_pready && i_pwrite && !o_pslverr && i_pstrb == 4'hF) begin
    a = int'(i_paddr) & ~3;
    w = i_pwdata;
    case (a)
      R_POLICY_MODE:  dh_push(DH_MODE, w);
      R_POLICY_CTRL:  dh_push(DH_CTRL, w);
      R_POLICY_DELAY: dh_push(DH_DELAY, w);
      R_BE_E_FIXED:   sh_core.e_fixed = w[23:0];
      R_BE_ENERGY: begin
        sh_core.recip  = w[31:16];
        sh_core.e_line = w[15:0];
      end
      R_BE_FLUSH: begin
        sh_core.c_line = w[23:16];
        sh_core.k_tick = w[15:0];
      end
      R_BE_RESTORE:   sh_core.t_restore = w[15:0];
      R_BE_E_FIXED + 16: sh_l2.e_fixed = w[23:0];
      R_BE_ENERGY + 16: begin
        sh_l2.recip  = w[31:16];
        sh_l2.e_line = w[15:0];
      end
      R_BE_FLUSH + 16: begin
        sh_l2.c_line = w[23:16];
        sh_l2.k_tick = w[15:0];
      end
      R_BE_RESTORE + 16: sh_l2.t_restore = w[15:0];
      R_BE_COMMIT:
      if (w[0] && be_n < DH_N) begin
        be_cyc[be_n]  = cyc;
        be_core[be_n] = sh_core;
        be_l2[be_n]   = sh_l2;
        be_n++;
      end
      R_TIMER_ARM:
      for (int c = 0; c < N_CORE; c++) begin
        if (w[c]) begin
          tm_arm_cyc[c] = cyc;
          tm_arm_dl[c]  = tm_dl[c];
        end
      end
      default:
      if (a >= R_TIMER_DL && a < R_TIMER_DL + 4 * N_CORE) tm_dl[(a-R_TIMER_DL)/4] = w;
    endcase
  end
end

// Index of the first and last value of register r in force in cycles c0 to c1
task automatic dh_span(input int r, input int c0, input int c1, output int i0, output int i1);
  i0 = 0;
  while (i0 + 1 < dh_n[r] && dh_cyc[r][i0+1] <= c0) i0++;
  i1 = i0;
  while (i1 + 1 < dh_n[r] && dh_cyc[r][i1+1] <= c1) i1++;
endtask

// =============================================================================
// Allowed waits
// =============================================================================
// The outcomes a decision may have: WAIT_INF, and up to AW_N finite waits.
localparam int AW_N = 32;

logic     aw_inf;
int       aw_n;
int       aw_val [AW_N];
int       aw_top [AW_N];

// Waits lo to hi, WAIT_INF kept apart
task automatic aw_add_range(input int lo, input int hi);
  if (hi == int'(WAIT_INF)) begin
    aw_inf = 1'b1;
    hi     = hi - 1;
    if (lo > hi) return;
  end
  for (int i = 0; i < aw_n; i++) if (aw_val[i] == lo && aw_top[i] == hi) return;
  if (aw_n < AW_N) begin
    aw_val[aw_n] = lo;
    aw_top[aw_n] = hi;
    aw_n++;
  end
endtask

task automatic aw_add(input int w);
  aw_add_range(w, w);
endtask

// Core c's wake timer in cycles c0 to c1 (the event's cycle e): whether it
// may be armed, whether it may be disarmed, and the remaining time range.
// The timer fires 1 to 16 cycles after it is due, and it is due from the
// 3rd or 4th cycle after the tick that reaches its deadline.
task automatic timer_state(input int c, input int c0, input int c1, output logic may_arm,
                           output logic may_unarm, output int r_lo, output int r_hi);
  int due_lo;
  int n_lo;
  int n_hi;
  int dl;
  may_arm   = 1'b0;
  may_unarm = 1'b1;
  r_lo      = 0;
  r_hi      = 0;
  if (tm_arm_cyc[c] < 0 || tm_arm_cyc[c] > c1) return;
  dl     = int'(tm_arm_dl[c]);
  due_lo = (dl <= model_ticks) ? tick_cyc[dl%TICK_HIST] + 3 : c1 + 1000;
  may_arm   = (due_lo + 16 >= c0);
  may_unarm = (tm_arm_cyc[c] > c0) || (due_lo + 1 <= c1);
  n_lo      = ticks_by(c0, 5);
  n_hi      = ticks_by(c1, 2);
  r_lo      = dl - n_hi;
  r_hi      = dl - n_lo;
  if (r_lo < 0) r_lo = 0;
  if (r_hi < 0) r_hi = 0;
endtask

// Every wait the specification allows for a core decision whose quiesce
// request rose in cycle c_q. The mode, the fixed delay and the fallback
// factor come from the window before it, the break-even time from any
// active core set of that window, and the timer override from the timer
// state of the window. The moving average, the pattern table, the chooser
// and the storm flags are not followed at this level, so where the outcome
// depends on them both outcomes of the mode are allowed.
task automatic core_allowed(input int c, input int c_q, output logic exact_only);
  int          c0;
  int          c1;
  int          m0;
  int          m1;
  int          f0;
  int          f1;
  int          k0;
  int          k1;
  int          mode;
  logic        may_arm;
  logic        may_unarm;
  int          r_lo;
  int          r_hi;
  logic [15:0] tbe;
  logic [15:0] fixed;
  logic [ 7:0] factor;
  aw_inf     = 1'b0;
  aw_n       = 0;
  exact_only = 1'b1;
  c0         = c_q - DEC_WINDOW;
  c1         = c_q - 1;
  dh_span(DH_MODE, c0, c1, m0, m1);
  dh_span(DH_DELAY, c0, c1, f0, f1);
  dh_span(DH_CTRL, c0, c1, k0, k1);
  timer_state(c, c0, c1, may_arm, may_unarm, r_lo, r_hi);
  for (int im = m0; im <= m1; im++) begin
    mode = int'((dh_val[DH_MODE][im] >> (4 * (c / CORES_PER_CLUSTER))) & 32'h7);
    for (int jf = f0; jf <= f1; jf++) begin
      fixed = dh_val[DH_DELAY][jf][15:0];
      case (mode)
        MODE_ALWAYS: aw_add(0);
        MODE_FIXED:  aw_add(int'(fixed));
        MODE_STORM: begin
          if (storm_known(c_q)) begin
            storm_allowed(c, c_q);
          end else begin
            aw_add(0);
            aw_add(int'(WAIT_INF));
            exact_only = 1'b0;
          end
        end
        MODE_MAVG, MODE_TABLE: begin
          for (int b = 0; b < be_n; b++) begin
            if (be_cyc[b] > c1) break;
            if (b + 1 < be_n && be_cyc[b+1] + COMMIT_SPAN < c0) continue;
            tbe = be_tbe(be_core[b], 0);
            for (int kf = k0; kf <= k1; kf++) begin
              factor = dh_val[DH_CTRL][kf][15:8];
              if (mode == MODE_MAVG) begin
                if (may_arm) begin
                  if (r_hi >= int'(tbe)) aw_add(0);
                  if (r_lo < int'(tbe)) aw_add(int'(be_fallback(tbe, factor)));
                end
                if (may_unarm) begin
                  aw_add(0);
                  aw_add(int'(be_fallback(tbe, factor)));
                  exact_only = 1'b0;
                end
              end else begin
                if (may_arm) begin
                  if (r_hi >= int'(tbe)) aw_add(0);
                  if (r_lo < int'(tbe)) aw_add(int'(WAIT_INF));
                end
                if (may_unarm) begin
                  aw_add(0);
                  exact_only = 1'b0;
                  // The fixed-delay wait of table mode is read at issue
                  for (int jg = f0; jg <= f1; jg++) aw_add(int'(dh_val[DH_DELAY][jg][15:0]));
                end
              end
            end
          end
        end
        default: aw_add(int'(WAIT_INF));
      endcase
    end
  end
endtask

function automatic logic aw_single();
  return (aw_inf ? 1 : 0) + aw_n == 1 && (aw_inf || aw_val[0] == aw_top[0]);
endfunction

function automatic logic aw_match(input int ticks);
  for (int i = 0; i < aw_n; i++) if (ticks >= aw_val[i] - 1 && ticks <= aw_top[i] + 1) return 1'b1;
  return 1'b0;
endfunction

function automatic int aw_max();
  int m;
  m = -1;
  for (int i = 0; i < aw_n; i++) if (aw_top[i] > m) m = aw_top[i];
  return m;
endfunction

function automatic string aw_text();
  string s;
  s = aw_inf ? " inf" : "";
  for (int i = 0; i < aw_n; i++) begin
    if (aw_val[i] == aw_top[i]) s = {s, $sformatf(" %0d", aw_val[i])};
    else s = {s, $sformatf(" %0d-%0d", aw_val[i], aw_top[i])};
  end
  return s;
endfunction

// =============================================================================
// Cluster decisions
// =============================================================================
// A cluster event begins when the last of its cores goes idle, which lies
// at most DEC_WINDOW cycles before that core's quiesce request, and the L2
// decides before it stops its clock. The live dirty count, which the
// break-even pass reads, is kept per cycle for that window.
localparam int QREQ_N = 64;
localparam int DIRTY_HIST = 16384;

int               qreq_cyc   [N_CORE] [QREQ_N];
int               qreq_n     [N_CORE];
logic [DIRTY_W-1:0] dirty_hist [N_CLUSTER] [DIRTY_HIST];

initial for (int c = 0; c < N_CORE; c++) qreq_n[c] = 0;

always @(posedge i_clk) begin
  logic [N_CORE-1:0] qreq_q;
  #2;
  for (int c = 0; c < N_CORE; c++) begin
    if (!qreq_q[c] && o_core_quiesce_req[c]) begin
      qreq_cyc[c][qreq_n[c]%QREQ_N] = cyc;
      qreq_n[c]++;
    end
  end
  for (int l = 0; l < N_CLUSTER; l++) dirty_hist[l][cyc%DIRTY_HIST] = l2_dirty[l];
  qreq_q = o_core_quiesce_req;
end

// Latest quiesce request of core c at or before cycle x, -1 if none kept
function automatic int qreq_before(input int c, input int x);
  int best;
  best = -1;
  for (int i = 0; i < QREQ_N && i < qreq_n[c]; i++)
  if (qreq_cyc[c][i] <= x && qreq_cyc[c][i] > best) best = qreq_cyc[c][i];
  return best;
endfunction

task automatic l2_allowed(input int l, input int c_gate, output logic exact_only,
                          output logic known);
  int                 c0;
  int                 c1;
  int                 q;
  int                 m0;
  int                 m1;
  int                 f0;
  int                 f1;
  int                 k0;
  int                 k1;
  int                 mode;
  logic               may_arm;
  logic               may_unarm;
  logic               any_arm;
  int                 r_lo;
  int                 r_hi;
  logic [DIRTY_W-1:0] d_lo;
  logic [DIRTY_W-1:0] d_hi;
  logic [15:0]        tbe_lo;
  logic [15:0]        tbe_hi;
  logic [ 7:0]        factor;
  aw_inf     = 1'b0;
  aw_n       = 0;
  exact_only = 1'b1;
  known      = 1'b0;
  q          = -1;
  for (int c = l * CORES_PER_CLUSTER; c < (l + 1) * CORES_PER_CLUSTER; c++) begin
    if (qreq_before(c, c_gate) < 0) return;
    if (qreq_before(c, c_gate) > q) q = qreq_before(c, c_gate);
  end
  c0 = q - DEC_WINDOW;
  c1 = c_gate - 1;
  if (cyc - c0 >= DIRTY_HIST - 8) return;
  known = 1'b1;
  d_lo  = l2_dirty[l];
  d_hi  = l2_dirty[l];
  for (int x = c0 - 4; x <= c1; x++) begin
    if (dirty_hist[l][x%DIRTY_HIST] < d_lo) d_lo = dirty_hist[l][x%DIRTY_HIST];
    if (dirty_hist[l][x%DIRTY_HIST] > d_hi) d_hi = dirty_hist[l][x%DIRTY_HIST];
  end
  any_arm = 1'b0;
  for (int c = l * CORES_PER_CLUSTER; c < (l + 1) * CORES_PER_CLUSTER; c++) begin
    timer_state(c, c0, c1, may_arm, may_unarm, r_lo, r_hi);
    if (may_arm) any_arm = 1'b1;
  end
  dh_span(DH_MODE, c0, c1, m0, m1);
  dh_span(DH_DELAY, c0, c1, f0, f1);
  dh_span(DH_CTRL, c0, c1, k0, k1);
  for (int im = m0; im <= m1; im++) begin
    mode = int'((dh_val[DH_MODE][im] >> (4 * l)) & 32'h7);
    case (mode)
      MODE_ALWAYS: aw_add(0);
      MODE_FIXED:  for (int jf = f0; jf <= f1; jf++) aw_add(int'(dh_val[DH_DELAY][jf][15:0]));
      MODE_STORM: begin
        aw_add(0);
        aw_add(int'(WAIT_INF));
        exact_only = 1'b0;
      end
      MODE_MAVG, MODE_TABLE: begin
        exact_only = 1'b0;
        aw_add(0);
        if (mode == MODE_TABLE) begin
          for (int jf = f0; jf <= f1; jf++) aw_add(int'(dh_val[DH_DELAY][jf][15:0]));
          if (any_arm) aw_add(int'(WAIT_INF));
        end else begin
          for (int b = 0; b < be_n; b++) begin
            if (be_cyc[b] > c1) break;
            if (b + 1 < be_n && be_cyc[b+1] + COMMIT_SPAN < c0) continue;
            tbe_lo = be_tbe(be_l2[b], int'(d_lo));
            tbe_hi = be_tbe(be_l2[b], int'(d_hi));
            for (int kf = k0; kf <= k1; kf++) begin
              factor = dh_val[DH_CTRL][kf][23:16];
              aw_add_range(int'(be_fallback(tbe_lo, factor)), int'(be_fallback(tbe_hi, factor)));
            end
          end
        end
      end
      default: aw_add(int'(WAIT_INF));
    endcase
  end
endtask

// =============================================================================
// Storm demotion of the cores
// =============================================================================
// rand_storm() restarts the storm interval at a known tick: with INTERVAL 1
// every tick ends an interval, so two ticks later every count and flag is 0,
// and INTERVAL I written away from a tick edge makes the intervals end on
// the ticks base + I, base + 2I and so on. An interval ending on tick n ends
// in the cycle in which the control domain sees n, the 3rd or 4th cycle
// after its reference edge, and entries issued up to two cycles later still
// count in it. A core entry is issued 3 to 45 cycles after its idle pin
// rises and 5 to DEC_WINDOW cycles before its quiesce request, so an
// interval holds at least the quiesce requests whose whole issue window lies
// inside it and at most the idle rises whose issue window meets it.
localparam int IDLE_N = 64;

int   st_base;
int   st_len;
int   st_thresh;
int   st_from_cyc;
int   idle_cyc    [N_CORE] [IDLE_N];
int   idle_n      [N_CORE];

initial begin
  st_from_cyc = -1;
  for (int c = 0; c < N_CORE; c++) idle_n[c] = 0;
end

always @(posedge i_clk) begin
  logic [N_CORE-1:0] idle_q;
  #2;
  for (int c = 0; c < N_CORE; c++) begin
    if (!idle_q[c] && i_core_idle[c]) begin
      idle_cyc[c][idle_n[c]%IDLE_N] = cyc;
      idle_n[c]++;
    end
  end
  idle_q = i_core_idle;
end

task automatic rand_storm();
  int k0;
  st_from_cyc = -1;
  reg_wr(R_STORM, {8'h0, 8'(1 + rnd(4)), 16'h1});
  k0 = model_ticks;
  while (model_ticks < k0 + 3) @(posedge i_clk);
  wait_cycles(10);
  st_len    = 24 + rnd(64);
  st_thresh = 1 + rnd(4);
  st_base   = model_ticks;
  reg_wr(R_STORM, {8'h0, 8'(st_thresh), 16'(st_len)});
  check(model_ticks == st_base, "storm interval written away from a tick edge");
  st_from_cyc = cyc;
endtask

// Cycle range in which the interval ending on tick base + j * len ends;
// -1 when that tick has not come yet
task automatic st_end(input int j, output int e_lo, output int e_hi);
  int n;
  n = st_base + j * st_len;
  if (j <= 0) begin
    e_lo = st_from_cyc;
    e_hi = st_from_cyc;
  end else if (n > model_ticks) begin
    e_lo = -1;
    e_hi = -1;
  end else begin
    e_lo = tick_cyc[n%TICK_HIST] + 3;
    e_hi = tick_cyc[n%TICK_HIST] + 4;
  end
endtask

// Entries of core c that may and that must have been counted in interval j
// (the one that ends on tick base + j * len)
task automatic st_count(input int c, input int j, output int n_lo, output int n_hi);
  int n_q;
  int s_lo;
  int s_hi;
  int e_lo;
  int e_hi;
  int x;
  st_end(j - 1, s_lo, s_hi);
  st_end(j, e_lo, e_hi);
  n_lo = 0;
  n_hi = 0;
  n_q = 0;
  for (int i = 0; i < QREQ_N && i < qreq_n[c]; i++) begin
    x = qreq_cyc[c][i];
    if (x - DEC_WINDOW >= s_hi + 3 && x - 5 <= e_lo + 2) n_lo++;
    if (x - 5 >= s_lo + 3 && (e_hi < 0 || x - DEC_WINDOW <= e_hi + 2)) n_q++;
  end
  for (int i = 0; i < IDLE_N && i < idle_n[c]; i++) begin
    x = idle_cyc[c][i];
    if (x + 45 >= s_lo + 3 && (e_hi < 0 || x + 3 <= e_hi + 2)) n_hi++;
  end
  // A core whose wake went away before it left WFI enters again with no
  // idle rise at its pin, so its quiesce requests also bound the count
  if (n_q > n_hi) n_hi = n_q;
endtask

// Storm outcomes of a core decision with its quiesce request in cycle c_q;
// returns 0 when the window is outside the known intervals
function automatic logic storm_known(input int c_q);
  return st_from_cyc >= 0 && c_q - 34 > st_from_cyc + 8;
endfunction

task automatic storm_allowed(input int c, input int c_q);
  int e_lo;
  int e_hi;
  int s_lo;
  int s_hi;
  int n_lo;
  int n_hi;
  int j;
  // Intervals the entry may belong to
  j = 0;
  forever begin
    st_end(j, e_lo, e_hi);
    if (e_lo < 0 || e_hi + 2 >= c_q - 34) break;
    j++;
  end
  forever begin
    st_end(j - 1, s_lo, s_hi);
    if (j > 0 && s_lo + 3 > c_q - 5) break;
    if (j == 0) begin
      aw_add(0);
    end else begin
      st_count(c, j - 1, n_lo, n_hi);
      if (n_hi >= st_thresh) aw_add(int'(WAIT_INF));
      if (n_lo < st_thresh) aw_add(0);
    end
    st_end(j, e_lo, e_hi);
    if (e_lo < 0 || e_lo + 3 > c_q - 5) break;
    j++;
  end
endtask

// Cluster promotion: the L2 of core c's cluster stopped its clock in a
// cycle from which the core's wait ends one or two cycles later
localparam int PROMO_N = 64;

int l2_gate_cyc [N_CLUSTER] [PROMO_N];
int l2_gate_n   [N_CLUSTER];

initial for (int l = 0; l < N_CLUSTER; l++) l2_gate_n[l] = 0;

always @(posedge i_clk) begin
  logic [N_CLUSTER-1:0] clk_q;
  #2;
  for (int l = 0; l < N_CLUSTER; l++) begin
    if (clk_q[l] && !o_dom_clk_en[DOM_L2_0+l]) begin
      l2_gate_cyc[l][l2_gate_n[l]%PROMO_N] = cyc;
      l2_gate_n[l]++;
    end
  end
  clk_q = o_dom_clk_en[DOM_L2_0+:N_CLUSTER];
end

function automatic logic promoted_at(input int c, input int c_end);
  int l;
  l = c / CORES_PER_CLUSTER;
  for (int i = 0; i < PROMO_N && i < l2_gate_n[l]; i++) begin
    if (c_end - l2_gate_cyc[l][i] >= 1 && c_end - l2_gate_cyc[l][i] <= 2) return 1'b1;
  end
  return 1'b0;
endfunction

// Decision check of matched scenario k of core d's segment. The wait at the
// pins runs from the clock stop to the clock restart, in ticks. An entry
// that goes on to the save must have waited one of the allowed waits (one
// tick either way for the tick phase), or have been cut by a promotion; an
// entry woken in its wait must not have outlasted the longest allowed wait.
task automatic dec_check(input int d, input int k);
  int   p0;
  int   p1;
  int   c_q;
  int   t_gate;
  int   t_end;
  int   c_end;
  int   w;
  logic ended;
  logic exact_only;
  logic known;
  int   c_gate;
  logic ok;
  string what;
  if (d >= N_CORE + N_CLUSTER) return;
  p0 = chain_pos[k];
  p1 = chain_pos[k+1];
  if (!(chain_scen[k] == SC_ENTRY || chain_scen[k] == SC_ENTRY_EXIT ||
        (chain_scen[k] == SC_ABORT && chain_abort[k] != SEQ_N_QUIESCE))) return;
  ended = !(chain_scen[k] == SC_ABORT &&
            (chain_abort[k] == SEQ_N_CLKGATE || chain_abort[k] == SEQ_N_WAIT));
  c_q    = -1;
  t_gate = -1;
  t_end  = -1;
  c_end  = -1;
  for (int i = p0; i < p1; i++) begin
    if (seg_step[d][i] == ST_QREQ_1 && c_q < 0) c_q = seg_cyc[d][i];
    if (seg_step[d][i] == ST_CLK_0 && t_gate < 0) t_gate = seg_tick[d][i];
    else if (seg_step[d][i] == ST_CLK_1 && t_gate >= 0 && t_end < 0) begin
      t_end = seg_tick[d][i];
      c_end = seg_cyc[d][i];
    end
  end
  if (t_gate < 0 || t_end < 0) return;
  if (d < N_CORE) begin
    if (c_q < 0) return;
    core_allowed(d, c_q, exact_only);
    what = $sformatf("core %0d decision (quiesce request in cycle %0d)", d, c_q);
  end else begin
    c_gate = -1;
    for (int i = p0; i < p1 && c_gate < 0; i++) if (seg_step[d][i] == ST_CLK_0) c_gate = seg_cyc[d][i];
    l2_allowed(d - N_CORE, c_gate, exact_only, known);
    if (!known) return;
    what = $sformatf("L2 %0d decision (clock stopped in cycle %0d)", d - N_CORE, c_gate);
  end
  w = t_end - t_gate;
  dec_checked++;
  if (exact_only && aw_single()) dec_exact++;
  else dec_unsure++;
  if (ended) begin
    ok = aw_match(w) || (d < N_CORE && promoted_at(d, c_end));
    check(ok, $sformatf("%s: waited %0d ticks, model allows%s", what, w, aw_text()));
  end else begin
    ok = aw_inf || w <= aw_max() + 1;
    check(ok, $sformatf("%s: woken after %0d ticks of its wait, model allows%s", what, w,
                        aw_text()));
  end
endtask

// =============================================================================
// Stimulus helpers
// =============================================================================
function automatic int rnd(input int n);
  return (n <= 1) ? 0 : int'($urandom % n);
endfunction

// Random policy of every cluster (reserved codes included), fixed delay of 2
// to 9 ticks, fallback factors of 0 (infinite) to 3 in Q4.4, any threshold
// and ring length
task automatic rand_policy();
  logic [31:0] data;
  data = '0;
  for (int k = 0; k < N_CLUSTER; k++) data[4*k+:MODE_W] = MODE_W'(rnd(8));
  reg_wr(R_POLICY_DELAY, {16'(2 + rnd(8)), 16'(2 + rnd(8))});
  reg_wr(R_POLICY_CTRL, {8'h0, 8'(rnd(48)), 8'(rnd(48)), 2'b0, 2'(rnd(4)), 2'b0, 2'(rnd(4))});
  reg_wr(R_POLICY_MODE, data);
endtask

// Random coefficients, committed as one set
task automatic rand_coef();
  be_commit(coef(32'h800 + rnd(32'h2000), 32'h100, 32'h100 + rnd(32'h400), 32'h10, 32'h8889,
                 1 + rnd(8)), coef(32'h1000 + rnd(32'h4000), 32'h80 + rnd(32'h100),
                                   32'h80 + rnd(32'h200), 32'h40, 32'h8889, 4 + rnd(16)));
endtask

// Model delays at the top of their ranges; each handshake draws below them
task automatic rand_model_ranges();
  for (int c = 0; c < N_CORE; c++) core_qdelay[c] = 16'd24;
  for (int l = 0; l < N_CLUSTER; l++) begin
    l2_dirty_lines[l]  = 16'd1;
    l2_dirty_cycles[l] = 16'(4 + rnd(12));
    l2_dirty_max[l]    = DIRTY_W'(64 + rnd(400));
    l2_flush_lines[l]  = 16'd1;
    l2_flush_cycles[l] = 16'(1 + rnd(4));
  end
  l2_dirty_en       = '1;
  l2_dirty_by_cores = 1'b1;
  for (int d = 0; d < N_DOM; d++) begin
    for (int s = 0; s < N_SEG; s++) begin
      dom_on_delay[d][s]  = 16'd12;
      dom_off_delay[d][s] = 16'd8;
    end
    dom_save_delay[d]    = 16'd16;
    dom_restore_delay[d] = 16'd16;
    dom_release_delay[d] = 16'd4;
    wake_bound[d]        = WB_LEVEL;
  end
  for (int r = 0; r < N_RAIL; r++) begin
    rail_slew[r]   = 16'd4;
    rail_settle[r] = 16'd8;
  end
  for (int p = 0; p < N_PLL; p++) pll_lock_cycles[p] = 16'd80;
  bfm_rand_en = 1'b1;
endtask

function automatic logic [N_CORE-1:0] running_cores();
  logic [N_CORE-1:0] m;
  for (int c = 0; c < N_CORE; c++) m[c] = core_executing[c];
  return m;
endfunction

// Arms core c's wake timer 2 to 9 ticks ahead
task automatic rand_timer(input int c);
  logic [31:0] now;
  reg_rd(R_NOW, now);
  reg_wr(R_TIMER_DL + 4 * c, now + 32'(2 + rnd(8)));
  reg_wr(R_TIMER_ARM, 32'h1 << c);
endtask

// =============================================================================
// Test: rand_sN, and rand with +SEED=n
// =============================================================================
// Every round picks one action: idle or wake of random cores, all 16 cores
// idle or woken in one cycle, wake timers, device and external wakes,
// P-state requests, policy, storm and coefficient changes, with random model
// delays throughout. Invariant checkers, the per-wake bound, the sequence
// monitor with its event log comparison in code, source and time, and the
// decision check of every core and L2 decision are on.
task automatic t_random(input int seed_n);
  string             what;
  int                rounds;
  int                act;
  int                spent;
  int                idle_at;
  logic [N_CORE-1:0] m;
  logic [31:0]       data;
  what = $sformatf("rand seed %0d", seed_n);
  void'($urandom(seed_n));
  bfm_seed = 32'(seed_n);
`ifdef VERILATOR
  rounds = 60;
`else
  rounds = 10;
`endif
  if ($value$plusargs("ROUNDS=%d", rounds)) note($sformatf("%s: %0d rounds", what, rounds));
  wait_boot(what);
  rand_model_ranges();
  wb_active = '0;
  wb_en     = 1'b1;
  reg_wr(R_TIMEOUT0, {16'h0400, 16'h0100});
  rand_policy();
  rand_storm();
  for (int k = 0; k < N_PLL; k++) pst_req[k] = 3'(2 + rnd(6));
  pstate_write(what);
  wake_cores(16'hFFFE, what);
  wait_cycles(50);
  dec_chk_en = 1'b1;
  seqmon_start(what);
  dec_exact  = 0;
  dec_unsure = 0;

  for (int round = 0; round < rounds; round++) begin
    act = rnd(12);
    case (act)
      0, 1, 2: begin
        m = running_cores() & 16'($urandom);
        core_enter_wfi(m, idle_at);
      end
      3, 4: begin
        m = ~running_cores() & 16'($urandom);
        for (int c = 0; c < N_CORE; c++) if (m[c]) i_core_irq[c] = 1'b1;
        wait_cycles(20 + rnd(200));
        for (int c = 0; c < N_CORE; c++) if (m[c] && core_executing[c]) i_core_irq[c] = 1'b0;
      end
      5: begin
        seq_log_drain();
        core_enter_wfi(16'hFFFF, idle_at);
        wait_drain(rnd(3) == 0 ? rnd(100) : 400 + rnd(2000));
        i_core_irq = '1;
        wait_running_mask(N_DOM'(16'hFFFF), 6000, spent);
        seq_log_drain();
        check(spent < 6000, $sformatf("%s round %0d: all 16 cores woken at once run", what, round));
        i_core_irq = '0;
      end
      6: begin
        m = running_cores() & 16'($urandom) & 16'hFFFE;
        for (int c = 0; c < N_CORE; c++) if (m[c]) rand_timer(c);
        core_enter_wfi(m, idle_at);
      end
      7: begin
        act = rnd(N_DEV);
        if (dom_is_off(DEV_BASE + act) || rnd(2) == 0) begin
          i_dev_wake[act] = 1'b1;
          wait_running_mask(N_DOM'(1) << (DEV_BASE + act), 6000, spent);
          check(dom_running(DEV_BASE + act), $sformatf("%s round %0d: device %0d woken", what,
                                                       round, act));
          i_dev_wake[act] = 1'b0;
        end else begin
          reg_wr(R_DOM_OFF, 32'h1 << (DEV_BASE + act));
        end
      end
      8: begin
        if (!core_executing[0]) begin
          i_ext_wake = 1'b1;
          wait_running_mask(N_DOM'(1), 6000, spent);
          check(dom_running(0), $sformatf("%s round %0d: external wake runs core 0", what, round
                ));
          i_ext_wake = 1'b0;
        end
      end
      9: begin
        for (int k = 0; k < N_PLL; k++) if (rnd(2) == 0) pst_req[k] = 3'(rnd(N_PSTATE));
        pstate_write(what);
      end
      10: begin
        rand_policy();
        if (rnd(2) == 0) rand_storm();
      end
      default: rand_coef();
    endcase
    wait_drain(rnd(600));
    for (int c = 0; c < N_CORE; c++) if (i_core_irq[c] && core_executing[c]) i_core_irq[c] = 1'b0;
    seq_log_drain();
  end

  // Everything back to running, then the sequence and log comparison
  dec_chk_en = 1'b0;
  seq_log_drain();
  i_core_irq = '1;
  reg_wr(R_DOM_ON, 32'h07C0_0000);
  wait_drain(300);
  wait_running_mask(N_DOM'(32'h07FF_FFFF), 12000, spent);
  check(spent < 12000, $sformatf("%s: every domain running at the end", what));
  wait_cycles(8);
  i_core_irq = '0;
  requests_complete(what, 12000);
  seqmon_finish(what, 8000);
  note($sformatf("%s: %0d core and L2 decisions checked against the model, %0d with a single allowed outcome", what, dec_checked, dec_exact));
  reg_rd(R_DOM_FAULT, data);
  check_eq($sformatf("%s: no domain faulted", what), 32'h0, data);
endtask
