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
// the domain and its ancestors, regulator climbs of their rails and locks of
// every PLL on those rails, and rush staging, that is cycles in which a level
// of the chain is not yet powered while other domains' segments are switching
// on, plus one cycle for every grant to another domain in that time. Each regulator or
// PLL handshake the chain waits on adds WB_DVFS_HS controller cycles, the
// most that the sequencer specification gives per handshake in section Exit
// waiting on DVFS (a regulator handshake followed by a PLL step). A rail
// engine takes one PLL step at a time, starting from its turn, so after a
// package sleep the SOC engine may enable the NPU PLL and wait for its lock
// before it enables the uncore PLL of a waking fabric.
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
      for (int p = 0; p < N_PLL; p++) if (rails[pll_rail(p)]) plls[p] = 1'b1;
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
// Firmware writes
// =============================================================================
// Firmware writes that steer a decision are kept with the cycle from which
// they drive the block, the cycle after the PREADY of the write, because
// the register file writes at the end of its accept cycle, which is the
// PREADY cycle of a register write. A write that lands
// within two cycles of the cycle in which an event samples the register
// leaves both the old and the new value possible, and the check accepts the
// outcome of either.
localparam int DH_N = 256;
localparam int DH_MODE = 0;
localparam int DH_CTRL = 1;
localparam int DH_DELAY = 2;
localparam int DH_REGS = 3;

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
    dh_cyc[r][dh_n[r]] = cyc + 1;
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
        be_cyc[be_n]  = cyc + 1;
        be_core[be_n] = sh_core;
        be_l2[be_n]   = sh_l2;
        be_n++;
      end
      R_TIMER_ARM:
      for (int c = 0; c < N_CORE; c++) begin
        if (w[c]) begin
          tm_arm_cyc[c] = cyc + 1;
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
// Quiesce requests and dirty counts
// =============================================================================
// The quiesce requests of every core, and the live dirty count of every L2,
// which the break-even chain of a cluster event reads, kept per cycle.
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

// =============================================================================
// Predictor state followed from the pins
// =============================================================================
// The idle monitor is replayed from the pins. The idle, interrupt and
// external wake pins reach it through two synchronizer flops, a core counts
// as awake while its domain runs with the quiesce acknowledge low, and the
// idle flags, tags, pending bits and round robin follow the idle monitor
// specification. Each served event is applied to the reference model
// PF_LAG cycles later, once the NOW it was stamped with is known: the
// duration rings and their averages, the bin histories, the pattern table of
// each cluster, the storm counts and flags, and the chooser of each context.
//
// The stimulus keeps every stamp away from a tick edge. Idle, interrupt and
// external wake pins change only PF_PHASE cycles after a tick's reference
// edge, so every event of a burst of up to PF_BURST is stamped before NOW
// moves on. A core with an armed wake timer gets its interrupt one tick
// before the deadline, so no timer fire ends an event or starts one, and
// policy and coefficient writes wait until no event or break-even request is
// under way. An event whose stamp could still fall on either side of a tick
// marks its context as unknown, and the decisions of that context then
// accept every outcome of their mode.
localparam int PF_PHASE = 3;
localparam int PF_BURST = 24;
localparam int PF_SLACK = 2;
localparam int PF_LAG = 10;
localparam int PF_EVN = 16;
localparam int PF_QN = 512;
localparam int PF_SETTLE = 8;
localparam int PF_FW = 28;

// Break-even results arrive 8 to 62 cycles after the request (a core chain
// of two passes at the least, the burst bound of the predictor at the most)
localparam int PF_BE_MIN = 8;
localparam int PF_BE_MAX = 62;

