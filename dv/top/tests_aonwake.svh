// =============================================================================
// tests_aonwake.svh : package wake with slow and stuck clock controllers
// =============================================================================

// =============================================================================
// Clock handshake edges
// =============================================================================
// Reference edge numbers (ref_edges) of the clock request and ready changes
// and of the last wake, taken after the flops of each edge have settled
int      aw_req_fall_edge;
int      aw_req_rise_edge;
int      aw_ready_fall_edge;
int      aw_sel_edge;
int      aw_tick_edge;
int      aw_deadline;
realtime aw_req_rise_t;
logic    aw_req_q;
logic    aw_rdy_q;

initial begin
  aw_req_fall_edge   = -1;
  aw_req_rise_edge   = -1;
  aw_ready_fall_edge = -1;
  aw_sel_edge        = -1;
  aw_tick_edge       = -1;
  aw_deadline        = -1;
  aw_req_q           = 1'b1;
  aw_rdy_q           = 1'b0;
end

always @(posedge i_ref_clk) begin
  #1;
  if (aw_req_q && o_clk_req === 1'b0) aw_req_fall_edge = ref_edges;
  if (!aw_req_q && o_clk_req === 1'b1) begin
    aw_req_rise_edge = ref_edges;
    aw_req_rise_t    = $realtime;
  end
  if (aw_rdy_q && i_clk_ready === 1'b0) aw_ready_fall_edge = ref_edges;
  if (aw_deadline >= 0 && model_ticks == aw_deadline && aw_tick_edge < 0) aw_tick_edge = ref_edges;
  aw_req_q = (o_clk_req !== 1'b0);
  aw_rdy_q = (i_clk_ready === 1'b1);
end

always @(posedge i_psel) aw_sel_edge = ref_edges;

// =============================================================================
// One handoff against one controller setting
// =============================================================================
localparam int AW_TIMER_TICKS = 150;
localparam int AW_FALL_WAIT = 8000;

int   aw_n_runs;
int   aw_n_slept;
logic aw_cancel_hit;
int   aw_n_kept;
int   aw_n_late_fall;

function automatic string ccu_name(input int mode, input int delay, input int lag);
  if (mode == CCU_NEVER) return "ready kept";
  if (mode == CCU_NORMAL) return "normal";
  if (lag > 0) return $sformatf("ready dropped %0d cycles late, %0d edges after a new request",
                                delay, lag);
  return $sformatf("ready dropped %0d cycles late", delay);
endfunction

// Wakes the package from src after the request fall, wake_at reference
// cycles later (free cycles after all-off for WS_CANCEL, ignored for the
// timer, whose deadline lies AW_TIMER_TICKS ahead of the arm). The outcome
// comes from the pins: the handoff is a sleep when ready fell in it.
task automatic aw_run(input int mode, input int delay, input int lag, input int src, input int idx,
                      input int wake_at, input string what, output logic accepted,
                      output logic slept);
  logic [31:0]      status0;
  logic [31:0]      res0;
  logic [31:0]      data;
  logic             err;
  logic [N_DOM-1:0] wmask;
  logic [N_DOM-1:0] saved;
  int               off_at;
  int               spent;
  int               from;
  int               wake_edge;
  int               i_fall;
  int               i_rise;
  int               done0;
  int               early0;
  int               rise;
  int               wake_fcyc;
  int               target;
  realtime          done_t;
  realtime          kept_t;
  wmask = wake_mask(src, idx);
  reg_rd(R_PKG_STATUS, status0);
  reg_rd(R_PKG_RESIDENCY, res0);
  reg_wr(R_LOG_CTRL, 32'h1);
  reg_wr(R_IRQ_STATUS, 32'h3FF);
  ccu_mode       = mode;
  ccu_stop_delay = delay;
  ccu_commit_lag = lag;
  aw_deadline    = -1;
  aw_tick_edge   = -1;
  if (src == WS_TIMER) begin
    reg_rd(R_NOW, data);
    aw_deadline = int'(data) + AW_TIMER_TICKS;
    reg_wr(R_TIMER_DL + 4 * idx, 32'(aw_deadline));
    reg_wr(R_TIMER_ARM, 32'h1 << idx);
  end
  prec_clear();
  aw_req_fall_edge   = -1;
  aw_req_rise_edge   = -1;
  aw_ready_fall_edge = -1;
  accepted           = 1'b0;
  slept              = 1'b0;

  // Entry up to the request fall, or up to the wake for a cancel
  pkg_all_off(what, off_at);
  if (src == WS_CANCEL) begin
    wait_free_until_fcyc(off_at + wake_at);
    saved = dom_saved;
    rec_clear_all();
    from = prec_n;
    pkg_raise(WS_DEV, idx);
    wake_edge = ref_edges;
    wake_fcyc = fcyc;
  end else begin
    spent = 0;
    while (o_clk_req !== 1'b0 && spent < AW_FALL_WAIT) begin
      @(posedge clk_free);
      #1;
      spent++;
    end
    check(o_clk_req === 1'b0, $sformatf("%s: the always-on part accepts the handoff", what));
    if (o_clk_req !== 1'b0) return;
    if (src != WS_TIMER) begin
      while (ref_edges < aw_req_fall_edge + wake_at) @(posedge i_ref_clk);
      check(o_clk_req === 1'b0, $sformatf(
            "%s: the clock request stays low until the wake (%0d reference cycles)", what, wake_at));
    end else begin
      wait_ref(8);
    end
    @(posedge clk_free);
    #2;
    pkg_check_entry(0, what);
    saved = dom_saved;
    rec_clear_all();
    from = prec_n;
    done0  = apb_done_n;
    early0 = apb_early_n;
    case (src)
      WS_TIMER: ;
      WS_APB: begin
        apb_do(1'b0, R_PKG_STATUS, 32'h0, 4'h0, data, err);
        done_t = $realtime;
        #2;
      end
      WS_RESET: begin
        #(ref_half / 2 + 113);
        wake_edge = ref_edges;
        i_rst_n   = 1'b0;
        wait_ref(3);
        #(ref_half / 3);
        i_rst_n = 1'b1;
      end
      default: begin
        pkg_raise(src, idx);
        wake_edge = ref_edges;
      end
    endcase
    if (src == WS_APB) wake_edge = aw_sel_edge;
  end

  // Wake target, then the outcome from the pins
  if (src == WS_APB) begin
    i_dev_wake[DOM_NPU-DEV_BASE] = 1'b1;
    idx = DOM_NPU - DEV_BASE;
  end
  target = (src == WS_APB || src == WS_CANCEL) ? WS_DEV : src;
  pkg_wait_target(target, idx, 20000, spent);
  check(ws_target_up(target, idx), $sformatf("%s: the wake is not lost (target up after %0d cycles)",
                                             what, spent));
  @(posedge clk_free);
  #2;
  prec_check_room(what);
  i_fall   = prec_find(0, PS_CLK_REQ_0, -1);
  i_rise   = (i_fall < 0) ? -1 : prec_find(i_fall, PS_CLK_REQ_1, -1);
  accepted = i_fall >= 0;
  aw_cancel_hit = src == WS_CANCEL && accepted && wake_fcyc < prec_fcyc[i_fall];
  slept    = accepted && handoff_slept(prec_find(i_fall, PS_READY_0, -1) >= 0);
  check(!accepted || i_rise >= 0, $sformatf("%s: the clock request rises again", what));
  aw_n_runs++;
  if (slept) aw_n_slept++;
  if (accepted && !slept) aw_n_kept++;
  if (accepted && aw_ready_fall_edge >= 0 && aw_ready_fall_edge > aw_req_rise_edge) aw_n_late_fall++;
  note($sformatf("%s: handoff %s", what, !accepted ? "refused at the decision" :
                 slept ? "slept" : "accepted with the clock kept running"));
  if ($test$plusargs("AW_DUMP")) prec_dump(0, prec_n);

  // The request never waits for the controller
  if (accepted && aw_req_rise_edge >= 0) begin
    rise = aw_req_rise_edge;
    if (src == WS_CANCEL)
      check_le($sformatf("%s: reference edges from the request fall to its rise", what),
               req_rise_max(WS_DEV), rise - aw_req_fall_edge);
    else if (src == WS_TIMER)
      check_eq($sformatf("%s: reference edges from the deadline tick to the request rise", what),
               64'd1, 64'(rise - aw_tick_edge));
    else
      check(rise - wake_edge >= req_rise_min(src) && rise - wake_edge <= req_rise_max(src),
            $sformatf(
            "%s: the clock request rises %0d reference edges after the wake (%0d to %0d), ready %s",
            what,
            rise - wake_edge,
            req_rise_min(src),
            req_rise_max(src),
            (aw_ready_fall_edge >= 0 && aw_ready_fall_edge < rise) ? "low" : "high"
            ));
  end
  if (mode == CCU_NEVER)
    check(prec_find(0, PS_CLK_STOP, -1) < 0 && !slept, $sformatf(
          "%s: the clock runs throughout and the handoff is not a sleep", what));

  // The waking read: held until the handoff ends, never early
  if (src == WS_APB) begin
    check(!err, $sformatf("%s: the waking read completes without PSLVERR", what));
    check_eq($sformatf("%s: the waking read returns ENTRIES as the model counts them", what),
             16'(status0[31:16] + (slept ? 1 : 0)), data[31:16]);
    check(int'(data[3:0]) == PKG_RUN || int'(data[3:0]) == PKG_RELEASE, $sformatf(
          "%s: the waking read sees RUN or RELEASE (reads %0d)", what, data[3:0]));
    check_eq($sformatf("%s: exactly one completion on the bus", what), 64'd1,
             64'(apb_done_n - done0));
    check_eq($sformatf("%s: no PREADY in a cycle without a control clock edge", what), 64'd0,
             64'(apb_early_n - early0));
    if (accepted && !slept) begin
      kept_t = aw_req_rise_t + KEPT_ACK_EDGES * 2 * ref_half;
      check(done_t > kept_t && done_t < kept_t + 12 * 2 * CLK_HALF, $sformatf(
            "%s: the read completes %0d ps after the %0dth reference edge from the request rise",
            what, int'(done_t - kept_t), KEPT_ACK_EDGES));
      measure("pkg_kept_clock_req_to_pready_ps", int'(done_t - aw_req_rise_t));
    end
  end

  // Reset wake: the boot, with the counters cleared
  if (src == WS_RESET) begin
    check_after_ctl_reset(what);
    reg_expect(R_PKG_STATUS, 32'h0, $sformatf("%s: the control reset clears PKG_STATUS", what));
    reg_expect(R_PKG_RESIDENCY, 32'h0, $sformatf("%s: the control reset clears PKG_RESIDENCY",
                                                 what));
    pkg_drop_wakes();
    pkg_setup();
    return;
  end

  // Entry, exit, counters and log against the model
  if (src == WS_TIMER) i_core_irq[idx] = 1'b1;
  if (src == WS_EXT) i_core_irq[DOM_CORE0] = 1'b1;
  if (src == WS_APB) wmask = wake_mask(WS_DEV, idx);
  if (accepted) pkg_check_exit(from, wmask, saved, what);
  if (src == WS_TIMER) reg_expect(R_TIMER_ARM, 32'h0, $sformatf("%s: the timer fired", what));
  wait_cycles(8);
  pkg_drop_wakes();
  pkg_check_counters(0, status0, res0, slept, what);
  pkg_log_check(slept, 1'b0, what);
  aw_deadline = -1;
endtask

// =============================================================================
// Per-mode sweep of the wake classes
// =============================================================================
// Every wake class against one controller setting. The cancel class raises
// the NPU wake a few free cycles before the calibrated request fall, one
// cycle earlier each try, until a handoff is still accepted with the wake
// already high at the pin.
task automatic aw_classes(input int mode, input int delay, input int lag, input int wake_at,
                          input string name);
  int    off_at;
  int    span;
  int    spent;
  int    src;
  int    idx;
  logic  accepted;
  logic  slept;
  logic  cancel_seen;
  string what;

  // Calibration with the normal controller: all-off to the request fall
  ccu_mode = CCU_NORMAL;
  ccu_stop_delay = 2;
  ccu_commit_lag = 0;
  prec_clear();
  pkg_all_off($sformatf("%s calibration", name), off_at);
  spent = 0;
  while (o_clk_req !== 1'b0 && spent < AW_FALL_WAIT) begin
    @(posedge clk_free);
    #1;
    spent++;
  end
  span = fcyc - off_at;
  check(o_clk_req === 1'b0, $sformatf("%s: calibration handoff accepted", name));
  measure($sformatf("%s_alloff_to_request_fall_cycles", name), span);
  pkg_raise(WS_DEV, DOM_NPU - DEV_BASE);
  pkg_wait_target(WS_DEV, DOM_NPU - DEV_BASE, 20000, spent);
  wait_cycles(8);
  pkg_drop_wakes();

  for (src = 0; src <= WS_CANCEL; src++) begin
    idx = (src == WS_IRQ) ? 6 : (src == WS_TIMER) ? 9 : (src == WS_EXT || src == WS_RESET) ? 0 :
        DOM_NPU - DEV_BASE;
    if (src == WS_CANCEL) begin
      cancel_seen = 1'b0;
      for (int k = 1; k <= 12 && !cancel_seen; k++) begin
        what = $sformatf("%s %s, %0d cycles before the fall", name, ws_name(src), k);
        aw_run(mode, delay, lag, src, idx, span - k, what, accepted, slept);
        cancel_seen = aw_cancel_hit;
      end
      check(cancel_seen, $sformatf("%s: a wake high before the request fall met an accepted handoff",
                                   name));
    end else begin
      what = $sformatf("%s %s", name, ws_name(src));
      aw_run(mode, delay, lag, src, idx, wake_at, what, accepted, slept);
    end
  end
endtask

task automatic aw_start(input string name, input int n_runs);
  wait_boot(name);
  pkg_setup();
  pk_kept_ok = 1'b1;
  if (!$test$plusargs("WATCHDOG=")) wd_limit = 40000 + 12000 * n_runs;
  aw_n_runs      = 0;
  aw_n_slept     = 0;
  aw_n_kept      = 0;
  aw_n_late_fall = 0;
endtask

task automatic aw_report(input string name);
  measure($sformatf("%s_runs", name), aw_n_runs);
  measure($sformatf("%s_slept", name), aw_n_slept);
  measure($sformatf("%s_kept", name), aw_n_kept);
  measure($sformatf("%s_ready_fell_after_new_request", name), aw_n_late_fall);
endtask

// =============================================================================
// Tests: pkg_ccu_normal, pkg_ccu_kept, pkg_ccu_late
// =============================================================================
// The normal controller drops ready two cycles after the fall, and every
// wake comes 72 cycles later. The kept controller never drops it, and the
// wake comes 200 cycles after the fall, well past the 11 of the clock
// confirmation, so a timeout would show. The late controller drops it 300
// cycles after the fall, with the wake at 150 (before the drop) and at 400
// (after it). The timer always wakes 150 ticks after its arm, so its late
// runs use a drop 40 cycles after the fall and one that never comes.
task automatic t_pkg_ccu_normal();
  aw_start("pkg_ccu_normal", 9);
  aw_classes(CCU_NORMAL, 2, 0, 72, "pkg_ccu_normal");
  check(aw_n_slept >= 6, "pkg_ccu_normal: every wake after the stop found a sleep");
  aw_report("pkg_ccu_normal");
endtask

task automatic t_pkg_ccu_kept();
  aw_start("pkg_ccu_kept", 9);
  aw_classes(CCU_NEVER, 2, 0, 200, "pkg_ccu_kept");
  check(aw_n_slept == 0 && aw_n_kept >= 7, $sformatf(
        "pkg_ccu_kept: every accepted handoff is refused with the clock kept (%0d of %0d)",
        aw_n_kept, aw_n_runs));
  aw_report("pkg_ccu_kept");
endtask

task automatic t_pkg_ccu_late();
  logic accepted;
  logic slept;
  aw_start("pkg_ccu_late", 18);
  aw_classes(CCU_LATE, 300, 0, 150, "pkg_ccu_late before the drop");
  aw_classes(CCU_LATE, 300, 0, 400, "pkg_ccu_late after the drop");
  aw_run(CCU_LATE, 40, 0, WS_TIMER, 9, 0, "pkg_ccu_late timer after an early drop", accepted,
         slept);
  check(slept, "pkg_ccu_late: the timer after an early drop finds a sleep");
  aw_run(CCU_LATE, 1000000, 0, WS_TIMER, 9, 0, "pkg_ccu_late timer before the drop", accepted,
         slept);
  check(accepted && !slept, "pkg_ccu_late: the timer before the drop refuses the handoff");
  aw_report("pkg_ccu_late");
endtask

// =============================================================================
// Test: pkg_ccu_late_race
// =============================================================================
// The ready drop 60 cycles after the request fall, met by a wake raised at
// every reference cycle from 10 before the drop to 2 after it, with a
// controller that gives the stop up when the request rises first and with
// controllers that finish it 1, 4 and 7 edges after the new request. The
// wake alternates between the NPU and core 6.
task automatic t_pkg_ccu_late_race();
  logic  accepted;
  logic  slept;
  int    lags    [4];
  int    src;
  int    idx;
  string what;
  lags[0] = 0;
  lags[1] = 1;
  lags[2] = 4;
  lags[3] = 7;
  aw_start("pkg_ccu_late_race", 52);
  for (int j = 0; j < 4; j++) begin
    for (int o = -10; o <= 2; o++) begin
      src  = ((o + j) % 2 == 0) ? WS_DEV : WS_IRQ;
      idx  = (src == WS_DEV) ? DOM_NPU - DEV_BASE : 6;
      what = $sformatf("pkg_ccu_late_race lag %0d wake %0d from the drop %s", lags[j], o,
                       ws_name(src));
      aw_run(CCU_LATE, 60, lags[j], src, idx, 60 + o, what, accepted, slept);
    end
  end
  aw_report("pkg_ccu_late_race");
  check(aw_n_slept > 0 && aw_n_kept > 0, "pkg_ccu_late_race: both sleep and kept outcomes reached");
  check(aw_n_late_fall > 0, "pkg_ccu_late_race: ready fell after a new request at least once");
endtask
