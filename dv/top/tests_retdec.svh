// =============================================================================
// tests_retdec.svh : retention depth and promotion decisions
// =============================================================================

// =============================================================================
// Registers and pins
// =============================================================================
localparam int R_RET_COUNT = 12'h340;

// =============================================================================
// Pin monitor
// =============================================================================
// Per core and L2: the last clock stop, retention request rise, RET at the
// pins (request high, every segment enable and acknowledge low), the first
// segment enable after RET, and the last save or flush request rise, each
// with its cycle and tick, plus counts of R entries and of power-ups from
// RET seen at the pins.
int   rt_gate_cyc [N_RET];
int   rt_gate_tick[N_RET];
int   rt_rreq_cyc [N_RET];
int   rt_rreq_tick[N_RET];
int   rt_ret_cyc  [N_RET];
int   rt_ret_tick [N_RET];
int   rt_up_cyc   [N_RET];
int   rt_up_tick  [N_RET];
int   rt_off_cyc  [N_RET];
int   rt_off_tick [N_RET];
int   rt_rreq_n   [N_RET];
int   rt_ret_n    [N_RET];
int   rt_up_n     [N_RET];
int   rt_off_n    [N_RET];
logic [N_RET-1:0] rt_in_ret;
logic [N_RET-1:0] rt_rreq_q;
logic [N_RET-1:0] rt_clk_q;
logic [N_RET-1:0] rt_off_q;

task automatic rt_mon_clear();
  for (int d = 0; d < N_RET; d++) begin
    rt_gate_cyc[d]  = -1;
    rt_gate_tick[d] = -1;
    rt_rreq_cyc[d]  = -1;
    rt_rreq_tick[d] = -1;
    rt_ret_cyc[d]   = -1;
    rt_ret_tick[d]  = -1;
    rt_up_cyc[d]    = -1;
    rt_up_tick[d]   = -1;
    rt_off_cyc[d]   = -1;
    rt_off_tick[d]  = -1;
  end
endtask

initial begin
  rt_mon_clear();
  for (int d = 0; d < N_RET; d++) begin
    rt_rreq_n[d] = 0;
    rt_ret_n[d]  = 0;
    rt_up_n[d]   = 0;
    rt_off_n[d]  = 0;
  end
  rt_in_ret = '0;
  rt_rreq_q = '0;
  rt_clk_q  = '0;
  rt_off_q  = '0;
end

// Save request of a core, flush request of an L2: the start of the OFF path
function automatic logic rt_off_pin(input int d);
  if (d < N_CORE) return o_dom_save_req[d];
  return o_l2_flush_req[d-N_CORE];
endfunction