// Bin edges at their reset values; the random test never writes them
function automatic logic [N_BIN-2:0][DUR_W-1:0] pf_edges();
  return {16'd1024, 16'd512, 16'd256, 16'd128, 16'd64, 16'd32, 16'd16};
endfunction

logic                pf_on;
logic [N_CORE-1:0]   pf_idle_d1;
logic [N_CORE-1:0]   pf_idle_d2;
logic [N_CORE-1:0]   pf_irq_d1;
logic [N_CORE-1:0]   pf_irq_d2;
logic                pf_ext_d1;
logic                pf_ext_d2;
int                  pf_run_cnt [N_CORE];

// Idle monitor replay
logic [N_CTX-1:0]    pf_flag;
logic [1:0]          pf_tag     [N_CTX];
logic [N_CTX-1:0]    pf_pend_in;
logic [N_CTX-1:0]    pf_pend_out;
int                  pf_pend_in_n  [N_CTX];
int                  pf_pend_out_n [N_CTX];
int                  pf_ptr;
int                  pf_last_g;
int                  pf_last_req;

// Served events waiting for their stamp
int                  pf_q_g     [PF_QN];
int                  pf_q_ctx   [PF_QN];
int                  pf_q_ev    [PF_QN];
logic                pf_q_entry [PF_QN];
int                  pf_qh;
int                  pf_qt;

// Idle events of each context, PF_EVN kept
int                  pf_ev_n    [N_CTX];
int                  pf_rise    [N_CTX] [PF_EVN];
int                  pf_fall    [N_CTX] [PF_EVN];
int                  pf_e       [N_CTX] [PF_EVN];
int                  pf_xe      [N_CTX] [PF_EVN];
logic                pf_live    [N_CTX] [PF_EVN];
int                  pf_t_in    [N_CTX] [PF_EVN];
int                  pf_now_lo  [N_CTX] [PF_EVN];
int                  pf_now_hi  [N_CTX] [PF_EVN];
logic [DUR_W-1:0]    pf_ma      [N_CTX] [PF_EVN];
logic                pf_ma_ok   [N_CTX] [PF_EVN];
logic [4:0]          pf_rec     [N_CTX] [PF_EVN];
logic                pf_dem     [N_CTX] [PF_EVN];
chooser_set_t        pf_ch_in   [N_CTX] [PF_EVN];
logic                pf_unk_ev  [N_CTX] [PF_EVN];
logic [DUR_W-1:0]    pf_dur     [N_CTX] [PF_EVN];

// Followed state beside the model's own: record, chooser set, unknown marks
logic [4:0]          pf_rec_cur [N_CTX];
logic [N_CTX-1:0]    pf_rec_ok;
logic [N_CTX-1:0]    pf_rec_unk;
chooser_set_t        pf_ch      [N_CTX];
int                  pf_ch_ev   [N_CTX];
logic [N_CTX-1:0]    pf_unk;
logic                pt_unk     [N_CLUSTER] [512];
int                  pf_ctrl_i;
int                  pf_st_next;
int                  pf_amb;
int                  pf_events;

// Storm interval of the test, and wake timers it follows with an interrupt
int                  st_base;
int                  st_len;
int                  st_thresh;
logic [N_CORE-1:0]   tm_wait;
int                  tm_due     [N_CORE];
int                  tm_clear   [N_CORE];

initial begin
  pf_on   = 1'b0;
  tm_wait = '0;
  for (int c = 0; c < N_CORE; c++) tm_clear[c] = 0;
end

function automatic int pf_slot(input int n);
  return n % PF_EVN;
endfunction

function automatic int pf_cluster(input int x);
  return (x >= N_CORE) ? x - N_CORE : x / CORES_PER_CLUSTER;
endfunction

// Awake as the sequencer reports it: running, quiesce request and
// acknowledge both low
function automatic logic pf_awake(input int c);
  return dom_running(c) && !i_core_quiesce_ack[c];
endfunction

// NOW stamped in cycle c, and whether a tick edge may lie within PF_SLACK
task automatic pf_now(input int c, output int t, output logic amb);
  int hi;
  t   = ticks_by(c - PF_SLACK, 5);
  hi  = ticks_by(c + PF_SLACK, 2);
  amb = (t != hi);
endtask

task automatic pf_reset();
  pf_flag     = '0;
  pf_pend_in  = '0;
  pf_pend_out = '0;
  pf_ptr      = 0;
  pf_qh       = 0;
  pf_qt       = 0;
  pf_last_g   = cyc;
  pf_last_req = cyc;
  pf_rec_ok   = '0;
  pf_rec_unk  = '0;
  pf_unk      = '0;
  pf_ctrl_i   = 0;
  pf_st_next  = -1;
  pf_amb      = 0;
  pf_events   = 0;
  for (int x = 0; x < N_CTX; x++) begin
    pf_tag[x]   = '0;
    pf_ev_n[x]  = 0;
    pf_ch[x]    = mdl_set_init();
    pf_ch_ev[x] = -1;
  end
  for (int k = 0; k < N_CLUSTER; k++) for (int h = 0; h < 512; h++) pt_unk[k][h] = 1'b0;
  im_reset(2'd0);
  pt_clear();
  pf_idle_d1 = i_core_idle;
  pf_idle_d2 = i_core_idle;
  pf_irq_d1  = i_core_irq;
  pf_irq_d2  = i_core_irq;
  pf_ext_d1  = i_ext_wake;
  pf_ext_d2  = i_ext_wake;
endtask

// Cores that run settled, with no interrupt and no timer still to fire
function automatic logic [N_CORE-1:0] pf_ready_cores();
  logic [N_CORE-1:0] m;
  for (int c = 0; c < N_CORE; c++) begin
    m[c] = core_executing[c] && pf_run_cnt[c] >= PF_SETTLE && !i_core_irq[c] && !tm_wait[c] &&
        model_ticks >= tm_clear[c];
  end
  return m;
endfunction

// Returns in the cycle from which a pin change lead cycles later lands at
// the tick phase
task automatic pf_align(input int lead);
  do begin
    @(posedge i_clk);
    #1;
  end while (cyc + lead - tick_cyc[model_ticks%TICK_HIST] != PF_PHASE);
endtask

// Waits until no event is pending and the last entry's break-even result is
// out, then to the quiet end of a tick
task automatic pf_fw_slot();
  forever begin
    while (pf_pend_in != '0 || pf_pend_out != '0 || pf_qh != pf_qt ||
           cyc < pf_last_req + PF_BE_MAX + 8 || cyc < pf_last_g + 8)
      @(posedge i_clk);
    pf_align(PF_PHASE - PF_FW);
    if (pf_pend_in == '0 && pf_pend_out == '0 && cyc >= pf_last_g + 3) break;
  end
endtask

// =============================================================================
// Replay of the idle monitor, one cycle
// =============================================================================
task automatic pf_step();
  logic [N_CTX-1:0] nxt;
  logic             idle_s;
  logic             wake_s;
  logic             awake;
  int               x;
  int               s;

  // Idle flags from the synchronized pins
  for (int c = 0; c < N_CORE; c++) begin
    idle_s = pf_idle_d2[c];
    awake  = pf_awake(c);
    wake_s = pf_irq_d2[c] || (c == 0 && pf_ext_d2) || (!idle_s && awake);
    nxt[c] = pf_flag[c] ? !wake_s : (idle_s && awake && !wake_s);
  end
  for (int k = 0; k < N_CLUSTER; k++) nxt[N_CORE+k] = &nxt[CORES_PER_CLUSTER*k+:CORES_PER_CLUSTER];

  // Service, exit before entry
  for (int i = 0; i < N_CTX; i++) begin
    x = (pf_ptr + i) % N_CTX;
    if (pf_pend_in[x] || pf_pend_out[x]) begin
      pf_q_g[pf_qt%PF_QN]     = cyc;
      pf_q_ctx[pf_qt%PF_QN]   = x;
      pf_q_entry[pf_qt%PF_QN] = !pf_pend_out[x];
      pf_q_ev[pf_qt%PF_QN]    = pf_pend_out[x] ? pf_pend_out_n[x] : pf_pend_in_n[x];
      pf_qt++;
      if (pf_pend_out[x]) pf_pend_out[x] = 1'b0;
      else pf_pend_in[x] = 1'b0;
      pf_ptr    = (x + 1) % N_CTX;
      pf_last_g = cyc;
      break;
    end
  end

  // Starts and ends of events
  for (x = 0; x < N_CTX; x++) begin
    if (!pf_flag[x] && nxt[x]) begin
      s = pf_slot(pf_ev_n[x]);
      pf_rise[x][s]    = cyc + 1;
      pf_fall[x][s]    = -1;
      pf_e[x][s]       = -1;
      pf_xe[x][s]      = -1;
      pf_live[x][s]    = 1'b0;
      pf_tag[x]        = pf_tag[x] + 2'd1;
      pf_pend_in[x]    = 1'b1;
      pf_pend_in_n[x]  = pf_ev_n[x];
      pf_ev_n[x]++;
    end else if (pf_flag[x] && !nxt[x]) begin
      pf_fall[x][pf_slot(pf_ev_n[x]-1)] = cyc + 1;
      if (pf_pend_in[x]) begin
        pf_pend_in[x] = 1'b0;
      end else begin
        pf_pend_out[x]   = 1'b1;
        pf_pend_out_n[x] = pf_ev_n[x] - 1;
      end
    end
  end
  pf_flag = nxt;

  // Pin history and settled-running counts
  pf_idle_d2 = pf_idle_d1;
  pf_idle_d1 = i_core_idle;
  pf_irq_d2  = pf_irq_d1;
  pf_irq_d1  = i_core_irq;
  pf_ext_d2  = pf_ext_d1;
  pf_ext_d1  = i_ext_wake;
  for (int c = 0; c < N_CORE; c++) pf_run_cnt[c] = pf_awake(c) ? pf_run_cnt[c] + 1 : 0;

  // Events old enough to know their stamp
  while (pf_qh != pf_qt && pf_q_g[pf_qh%PF_QN] + PF_LAG <= cyc) begin
    if (pf_q_entry[pf_qh%PF_QN]) pf_entry(pf_q_ctx[pf_qh%PF_QN], pf_q_ev[pf_qh%PF_QN], pf_q_g[pf_qh%PF_QN]);
    else pf_exit(pf_q_ctx[pf_qh%PF_QN], pf_q_ev[pf_qh%PF_QN], pf_q_g[pf_qh%PF_QN]);
    pf_qh++;
  end
endtask

always @(posedge i_clk) begin
  #3;
  if (pf_on) pf_step();
end

// Interrupt of a core one tick before its timer's deadline, at the phase of
// every other pin change
always @(posedge i_clk) begin
  #1;
  if (pf_on && cyc - tick_cyc[model_ticks%TICK_HIST] == PF_PHASE) begin
    for (int c = 0; c < N_CORE; c++) begin
      if (tm_wait[c] && model_ticks >= tm_due[c] - 1) begin
        tm_wait[c] = 1'b0;
        if (i_core_idle[c] && !i_core_irq[c]) i_core_irq[c] = 1'b1;
      end
    end
  end
end

// =============================================================================
// Model updates at entry and exit
// =============================================================================
// A ring length written in cycle w restarts the rings for the events issued
// from w + 3; an event issued within two cycles of that is marked unknown
task automatic pf_ma_len(input int e);
  int w;
  while (pf_ctrl_i + 1 < dh_n[DH_CTRL] && dh_cyc[DH_CTRL][pf_ctrl_i+1] + 3 <= e) begin
    pf_ctrl_i++;
    im_set_len(dh_val[DH_CTRL][pf_ctrl_i][1:0]);
  end
  if (pf_ctrl_i + 1 < dh_n[DH_CTRL]) begin
    w = dh_cyc[DH_CTRL][pf_ctrl_i+1];
    if (e >= w && e < w + 3 &&
        im_ring_len(dh_val[DH_CTRL][pf_ctrl_i+1][1:0]) !=
        im_len) begin
      pf_amb++;
      pf_unk = '1;
    end
  end
endtask

// Storm intervals that end up to tick t, with the threshold of the test
task automatic pf_storm(input int t);
  if (pf_st_next < 0) return;
  while (pf_st_next <= t) begin
    im_interval_end(8'(st_thresh));
    pf_st_next += st_len;
  end
endtask

task automatic pf_entry(input int x, input int n, input int g);
  int          s;
  int          t;
  logic        amb;
  logic [8:0]  hist;
  s = pf_slot(n);
  pf_events++;
  pf_now(g + 1, t, amb);
  if (amb) begin
    pf_amb++;
    pf_unk[x] = 1'b1;
  end
  pf_e[x][s]    = g + 3;
  pf_t_in[x][s] = t;
  pf_now(g + 3, t, amb);
  pf_now_lo[x][s] = t;
  pf_now_hi[x][s] = ticks_by(g + 3 + PF_SLACK, 2);
  t               = pf_t_in[x][s];
  pf_live[x][s] = pf_fall[x][s] < 0 || pf_fall[x][s] > g + 5;
  if (pf_live[x][s]) pf_last_req = g + 6;
  pf_ma_len(g + 3);
  pf_storm(t);
  pf_dem[x][s] = im_demoted[x];
  im_entry(x);
  pf_ma[x][s]    = im_ma(x);
  pf_ma_ok[x][s] = im_full[x];
  hist           = im_hist[x];
  pf_rec[x][s]   = pt_read(x, hist);
  pf_rec_cur[x]  = pf_rec[x][s];
  pf_rec_ok[x]   = 1'b1;
  pf_rec_unk[x]  = pt_unk[pf_cluster(x)][hist] || pf_unk[x];
  pf_ch_in[x][s] = pf_ch[x];
  pf_unk_ev[x][s] = pf_rec_unk[x];
endtask

task automatic pf_exit(input int x, input int n, input int g);
  int          s;
  int          t;
  logic        amb;
  logic [8:0]  hist;
  logic [2:0]  bin;
  chooser_set_t ch_next;
  s = pf_slot(n);
  pf_events++;
  pf_now(g + 1, t, amb);
  if (amb) begin
    pf_amb++;
    pf_unk[x] = 1'b1;
  end
  pf_ma_len(g + 3);
  pf_xe[x][s]  = g + 3;
  pf_dur[x][s] = im_duration(32'(pf_t_in[x][s]), 32'(t));
  hist         = im_hist[x];
  bin          = im_exit(x, pf_dur[x][s], pf_edges());
  if (pf_rec_ok[x]) begin
    pt_train(x, hist, pf_rec_cur[x], bin);
    pt_unk[pf_cluster(x)][hist] = pf_rec_unk[x] || pf_unk[x];
    pf_rec_ok[x] = 1'b0;
  end
  if (pf_e[x][s] >= 0) begin
    pf_ch_ev[x]   = n;
    pf_walk(x, s, -1, 1'b1, pf_ch[x], ch_next);
    pf_ch[x] = ch_next;
  end
endtask

// =============================================================================
// Outcomes of one followed event
// =============================================================================
// Wake timer of core c as the entry issued in cycle e samples it: whether it
// may be armed, whether it may not be, and its deadline. A timer fires 1 to
// 16 cycles after it is due, and it is due from the 3rd or 4th cycle after
// the reference edge of its deadline tick.
task automatic pf_timer(input int c, input int e, output logic may_arm, output logic may_unarm,
                        output logic [31:0] dl);
  int   fire_lo;
  int   fire_hi;
  logic armed;
  dl        = tm_arm_dl[c];
  armed     = tm_arm_cyc[c] >= 0 && tm_arm_cyc[c] + 2 < e;
  may_arm   = armed;
  may_unarm = !armed || (tm_arm_cyc[c] + 2 >= e - 4 && tm_arm_cyc[c] < e);
  if (armed && int'(dl) <= model_ticks) begin
    fire_lo = tick_cyc[int'(dl)%TICK_HIST] + 4;
    fire_hi = tick_cyc[int'(dl)%TICK_HIST] + 4 + 16;
    if (e > fire_hi + 2) may_arm = 1'b0;
    if (e >= fire_lo - 2) may_unarm = 1'b1;
  end
endtask

logic pf_w_m345;
logic pf_w_state;
logic pf_w_full;
logic pf_w_conf;
logic pf_w_moved;
logic pf_w_dem;

// With score 0, adds every wait the specification allows for the decision
// of event slot s of context x, observed in cycle c_obs, to the allowed
// waits. With score 1, returns in mask_out the chooser states that the exit
// of that event can leave from the set mask_in. Every register value that a
// firmware write may have left in the event's sampling cycles is taken.
task automatic pf_walk(input int x, input int s, input int c_obs, input logic score,
                       input chooser_set_t mask_in, output chooser_set_t mask_out);
  int                            e;
  int                            l;
  int                            f;
  int                            m0;
  int                            m1;
  int                            k0;
  int                            k1;
  int                            j0;
  int                            j1;
  int                            f0;
  int                            f1;
  int                            g0;
  int                            g1;
  int                            b0;
  int                            b1;
  int                            c_first;
  int                            n_cores;
  int                            mode;
  int                            d_lo;
  int                            d_hi;
  int                            span_hi;
  logic                          may;
  logic                          must;
  logic                          may_d;
  logic                          must_d;
  logic                          unk;
  chooser_set_t                  part;
  logic                          held_may;
  logic                          held_must;
  int                            tcase;
  int                            n_tbe;
  logic [15:0]                   tbe_set  [8];
  logic [1:0]                    conf;
  logic [7:0]                    factor;
  logic [15:0]                   dly;
  logic [15:0]                   tbe      [2];
  logic [16:0]                   pred;
  logic                          exact;
  logic                          gate_may;
  logic                          gate_must;
  logic [CORES_PER_CLUSTER-1:0]  t_may_arm;
  logic [CORES_PER_CLUSTER-1:0]  t_may_unarm;
  logic [31:0]                   t_dl     [CORES_PER_CLUSTER];
  logic [N_CORE-1:0]             arm;
  logic [N_CORE-1:0][31:0]       deadline;
  logic                          skip;
  logic                          arm_may;
  logic                          unarm_may;
  logic [31:0]                   dl_one;
  int                            now;

  e         = pf_e[x][s];
  l         = pf_cluster(x);
  unk       = pf_unk_ev[x][s];
  mask_out  = mask_in;
  pf_w_m345  = 1'b0;
  pf_w_state = 1'b0;
  pf_w_full  = 1'b0;
  pf_w_conf  = 1'b0;
  pf_w_moved = 1'b0;
  pf_w_dem   = 1'b0;

  // A case A or C event takes its result only while it is live, and a core
  // whose quiesce request rose in such an event had its decision, so its
  // result. A case D event takes a result that arrives before its exit.
  if (score) begin
    f      = pf_fall[x][s];
    may    = pf_live[x][s] && f > e + 3 + PF_BE_MIN + 1;
    must   = pf_live[x][s] && f > e + 3 + PF_BE_MAX + 2;
    may_d  = pf_live[x][s] && pf_xe[x][s] > e + 3 + PF_BE_MIN - 2;
    must_d = pf_live[x][s] && pf_xe[x][s] > e + 3 + PF_BE_MAX + 2;
    if (x < N_CORE && may && qreq_before(x, f + 2) > e) must = 1'b1;
    mask_out = mdl_set_none();
    if (!may && !may_d) begin
      mask_out = mask_in;
      return;
    end
  end

  // Register values in force in the sampling cycles
  dh_span(DH_MODE, e - 1, e + 3, m0, m1);
  dh_span(DH_CTRL, e - 1, e + 3, k0, k1);
  dh_span(DH_CTRL, e + 3, e + 3 + PF_BE_MAX, j0, j1);
  dh_span(DH_DELAY, e - 1, e + 3, f0, f1);
  if (score) begin
    dh_span(DH_DELAY, pf_xe[x][s] - 2, pf_xe[x][s] + 2, g0, g1);
  end else begin
    span_hi = (c_obs < e + PF_BE_MAX + 8) ? c_obs : e + PF_BE_MAX + 8;
    dh_span(DH_DELAY, e + 3, span_hi, g0, g1);
  end
  b0 = 0;
  while (b0 + 1 < be_n && be_cyc[b0+1] <= e + 1) b0++;
  b1 = b0;
  while (b1 + 1 < be_n && be_cyc[b1+1] <= e + 5) b1++;

  // Live dirty count of a cluster while its chain may start
  d_lo = 0;
  d_hi = 0;
  if (x >= N_CORE) begin
    span_hi = (cyc - 1 < e + 3 + PF_BE_MAX) ? cyc - 1 : e + 3 + PF_BE_MAX;
    d_lo    = int'(dirty_hist[l][(e-4)%DIRTY_HIST]);
    d_hi    = d_lo;
    for (int c = e - 4; c <= span_hi; c++) begin
      if (int'(dirty_hist[l][c%DIRTY_HIST]) < d_lo) d_lo = int'(dirty_hist[l][c%DIRTY_HIST]);
      if (int'(dirty_hist[l][c%DIRTY_HIST]) > d_hi) d_hi = int'(dirty_hist[l][c%DIRTY_HIST]);
    end
  end

  // Wake timers of the context's cores
  c_first = (x < N_CORE) ? x : l * CORES_PER_CLUSTER;
  n_cores = (x < N_CORE) ? 1 : CORES_PER_CLUSTER;
  for (int i = 0; i < CORES_PER_CLUSTER; i++) begin
    t_may_arm[i]   = 1'b0;
    t_may_unarm[i] = 1'b1;
    t_dl[i]        = '0;
    if (i < n_cores) begin
      pf_timer(c_first + i, e, arm_may, unarm_may, dl_one);
      t_may_arm[i]   = arm_may;
      t_may_unarm[i] = unarm_may;
      t_dl[i]        = dl_one;
    end
  end

  for (int im = m0; im <= m1; im++) begin
    mode = int'((dh_val[DH_MODE][im] >> (4 * l)) & 32'h7);
    if (mode >= MODE_STORM && mode <= MODE_TABLE) pf_w_m345 = 1'b1;
    if (score && mode != MODE_TABLE) begin
      mask_out = mdl_set_union(mask_out, mask_in);
      continue;
    end
    if (!score) begin
      case (mode)
        MODE_ALWAYS: aw_add(0);
        MODE_FIXED:  for (int jf = f0; jf <= f1; jf++) aw_add(int'(dh_val[DH_DELAY][jf][15:0]));
        MODE_STORM: begin
          aw_add(pf_dem[x][s] ? int'(WAIT_INF) : 0);
          if (pf_dem[x][s]) begin
            pf_w_state = 1'b1;
            pf_w_dem   = 1'b1;
          end
        end
        MODE_MAVG, MODE_TABLE: ;
        default:     aw_add(int'(WAIT_INF));
      endcase
      if (mode != MODE_MAVG && mode != MODE_TABLE) continue;
    end

    // A context whose history or ring is not known takes every outcome
    if (unk) begin
      if (score) begin
        mask_out = mdl_set_add(mdl_set_add(mdl_set_none(), 1'b0, score_t'(SCORE_MIN), score_t'(
                               SCORE_MAX)), 1'b1, score_t'(SCORE_MIN), score_t'(SCORE_MAX));
        continue;
      end
      aw_add(0);
      aw_add(int'(WAIT_INF));
      for (int b = b0; b <= b1; b++) begin
        for (int kj = j0; kj <= j1; kj++) begin
          factor = (x < N_CORE) ? dh_val[DH_CTRL][kj][15:8] : dh_val[DH_CTRL][kj][23:16];
          if (x < N_CORE) aw_add(int'(be_fallback(be_tbe(be_core[b], 0), factor)));
          else
            aw_add_range(int'(be_fallback(be_tbe(be_l2[b], d_lo), factor)),
                         int'(be_fallback(be_tbe(be_l2[b], d_hi), factor)));
        end
      end
      for (int jg = g0; jg <= g1; jg++) aw_add(int'(dh_val[DH_DELAY][jg][15:0]));
      continue;
    end

    for (int kc = k0; kc <= k1; kc++) begin
      conf = dh_val[DH_CTRL][kc][5:4];
      if (pf_ma_ok[x][s] || (mode == MODE_TABLE && (pf_rec[x][s][1:0] >= conf ||
                                                     pf_ch_in[x][s] != mdl_set_init())))
        pf_w_state = 1'b1;
      if (pf_ma_ok[x][s]) pf_w_full = 1'b1;
      if (mode == MODE_TABLE && conf != '0 && pf_rec[x][s][1:0] >= conf) pf_w_conf = 1'b1;
      for (int b = b0; b <= b1; b++) begin
        if (x < N_CORE) begin
          tbe[0] = be_tbe(be_core[b], 0);
          tbe[1] = tbe[0];
        end else begin
          tbe[0] = be_tbe(be_l2[b], d_lo);
          tbe[1] = be_tbe(be_l2[b], d_hi);
        end
        // Every combination of the timers that may or may not be armed
        for (int combo = 0; combo < (1 << n_cores); combo++) begin
          skip     = 1'b0;
          arm      = '0;
          deadline = '0;
          for (int i = 0; i < n_cores; i++) begin
            arm[c_first+i]      = combo[i];
            deadline[c_first+i] = t_dl[i];
            if (combo[i] ? !t_may_arm[i] : !t_may_unarm[i]) skip = 1'b1;
          end
          if (skip) continue;
          exact = (x < N_CORE) ? arm[x] : (arm[c_first+:CORES_PER_CLUSTER] == '1);
          for (now = pf_now_lo[x][s]; now <= pf_now_hi[x][s]; now++) begin
            pred = mdl_predict(
                MODE_W'(mode), x, pf_ma[x][s], pf_ma_ok[x][s], pf_rec[x][s], conf, pf_edges(), arm,
                deadline, 32'(now));
            gate_may  = pred[16] && pred[15:0] >= tbe[0];
            gate_must = pred[16] && pred[15:0] >= tbe[1];
            // A decision reads the chooser in cases C and D only
            if (!score && mode == MODE_TABLE && !exact && pred[16] && pred[15:0] != '0 &&
                !mdl_set_has_init(mask_in))
              pf_w_moved = 1'b1;
            if (score) begin
              // T_be values that separate the outcomes of the exit
              n_tbe = 0;
              for (int i = 0; i < 8; i++) begin
                int t;
                case (i)
                  0: t = int'(tbe[0]);
                  1: t = int'(tbe[1]);
                  2: t = int'(pf_dur[x][s]);
                  3: t = int'(pf_dur[x][s]) + 1;
                  4: t = int'(pred[15:0]);
                  5: t = int'(pred[15:0]) + 1;
                  default: t = -1;
                endcase
                if (t >= int'(tbe[0]) && t <= int'(tbe[1])) begin
                  tbe_set[n_tbe] = 16'(t);
                  n_tbe++;
                end
              end
              for (int t = 0; t < 2; t++) begin
                part = mdl_set_part(mask_in, t[0]);
                if (mdl_set_empty(part)) continue;
                tcase = mdl_case_of(pred, exact, t[0]);
                case (tcase)
                  CASE_B, CASE_E: begin
                    held_may  = 1'b0;
                    held_must = 1'b0;
                  end
                  CASE_D: begin
                    held_may  = may_d;
                    held_must = must_d;
                  end
                  default: begin
                    held_may  = may;
                    held_must = must;
                  end
                endcase
                if (!held_must) mask_out = mdl_set_union(mask_out, part);
                if (!held_may) continue;
                for (int it = 0; it < n_tbe; it++) begin
                  for (int jg = g0; jg <= g1; jg++) begin
                    dly = dh_val[DH_DELAY][jg][15:0];
                    mask_out = mdl_set_union(mask_out, mdl_set_exit(
                                             part, !exact && mdl_table_gate(pred, tbe_set[it]),
                                             pf_dur[x][s], tbe_set[it], dly));
                  end
                end
              end
            end else if (mode == MODE_MAVG) begin
              if (gate_may) aw_add(0);
              if (!gate_must) begin
                for (int kj = j0; kj <= j1; kj++) begin
                  factor = (x < N_CORE) ? dh_val[DH_CTRL][kj][15:8] : dh_val[DH_CTRL][kj][23:16];
                  aw_add_range(int'(be_fallback(tbe[0], factor)), int'(be_fallback(tbe[1], factor)));
                end
              end
            end else if (exact && (!pred[16] || pred[15:0] == '0)) begin
              aw_add(int'(WAIT_INF));
            end else if (exact) begin
              if (gate_may) aw_add(0);
              if (!gate_must) aw_add(int'(WAIT_INF));
            end else if (!pred[16] || pred[15:0] == '0) begin
              for (int jg = g0; jg <= g1; jg++) aw_add(int'(dh_val[DH_DELAY][jg][15:0]));
            end else begin
              if (gate_may && mdl_set_may_trust(mask_in)) aw_add(0);
              if (!gate_must || mdl_set_may_untrust(mask_in))
                for (int jg = g0; jg <= g1; jg++) aw_add(int'(dh_val[DH_DELAY][jg][15:0]));
            end
          end
        end
      end
    end
  end
endtask

// Latest event of context x whose entry was issued before cycle c, -1 if none
function automatic int pf_find(input int x, input int c);
  for (int n = pf_ev_n[x] - 1; n >= 0 && n > pf_ev_n[x] - PF_EVN; n--) begin
    if (pf_e[x][pf_slot(n)] >= 0 && pf_e[x][pf_slot(n)] < c) return n;
  end
  return -1;
endfunction
// =============================================================================
// Storm demotion
// =============================================================================
// rand_storm() restarts the storm interval at a known tick: with INTERVAL 1
// every tick ends an interval, so two ticks later every count and flag is 0,
// and INTERVAL I written away from a tick edge makes the intervals end on
// the ticks base + I, base + 2I and so on. The test makes no entry in that
// time, and every later entry is stamped well after the interval end of its
// tick, so the model counts it in the interval that ends on the first end
// tick after its stamp.
task automatic rand_storm();
  int k0;
  pf_fw_slot();
  reg_wr(R_STORM, {8'h0, 8'(1 + rnd(4)), 16'h1});
  k0 = model_ticks;
  while (model_ticks < k0 + 3) @(posedge i_clk);
  wait_cycles(10);
  st_len    = 24 + rnd(64);
  st_thresh = 1 + rnd(4);
  st_base   = model_ticks;
  reg_wr(R_STORM, {8'h0, 8'(st_thresh), 16'(st_len)});
  check(model_ticks == st_base, "storm interval written away from a tick edge");
  check(pf_qh == pf_qt, "no idle event between the storm interval writes");
  for (int x = 0; x < N_CTX; x++) begin
    im_count[x]   = '0;
    im_demoted[x] = 1'b0;
  end
  pf_st_next = st_base + st_len;
endtask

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

// =============================================================================
// Decision check
// =============================================================================
// Decision check of matched scenario k of domain d's segment. The wait at
// the pins runs from the clock stop to the clock restart, in ticks. The
// decision belongs to the latest followed entry of the context issued before
// the quiesce request (core) or the clock stop (L2). An entry that goes on
// to the save must have waited one of the model's waits (one tick either way
// for the tick phase), or have been cut by a promotion; an entry woken in
// its wait must not have outlasted the longest of them.
int dec_exact;
int dec_unsure;
int dec_m345;
int dec_m345_multi;
int dec_state;
int dec_full;
int dec_conf;
int dec_moved;
int dec_dem;

task automatic dec_check(input int d, input int k);
  int         p0;
  int         p1;
  int         c_obs;
  int         t_gate;
  int         t_end;
  int         c_end;
  int         w;
  int         n;
  int         s;
  int         scen;
  logic       ended;
  logic       ok;
  chooser_set_t keep;
  chooser_set_t part;
  chooser_set_t unused;
  string      what;
  if (d >= N_CORE + N_CLUSTER) return;
  p0 = chain_pos[k];
  p1 = chain_pos[k+1];
  scen = park_base(chain_scen[k]);
  if (!(scen == SC_ENTRY || scen == SC_ENTRY_EXIT || scen == SC_ABORT_FLUSHED ||
        (scen == SC_ABORT && chain_abort[k] != SEQ_N_QUIESCE))) return;
  ended = !(scen == SC_ABORT &&
            (chain_abort[k] == SEQ_N_CLKGATE || chain_abort[k] == SEQ_N_WAIT));
  c_obs  = -1;
  t_gate = -1;
  t_end  = -1;
  c_end  = -1;
  for (int i = p0; i < p1; i++) begin
    if (d < N_CORE && seg_step[d][i] == ST_QREQ_1 && c_obs < 0) c_obs = seg_cyc[d][i];
    if (seg_step[d][i] == ST_CLK_0 && t_gate < 0) begin
      t_gate = seg_tick[d][i];
      if (d >= N_CORE) c_obs = seg_cyc[d][i];
    end else if (seg_step[d][i] == ST_CLK_1 && t_gate >= 0 && t_end < 0) begin
      t_end = seg_tick[d][i];
      c_end = seg_cyc[d][i];
    end
  end
  if (t_gate < 0 || t_end < 0 || c_obs < 0) return;
  if (d < N_CORE) what = $sformatf("core %0d decision (quiesce request in cycle %0d)", d, c_obs);
  else what = $sformatf("L2 %0d decision (clock stopped in cycle %0d)", d - N_CORE, c_obs);
  n = pf_find(d, c_obs);
  if (n < 0) begin
    check(1'b0, $sformatf("%s: the model has no entry of the context before it", what));
    return;
  end
  s = pf_slot(n);
  check(pf_live[d][s], $sformatf("%s: the model drops the entry issued in cycle %0d", what,
                                 pf_e[d][s]));
  aw_inf = 1'b0;
  aw_n   = 0;
  pf_walk(d, s, c_obs, 1'b0, pf_ch_in[d][s], unused);
  w = t_end - t_gate;
  dec_checked++;
  if (aw_single()) dec_exact++;
  else dec_unsure++;
  if (pf_w_state) dec_state++;
  if (pf_w_full) dec_full++;
  if (pf_w_conf) dec_conf++;
  if (pf_w_moved) dec_moved++;
  if (pf_w_dem) dec_dem++;
  if (pf_w_m345) begin
    dec_m345++;
    if (!aw_single()) dec_m345_multi++;
  end
  if (ended) begin
    ok = aw_match(w) || (d < N_CORE && promoted_at(d, c_end));
    check(ok, $sformatf("%s: waited %0d ticks, model allows%s", what, w, aw_text()));
  end else begin
    ok = aw_inf || w <= aw_max() + 1;
    check(ok, $sformatf("%s: woken after %0d ticks of its wait, model allows%s", what, w,
                        aw_text()));
  end

  // A chooser that the model holds as a set of values keeps those that give
  // the wait seen at the pins, and the exit of the event is scored again
  if (!ended || (d < N_CORE && promoted_at(d, c_end))) return;
  if (!mdl_set_may_trust(pf_ch_in[d][s]) || !mdl_set_may_untrust(pf_ch_in[d][s])) return;
  keep = mdl_set_none();
  for (int t = 0; t < 2; t++) begin
    part   = mdl_set_part(pf_ch_in[d][s], t[0]);
    aw_inf = 1'b0;
    aw_n   = 0;
    pf_walk(d, s, c_obs, 1'b0, part, unused);
    if (aw_match(w)) keep = mdl_set_union(keep, part);
  end
  if (mdl_set_empty(keep) || keep == pf_ch_in[d][s]) return;
  pf_ch_in[d][s] = keep;
  if (pf_xe[d][s] < 0 && pf_ch_ev[d] < n) pf_ch[d] = keep;
  else if (pf_ch_ev[d] == n) begin
    pf_walk(d, s, -1, 1'b1, keep, keep);
    pf_ch[d] = keep;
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
// and ring length. The fixed delay and the ring length are written at the
// quiet end of a tick, apart from the exits of any burst.
task automatic rand_policy();
  logic [31:0] data;
  data = '0;
  for (int k = 0; k < N_CLUSTER; k++) data[4*k+:MODE_W] = MODE_W'(rnd(8));
  pf_fw_slot();
  reg_wr(R_POLICY_DELAY, {16'(2 + rnd(8)), 16'(2 + rnd(8))});
  pf_fw_slot();
  reg_wr(R_POLICY_CTRL, {8'h0, 8'(rnd(48)), 8'(rnd(48)), 2'b0, 2'(rnd(4)), 2'b0, 2'(rnd(4))});
  reg_wr(R_POLICY_MODE, data);
endtask

// Random coefficients, committed as one set once no request is in flight
task automatic rand_coef();
  pf_fw_slot();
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

// Arms core c's wake timer 2 to 9 ticks ahead; the core gets its interrupt
// one tick before the deadline
task automatic rand_timer(input int c);
  logic [31:0] now;
  logic [31:0] deadline;
  reg_rd(R_NOW, now);
  deadline = now + 32'(2 + rnd(8));
  reg_wr(R_TIMER_DL + 4 * c, deadline);
  reg_wr(R_TIMER_ARM, 32'h1 << c);
  tm_due[c]   = int'(deadline);
  tm_clear[c] = int'(deadline) + 2;
  tm_wait[c]  = 1'b1;
endtask

// Waits n cycles or until every domain of mask runs, popping the log every
// 24 cycles, because a row of events of whole clusters can log more than its
// 32 entries within 100 cycles
task automatic wait_log_short(input int n, input logic [N_DOM-1:0] mask, output int spent);
  int   start;
  int   mark;
  logic all_up;
  start = cyc;
  mark  = cyc;
  forever begin
    all_up = mask != '0;
    for (int d = 0; d < N_DOM; d++) if (mask[d] && !dom_running(d)) all_up = 1'b0;
    if (all_up || cyc - start >= n) break;
    if (cyc - mark >= 24) begin
      seq_log_drain();
      mark = cyc;
    end
    @(posedge i_clk);
    #1;
  end
  spent = cyc - start;
endtask

// One idle event of the cores in m, ticks long, woken by their interrupts.
// With settle set it pops the log often and returns once every core of m is
// ready again, else it returns 12 cycles after the interrupts of the
// executing cores fall.
task automatic idle_event(input logic [N_CORE-1:0] m, input int ticks, input logic settle,
                          input string what);
  int idle_at;
  int spent;
  pf_align(2);
  core_enter_wfi(m, idle_at);
  if (settle) wait_log_short(tick_cycles() * ticks, '0, spent);
  else wait_drain(tick_cycles() * ticks);
  pf_align(0);
  for (int c = 0; c < N_CORE; c++) if (m[c]) i_core_irq[c] = 1'b1;
  if (settle) begin
    wait_log_short(6000, N_DOM'(m), spent);
  end else begin
    wait_running_mask(N_DOM'(m), 6000, spent);
  end
  check(spent < 6000, $sformatf("%s: cores 0x%04h woken run", what, m));
  wait_cycles(8);

  // Interrupts fall as the cores execute, then the cores settle
  if (!settle) begin
    for (int c = 0; c < N_CORE; c++) if (m[c] && core_executing[c]) i_core_irq[c] = 1'b0;
    wait_cycles(PF_SETTLE + 4);
    return;
  end
  spent = 0;
  while ((pf_ready_cores() & m) != m && spent < 400) begin
    for (int c = 0; c < N_CORE; c++) if (m[c] && core_executing[c]) i_core_irq[c] = 1'b0;
    @(posedge i_clk);
    #1;
    spent++;
  end
endtask

// =============================================================================
// Test: rand_sN, and rand with +SEED=n
// =============================================================================
// Every round picks one action: idle or wake of random cores, a row of
// short idle events of random cores, every running core idle or woken in
// one cycle, wake timers, device and external wakes,
// P-state requests, policy, storm and coefficient changes, with random model
// delays throughout. Invariant checkers, the per-wake bound, the sequence
// monitor with its event log comparison in code, source and time, and the
// decision check of every core and L2 decision against the followed
// predictor state are on. Idle, interrupt and external wake pins change at
// the tick phase of the predictor follower. A seed fails when more than 5 %
// of its decisions in modes 3 to 5 leave more than one outcome; that limit
// is this test's own.
// Ring length code of a rand_predN seed
logic [1:0] pred_ma_len;

// Boot, model delays, first policy, storm interval and P-states, then the
// checks on
task automatic rand_start(input string what, input logic depth);
  pf_reset();
  pf_on = 1'b1;
  wait_boot(what);
  rand_model_ranges();
  wb_active = '0;
  wb_en     = 1'b1;
  reg_wr(R_TIMEOUT0, {16'h0400, 16'h0100});
  if (depth) begin
    pred_ma_len = 2'd0;
    pred_coef();
    pred_policy(1'b1);
  end else begin
    rand_policy();
  end
  rand_storm();
  for (int k = 0; k < N_PLL; k++) pst_req[k] = 3'(2 + rnd(6));
  pstate_write(what);
  wake_cores(16'hFFFE, what);
  wait_cycles(50);
  dec_chk_en = 1'b1;
  seqmon_start(what);
  dec_exact      = 0;
  dec_unsure     = 0;
  dec_m345       = 0;
  dec_m345_multi = 0;
  dec_state      = 0;
  dec_full       = 0;
  dec_conf       = 0;
  dec_moved      = 0;
  dec_dem        = 0;
endtask

// Everything back to running, the sequence and log comparison, and the
// decision counts
task automatic rand_finish(input string what);
  int          spent;
  logic [31:0] data;
  dec_chk_en = 1'b0;
  seq_log_drain();
  pf_align(0);
  i_core_irq = '1;
  reg_wr(R_DOM_ON, 32'h07C0_0000);
  wait_drain(300);
  wait_running_mask(N_DOM'(32'h07FF_FFFF), 12000, spent);
  check(spent < 12000, $sformatf("%s: every domain running at the end", what));
  wait_cycles(8);
  i_core_irq = '0;
  requests_complete(what, 12000);
  seqmon_finish(what, 8000);
  pf_on = 1'b0;
  note($sformatf("%s: %0d idle events followed, %0d stamped within %0d cycles of a tick edge", what,
                 pf_events, pf_amb, PF_SLACK));
  note($sformatf("%s: %0d core and L2 decisions checked against the model, %0d with one outcome, %0d with more", what, dec_checked, dec_exact, dec_unsure));
  note($sformatf("%s: %0d of them in modes 3 to 5, %0d with more than one outcome", what,
                 dec_m345, dec_m345_multi));
  note($sformatf(
       "%s: %0d decisions read a followed state other than its reset value (a full ring, a demotion, a confident table entry or a chooser off its reset value)",
       what, dec_state));
  note($sformatf(
       "%s: decisions that read a full ring %0d, a confident table entry %0d, a chooser off its reset state (cases C and D) %0d, a storm demotion %0d",
       what, dec_full, dec_conf, dec_moved, dec_dem));
  check(dec_m345_multi * 20 <= dec_m345, $sformatf(
        "%s: at most 5 %% of the decisions in modes 3 to 5 have more than one outcome", what));
  reg_rd(R_DOM_FAULT, data);
  check_eq($sformatf("%s: no domain faulted", what), 32'h0, data);
endtask

// One round of the general random test: act 0 to 11 as drawn by the
// caller
task automatic rand_action(input int act, input string what, input int round);
  int                spent;
  int                idle_at;
  int                dev;
  logic [N_CORE-1:0] m;
  case (act)
    0, 1: begin
      m = pf_ready_cores() & 16'($urandom);
      pf_align(2);
      core_enter_wfi(m, idle_at);
    end
    2: begin
      // Two to six short idle events of the same cores in a row, 1 to 12
      // ticks each, so that the rings fill and the choosers score events
      // shorter than the fixed delay
      m = pf_ready_cores() & 16'($urandom);
      for (int rep = 2 + rnd(5); rep > 0 && m != '0; rep--) begin
        idle_event(m, 1 + rnd(12), 1'b0, $sformatf("%s round %0d", what, round));
        m = m & pf_ready_cores();
      end
    end
    3, 4: begin
      m = ~running_cores() & 16'($urandom);
      pf_align(0);
      for (int c = 0; c < N_CORE; c++) if (m[c]) i_core_irq[c] = 1'b1;
      wait_cycles(20 + rnd(200));
      for (int c = 0; c < N_CORE; c++) if (m[c] && core_executing[c]) i_core_irq[c] = 1'b0;
    end
    5: begin
      seq_log_drain();
      pf_align(2);
      core_enter_wfi(pf_ready_cores(), idle_at);
      wait_drain(rnd(3) == 0 ? rnd(100) : 400 + rnd(2000));
      pf_align(0);
      i_core_irq = '1;
      wait_running_mask(N_DOM'(16'hFFFF), 6000, spent);
      seq_log_drain();
      check(spent < 6000, $sformatf("%s round %0d: all 16 cores woken at once run", what, round));
      pf_align(0);
      i_core_irq = '0;
    end
    6: begin
      m = pf_ready_cores() & 16'($urandom) & 16'hFFFE;
      for (int c = 0; c < N_CORE; c++) if (m[c]) rand_timer(c);
      pf_align(2);
      core_enter_wfi(m, idle_at);
    end
    7: begin
      dev = rnd(N_DEV);
      if (dom_is_off(DEV_BASE + dev) || rnd(2) == 0) begin
        i_dev_wake[dev] = 1'b1;
        wait_running_mask(N_DOM'(1) << (DEV_BASE + dev), 6000, spent);
        check(dom_running(DEV_BASE + dev), $sformatf("%s round %0d: device %0d woken", what,
                                                     round, dev));
        i_dev_wake[dev] = 1'b0;
      end else begin
        reg_wr(R_DOM_OFF, 32'h1 << (DEV_BASE + dev));
      end
    end
    8: begin
      // Core 0 stays in WFI, so it enters again when the wake falls, which
      // waits until the core has run settled
      if (!core_executing[0]) begin
        pf_align(0);
        i_ext_wake = 1'b1;
        wait_running_mask(N_DOM'(1), 6000, spent);
        check(dom_running(0), $sformatf("%s round %0d: external wake runs core 0", what, round
              ));
        spent = 0;
        while (pf_run_cnt[0] < PF_SETTLE && spent < 1000) begin
          @(posedge i_clk);
          spent++;
        end
        pf_align(0);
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
endtask

task automatic t_random(input int seed_n);
  string             what;
  int                rounds;
  int                act;
  what = $sformatf("rand seed %0d", seed_n);
  void'($urandom(seed_n));
  bfm_seed = 32'(seed_n);
`ifdef VERILATOR
  rounds = 60;
`else
  rounds = 10;
`endif
  if ($value$plusargs("ROUNDS=%d", rounds)) note($sformatf("%s: %0d rounds", what, rounds));
  rand_start(what, 1'b0);

  for (int round = 0; round < rounds; round++) begin
    act = rnd(12);
    rand_action(act, what, round);
    wait_drain(rnd(600));
    for (int c = 0; c < N_CORE; c++) if (i_core_irq[c] && core_executing[c]) i_core_irq[c] = 1'b0;
    seq_log_drain();
  end

  rand_finish(what);
endtask

// =============================================================================
// Test: rand_predN, predictor depth
// =============================================================================
// Modes 5 and 4 on three clusters and mode 3 on the fourth, and on a
// rewrite any code on the third a quarter of the time; a fixed delay of 2 to 9 ticks, a confidence threshold of 1 or 2,
// and the ring length of the seed, which no write changes
task automatic pred_policy(input logic first_write);
  logic [31:0] data;
  int          first;
  int          k;
  data  = '0;
  first = rnd(N_CLUSTER);
  for (int i = 0; i < N_CLUSTER; i++) begin
    k = (first + i) % N_CLUSTER;
    case (i)
      0: data[4*k+:MODE_W] = MODE_TABLE;
      1: data[4*k+:MODE_W] = MODE_MAVG;
      2: begin
        if (!first_write && rnd(4) == 0) data[4*k+:MODE_W] = MODE_W'(rnd(8));
        else data[4*k+:MODE_W] = (rnd(2) == 0) ? MODE_TABLE : MODE_MAVG;
      end
      default: data[4*k+:MODE_W] = MODE_STORM;
    endcase
  end
  pf_fw_slot();
  reg_wr(R_POLICY_DELAY, {16'(2 + rnd(8)), 16'(2 + rnd(8))});
  pf_fw_slot();
  reg_wr(R_POLICY_CTRL, {8'h0, 8'(rnd(48)), 8'(rnd(48)), 2'b0, 2'(1 + rnd(2)), 2'b0, pred_ma_len});
  reg_wr(R_POLICY_MODE, data);
endtask

// Core break-even of 10 ticks and L2 break-even of 12 to 16 ticks, below
// the lower edge of bin 1, so that events of 16 ticks or more can gate
task automatic pred_coef();
  pf_fw_slot();
  be_commit(coef(32'h800, 32'h100, 32'h100, 32'h10, 32'h8889, 2),
            coef(32'h800, 32'h80, 32'h100, 32'h40, 32'h8889, 4));
endtask

// Cores for a run: whole clusters of ready cores half of the time, so that
// the L2 contexts see events too
function automatic logic [N_CORE-1:0] pred_cores();
  logic [N_CORE-1:0] ready;
  logic [N_CORE-1:0] m;
  ready = pf_ready_cores();
  m     = ready & 16'($urandom);
  for (int k = 0; k < N_CLUSTER; k++) begin
    if (rnd(2) == 0) m[CORES_PER_CLUSTER*k+:CORES_PER_CLUSTER] =
        ready[CORES_PER_CLUSTER*k+:CORES_PER_CLUSTER];
  end
  return m;
endfunction

// The first round and most others run 12 to 24 idle events of the same
// cores whose durations follow a pattern of period 2 to 4 over a short (1
// tick up to the fixed delay) and a long duration (12 to 30 ticks, around
// the break-even time and the lower edge of bin 1). Two thirds into the run
// the pattern is inverted. The rings of 8 durations fill, repeated
// histories make their table entries confident, and the chooser of a
// context in mode 5 wins on the long events and loses on the short ones
// that the table or the average took for long after the inversion. The
// other rounds wake cores, idle every core, change P-states, and rarely
// rewrite the policy or the storm interval. The checks and the 5 % limit
// are those of rand_sN. A seed also fails when its decisions read no full
// ring, no confident table entry, no chooser off its reset value or no
// storm demotion; one decision of each kind is this test's threshold. A
// chooser counts as moved when no state the model holds for it is the reset
// state (score 0, short bit 0), and only in a decision that reads it: table
// mode, not exact, with a prediction above 0 (cases C and D).
task automatic t_random_pred(input int seed_n);
  string             what;
  int                rounds;
  int                act;
  int                spent;
  int                idle_at;
  int                period;
  int                runs;
  int                short_ticks;
  int                long_ticks;
  logic [3:0]        pattern;
  logic [N_CORE-1:0] m;
  what = $sformatf("rand_pred seed %0d", seed_n);
  void'($urandom(seed_n));
  bfm_seed = 32'(seed_n);
  wd_limit = 4000000;
`ifdef VERILATOR
  rounds = 40;
`else
  rounds = 4;
`endif
  if ($value$plusargs("ROUNDS=%d", rounds)) note($sformatf("%s: %0d rounds", what, rounds));
  rand_start(what, 1'b1);
  note($sformatf("%s: ring of %0d durations", what, im_ring_len(pred_ma_len)));

  for (int round = 0; round < rounds; round++) begin
    act = (round == 0) ? 0 : rnd(20);
    case (act)
      15: begin
        m = ~running_cores() & 16'($urandom);
        pf_align(0);
        for (int c = 0; c < N_CORE; c++) if (m[c]) i_core_irq[c] = 1'b1;
        wait_cycles(20 + rnd(200));
        for (int c = 0; c < N_CORE; c++) if (m[c] && core_executing[c]) i_core_irq[c] = 1'b0;
      end
      16: begin
        seq_log_drain();
        pf_align(2);
        core_enter_wfi(pf_ready_cores(), idle_at);
        wait_drain(400 + rnd(2000));
        pf_align(0);
        i_core_irq = '1;
        wait_running_mask(N_DOM'(16'hFFFF), 6000, spent);
        seq_log_drain();
        check(spent < 6000, $sformatf("%s round %0d: all 16 cores woken at once run", what, round));
        pf_align(0);
        i_core_irq = '0;
      end
      17: begin
        for (int k = 0; k < N_PLL; k++) if (rnd(2) == 0) pst_req[k] = 3'(rnd(N_PSTATE));
        pstate_write(what);
      end
      18: pred_policy(1'b0);
      19: rand_storm();
      default: begin
        period      = 2 + rnd(3);
        pattern     = 4'(1 + rnd((1 << period) - 2));
        short_ticks = 1 + rnd(int'(dh_val[DH_DELAY][dh_n[DH_DELAY]-1][15:0]));
        long_ticks  = 12 + rnd(19);
        runs        = 12 + rnd(13);
        m           = pred_cores();
        for (int i = 0; i < runs && m != '0; i++) begin
          idle_event(m, (pattern[i%period] ^ (3 * i >= 2 * runs)) ? long_ticks : short_ticks, 1'b1,
                     $sformatf("%s round %0d", what, round));
          m = m & pf_ready_cores();
        end
      end
    endcase
    wait_drain(rnd(300));
    for (int c = 0; c < N_CORE; c++) if (i_core_irq[c] && core_executing[c]) i_core_irq[c] = 1'b0;
    seq_log_drain();
  end

  rand_finish(what);
  check(dec_full > 0, $sformatf("%s: some decision reads a full ring", what));
  check(dec_conf > 0, $sformatf("%s: some decision reads a confident table entry", what));
  check(dec_moved > 0, $sformatf("%s: some decision reads a chooser off its reset value", what));
  check(dec_dem > 0, $sformatf("%s: some decision reads a storm demotion", what));
endtask

`ifndef GLS
// =============================================================================
// Test: rand_retN, retention enabled
// =============================================================================
// The rounds of rand_sN with R enabled for cores and L2s, random default
// depths, promotion constants and disable bits, and random model delays.
// Clusters run modes 0 to 3 and the reserved codes, whose waits are those
// of release 1.0 and whose depth is the default depth of the kind, so that
// every wait and depth at the pins has a model outcome. The harness
// checkers and the sequence monitor run as in rand_sN. The decision check
// of rand_sN is replaced by the one below, which also covers the R path:
// from the clock stop of each entry to its first retention request, save
// (core) or flush (L2), the wait must be one of the model's waits (an L2
// may wait longer on the R path, for its cores to commit) and the path must
// be the model's depth. A core's depth can be raised to OFF by its L2, so a
// core seen OFF where the model says R passes when its L2 entered after it
// with a decision that allows OFF, and then its wait may be cut. A
// promotion (a power-up from RET followed by a save or flush before the
// domain runs) of an L2 must start after the model's promotion wait, one
// tick either way; a core's no earlier, unless its L2's clock ran again in
// between. RET_COUNT of every context must match the entries and
// promotions seen at the pins.
localparam int RR_N = 64;

int          rr_ctrl_cyc [RR_N];
logic [31:0] rr_ctrl_val [RR_N];
logic [31:0] rr_promo_val[RR_N];
int          rr_n;
int          rr_checked;
int          rr_r_path;
int          rr_off_path;
int          rr_promos_checked;
logic        rr_on;
int          rr_promo_pins [N_RET];
int          rr_up_to_run  [N_RET];
logic [N_RET-1:0] rr_up_open;
int          rr_up_l2_gate [N_RET];

// Retention writes seen at the APB pins, as the policy writes are kept
always @(posedge clk_free) begin
  if (!i_rst_n) begin
    rr_n            = 1;
    rr_ctrl_cyc[0]  = 0;
    rr_ctrl_val[0]  = RET_CTRL_RESET;
    rr_promo_val[0] = RET_PROMO_RESET;
  end else if (i_psel && i_penable && o_pready && i_pwrite && !o_pslverr && i_pstrb == 4'hF &&
               (int'(i_paddr) == R_RET_CTRL || int'(i_paddr) == R_RET_PROMO) && rr_n < RR_N) begin
    rr_ctrl_cyc[rr_n]  = cyc + 1;
    rr_ctrl_val[rr_n]  = (int'(i_paddr) == R_RET_CTRL) ? i_pwdata : rr_ctrl_val[rr_n-1];
    rr_promo_val[rr_n] = (int'(i_paddr) == R_RET_PROMO) ? i_pwdata : rr_promo_val[rr_n-1];
    rr_n++;
  end
end

task automatic rr_span(input int c0, input int c1, output int i0, output int i1);
  i0 = 0;
  while (i0 + 1 < rr_n && rr_ctrl_cyc[i0+1] <= c0) i0++;
  i1 = i0;
  while (i1 + 1 < rr_n && rr_ctrl_cyc[i1+1] <= c1) i1++;
endtask

// Model outcomes of the entry of context x observed in cycle c_obs: the
// allowed waits (aw_*), whether R and OFF may be the depth, and the
// promotion waits of an R entry (lowest and highest)
logic rr_may_r;
logic rr_may_off;
int   rr_pc_lo;
int   rr_pc_hi;

task automatic rr_outcomes(input int x, input int c_obs, output logic found);
  int       n;
  int       s;
  int       e;
  int       l;
  int       m0;
  int       m1;
  int       f0;
  int       f1;
  int       r0;
  int       r1;
  int       kind;
  int       mode;
  ret_cfg_t cfg;
  ret_dec_t r;
  aw_inf     = 1'b0;
  aw_n       = 0;
  rr_may_r   = 1'b0;
  rr_may_off = 1'b0;
  rr_pc_lo   = 65536;
  rr_pc_hi   = -1;
  found      = 1'b0;
  n          = pf_find(x, c_obs);
  if (n < 0) return;
  s = pf_slot(n);
  e = pf_e[x][s];
  l = pf_cluster(x);
  kind = (x >= N_CORE) ? 1 : 0;
  found = 1'b1;
  dh_span(DH_MODE, e - 1, e + 3, m0, m1);
  dh_span(DH_DELAY, e - 1, e + 3, f0, f1);
  rr_span(e - 1, e + 3, r0, r1);
  for (int im = m0; im <= m1; im++) begin
    mode = int'((dh_val[DH_MODE][im] >> (4 * l)) & 32'h7);
    for (int jf = f0; jf <= f1; jf++) begin
      for (int ir = r0; ir <= r1; ir++) begin
        cfg = mdl_ret_cfg(rr_ctrl_val[ir], rr_promo_val[ir]);
        r = mdl_ret_decide(MODE_W'(mode), kind, cfg, mdl_ret_en(cfg, kind), '0, CASE_B, '0, '0,
                           '0, '0, '0, dh_val[DH_DELAY][jf][15:0],
                           dec_wait(mode_e'(mode), dh_val[DH_DELAY][jf][15:0], pf_dem[x][s],
                                    1'b0, '0, '0, '0));
        aw_add(int'(r.wait_ticks));
        if (r.deep) rr_may_off = 1'b1;
        else begin
          rr_may_r = 1'b1;
          if (int'(r.promo) < rr_pc_lo) rr_pc_lo = int'(r.promo);
          if (int'(r.promo) > rr_pc_hi) rr_pc_hi = int'(r.promo);
        end
      end
    end
  end
endtask

function automatic int rr_aw_min();
  int m;
  m = 65536;
  for (int i = 0; i < aw_n; i++) if (aw_val[i] < m) m = aw_val[i];
  return m;
endfunction

// Decision of domain d whose depth just showed at its pins: path 1 R, 0 OFF
task automatic rr_depth_check(input int d, input int path);
  int    c_obs;
  int    w;
  int    l2;
  logic  found;
  logic  ok;
  logic  l2_may_off;
  logic  raised;
  string what;
  c_obs = (d < N_CORE) ? qreq_before(d, rt_gate_cyc[d]) : rt_gate_cyc[d];
  if (c_obs < 0) return;
  w = ((path == 1) ? rt_rreq_tick[d] : rt_off_tick[d]) - rt_gate_tick[d];
  what = $sformatf("dom %0d %s path (clock stopped in cycle %0d, %0d ticks before)", d,
                   (path == 1) ? "R" : "OFF", rt_gate_cyc[d], w);
  rr_outcomes(d, c_obs, found);
  if (!found) begin
    check(1'b0, $sformatf("%s: the model has no entry of the context before it", what));
    return;
  end
  rr_checked++;
  if (path == 1) rr_r_path++;
  else rr_off_path++;

  // Raise by the L2: its entry after the core's, with a decision allowing OFF
  raised = 1'b0;
  if (d < N_CORE && path == 0 && !rr_may_off) begin
    l2 = DOM_L2_0 + d / CORES_PER_CLUSTER;
    if (rt_gate_cyc[l2] > rt_gate_cyc[d]) begin
      rr_outcomes(l2, rt_gate_cyc[l2], found);
      raised = found && rr_may_off;
      rr_outcomes(d, c_obs, found);
    end
  end
  check((path == 1) ? rr_may_r : (rr_may_off || raised), $sformatf(
        "%s: the model allows this depth (R %0d, OFF %0d, raised by the L2 %0d)", what, rr_may_r,
        rr_may_off, raised));
  if (d >= N_CORE && path == 1) ok = aw_n > 0 && w >= rr_aw_min() - 1;
  else if (raised || (d < N_CORE && promoted_at(d, (path == 1) ? rt_rreq_cyc[d] : rt_off_cyc[d])))
    ok = aw_inf || w <= aw_max() + 1;
  else ok = aw_match(w);
  check(ok, $sformatf("%s: waited %0d ticks, model allows%s", what, w, aw_text()));
endtask

// Pin events of the check, in the cycle after the monitor's update
always @(posedge i_clk) begin
  int n_rreq_q [N_RET];
  int n_off_q  [N_RET];
  int n_up_q   [N_RET];
  int u;
  int l2;
  logic found;
  #3;
  if (rr_on) begin
    for (int d = 0; d < N_RET; d++) begin
      // Power-up from RET: a promotion if a save or flush follows first
      if (rt_up_n[d] != n_up_q[d]) begin
        rr_up_open[d]    = 1'b1;
        rr_up_l2_gate[d] = (d < N_CORE) ? rt_gate_cyc[DOM_L2_0+d/CORES_PER_CLUSTER] : 0;
      end
      if (rr_up_open[d] && dom_running(d)) begin
        rr_up_open[d] = 1'b0;
        rr_up_to_run[d]++;
      end
      if (rt_off_n[d] != n_off_q[d] && rr_up_open[d]) begin
        rr_up_open[d] = 1'b0;
        rr_promo_pins[d]++;
        rr_promos_checked++;
        u = rt_up_tick[d] - rt_ret_tick[d];
        rr_outcomes(d, (d < N_CORE) ? qreq_before(d, rt_gate_cyc[d]) : rt_gate_cyc[d], found);
        if (found && rr_may_r) begin
          if (d >= N_CORE)
            check(u >= rr_pc_lo - 1 && u <= rr_pc_hi + 1, $sformatf(
                  "dom %0d promoted after %0d ticks in RET, model promotion wait %0d to %0d", d, u,
                  rr_pc_lo, rr_pc_hi));
          else begin
            l2 = DOM_L2_0 + d / CORES_PER_CLUSTER;
            check(u >= rr_pc_lo - 1 || rt_gate_cyc[l2] > rt_ret_cyc[d] ||
                  rt_up_cyc[l2] > rt_ret_cyc[d], $sformatf(
                  "core %0d promoted after %0d ticks in RET, model promotion wait %0d to %0d, its L2 running throughout",
                  d, u, rr_pc_lo, rr_pc_hi));
          end
        end
      end else if (rt_rreq_n[d] != n_rreq_q[d]) begin
        rr_depth_check(d, 1);
      end else if (rt_off_n[d] != n_off_q[d] && rt_off_cyc[d] > rt_gate_cyc[d] &&
                   !(rt_ret_cyc[d] > rt_gate_cyc[d])) begin
        rr_depth_check(d, 0);
      end
      n_rreq_q[d] = rt_rreq_n[d];
      n_off_q[d]  = rt_off_n[d];
      n_up_q[d]   = rt_up_n[d];
    end
  end else begin
    for (int d = 0; d < N_RET; d++) begin
      n_rreq_q[d] = rt_rreq_n[d];
      n_off_q[d]  = rt_off_n[d];
      n_up_q[d]   = rt_up_n[d];
    end
  end
end

initial begin
  rr_on = 1'b0;
  rr_up_open = '0;
end

// Policy of rand_retN: modes 0 to 3 and the reserved codes, and the
// retention fields, written at a quiet slot
task automatic rr_policy();
  logic [31:0] data;
  logic [31:0] ctrl;
  int          mode;
  data = '0;
  for (int k = 0; k < N_CLUSTER; k++) begin
    mode = rnd(6);
    data[4*k+:MODE_W] = MODE_W'((mode < 4) ? mode : mode + 2);
  end
  ctrl = '0;
  ctrl[0]     = (rnd(5) != 0);
  ctrl[1]     = (rnd(5) != 0);
  ctrl[4]     = (rnd(3) == 0);
  ctrl[5]     = (rnd(3) == 0);
  ctrl[11:8]  = 4'(rnd(16));
  ctrl[15:12] = 4'(rnd(16));
  ctrl[16]    = (rnd(4) == 0);
  ctrl[17]    = (rnd(4) == 0);
  pf_fw_slot();
  reg_wr(R_POLICY_DELAY, {16'(2 + rnd(8)), 16'(2 + rnd(8))});
  pf_fw_slot();
  reg_wr(R_POLICY_CTRL, {8'h0, 8'(rnd(48)), 8'(rnd(48)), 2'b0, 2'(rnd(4)), 2'b0, 2'(rnd(4))});
  reg_wr(R_RET_PROMO, {16'(8 + rnd(40)), 16'(4 + rnd(30))});
  reg_wr(R_RET_CTRL, ctrl);
  reg_wr(R_POLICY_MODE, data);
endtask

task automatic t_random_ret(input int seed_n);
  string what;
  int    rounds;
  int    act;
  int    e;
  int    p;
  what = $sformatf("rand_ret seed %0d", seed_n);
  void'($urandom(seed_n));
  bfm_seed = 32'(seed_n);
`ifdef VERILATOR
  rounds = 60;
`else
  rounds = 10;
`endif
  if ($value$plusargs("ROUNDS=%d", rounds)) note($sformatf("%s: %0d rounds", what, rounds));
  rand_start(what, 1'b0);
  dec_chk_en = 1'b0;
  // Retention handshake delays at the top of their range, drawn below it
  for (int d = 0; d < N_RET; d++) begin
    dom_ret_delay[d]     = 16'd12;
    dom_ret_rel_delay[d] = 16'd12;
  end
  rr_policy();
  rr_checked        = 0;
  rr_r_path         = 0;
  rr_off_path       = 0;
  rr_promos_checked = 0;
  for (int d = 0; d < N_RET; d++) begin
    rr_promo_pins[d] = 0;
    rr_up_to_run[d]  = 0;
    rt_ret_n[d]      = 0;
  end
  rr_up_open = '0;
  rr_on      = 1'b1;

  for (int round = 0; round < rounds; round++) begin
    act = rnd(12);
    // Policy rounds keep to the modes of this test
    if (act == 10) begin
      rr_policy();
      if (rnd(2) == 0) rand_storm();
    end else begin
      rand_action(act, what, round);
    end
    wait_drain(rnd(600));
    for (int c = 0; c < N_CORE; c++) if (i_core_irq[c] && core_executing[c]) i_core_irq[c] = 1'b0;
    seq_log_drain();
  end

  rand_finish(what);
  rr_on = 1'b0;
  note($sformatf("%s: %0d depths checked against the model, %0d R and %0d OFF, %0d promotions",
                 what, rr_checked, rr_r_path, rr_off_path, rr_promos_checked));
  check(rr_r_path > 0, $sformatf("%s: some entry takes the R path", what));
  for (int d = 0; d < N_RET; d++) begin
    rt_count(d, e, p);
    check_eq($sformatf("%s: RET_COUNT.ENTRIES of dom %0d counts the R entries at the pins", what,
                       d), 16'(rt_ret_n[d]), 16'(e));
    check(p >= rr_promo_pins[d] && p <= rr_promo_pins[d] + rr_up_to_run[d], $sformatf(
          "%s: RET_COUNT.PROMOTIONS of dom %0d is %0d, pins show %0d promotions and %0d power-ups from RET ending in RUN",
          what, d, p, rr_promo_pins[d], rr_up_to_run[d]));
  end
endtask
`endif