always @(posedge i_clk) begin
  logic rreq;
  logic seg_dark;
  #1;
  for (int d = 0; d < N_RET; d++) begin
    rreq     = (o_dom_ret_req[d] === 1'b1);
    seg_dark = ((o_dom_seg_en[d] | i_dom_seg_ack[d]) & seg_mask(d)) == '0;
    if (rt_clk_q[d] && !o_dom_clk_en[d]) begin
      rt_gate_cyc[d]  = cyc;
      rt_gate_tick[d] = model_ticks;
    end
    if (!rt_rreq_q[d] && rreq) begin
      rt_rreq_cyc[d]  = cyc;
      rt_rreq_tick[d] = model_ticks;
      rt_rreq_n[d]++;
    end
    if (!rt_in_ret[d] && rreq && seg_dark) begin
      rt_in_ret[d]   = 1'b1;
      rt_ret_cyc[d]  = cyc;
      rt_ret_tick[d] = model_ticks;
      rt_ret_n[d]++;
    end else if (rt_in_ret[d] && ((o_dom_seg_en[d] & seg_mask(d)) != '0 || !rreq)) begin
      rt_in_ret[d] = 1'b0;
      if ((o_dom_seg_en[d] & seg_mask(d)) != '0) begin
        rt_up_cyc[d]  = cyc;
        rt_up_tick[d] = model_ticks;
        rt_up_n[d]++;
      end
    end
    if (!rt_off_q[d] && rt_off_pin(d)) begin
      rt_off_cyc[d]  = cyc;
      rt_off_tick[d] = model_ticks;
      rt_off_n[d]++;
    end
    rt_rreq_q[d] = rreq;
    rt_clk_q[d]  = o_dom_clk_en[d];
    rt_off_q[d]  = rt_off_pin(d);
  end
end

// =============================================================================
// Firmware helpers
// =============================================================================
ret_cfg_t rt_cfg;

task automatic rt_write_cfg(input ret_cfg_t c);
  reg_wr(R_RET_CTRL, mdl_ret_ctrl_word(c));
  reg_wr(R_RET_PROMO, {c.promo[1], c.promo[0]});
  rt_cfg = c;
endtask

function automatic ret_cfg_t rt_cfg_of(input logic en_core, input logic en_l2,
                                       input logic deep_core, input logic deep_l2);
  ret_cfg_t c;
  c = mdl_ret_cfg(RET_CTRL_RESET, RET_PROMO_RESET);
  c.en[0]          = en_core;
  c.en[1]          = en_l2;
  c.deep[0]        = deep_core;
  c.deep[1]        = deep_l2;
  c.promo_shift[0] = 4'd0;
  c.promo_shift[1] = 4'd0;
  c.promo[0]       = 16'd12;
  c.promo[1]       = 16'd16;
  return c;
endfunction

// Both coefficient sets, retention fields included, written and committed
task automatic rt_commit(input be_coef_t c0, input be_coef_t c1);
  reg_wr(R_RET_TBE, {c1.t_be_ret, c0.t_be_ret});
  reg_wr(R_RET_TX, {16'h0, c0.x_fixed});
  reg_wr(R_RET_X, {c1.x_line, c1.x_fixed});
  be_commit(c0, c1);
endtask

// =============================================================================
// Energy model of the retention tests
// =============================================================================
// Energy in energy units, power in units per tick, time in ticks. The
// clock-gated, off, run powers and the overheads of OFF are those of the
// quality model; the retention power, the R entry-and-exit energy and the
// retention restore time are this test's choice.
localparam real RT_P_RUN_L2 = 648.0;
localparam real RT_P_CG = 288.0;
localparam real RT_P_RET = 96.0;
localparam real RT_P_OFF = 32.0;
localparam real RT_E_FIXED_CORE = 5120.0;
localparam real RT_E_FIXED_L2 = 32768.0;
localparam real RT_E_LINE_L2 = 2.0;
localparam real RT_FLUSH_TICKS = 4.0 / 480.0;
localparam real RT_E_RET_CORE = 1024.0;
localparam real RT_E_RET_L2 = 4096.0;
localparam real RT_T_RR_CORE = 1.0;
localparam real RT_T_RR_L2 = 2.0;

function automatic real rt_e_off(input int kind, input int dirty);
  if (kind == 0) return RT_E_FIXED_CORE;
  return RT_E_FIXED_L2 + real'(dirty) * (RT_E_LINE_L2 + (RT_P_RUN_L2 - RT_P_CG) * RT_FLUSH_TICKS);
endfunction

function automatic real rt_t_off(input int kind, input int dirty);
  return (kind == 0) ? 0.0 : real'(dirty) * RT_FLUSH_TICKS;
endfunction

function automatic real rt_cost_cg(input real t);
  return RT_P_CG * t;
endfunction

function automatic real rt_cost_ret(input int kind, input real t);
  real e;
  real trr;
  e   = (kind == 0) ? RT_E_RET_CORE : RT_E_RET_L2;
  trr = (kind == 0) ? RT_T_RR_CORE : RT_T_RR_L2;
  return e + RT_P_CG * trr + RT_P_RET * (t - trr);
endfunction

function automatic real rt_cost_off(input int kind, input int dirty, input real t);
  real toff;
  toff = rt_t_off(kind, dirty);
  return rt_e_off(kind, dirty) + RT_P_CG * toff + RT_P_OFF * (t - toff);
endfunction

// Crossover of OFF and R, section Decision of the retention chapter
function automatic real rt_tx_real(input int kind, input int dirty);
  real e_ret;
  real trr;
  e_ret = (kind == 0) ? RT_E_RET_CORE : RT_E_RET_L2;
  trr   = (kind == 0) ? RT_T_RR_CORE : RT_T_RR_L2;
  return (rt_e_off(kind, dirty) - e_ret + rt_t_off(kind, dirty) * (RT_P_CG - RT_P_OFF) -
          trr * (RT_P_CG - RT_P_RET)) / (RT_P_RET - RT_P_OFF);
endfunction

// Crossover of R and clock gating
function automatic real rt_tbe_ret_real(input int kind);
  real e_ret;
  real trr;
  e_ret = (kind == 0) ? RT_E_RET_CORE : RT_E_RET_L2;
  trr   = (kind == 0) ? RT_T_RR_CORE : RT_T_RR_L2;
  return e_ret / (RT_P_CG - RT_P_RET) + trr;
endfunction

// Cheapest of clock gating (0), R (1) and OFF (2) for an event of t ticks
function automatic int rt_oracle(input int kind, input int dirty, input real t);
  real cg;
  real rr;
  real off;
  cg  = rt_cost_cg(t);
  rr  = rt_cost_ret(kind, t);
  off = rt_cost_off(kind, dirty, t);
  if (off < rr && off < cg) return 2;
  if (rr < cg) return 1;
  return 0;
endfunction

function automatic string rt_choice_name(input int ch);
  return (ch == 2) ? "OFF" : (ch == 1) ? "R" : "clock gating";
endfunction

// Coefficient sets from the energy model: the break-even fields as the
// quality model programs them, T_be_ret rounded up, X_FIXED floored and
// X_LINE rounded to Q0.16
function automatic be_coef_t rt_core_set();
  be_coef_t c;
  c          = coef(int'(RT_E_FIXED_CORE), 32'h100, 65536 / int'(RT_P_CG - RT_P_OFF), 32'h10,
                    32'h8889, 0);
  c.t_be_ret = DUR_W'(int'($ceil(rt_tbe_ret_real(0))));
  c.x_fixed  = DUR_W'(int'($floor(rt_tx_real(0, 0))));
  c.x_line   = '0;
  return c;
endfunction

function automatic be_coef_t rt_l2_set();
  be_coef_t c;
  real      slope;
  c = coef(int'(RT_E_FIXED_L2),
           int'(256.0 * (RT_E_LINE_L2 + (RT_P_RUN_L2 - RT_P_CG) * RT_FLUSH_TICKS)),
           65536 / int'(RT_P_CG - RT_P_OFF), 16 * 4, (1 << 24) / 480 + 0, 0);
  slope      = rt_tx_real(1, 1000) - rt_tx_real(1, 0);
  c.t_be_ret = DUR_W'(int'($ceil(rt_tbe_ret_real(1))));
  c.x_fixed  = DUR_W'(int'($floor(rt_tx_real(1, 0))));
  c.x_line   = DUR_W'(int'($floor(slope / 1000.0 * 65536.0 + 0.5)));
  return c;
endfunction

// =============================================================================
// Observation of one idle event
// =============================================================================
// RET_COUNT of domain d
task automatic rt_count(input int d, output int entries, output int promotions);
  logic [31:0] data;
  reg_rd(R_RET_COUNT + 4 * d, data);
  entries    = int'(data[15:0]);
  promotions = int'(data[31:16]);
endtask

// Waits until the depth of domain d shows at its pins after its clock stop:
// the retention request (R) or the save or flush request (OFF). Returns
// 1 for R, 0 for OFF, -1 if neither within max_cycles.
task automatic rt_wait_depth(input int d, input int n_rreq, input int n_off, input int max_cycles,
                             output int path);
  int spent;
  spent = 0;
  path  = -1;
  while (spent < max_cycles) begin
    if (rt_rreq_n[d] > n_rreq) begin
      path = 1;
      break;
    end
    if (rt_off_n[d] > n_off) begin
      path = 0;
      break;
    end
    @(posedge i_clk);
    #2;
    spent++;
  end
endtask

task automatic rt_wait_state(input int d, input int state, input int max_cycles, output int st);
  int spent;
  spent = 0;
  do begin
    read_dom_state(d, st);
    if (st == state) break;
    wait_cycles(8);
    spent += 12;
  end while (spent < max_cycles);
endtask

// A register write made in the first cycles of RET of the next observed
// event, when rt_mid_addr is not negative
int          rt_mid_addr;
logic [31:0] rt_mid_data;

// Wait seen by the last observed event, in ticks
int          rt_last_wait;

initial rt_mid_addr = -1;

// One idle event of domain d (a core, or an L2 whose four cores idle with
// it), entered by the cores of mask: the wait, depth and promotion wait at
// the pins against the model's decision exp. An infinite wait or
// promotion wait is held for hold_ticks. With promo_run set a finite
// promotion wait is waited out and the promotion followed to OFF. The event
// is then ended by the interrupts of the cores of mask, unless keep is set.
task automatic rt_observe(input int d, input logic [N_CORE-1:0] mask, input ret_dec_t exp,
                          input int hold_ticks, input logic promo_run, input logic entered,
                          input string what);
  int   idle_at;
  int   n_rreq;
  int   n_off;
  int   n_up;
  int   e0;
  int   p0;
  int   e1;
  int   p1;
  int   path;
  int   spent;
  int   st;
  int   w;
  logic still;
  rt_count(d, e0, p0);
  n_rreq = rt_rreq_n[d];
  n_off  = rt_off_n[d];
  n_up   = rt_up_n[d];
  rec_clear_all();
  if (!entered) core_enter_wfi(mask, idle_at);

  // Clock stop of the domain
  spent = 0;
  while (o_dom_clk_en[d] && spent < 3000) begin
    @(posedge i_clk);
    #2;
    spent++;
  end
  check(!o_dom_clk_en[d], $sformatf("%s: dom %0d clock stops", what, d));

  if (exp.wait_ticks == WAIT_INF) begin
    still = 1'b1;
    for (int i = 0; i < hold_ticks * tick_cycles(); i++) begin
      @(posedge i_clk);
      #2;
      if (o_dom_clk_en[d] || !dom_pg[d] || rt_rreq_n[d] != n_rreq || rt_off_n[d] != n_off)
        still = 1'b0;
    end
    check(still, $sformatf("%s: infinite wait keeps dom %0d clock gated and powered for %0d ticks",
                           what, d, hold_ticks));
    read_dom_state(d, st);
    check_eq($sformatf("%s: DOM_STATE of dom %0d reads N_WAIT", what, d), SEQ_N_WAIT, st);
  end else begin
    rt_wait_depth(d, n_rreq, n_off, (int'(exp.wait_ticks) + 6) * tick_cycles() + 3000, path);
    check(path >= 0, $sformatf("%s: dom %0d shows its depth at the pins", what, d));
    check_eq($sformatf("%s: dom %0d depth at the pins (1 = OFF, model %0d)", what, d, exp.deep),
             exp.deep, (path == 0));
    w = (path == 1) ? rt_rreq_tick[d] - rt_gate_tick[d] : rt_off_tick[d] - rt_gate_tick[d];
    if (path >= 0) measure($sformatf("%s_wait_ticks", what), w);
    rt_last_wait = w;
    // An L2 may wait past its decision until its cores are committed
    if (path < 0) ;
    else if (d >= N_CORE && path == 1) check(w >= int'(exp.wait_ticks) - 1, $sformatf(
          "%s: L2 %0d waits at least the model wait of %0d ticks before its retain step (seen %0d)",
          what, d - N_CORE, exp.wait_ticks, w));
    else check(w >= int'(exp.wait_ticks) - 1 && w <= int'(exp.wait_ticks) + 1, $sformatf(
          "%s: dom %0d waits the model wait of %0d ticks (seen %0d)", what, d, exp.wait_ticks, w));

    if (path == 1) begin
      spent = 0;
      while (!rt_in_ret[d] && spent < 4000) begin
        @(posedge i_clk);
        #2;
        spent++;
      end
      check(rt_in_ret[d], $sformatf("%s: dom %0d reaches RET at its pins", what, d));
      if (rt_mid_addr >= 0) begin
        reg_wr(rt_mid_addr, rt_mid_data);
        rt_mid_addr = -1;
      end
      check_eq($sformatf("%s: dom %0d no save or flush request on the R path", what, d), n_off,
               rt_off_n[d]);
      rt_wait_state(d, SEQ_RET, 400, st);
      check_eq($sformatf("%s: DOM_STATE of dom %0d reads RET", what, d), SEQ_RET, st);
      rt_count(d, e1, p1);
      check_eq($sformatf("%s: RET_COUNT.ENTRIES of dom %0d counts the R entry", what, d),
               16'(e0 + 1), 16'(e1));

      // Promotion wait
      if (exp.promo == WAIT_INF || !promo_run) begin
        still = 1'b1;
        for (int i = 0; i < hold_ticks * tick_cycles(); i++) begin
          @(posedge i_clk);
          #2;
          if (!rt_in_ret[d]) still = 1'b0;
        end
        check(still, $sformatf("%s: dom %0d stays in RET for %0d ticks (model promotion wait %0d)",
                               what, d, hold_ticks, exp.promo));
        rt_count(d, e1, p1);
        check_eq($sformatf("%s: RET_COUNT.PROMOTIONS of dom %0d unchanged", what, d), 16'(p0),
                 16'(p1));
      end else begin
        spent = 0;
        while (rt_up_n[d] == n_up && spent < (int'(exp.promo) + 6) * tick_cycles() + 2000) begin
          @(posedge i_clk);
          #2;
          spent++;
        end
        check(rt_up_n[d] > n_up, $sformatf("%s: dom %0d promoted", what, d));
        w = rt_up_tick[d] - rt_ret_tick[d];
        measure($sformatf("%s_promo_ticks", what), w);
        check(w >= int'(exp.promo) - 1 && w <= int'(exp.promo) + 1, $sformatf(
              "%s: dom %0d promotion starts after the model promotion wait of %0d ticks (seen %0d)",
              what, d, exp.promo, w));
        wait_off(d, 8000, spent);
        check(dom_is_off(d) && rt_off_n[d] > n_off, $sformatf(
              "%s: promoted dom %0d runs the OFF entry (save or flush) and reaches off", what, d));
        rt_wait_state(d, SEQ_OFF, 400, st);
        check_eq($sformatf("%s: DOM_STATE of promoted dom %0d reads OFF", what, d), SEQ_OFF, st);
        rt_count(d, e1, p1);
        check_eq($sformatf("%s: RET_COUNT.PROMOTIONS of dom %0d counts the promotion", what, d),
                 16'(p0 + 1), 16'(p1));
      end
    end else if (path == 0) begin
      wait_off(d, 12000, spent);
      check(dom_is_off(d), $sformatf("%s: dom %0d reaches off", what, d));
      check_eq($sformatf("%s: dom %0d raises no retention request on the OFF path", what, d),
               n_rreq, rt_rreq_n[d]);
      rt_wait_state(d, SEQ_OFF, 400, st);
      check_eq($sformatf("%s: DOM_STATE of dom %0d reads OFF", what, d), SEQ_OFF, st);
      rt_count(d, e1, p1);
      check_eq($sformatf("%s: RET_COUNT of dom %0d unchanged by an OFF entry", what, d),
               {16'(p0), 16'(e0)}, {16'(p1), 16'(e1)});
    end
  end
endtask

// Interrupts of the cores of mask until they run again
task automatic rt_wake(input logic [N_CORE-1:0] mask, input string what);
  int               spent;
  logic [N_DOM-1:0] dmask;
  dmask = '0;
  for (int c = 0; c < N_CORE; c++) begin
    if (mask[c]) begin
      i_core_irq[c] = 1'b1;
      dmask[c]      = 1'b1;
    end
  end
  wait_running_mask(dmask, 8000, spent);
  check(spent < 8000, $sformatf("%s: cores 0x%04h run again after the wake", what, mask));
  wait_cycles(10);
  for (int c = 0; c < N_CORE; c++) if (mask[c]) i_core_irq[c] = 1'b0;
  wait_cycles(20);
endtask

// Wake timers of the cores of mask armed so that an event whose pins rise
// in the returned cycle sees remaining time rem. The pins are changed at a
// fixed phase of a tick, so the entry and its timer sample lie in one tick.
int rt_now_off;

task automatic rt_calibrate_now();
  logic [31:0] now;
  int          t0;
  do begin
    @(posedge i_clk);
    #1;
  end while (cyc - tick_cyc[model_ticks%TICK_HIST] != 8);
  t0 = model_ticks;
  reg_rd(R_NOW, now);
  check(model_ticks == t0, "NOW read within one tick of the bench's count");
  rt_now_off = int'(now) - t0;
endtask

task automatic rt_arm_enter(input logic [N_CORE-1:0] mask, input logic [31:0] rem,
                            input string what);
  int target;
  int idle_at;
  target = model_ticks + 3;
  for (int c = 0; c < N_CORE; c++) if (mask[c]) reg_wr(R_TIMER_DL + 4 * c, 32'(target + rt_now_off) + rem);
  reg_wr(R_TIMER_ARM, 32'(mask));
  check(model_ticks < target, $sformatf("%s: timers armed before the entry tick", what));
  while (model_ticks < target) @(posedge i_clk);
  do begin
    @(posedge i_clk);
    #1;
  end while (cyc - tick_cyc[model_ticks%TICK_HIST] != 4);
  core_enter_wfi(mask, idle_at);
  wait_cycles(20);
  check(model_ticks == target, $sformatf("%s: idle entries stamped in the tick of the timers", what));
endtask

task automatic rt_disarm(input logic [N_CORE-1:0] mask);
  reg_wr(R_TIMER_DISARM, 32'(mask));
endtask

// Model decision of a core or L2 context of kind with every input given
function automatic ret_dec_t rt_model(input logic [MODE_W-1:0] mode, input int kind,
                                      input logic [DUR_W:0] pred, input table_case_e tcase,
                                      input be_coef_t coef_set, input int dirty,
                                      input logic [7:0] factor, input logic [15:0] fixed_delay,
                                      input logic demoted);
  logic [DUR_W-1:0] tbe;
  tbe = be_tbe(coef_set, dirty);
  return mdl_ret_decide(
      mode, kind, rt_cfg, mdl_ret_en(rt_cfg, kind), pred, tcase, tbe, mdl_tx(coef_set, kind, DIRTY_W'(dirty)),
      coef_set.t_be_ret, mdl_fr(coef_set.t_be_ret, factor), be_fallback(tbe, factor), fixed_delay,
      dec_wait(mode_e'(mode), fixed_delay, demoted, pred[DUR_W], pred[DUR_W-1:0], tbe,
               be_fallback(tbe, factor)));
endfunction

function automatic string rt_dec_text(input ret_dec_t r);
  return $sformatf("wait %0d depth %s promotion %0d", r.wait_ticks, r.deep ? "OFF" : "R", r.promo);
endfunction

// =============================================================================
// Test: ret_dec_modes
// =============================================================================
// Depth and promotion wait of every mode (0 to 5) and every table-mode case
// (A to E), for core 4 alone (its siblings run) and for L2 1 with its four
// cores. With R enabled for the L2 only, the cores decide as in release 1.0
// and go OFF at once, so the L2's retain and promotion need no core. The
// expected outcome of every event is the model's; it is printed with the
// event.
localparam logic [15:0] RT_FIXED = 16'd6;
localparam logic [7:0] RT_FACTOR = 8'h20;

task automatic rt_core_event(input logic [MODE_W-1:0] mode, input logic [DUR_W:0] pred,
                             input table_case_e tcase, input be_coef_t c0, input int hold,
                             input logic promo_run, input string what);
  ret_dec_t exp;
  exp = rt_model(mode, 0, pred, tcase, c0, 0, RT_FACTOR, RT_FIXED, 1'b0);
  note($sformatf("%s: model %s", what, rt_dec_text(exp)));
  rt_observe(4, 16'h0010, exp, hold, promo_run, 1'b0, what);
  rt_wake(16'h0010, what);
endtask

task automatic rt_l2_event(input logic [MODE_W-1:0] mode, input logic [DUR_W:0] pred,
                           input table_case_e tcase, input be_coef_t c1, input int hold,
                           input logic promo_run, input string what);
  ret_dec_t exp;
  exp = rt_model(mode, 1, pred, tcase, c1, int'(l2_dirty[1]), RT_FACTOR, RT_FIXED, 1'b0);
  note($sformatf("%s: model %s", what, rt_dec_text(exp)));
  rt_observe(DOM_L2_0 + 1, 16'h00F0, exp, hold, promo_run, 1'b0, what);
  rt_wake(16'h00F0, what);
endtask

// A timer-exact event of the cores of mask with remaining time rem,
// observed on domain d
task automatic rt_timer_event(input int d, input logic [N_CORE-1:0] mask,
                              input logic [MODE_W-1:0] mode, input logic [31:0] rem,
                              input table_case_e tcase, input be_coef_t cs, input int hold,
                              input string what);
  ret_dec_t         exp;
  logic [DUR_W-1:0] p;
  int               kind;
  kind = (d >= N_CORE) ? 1 : 0;
  p    = (rem[31] || rem == 0) ? '0 : (rem > 32'hFFFF) ? WAIT_INF : rem[15:0];
  exp  = rt_model(mode, kind, {1'b1, p}, tcase, cs, (kind == 1) ? int'(l2_dirty[1]) : 0,
                  RT_FACTOR, RT_FIXED, 1'b0);
  note($sformatf("%s: remaining time %0d, model %s", what, p, rt_dec_text(exp)));
  rt_arm_enter(mask, rem, what);
  rt_observe(d, mask, exp, hold, 1'b0, 1'b1, what);
  rt_disarm(mask);
  rt_wake(mask, what);
endtask

// Eight events of 30 ticks fill the rings and train the table entry of the
// repeated history, so that the next events of the context predict from
// them (cases C and D)
task automatic rt_train(input logic [N_CORE-1:0] mask, input int n, input string what);
  int idle_at;
  for (int i = 0; i < n; i++) begin
    core_enter_wfi(mask, idle_at);
    wait_drain(30 * tick_cycles());
    rt_wake(mask, $sformatf("%s training event %0d", what, i));
  end
endtask

// Each phase starts from a control reset, so that the rings, tables and
// choosers of the phase start empty: the first events of a phase have no
// prediction.
task automatic rt_phase(input string what, input logic first, input be_coef_t c0,
                        input be_coef_t c1);
  if (!first) begin
    note($sformatf("%s: control reset", what));
    ctl_reset(4);
  end
  wait_boot(what);
  cluster_up(1, what);
  rt_commit(c0, c1);
  reg_wr(R_POLICY_CTRL, {8'h0, RT_FACTOR, RT_FACTOR, 8'h20});
  reg_wr(R_POLICY_DELAY, {16'h0080, RT_FIXED});
  rt_calibrate_now();
endtask

// Training, then the case D event and two case C events of a core or of
// L2 1, the last with T_x below every prediction the context may have.
// Bin 1 holds 24 to 47 ticks, so the prediction is 24 (the table entry)
// or about 30 (the ring), and the model must give one outcome for both.
task automatic rt_table_cd(input int d, input be_coef_t c0, input be_coef_t c1,
                           input logic [15:0] tx_low, input string what);
  logic [N_CORE-1:0] mask;
  int                kind;
  chooser_t          ch;
  table_case_e       tcase;
  be_coef_t          cs;
  ret_dec_t          exp;
  ret_dec_t          exp_hi;
  int                idle_at;
  kind = (d >= N_CORE) ? 1 : 0;
  mask = (kind == 1) ? 16'h00F0 : 16'h0010;
  reg_wr(R_BIN_EDGE01, {16'd48, 16'd24});
  reg_wr(R_POLICY_CTRL, {8'h0, RT_FACTOR, RT_FACTOR, 8'h10});
  set_modes(MODE_FIXED, MODE_FIXED, MODE_FIXED, MODE_FIXED);
  rt_train(mask, 9, what);
  set_modes(MODE_FIXED, MODE_TABLE, MODE_FIXED, MODE_FIXED);
  ch = mdl_chooser_reset();
  for (int i = 0; i < 3; i++) begin
    cs = (kind == 1) ? c1 : c0;
    if (i == 2) begin
      cs.x_fixed = tx_low;
      if (kind == 1) rt_commit(c0, cs);
      else rt_commit(cs, c1);
    end
    tcase = mdl_chooser_case({1'b1, 16'd24}, 1'b0, ch);
    check_eq($sformatf("%s: model case of predicted table event %0d (0 A, 2 C, 3 D)", what, i),
             (i == 0) ? CASE_D : CASE_C, tcase);
    exp    = rt_model(MODE_TABLE, kind, {1'b1, 16'd24}, tcase, cs, 0, RT_FACTOR, RT_FIXED, 1'b0);
    exp_hi = rt_model(MODE_TABLE, kind, {1'b1, 16'd31}, tcase, cs, 0, RT_FACTOR, RT_FIXED, 1'b0);
    check(exp == exp_hi, $sformatf(
          "%s: model outcome is the same for every prediction the context may have", what));
    note($sformatf("%s mode 5 case %s, T_x %0d: model %s", what, (tcase == CASE_D) ? "D" : "C",
                   cs.x_fixed, rt_dec_text(exp)));
    core_enter_wfi(mask, idle_at);
    rt_observe(d, mask, exp, 2, 1'b0, 1'b1, $sformatf("%s mode 5 event %0d", what, i));
    while (model_ticks < rt_gate_tick[d] + 30) @(posedge i_clk);
    rt_wake(mask, $sformatf("%s mode 5 event %0d", what, i));
    ch = mdl_chooser_entry(ch, 1'b1, tcase);
    ch = mdl_chooser_result(ch, {1'b1, 16'd24}, be_tbe(cs, 0));
    ch = mdl_chooser_exit(ch, be_tbe(cs, 0), 1'b0, 16'd30, RT_FIXED);
  end
endtask

task automatic t_ret_dec_modes();
  be_coef_t       c0;
  be_coef_t       c1;
  be_coef_t       c1_fast;
  logic [DUR_W:0] absent;
  string          k;

  c0 = rt_core_set();
  c1 = rt_l2_set();
  absent = '0;

  // -------------------------------------------------------------------------
  // Core 4, R for cores
  // -------------------------------------------------------------------------
  rt_phase("ret_dec_modes core modes 0 to 3", 1'b1, c0, c1);
  note($sformatf("core T_be %0d T_be_ret %0d T_x %0d; L2 T_be(0) %0d T_be_ret %0d X_FIXED %0d X_LINE %0d",
                 be_tbe(c0, 0), c0.t_be_ret, c0.x_fixed, be_tbe(c1, 0), c1.t_be_ret, c1.x_fixed,
                 c1.x_line));
  for (int depth = 0; depth < 2; depth++) begin
    rt_write_cfg(rt_cfg_of(1'b1, 1'b0, depth[0], 1'b1));
    k = depth ? "default OFF" : "default R";
    set_modes(MODE_FIXED, MODE_NEVER, MODE_FIXED, MODE_FIXED);
    rt_core_event(MODE_NEVER, absent, CASE_B, c0, 8, 1'b0, {"core mode 0, ", k});
    set_modes(MODE_FIXED, MODE_ALWAYS, MODE_FIXED, MODE_FIXED);
    rt_core_event(MODE_ALWAYS, absent, CASE_B, c0, 4, 1'b1, {"core mode 1, ", k});
    set_modes(MODE_FIXED, MODE_FIXED, MODE_FIXED, MODE_FIXED);
    rt_core_event(MODE_FIXED, absent, CASE_B, c0, 4, 1'b1, {"core mode 2, ", k});
    set_modes(MODE_FIXED, MODE_STORM, MODE_FIXED, MODE_FIXED);
    rt_core_event(MODE_STORM, absent, CASE_B, c0, 4, 1'b1, {"core mode 3, ", k});
  end
  rt_cfg.promo_dis[0] = 1'b1;
  rt_cfg.deep[0]      = 1'b0;
  rt_write_cfg(rt_cfg);
  set_modes(MODE_FIXED, MODE_ALWAYS, MODE_FIXED, MODE_FIXED);
  rt_core_event(MODE_ALWAYS, absent, CASE_B, c0, 30, 1'b1, "core mode 1, promotion disabled");

  // Moving average and table: first the two events without a prediction
  // (fallback before R and PW, case B), then timers. A deadline 2^31 ticks
  // ahead reads as a remaining time of -2^31, so 0, while the timer, for
  // which NOW minus the deadline is -2^31 too, does not fire: case E.
  rt_phase("ret_dec_modes core modes 4 and 5", 1'b0, c0, c1);
  rt_write_cfg(rt_cfg_of(1'b1, 1'b0, 1'b0, 1'b1));
  rt_cfg.promo_shift[0] = 4'd1;
  rt_write_cfg(rt_cfg);
  set_modes(MODE_FIXED, MODE_MAVG, MODE_FIXED, MODE_FIXED);
  rt_core_event(MODE_MAVG, absent, CASE_B, c0, 4, 1'b1, "core mode 4, no prediction");
  set_modes(MODE_FIXED, MODE_TABLE, MODE_FIXED, MODE_FIXED);
  rt_core_event(MODE_TABLE, absent, CASE_B, c0, 4, 1'b1, "core mode 5 case B");
  set_modes(MODE_FIXED, MODE_MAVG, MODE_FIXED, MODE_FIXED);
  rt_timer_event(4, 16'h0010, MODE_MAVG, 32'd40, CASE_A, c0, 4, "core mode 4, timer 40");
  rt_timer_event(4, 16'h0010, MODE_MAVG, 32'd100, CASE_A, c0, 4, "core mode 4, timer 100");
  rt_timer_event(4, 16'h0010, MODE_MAVG, 32'd12, CASE_A, c0, 4, "core mode 4, timer 12");
  set_modes(MODE_FIXED, MODE_TABLE, MODE_FIXED, MODE_FIXED);
  rt_timer_event(4, 16'h0010, MODE_TABLE, 32'd40, CASE_A, c0, 4, "core mode 5 case A, timer 40");
  rt_timer_event(4, 16'h0010, MODE_TABLE, 32'd100, CASE_A, c0, 4, "core mode 5 case A, timer 100");
  rt_timer_event(4, 16'h0010, MODE_TABLE, 32'd5, CASE_A, c0, 3, "core mode 5 case A, timer 5");
  rt_timer_event(4, 16'h0010, MODE_TABLE, 32'h8000_0000, CASE_E, c0, 8, "core mode 5 case E");

  rt_phase("ret_dec_modes core cases C and D", 1'b0, c0, c1);
  rt_write_cfg(rt_cfg_of(1'b1, 1'b0, 1'b1, 1'b1));
  rt_table_cd(4, c0, c1, 16'd22, "core");

  // -------------------------------------------------------------------------
  // L2 1, R for L2s; the cores decide as in release 1.0
  // -------------------------------------------------------------------------
  rt_phase("ret_dec_modes L2 modes 0 to 3", 1'b0, c0, c1);
  for (int depth = 0; depth < 2; depth++) begin
    rt_write_cfg(rt_cfg_of(1'b0, 1'b1, 1'b1, depth[0]));
    k = depth ? "default OFF" : "default R";
    set_modes(MODE_FIXED, MODE_NEVER, MODE_FIXED, MODE_FIXED);
    rt_l2_event(MODE_NEVER, absent, CASE_B, c1, 8, 1'b0, {"L2 mode 0, ", k});
    set_modes(MODE_FIXED, MODE_ALWAYS, MODE_FIXED, MODE_FIXED);
    rt_l2_event(MODE_ALWAYS, absent, CASE_B, c1, 4, 1'b1, {"L2 mode 1, ", k});
    set_modes(MODE_FIXED, MODE_FIXED, MODE_FIXED, MODE_FIXED);
    rt_l2_event(MODE_FIXED, absent, CASE_B, c1, 4, 1'b1, {"L2 mode 2, ", k});
    set_modes(MODE_FIXED, MODE_STORM, MODE_FIXED, MODE_FIXED);
    rt_l2_event(MODE_STORM, absent, CASE_B, c1, 4, 1'b1, {"L2 mode 3, ", k});
  end
  rt_cfg.promo_dis[1] = 1'b1;
  rt_cfg.deep[1]      = 1'b0;
  rt_write_cfg(rt_cfg);
  set_modes(MODE_FIXED, MODE_ALWAYS, MODE_FIXED, MODE_FIXED);
  rt_l2_event(MODE_ALWAYS, absent, CASE_B, c1, 30, 1'b1, "L2 mode 1, promotion disabled");

  // Moving average without a prediction with a T_x of 30, so that PW (60)
  // can be waited out, then case B and the timers with the full set
  c1_fast = c1;
  c1_fast.x_fixed = 16'd30;
  c1_fast.x_line  = 16'd0;
  rt_phase("ret_dec_modes L2 modes 4 and 5", 1'b0, c0, c1_fast);
  rt_write_cfg(rt_cfg_of(1'b0, 1'b1, 1'b1, 1'b0));
  rt_cfg.promo_shift[1] = 4'd1;
  rt_write_cfg(rt_cfg);
  set_modes(MODE_FIXED, MODE_MAVG, MODE_FIXED, MODE_FIXED);
  rt_l2_event(MODE_MAVG, absent, CASE_B, c1_fast, 4, 1'b1, "L2 mode 4, no prediction");
  rt_commit(c0, c1);
  set_modes(MODE_FIXED, MODE_TABLE, MODE_FIXED, MODE_FIXED);
  rt_l2_event(MODE_TABLE, absent, CASE_B, c1, 4, 1'b1, "L2 mode 5 case B");
  set_modes(MODE_FIXED, MODE_MAVG, MODE_FIXED, MODE_FIXED);
  rt_timer_event(DOM_L2_0 + 1, 16'h00F0, MODE_MAVG, 32'd200, CASE_A, c1, 4, "L2 mode 4, timers 200");
  rt_timer_event(DOM_L2_0 + 1, 16'h00F0, MODE_MAVG, 32'd600, CASE_A, c1, 4, "L2 mode 4, timers 600");
  rt_timer_event(DOM_L2_0 + 1, 16'h00F0, MODE_MAVG, 32'd60, CASE_A, c1, 4, "L2 mode 4, timers 60");
  set_modes(MODE_FIXED, MODE_TABLE, MODE_FIXED, MODE_FIXED);
  rt_timer_event(DOM_L2_0 + 1, 16'h00F0, MODE_TABLE, 32'd200, CASE_A, c1, 4, "L2 mode 5 case A, timers 200");
  rt_timer_event(DOM_L2_0 + 1, 16'h00F0, MODE_TABLE, 32'd600, CASE_A, c1, 4, "L2 mode 5 case A, timers 600");
  rt_timer_event(DOM_L2_0 + 1, 16'h00F0, MODE_TABLE, 32'd10, CASE_A, c1, 4, "L2 mode 5 case A, timers 10");
  rt_timer_event(DOM_L2_0 + 1, 16'h00F0, MODE_TABLE, 32'h8000_0000, CASE_E, c1, 8, "L2 mode 5 case E");

  // Cases D and C of the cluster context, with an L2 set whose T_be (10)
  // and T_be_ret (5) lie below both predictions the context may have
  c1_fast = coef(2560, 32'h100, 256, 32'h40, 32'h8889, 0);
  c1_fast.t_be_ret = 16'd5;
  c1_fast.x_fixed  = 16'd100;
  c1_fast.x_line   = 16'd0;
  rt_phase("ret_dec_modes L2 cases C and D", 1'b0, c0, c1_fast);
  rt_write_cfg(rt_cfg_of(1'b0, 1'b1, 1'b1, 1'b1));
  rt_table_cd(DOM_L2_0 + 1, c0, c1_fast, 16'd20, "L2");

  for (int d = 4; d < 8; d++) check_eq($sformatf("no state lost on core %0d", d), 0, dom_err_lost[d]);
  check_eq("no state lost on L2 1", 0, dom_err_lost[DOM_L2_0+1]);
endtask

// =============================================================================
// Test: ret_tx_sweep
// =============================================================================
// Timer-exact events of cluster 1 (all four cores armed, table mode case
// A) at dirty counts 0, 700, 2000 and 4000, with remaining times T_x - 1,
// T_x and T_x + 1 of the model's T_x for the count. R is enabled for L2s
// only, so the cores go OFF at once as in release 1.0. The L2 must retain
// below T_x and flush from T_x on. The L2 coefficients come from the
// test's energy model, whose choice at each point is printed beside the
// block's.
task automatic t_ret_tx_sweep();
  be_coef_t    c0;
  be_coef_t    c1;
  int          dirty  [4];
  int          tx;
  int          rem;
  int          path;
  int          spent;
  int          oracle;
  int          n_rreq;
  int          n_off;
  logic [15:0] tbe;
  real         tx_w1;

  wait_boot("ret_tx_sweep");
  cluster_up(1, "ret_tx_sweep");
  c0 = rt_core_set();
  c1 = rt_l2_set();
  rt_commit(c0, c1);
  rt_write_cfg(rt_cfg_of(1'b0, 1'b1, 1'b1, 1'b1));
  set_modes(MODE_FIXED, MODE_TABLE, MODE_FIXED, MODE_FIXED);
  note($sformatf("L2 coefficients: T_be_ret %0d X_FIXED %0d X_LINE %0d (Q0.16 ticks per line)",
                 c1.t_be_ret, c1.x_fixed, c1.x_line));
  note($sformatf("energy model: P_cg %0.0f P_ret %0.0f P_off %0.0f, E_ret %0.0f, T_rr %0.0f ticks",
                 RT_P_CG, RT_P_RET, RT_P_OFF, RT_E_RET_L2, RT_T_RR_L2));
  rt_calibrate_now();
  dirty[0] = 0;
  dirty[1] = 700;
  dirty[2] = 2000;
  dirty[3] = 4000;
  l2_dirty_cycles[1] = 16'd1;
  l2_dirty_lines[1]  = 16'd1;

  for (int i = 0; i < 4; i++) begin
    tx  = int'(mdl_tx(c1, 1, DIRTY_W'(dirty[i])));
    tbe = be_tbe(c1, dirty[i]);
    // A weight of 1 on the time terms, the fault of the first plan
    tx_w1 = (rt_e_off(1, dirty[i]) - RT_E_RET_L2) / (RT_P_RET - RT_P_OFF) + rt_t_off(1, dirty[i]) -
        RT_T_RR_L2;
    note($sformatf(
         "dirty %0d: model T_x %0d, energy crossover %0.2f ticks (%0.2f with unweighted time terms), T_be %0d",
         dirty[i], tx, rt_tx_real(1, dirty[i]), tx_w1, tbe));
    check(tbe <= tx - 1 && c1.t_be_ret <= tx - 1, $sformatf(
          "dirty %0d: T_be and T_be_ret below T_x - 1, so T_x alone sets the depth", dirty[i]));
    check(rt_tx_real(1, dirty[i]) >= real'(tx) - 0.01 && rt_tx_real(1, dirty[i]) < real'(tx) + 1.0,
          $sformatf("dirty %0d: model T_x is the energy crossover rounded down", dirty[i]));
    for (int j = -1; j <= 1; j++) begin
      ret_dec_t exp;
      string    what;
      rem = tx + j;
      what = $sformatf("dirty %0d, remaining T_x%s%0d", dirty[i], (j < 0) ? "-" : "+",
                       (j < 0) ? -j : j);

      // Dirty count at the point, held while the cluster idles
      l2_dirty_max[1] = DIRTY_W'(dirty[i]);
      l2_dirty_en[1]  = 1'b1;
      spent = 0;
      while (l2_dirty[1] != DIRTY_W'(dirty[i]) && spent < 20000) begin
        @(posedge i_clk);
        spent++;
      end
      check_eq($sformatf("%s: L2 1 dirty count", what), dirty[i], l2_dirty[1]);

      exp = rt_model(MODE_TABLE, 1, {1'b1, 16'(rem)}, CASE_A, c1, dirty[i], RT_FACTOR, RT_FIXED,
                     1'b0);
      oracle = rt_oracle(1, dirty[i], real'(rem));
      note($sformatf("%s: model %s; energy model picks %s (R %0.1f, OFF %0.1f, clock gating %0.1f)",
                     what, rt_dec_text(exp), rt_choice_name(oracle), rt_cost_ret(1, real'(rem)),
                     rt_cost_off(1, dirty[i], real'(rem)), rt_cost_cg(real'(rem))));
      check_eq($sformatf("%s: model depth switches at T_x", what), (j >= 0), exp.deep);
      check_eq($sformatf("%s: model wait 0", what), 0, exp.wait_ticks);

      n_rreq = rt_rreq_n[DOM_L2_0+1];
      n_off  = rt_off_n[DOM_L2_0+1];
      rec_clear_all();
      rt_arm_enter(16'h00F0, 32'(rem), what);
      rt_wait_depth(DOM_L2_0 + 1, n_rreq, n_off, 6000, path);
      check(path >= 0, $sformatf("%s: L2 1 shows its depth at the pins", what));
      check_eq($sformatf("%s: L2 1 depth at the pins (1 = OFF)", what), exp.deep, (path == 0));
      check_le($sformatf("%s: L2 1 wait of 0 ticks before its depth step", what), 1,
               ((path == 1) ? rt_rreq_tick[DOM_L2_0+1] : rt_off_tick[DOM_L2_0+1]) -
               rt_gate_tick[DOM_L2_0+1]);
      rt_disarm(16'h00F0);
      // Let the retain or the flush reach its end before the wake
      wait_cycles(400);
      rt_wake(16'h00F0, what);
    end
  end
  l2_dirty_en[1] = 1'b0;
  check_eq("no state lost on L2 1", 0, dom_err_lost[DOM_L2_0+1]);
endtask

// =============================================================================
// Test: ret_fallback
// =============================================================================
// Moving-average mode with no average, so every decision is the fallback
// wait. With R enabled it is T_be_ret times the factor, then R, for core 4
// and for L2 1 with 3000 dirty lines, whose T_be is far above T_be_ret.
// Each event lasts between T_be_ret and T_be. The energy of the event
// under the fallback before R and under the fallback of release 1.0 is
// printed from the test's energy model.
task automatic t_ret_fallback();
  be_coef_t         c0;
  be_coef_t         c1;
  ret_dec_t         exp;
  logic [DUR_W-1:0] tbe;
  logic [DUR_W-1:0] fb10;
  int               dur;
  int               spent;
  real              e_r;
  real              e_10;

  wait_boot("ret_fallback");
  cluster_up(1, "ret_fallback");
  c0 = rt_core_set();
  c1 = rt_l2_set();
  // Core T_be raised to 80 ticks, T_be_ret 7
  c0.t_restore = 16'd60;
  rt_commit(c0, c1);
  rt_write_cfg(rt_cfg_of(1'b1, 1'b1, 1'b1, 1'b1));
  reg_wr(R_POLICY_CTRL, {8'h0, 8'h10, 8'h10, 8'h20});
  set_modes(MODE_FIXED, MODE_MAVG, MODE_FIXED, MODE_FIXED);

  // Core 4
  tbe  = be_tbe(c0, 0);
  fb10 = be_fallback(tbe, 8'h10);
  exp  = rt_model(MODE_MAVG, 0, '0, CASE_B, c0, 0, 8'h10, RT_FIXED, 1'b0);
  check_eq("model: core fallback wait is T_be_ret x factor", mdl_fr(c0.t_be_ret, 8'h10),
           exp.wait_ticks);
  check(exp.wait_ticks < fb10, "model: core fallback before R is shorter than T_be x factor");
  dur  = (int'(tbe) + int'(c0.t_be_ret)) / 2;
  e_r  = rt_cost_cg(real'(exp.wait_ticks)) + rt_cost_ret(0, real'(dur - int'(exp.wait_ticks)));
  e_10 = rt_cost_cg(real'(dur));
  note($sformatf("core: T_be %0d, T_be_ret %0d, event %0d ticks: fallback before R %0d ticks costs %0.0f, release 1.0 fallback %0d ticks costs %0.0f",
                 tbe, c0.t_be_ret, dur, exp.wait_ticks, e_r, fb10, e_10));
  rt_observe(4, 16'h0010, exp, 2, 1'b0, 1'b0, "core fallback");
  while (model_ticks < rt_gate_tick[4] + dur) @(posedge i_clk);
  rt_wake(16'h0010, "core fallback");

  // L2 1 with 3000 dirty lines, cores with R disabled
  rt_write_cfg(rt_cfg_of(1'b0, 1'b1, 1'b1, 1'b1));
  l2_dirty_cycles[1] = 16'd1;
  l2_dirty_max[1]    = DIRTY_W'(3000);
  l2_dirty_en[1]     = 1'b1;
  spent = 0;
  while (l2_dirty[1] != DIRTY_W'(3000) && spent < 20000) begin
    @(posedge i_clk);
    spent++;
  end
  tbe  = be_tbe(c1, 3000);
  fb10 = be_fallback(tbe, 8'h10);
  exp  = rt_model(MODE_MAVG, 1, '0, CASE_B, c1, 3000, 8'h10, RT_FIXED, 1'b0);
  check_eq("model: L2 fallback wait is T_be_ret x factor", mdl_fr(c1.t_be_ret, 8'h10),
           exp.wait_ticks);
  dur  = (int'(tbe) + int'(c1.t_be_ret)) / 2;
  e_r  = rt_cost_cg(real'(exp.wait_ticks)) + rt_cost_ret(1, real'(dur - int'(exp.wait_ticks)));
  e_10 = rt_cost_cg(real'(dur));
  note($sformatf("L2: T_be %0d, T_be_ret %0d, event %0d ticks: fallback before R %0d ticks costs %0.0f, release 1.0 fallback %0d ticks costs %0.0f",
                 tbe, c1.t_be_ret, dur, exp.wait_ticks, e_r, fb10, e_10));
  check(e_r < e_10, "energy model: the fallback before R is cheaper on this event");
  rt_observe(DOM_L2_0 + 1, 16'h00F0, exp, 2, 1'b0, 1'b0, "L2 fallback");
  while (model_ticks < rt_gate_tick[DOM_L2_0+1] + dur) @(posedge i_clk);
  rt_wake(16'h00F0, "L2 fallback");
  l2_dirty_en[1] = 1'b0;
  check_eq("no state lost on L2 1", 0, dom_err_lost[DOM_L2_0+1]);
endtask

// =============================================================================
// Test: ret_disabled_same
// =============================================================================
// With R disabled, a mixed sequence of idle events of core 4 and of cluster
// 1 in modes 1, 2, 4 and 5 must give the waits of release 1.0 and the step
// order of the sequence model. It runs twice, first with every retention
// register at its reset value and then with each written to a value other
// than its reset value, enables kept 0, and the two runs must match event
// for event in their waits and steps. No retention request may rise and no
// DOM_STATE may read a retention state.
localparam int RS_N = 8;

int rs_wait [2][RS_N];
int rs_steps[2][RS_N];
int rs_sig  [2][RS_N];

// Whether the order steps recorded for domain d are those of scenario scen
function automatic logic rs_fits(input int d, input int scen);
  int n;
  int ne;
  n  = 0;
  ne = exp_count(dom_kind(d), scen, 0, 1'b0);
  for (int i = 0; i < rec_n[d]; i++) begin
    if (is_order_step(rec_step[d][i])) begin
      if (n >= ne || rec_step[d][i] != exp_step(dom_kind(d), scen, 0, 1'b0, n)) return 1'b0;
      n++;
    end
  end
  return n == ne;
endfunction

task automatic rs_pass(input int pass, input be_coef_t c0, input be_coef_t c1);
  int               d;
  logic [N_CORE-1:0] m;
  logic [MODE_W-1:0] mode;
  ret_dec_t         exp;
  logic [DUR_W-1:0] w10;
  int               idle_at;
  int               spent;
  int               st;
  int               sig;
  string            what;
  for (int ev = 0; ev < RS_N; ev++) begin
    d    = (ev % 2 == 0) ? 4 : DOM_L2_0 + 1;
    m    = (d == 4) ? 16'h0010 : 16'h00F0;
    case (ev / 2)
      0: mode = MODE_ALWAYS;
      1: mode = MODE_FIXED;
      2: mode = MODE_MAVG;
      default: mode = MODE_TABLE;
    endcase
    what = $sformatf("pass %0d event %0d (dom %0d, mode %0d)", pass, ev, d, mode);
    set_modes(MODE_FIXED, mode_e'(mode), MODE_FIXED, MODE_FIXED);
    exp = rt_model(mode, (d >= N_CORE) ? 1 : 0, '0, CASE_B, (d >= N_CORE) ? c1 : c0, 0, RT_FACTOR,
                   RT_FIXED, 1'b0);
    w10 = dec_wait(mode_e'(mode), RT_FIXED, 1'b0, 1'b0, 16'h0, be_tbe((d >= N_CORE) ? c1 : c0, 0),
                   be_fallback(be_tbe((d >= N_CORE) ? c1 : c0, 0), RT_FACTOR));
    if (mode == MODE_TABLE) w10 = RT_FIXED;
    check_eq($sformatf("%s: model with R disabled gives the release 1.0 wait", what), w10,
             exp.wait_ticks);
    check_eq($sformatf("%s: model with R disabled gives depth OFF", what), 1, exp.deep);
    rt_observe(d, m, exp, 2, 1'b0, 1'b0, what);
    rs_wait[pass][ev] = rt_last_wait;
    sig = 0;
    for (int i = 0; i < rec_n[d]; i++) if (is_order_step(rec_step[d][i])) sig = sig * 31 + rec_step[d][i];
    rs_sig[pass][ev]   = sig;
    rs_steps[pass][ev] = rec_n[d];
    // An L2 whose cores are still switching off parks in its isolation step
    check(rs_fits(d, SC_ENTRY) || (d >= N_CORE && rs_fits(d, SC_PARK_ENTRY)), $sformatf(
          "%s: dom %0d step order matches an entry of the sequence model", what, d));
    rt_wake(m, what);
  end
endtask

task automatic t_ret_disabled_same();
  be_coef_t c0;
  be_coef_t c1;
  ret_cfg_t c;
  int       st;
  wait_boot("ret_disabled_same");
  cluster_up(1, "ret_disabled_same");
  c0 = coef(32'h800, 32'h100, 32'h200, 32'h10, 32'h8889, 4);
  c1 = coef(32'h4000, 32'h100, 32'h100, 32'h40, 32'h8889, 16);
  c0.t_be_ret = 16'h0004;
  c0.x_fixed  = 16'h0040;
  c0.x_line   = 16'h0000;
  c1.t_be_ret = 16'h0010;
  c1.x_fixed  = 16'h0100;
  c1.x_line   = 16'h0100;
  be_commit(c0, c1);
  reg_wr(R_POLICY_CTRL, {8'h0, RT_FACTOR, RT_FACTOR, 8'h20});
  reg_wr(R_POLICY_DELAY, {16'h0080, RT_FIXED});
  rt_cfg = mdl_ret_cfg(RET_CTRL_RESET, RET_PROMO_RESET);
  reg_expect(R_RET_CTRL, RET_CTRL_RESET, "RET_CTRL reset value");
  rs_pass(0, c0, c1);

  // A control reset empties the rings and tables, so the second pass starts
  // from the predictor state of the first. Every retention field is then
  // written off its reset value, both enables 0.
  ctl_reset(4);
  wait_boot("ret_disabled_same pass 1");
  cluster_up(1, "ret_disabled_same pass 1");
  reg_wr(R_POLICY_CTRL, {8'h0, RT_FACTOR, RT_FACTOR, 8'h20});
  reg_wr(R_POLICY_DELAY, {16'h0080, RT_FIXED});
  c = rt_cfg_of(1'b0, 1'b0, 1'b0, 1'b0);
  c.promo_shift[0] = 4'd5;
  c.promo_shift[1] = 4'd7;
  c.promo_dis      = 2'b11;
  rt_write_cfg(c);
  c0.t_be_ret = 16'd1;
  c0.x_fixed  = 16'd2;
  c1.t_be_ret = 16'd3;
  c1.x_fixed  = 16'd4;
  c1.x_line   = 16'h7000;
  rt_commit(c0, c1);
  reg_wr(R_TIMEOUT4, 32'h0003_0005);
  rs_pass(1, c0, c1);

  for (int ev = 0; ev < RS_N; ev++) begin
    check_eq($sformatf("event %0d: same wait in both passes", ev), rs_wait[0][ev], rs_wait[1][ev]);
    check_eq($sformatf("event %0d: same steps in both passes", ev), rs_sig[0][ev], rs_sig[1][ev]);
  end
  for (int d = 0; d < N_RET; d++) begin
    check_eq($sformatf("dom %0d: no retention request at the pins", d), 0, rt_rreq_n[d]);
    begin
      int e;
      int p;
      rt_count(d, e, p);
      check_eq($sformatf("dom %0d: RET_COUNT reads 0 with R disabled", d), 0, e + p);
    end
  end
  for (int d = 0; d < N_DOM; d++) begin
    read_dom_state(d, st);
    check(st < SEQ_N_RETAIN, $sformatf("dom %0d: DOM_STATE %0d is a release 1.0 state", d, st));
  end
endtask

// =============================================================================
// Test: ret_enable_mid
// =============================================================================
// Writes of the enable, the mode, the default depth and the promotion
// constant in the middle of an idle event of core 4 take effect at its next
// decision only.
task automatic t_ret_enable_mid();
  be_coef_t c0;
  be_coef_t c1;
  ret_dec_t exp;
  ret_cfg_t c;
  int       idle_at;
  int       spent;
  int       st;

  wait_boot("ret_enable_mid");
  cluster_up(1, "ret_enable_mid");
  c0 = rt_core_set();
  c1 = rt_l2_set();
  rt_commit(c0, c1);
  reg_wr(R_POLICY_DELAY, {16'h0080, 16'd20});
  set_modes(MODE_FIXED, MODE_FIXED, MODE_FIXED, MODE_FIXED);

  // Enable written during a wait decided with R disabled
  c = rt_cfg_of(1'b0, 1'b0, 1'b0, 1'b1);
  rt_write_cfg(c);
  exp = rt_model(MODE_FIXED, 0, '0, CASE_B, c0, 0, RT_FACTOR, 16'd20, 1'b0);
  core_enter_wfi(16'h0010, idle_at);
  wait_cycles(5 * tick_cycles());
  c.en[0] = 1'b1;
  reg_wr(R_RET_CTRL, mdl_ret_ctrl_word(c));
  rt_observe(4, 16'h0010, exp, 2, 1'b0, 1'b1, "enable written mid-wait");
  rt_wake(16'h0010, "enable written mid-wait");
  rt_cfg = c;
  rt_core_event(MODE_FIXED, '0, CASE_B, c0, 2, 1'b0, "event after the enable");

  // Disable and default depth written during a wait decided with R
  exp = rt_model(MODE_FIXED, 0, '0, CASE_B, c0, 0, RT_FACTOR, 16'd20, 1'b0);
  core_enter_wfi(16'h0010, idle_at);
  wait_cycles(5 * tick_cycles());
  c.deep[0] = 1'b1;
  reg_wr(R_RET_CTRL, mdl_ret_ctrl_word(c));
  wait_cycles(2 * tick_cycles());
  c.en[0] = 1'b0;
  reg_wr(R_RET_CTRL, mdl_ret_ctrl_word(c));
  rt_observe(4, 16'h0010, exp, 2, 1'b0, 1'b1, "depth and enable written mid-wait");
  rt_wake(16'h0010, "depth and enable written mid-wait");
  rt_cfg = c;
  rt_core_event(MODE_FIXED, '0, CASE_B, c0, 2, 1'b0, "event after the disable");

  // Mode write mid-wait: fixed delay of 20 with R, then always
  c = rt_cfg_of(1'b1, 1'b0, 1'b0, 1'b1);
  rt_write_cfg(c);
  exp = rt_model(MODE_FIXED, 0, '0, CASE_B, c0, 0, RT_FACTOR, 16'd20, 1'b0);
  core_enter_wfi(16'h0010, idle_at);
  wait_cycles(5 * tick_cycles());
  set_modes(MODE_FIXED, MODE_ALWAYS, MODE_FIXED, MODE_FIXED);
  rt_observe(4, 16'h0010, exp, 2, 1'b0, 1'b1, "mode written mid-wait");
  rt_wake(16'h0010, "mode written mid-wait");

  // Promotion constant written while in RET: the running promotion wait
  // keeps the value of its decision
  c.promo[0] = 16'd10;
  rt_write_cfg(c);
  exp = rt_model(MODE_ALWAYS, 0, '0, CASE_B, c0, 0, RT_FACTOR, 16'd20, 1'b0);
  c.promo[0]  = 16'd40;
  rt_mid_addr = R_RET_PROMO;
  rt_mid_data = {c.promo[1], c.promo[0]};
  rt_observe(4, 16'h0010, exp, 2, 1'b1, 1'b0, "promotion constant written in RET");
  check_eq("promotion constant: the write was made in RET", -1, rt_mid_addr);
  rt_wake(16'h0010, "promotion constant written in RET");
  check_eq("no state lost on core 4", 0, dom_err_lost[4]);
endtask

// =============================================================================
// Test: lat_decision_ret
// =============================================================================
// lat_decision with R enabled for both kinds in moving-average mode, so
// that every L2 chain carries its TX pass: all 16 cores idle in one cycle,
// decisions seen as in lat_decision (quiesce request of a core, first
// DOM_STATE4 read with the L2 out of RUN), within 96 cycles of the idle
// pins.
task automatic t_lat_decision_ret();
  int          idle_at;
  int          q_at     [   N_CORE];
  int          l2_at    [N_CLUSTER];
  int          worst;
  int          worst_l2;
  int          spent;
  logic [31:0] data;
  logic        err;
  logic [31:0] power;
  be_coef_t    c0;
  be_coef_t    c1;
  wait_boot("lat_decision_ret");
  reg_wr(R_EST_CTRL, 32'h0);
  uncore_activity = '1;
  for (int c = 0; c < N_CORE; c++) core_act_rate[c] = 8'hFF;
  power = 0;
  for (int i = 0; i < 100 && power == 0; i++) begin
    repeat (500) @(posedge i_clk);
    reg_rd(R_PKG_POWER, power);
  end
  check(power != 0, "the power estimate closed its first window");
  note(
      "observation: cores at the rise of o_core_quiesce_req, L2s at the first DOM_STATE4 read (accept cycle) that shows the L2 out of RUN");
  c0 = coef(32'h1800, 32'h100, 32'h300, 32'h10, 32'h8889, 3);
  c1 = coef(32'h4000, 32'h100, 32'h100, 32'h40, 32'h8889, 16);
  c0.t_be_ret = 16'd4;
  c0.x_fixed  = 16'd64;
  c0.x_line   = 16'd0;
  c1.t_be_ret = 16'd16;
  c1.x_fixed  = 16'd256;
  c1.x_line   = 16'd256;
  rt_commit(c0, c1);
  set_fallback(8'h04);
  rt_write_cfg(rt_cfg_of(1'b1, 1'b1, 1'b1, 1'b1));
  set_modes(MODE_MAVG, MODE_MAVG, MODE_MAVG, MODE_MAVG);
  wake_cores(16'hFFFE, "lat_decision_ret");
  for (int c = 0; c < N_CORE; c++) q_at[c] = -1;
  for (int l = 0; l < N_CLUSTER; l++) l2_at[l] = -1;

  core_enter_wfi(16'hFFFF, idle_at);
  fork
    begin
      spent = 0;
      while (spent < 200) begin
        @(posedge i_clk);
        #1;
        spent++;
        for (int c = 0; c < N_CORE; c++)
        if (q_at[c] < 0 && o_core_quiesce_req[c]) q_at[c] = cyc - idle_at;
      end
    end
    begin
      for (int i = 0; i < 100; i++) begin
        apb_do(1'b0, R_DOM_STATE0 + 16, 32'h0, 4'h0, data, err);
        for (int l = 0; l < N_CLUSTER; l++)
        if (l2_at[l] < 0 && int'((data >> (8 * l)) & 32'h1F) != SEQ_RUN) l2_at[l] = cyc - idle_at;
      end
    end
  join

  worst = 0;
  for (int c = 0; c < N_CORE; c++) begin
    check(q_at[c] >= 0, $sformatf("core %0d decision seen (quiesce request)", c));
    if (q_at[c] > worst) worst = q_at[c];
  end
  worst_l2 = 0;
  for (int l = 0; l < N_CLUSTER; l++) begin
    check(l2_at[l] >= 0, $sformatf("L2 %0d decision seen (DOM_STATE out of RUN)", l));
    if (l2_at[l] > worst_l2) worst_l2 = l2_at[l];
  end
  measure("lat_decision_ret_worst_core_cycles", worst);
  measure("lat_decision_ret_worst_l2_cycles", worst_l2);
  check_le("every core decision within 96 cycles of the idle pins, R enabled", 96, worst);
  check_le("every cluster decision within 96 cycles of the idle pins, R enabled", 96, worst_l2);
endtask
