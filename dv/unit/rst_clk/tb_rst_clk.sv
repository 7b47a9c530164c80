// =============================================================================
// tb_rst_clk.sv : unit testbench of pnc_rst_clk
// =============================================================================

`timescale 1ns / 1ps

module tb_rst_clk;
  import pnc_pkg::*;

  // ===========================================================================
  // Configuration
  // ===========================================================================
  // The narrow instance reaches its wrap in about a thousand ticks. The
  // DR4 case of the 32-bit time base (now at max - 0xFF, deadlines max - 0xF
  // and 0x100) is scaled by a quarter for it.
  localparam int TB_N = 10;
  localparam int REF_PER_TICK = 24;
  localparam int LATENCY = N_CORE;
  localparam int RST_CYCLES = 8;
  localparam int WATCHDOG_NS = 400_000;

  localparam logic [TB_N-1:0] N_MAX = '1;
  localparam logic [TB_N-1:0] WRAP_NOW = N_MAX - 10'h03F;
  localparam logic [TB_N-1:0] WRAP_DL_A = N_MAX - 10'h003;
  localparam logic [TB_N-1:0] WRAP_DL_B = 10'h040;

  // ===========================================================================
  // Results
  // ===========================================================================
  int n_pass;
  int n_fail;
  int seed;

  task automatic check(input logic ok, input string what);
    if (ok === 1'b1) begin
      n_pass++;
    end else begin
      n_fail++;
      $display("%t FAIL %s", $time, what);
    end
  endtask

  // ===========================================================================
  // Clocks
  // ===========================================================================
  // i_clk rises at odd ns (2 ns period), i_ref_clk at 1.8 + 3k ns, so edges
  // never coincide. A tick lasts 36 control cycles. The control clock passes
  // a gate driven by the clock controller model.
  logic clk_src;
  logic clk_on;
  logic i_clk;
  logic i_ref_clk;

  initial begin
    clk_src = 1'b0;
    forever #1 clk_src = ~clk_src;
  end

  initial begin
    i_ref_clk = 1'b0;
    #0.3;
    forever #1.5 i_ref_clk = ~i_ref_clk;
  end

  assign i_clk = clk_src & clk_on;

  // ===========================================================================
  // Stimulus nets
  // ===========================================================================
  logic                              i_rst_n;
  logic                              i_ref_rst_n;
  logic [   N_CORE-1:0]              core_idle;
  logic [   N_CORE-1:0]              core_quiesce_ack;
  logic [   N_CORE-1:0]              core_irq;
  logic [N_CLUSTER-1:0][DIRTY_W-1:0] l2_dirty_gray;
  logic [N_CLUSTER-1:0]              l2_flush_done;
  logic [    N_DOM-1:0]              dom_save_ack;
  logic [    N_DOM-1:0]              dom_restore_ack;
  logic [    N_RET-1:0]              dom_ret_ack;
  logic [    N_DOM-1:0][  N_SEG-1:0] dom_seg_ack;
  logic [   N_RAIL-1:0]              rail_ack;
  logic [    N_PLL-1:0]              pll_lock;
  logic [    N_DEV-1:0]              dev_wake;
  logic                              ext_wake;
  logic [    N_DOM-1:0]              dom_clk_en_nxt;
  logic [    N_DOM-1:0]              dom_rst_n_nxt;
  logic                              pkg_req;
  logic [     TB_N-1:0]              pkg_deadline;
  logic [   TICK_W-1:0]              pkg_deadline_w;
  logic                              pkg_deadline_valid;
  logic                              pkg_cancel;
  logic                              finish_slept;
  logic                              pkg_slept;
  logic                              psel;
  logic                              clk_ready;

  // ===========================================================================
  // Outputs
  // ===========================================================================
  logic                              rst_n;
  logic                              rst_sw_n;
  logic [     TB_N-1:0]              now;
  logic                              now_valid;
  logic                              tick;
  logic                              aon_reset;
  logic [   N_CORE-1:0]              timer_fire;
  logic [   N_CORE-1:0]              timer_arm;
  logic [   N_CORE-1:0][   TB_N-1:0] timer_deadline;
  logic [   N_CORE-1:0]              core_idle_s;
  logic [   N_CORE-1:0]              core_quiesce_ack_s;
  logic [   N_CORE-1:0]              core_irq_s;
  logic [N_CLUSTER-1:0][DIRTY_W-1:0] l2_dirty_gray_s;
  logic [N_CLUSTER-1:0]              l2_flush_done_s;
  logic [    N_DOM-1:0]              dom_save_ack_s;
  logic [    N_DOM-1:0]              dom_restore_ack_s;
  logic [    N_RET-1:0]              dom_ret_ack_s;
  logic [    N_DOM-1:0][  N_SEG-1:0] dom_seg_ack_s;
  logic [   N_RAIL-1:0]              rail_ack_s;
  logic [    N_PLL-1:0]              pll_lock_s;
  logic [    N_DEV-1:0]              dev_wake_s;
  logic                              ext_wake_s;
  logic [    N_DOM-1:0]              dom_clk_en;
  logic [    N_DOM-1:0]              dom_rst_n;
  logic                              pkg_ack;
  logic                              pkg_wake;
  logic                              clk_req;

  // 32-bit instance
  logic                              rst_n_w;
  logic [   TICK_W-1:0]              now_w;
  logic                              now_valid_w;
  logic                              tick_w;
  logic                              aon_reset_w;
  logic [   N_CORE-1:0]              timer_fire_w;
  logic [   N_CORE-1:0]              timer_arm_w;
  logic [   N_CORE-1:0][ TICK_W-1:0] timer_deadline_w;
  logic                              clk_req_w;

  // ===========================================================================
  // Devices under test
  // ===========================================================================
  pnc_rst_clk #(
      .TB_W        (TB_N),
      .REF_PER_TICK(REF_PER_TICK)
  ) u_dut (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_ref_clk           (i_ref_clk),
      .i_ref_rst_n         (i_ref_rst_n),
      .o_rst_n             (rst_n),
      .o_rst_sw_n          (rst_sw_n),
      .o_now               (now),
      .o_now_valid         (now_valid),
      .o_tick              (tick),
      .o_aon_reset         (aon_reset),
      .i_timer_deadline    (timer_deadline),
      .i_timer_arm         (timer_arm),
      .o_timer_fire        (timer_fire),
      .i_core_idle         (core_idle),
      .i_core_quiesce_ack  (core_quiesce_ack),
      .i_core_irq          (core_irq),
      .i_l2_dirty_gray     (l2_dirty_gray),
      .i_l2_flush_done     (l2_flush_done),
      .i_dom_save_ack      (dom_save_ack),
      .i_dom_restore_ack   (dom_restore_ack),
      .i_dom_ret_ack       (dom_ret_ack),
      .i_dom_seg_ack       (dom_seg_ack),
      .i_rail_ack          (rail_ack),
      .i_pll_lock          (pll_lock),
      .i_dev_wake          (dev_wake),
      .i_ext_wake          (ext_wake),
      .o_core_idle_s       (core_idle_s),
      .o_core_quiesce_ack_s(core_quiesce_ack_s),
      .o_core_irq_s        (core_irq_s),
      .o_l2_dirty_gray_s   (l2_dirty_gray_s),
      .o_l2_flush_done_s   (l2_flush_done_s),
      .o_dom_save_ack_s    (dom_save_ack_s),
      .o_dom_restore_ack_s (dom_restore_ack_s),
      .o_dom_ret_ack_s     (dom_ret_ack_s),
      .o_dom_seg_ack_s     (dom_seg_ack_s),
      .o_rail_ack_s        (rail_ack_s),
      .o_pll_lock_s        (pll_lock_s),
      .o_dev_wake_s        (dev_wake_s),
      .o_ext_wake_s        (ext_wake_s),
      .i_dom_clk_en_nxt    (dom_clk_en_nxt),
      .i_dom_rst_n_nxt     (dom_rst_n_nxt),
      .o_dom_clk_en        (dom_clk_en),
      .o_dom_rst_n         (dom_rst_n),
      .i_pkg_sleep_req     (pkg_req),
      .i_pkg_deadline      (pkg_deadline),
      .i_pkg_deadline_valid(pkg_deadline_valid),
      .o_pkg_sleep_ack     (pkg_ack),
      .o_pkg_wake          (pkg_wake),
      .o_pkg_slept         (pkg_slept),
      .i_pkg_cancel        (pkg_cancel),
      .i_psel              (psel),
      .o_clk_req           (clk_req),
      .i_clk_ready         (clk_ready)
  );

  // Full-width instance on the same clocks, resets, wake sources and handoff.
  // Its clock request must match the narrow one.
  pnc_rst_clk u_dut_w (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_ref_clk           (i_ref_clk),
      .i_ref_rst_n         (i_ref_rst_n),
      .o_rst_n             (rst_n_w),
      .o_rst_sw_n          (),
      .o_now               (now_w),
      .o_now_valid         (now_valid_w),
      .o_tick              (tick_w),
      .o_aon_reset         (aon_reset_w),
      .i_timer_deadline    (timer_deadline_w),
      .i_timer_arm         (timer_arm_w),
      .o_timer_fire        (timer_fire_w),
      .i_core_idle         (core_idle),
      .i_core_quiesce_ack  (core_quiesce_ack),
      .i_core_irq          (core_irq),
      .i_l2_dirty_gray     (l2_dirty_gray),
      .i_l2_flush_done     (l2_flush_done),
      .i_dom_save_ack      (dom_save_ack),
      .i_dom_restore_ack   (dom_restore_ack),
      .i_dom_ret_ack       (dom_ret_ack),
      .i_dom_seg_ack       (dom_seg_ack),
      .i_rail_ack          (rail_ack),
      .i_pll_lock          (pll_lock),
      .i_dev_wake          (dev_wake),
      .i_ext_wake          (ext_wake),
      .o_core_idle_s       (),
      .o_core_quiesce_ack_s(),
      .o_core_irq_s        (),
      .o_l2_dirty_gray_s   (),
      .o_l2_flush_done_s   (),
      .o_dom_save_ack_s    (),
      .o_dom_restore_ack_s (),
      .o_dom_ret_ack_s     (),
      .o_dom_seg_ack_s     (),
      .o_rail_ack_s        (),
      .o_pll_lock_s        (),
      .o_dev_wake_s        (),
      .o_ext_wake_s        (),
      .i_dom_clk_en_nxt    (dom_clk_en_nxt),
      .i_dom_rst_n_nxt     (dom_rst_n_nxt),
      .o_dom_clk_en        (),
      .o_dom_rst_n         (),
      .i_pkg_sleep_req     (pkg_req),
      .i_pkg_deadline      (pkg_deadline_w),
      .i_pkg_deadline_valid(pkg_deadline_valid),
      .o_pkg_sleep_ack     (),
      .o_pkg_wake          (),
      .o_pkg_slept         (),
      .i_pkg_cancel        (pkg_cancel),
      .i_psel              (psel),
      .o_clk_req           (clk_req_w),
      .i_clk_ready         (clk_ready)
  );

  // ===========================================================================
  // Reference model of the time base
  // ===========================================================================
  // The count after reference edge E0 + n is n / 24, where E0 is the edge at
  // which the two-flop reset synchronizer releases.
  logic            [1:0] m_ref_sync;
  longint unsigned       m_edges;
  longint unsigned       m_count;
  longint unsigned       m_ref_cycles;

  initial begin
    m_ref_sync   = 2'b00;
    m_edges      = 0;
    m_count      = 0;
    m_ref_cycles = 0;
  end

  always @(posedge i_ref_clk) begin
    m_ref_cycles++;
    if (!m_ref_sync[1]) begin
      m_edges = 0;
    end else begin
      m_edges = m_edges + 1;
    end
    m_ref_sync = {m_ref_sync[0], i_ref_rst_n};
    m_count    = m_edges / REF_PER_TICK;
  end

  // Crossing: o_now shows the count sampled at the i_clk edge two before
  longint unsigned m_pipe[3];

  initial begin
    for (int i = 0; i < 3; i++) begin
      m_pipe[i] = 0;
    end
  end

  always @(posedge i_clk) begin
    m_pipe[2] <= m_pipe[1];
    m_pipe[1] <= m_pipe[0];
    m_pipe[0] <= m_count;
  end

  logic [  TB_N-1:0] exp_now;
  logic [TICK_W-1:0] exp_now_w;

  assign exp_now   = m_pipe[2][TB_N-1:0];
  assign exp_now_w = m_pipe[2][TICK_W-1:0];

  // ===========================================================================
  // Wake timer models and checkers
  // ===========================================================================
  tb_rst_clk_timers #(
      .TB_W   (TB_N),
      .LATENCY(LATENCY)
  ) u_timers (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_now_exp  (exp_now),
      .i_now_valid(now_valid),
      .i_aon_reset(aon_reset),
      .i_fire     (timer_fire),
      .o_arm      (timer_arm),
      .o_deadline (timer_deadline)
  );

  tb_rst_clk_timers #(
      .TB_W   (TICK_W),
      .LATENCY(LATENCY)
  ) u_timers_w (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n_w),
      .i_now_exp  (exp_now_w),
      .i_now_valid(now_valid_w),
      .i_aon_reset(aon_reset_w),
      .i_fire     (timer_fire_w),
      .o_arm      (timer_arm_w),
      .o_deadline (timer_deadline_w)
  );

  // ===========================================================================
  // SoC clock controller model
  // ===========================================================================
  // Decides 30 ns after the request falls. A request that is high again by
  // then keeps the clock running. Otherwise the mode applies:
  //   CCU_NORMAL stops the clock at once,
  //   CCU_KEEP   never stops it,
  //   CCU_LATE   begins the stop, waits for the request to rise again and
  //              completes the stop late_edges reference edges later,
  //   CCU_RACE   begins the stop and completes it race_lag ns later.
  // A stop drops ready 2 ns after the clock. The clock restarts 40 ns after
  // the request rises, or after the stop when it is already high, and ready
  // rises ready_delay ns later. At power-on the clock starts 200 ns after
  // the request, later than the release of the control reset pin.
  localparam int CCU_NORMAL = 0;
  localparam int CCU_KEEP = 1;
  localparam int CCU_LATE = 2;
  localparam int CCU_RACE = 3;

  int clk_edges;
  int ready_delay;
  int clk_edges_since_ready;
  int rst_low_edges_since_ready;
  int ccu_mode;
  int late_edges;
  int race_lag;
  int clk_stops;

  task automatic ccu_stop();
    @(negedge clk_src);
    clk_on = 1'b0;
    clk_stops++;
    #2 clk_ready = 1'b0;
    wait (clk_req === 1'b1);
    #40;
    @(negedge clk_src);
    clk_on = 1'b1;
    #(ready_delay) clk_ready = 1'b1;
  endtask

  initial begin
    clk_on      = 1'b0;
    clk_ready   = 1'b0;
    ready_delay = 10;
    ccu_mode    = CCU_NORMAL;
    late_edges  = 0;
    race_lag    = 6;
    clk_stops   = 0;
    wait (clk_req === 1'b1);
    #200;
    @(negedge clk_src);
    clk_on = 1'b1;
    #10 clk_ready = 1'b1;
    forever begin
      @(negedge clk_req);
      #30;
      if (clk_req === 1'b1 || ccu_mode == CCU_KEEP) begin
        wait (clk_req === 1'b1);
      end else if (ccu_mode == CCU_LATE) begin
        wait (clk_req === 1'b1);
        repeat (late_edges) @(posedge i_ref_clk);
        ccu_stop();
      end else if (ccu_mode == CCU_RACE) begin
        #(race_lag);
        ccu_stop();
      end else begin
        ccu_stop();
      end
    end
  end

  initial begin
    clk_edges                 = 0;
    clk_edges_since_ready     = 0;
    rst_low_edges_since_ready = 0;
  end

  always @(posedge clk_ready) begin
    clk_edges_since_ready     = 0;
    rst_low_edges_since_ready = 0;
  end

  always @(posedge i_clk) begin
    clk_edges++;
    clk_edges_since_ready++;
    if (!rst_n) begin
      rst_low_edges_since_ready++;
    end
  end

  // ===========================================================================
  // Monitors
  // ===========================================================================
  int                           mon_errors;
  int                           aon_pulses;
  int                           aon_pulses_w;
  int                           pkg_wakes;
  int                           ticks;
  int                           tick_gap;
  int                           tick_gap_min;
  int                           tick_gap_max;
  int                           rst_low_samples;
  int                           rst_low_run;

  logic            [  TB_N-1:0] prev_now;
  logic                         prev_valid;
  longint unsigned              prev_exp;
  logic            [TICK_W-1:0] prev_now_w;
  logic                         prev_valid_w;

  task automatic mon_error(input string what);
    mon_errors++;
    if (mon_errors < 20) begin
      $display("%t MONITOR ERROR %s", $time, what);
    end
  endtask

  // The always-on acknowledge never rises on a stopped clock, and a wake
  // never meets a low clock request for more than three reference edges
  int wake_low_edges;
  int ack_stopped;

  always @(posedge i_ref_clk) begin
    if (u_dut.u_aon.o_pkg_sleep_ack === 1'b1 && clk_on !== 1'b1) begin
      ack_stopped++;
      mon_error("always-on acknowledge high while the control clock is stopped");
    end
    if (clk_req === 1'b0 && (core_irq != '0 || dev_wake != '0 || ext_wake || psel || pkg_cancel))
    begin
      wake_low_edges++;
      if (wake_low_edges == 4) begin
        mon_error("wake source high with o_clk_req low for more than three reference edges");
      end
    end else begin
      wake_low_edges = 0;
    end
  end

  initial begin
    wake_low_edges  = 0;
    ack_stopped     = 0;
    mon_errors      = 0;
    aon_pulses      = 0;
    aon_pulses_w    = 0;
    pkg_wakes       = 0;
    ticks           = 0;
    tick_gap        = 0;
    tick_gap_min    = 1 << 30;
    tick_gap_max    = 0;
    rst_low_samples = 0;
    rst_low_run     = 0;
    prev_now        = '0;
    prev_valid      = 1'b0;
    prev_exp        = 0;
    prev_now_w      = '0;
    prev_valid_w    = 1'b0;
  end

  // Time base, tick and pulses, sampled in the middle of each cycle
  always @(negedge i_clk) begin
    if (rst_n === 1'b1) begin
      if (now_valid && now !== exp_now) begin
        mon_error($sformatf("o_now %h expected %h", now, exp_now));
      end
      if (tick !== (now_valid && prev_valid && m_pipe[2] != prev_exp)) begin
        mon_error($sformatf("o_tick %b with now %h previous %h", tick, now, prev_now));
      end
      if (tick && !now_valid) begin
        mon_error("o_tick while o_now_valid is low");
      end
      if (aon_reset) begin
        aon_pulses++;
        if (now_valid) begin
          mon_error("o_aon_reset while o_now_valid is high");
        end
      end
      if (pkg_wake) begin
        pkg_wakes++;
      end
      if (tick) begin
        ticks++;
        if (tick_gap > 0) begin
          tick_gap_min = (tick_gap < tick_gap_min) ? tick_gap : tick_gap_min;
          tick_gap_max = (tick_gap > tick_gap_max) ? tick_gap : tick_gap_max;
        end
        tick_gap = 1;
      end else if (tick_gap > 0) begin
        tick_gap++;
      end
    end
    if (rst_n_w === 1'b1) begin
      if (now_valid_w && now_w !== exp_now_w) begin
        mon_error($sformatf("32-bit o_now %h expected %h", now_w, exp_now_w));
      end
      if (tick_w !== (now_valid_w && prev_valid_w && m_pipe[2] != prev_exp)) begin
        mon_error("32-bit o_tick");
      end
      if (aon_reset_w) begin
        aon_pulses_w++;
      end
    end
    prev_now     = now;
    prev_valid   = now_valid;
    prev_now_w   = now_w;
    prev_valid_w = now_valid_w;
    prev_exp     = m_pipe[2];
  end

  // Switch reset lags by two edges and releases together with o_rst_n
  logic [N_DOM-1:0] exp_clk_en;
  logic [N_DOM-1:0] exp_rst_n;

  always @(posedge i_ref_clk) begin
    if (m_ref_cycles > 4 && clk_req_w !== clk_req) begin
      mon_error("clock requests of the two instances differ");
    end
  end

  always @(posedge i_clk) begin
    if (rst_n === 1'b0) begin
      rst_low_run++;
      rst_low_samples++;
    end else begin
      rst_low_run = 0;
    end
    if (clk_edges > 3 && rst_sw_n !== !(rst_low_run >= 3)) begin
      mon_error($sformatf("o_rst_sw_n %b after %0d low samples of o_rst_n", rst_sw_n, rst_low_run));
    end
    exp_clk_en <= (rst_n === 1'b1) ? dom_clk_en_nxt : '0;
    exp_rst_n  <= (rst_n === 1'b1) ? dom_rst_n_nxt : '0;
  end

  always @(negedge i_clk) begin
    if (clk_edges > 1 && (dom_clk_en !== exp_clk_en || dom_rst_n !== exp_rst_n)) begin
      mon_error($sformatf(
                "domain outputs %h/%h expected %h/%h", dom_clk_en, dom_rst_n, exp_clk_en, exp_rst_n
                ));
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================
  task automatic wait_ref(input int n);
    repeat (n) @(posedge i_ref_clk);
    #0.1;
  endtask

  task automatic wait_clk(input int n);
    repeat (n) @(posedge i_clk);
    #0.1;
  endtask

  function automatic logic [TB_N-1:0] model_now();
    return m_count[TB_N-1:0];
  endfunction

  // Random traffic on the narrow timers, away from the ones a test owns
  logic traffic_on;
  int   traffic_arms;

  initial begin
    traffic_on   = 1'b0;
    traffic_arms = 0;
  end

  always begin : traffic
    int t;
    int offset;
    @(posedge i_clk);
    if (traffic_on && rst_n && now_valid && ($urandom % 64) == 0) begin
      t      = 4 + ($urandom % 10);
      offset = int'($urandom % 48) - 16;
      if (!timer_arm[t]) begin
        u_timers.arm(t, exp_now + TB_N'(offset));
        traffic_arms++;
      end else if (($urandom % 4) == 0) begin
        u_timers.set_deadline(t, exp_now + TB_N'(offset));
      end else if (($urandom % 8) == 0) begin
        u_timers.disarm(t);
      end
    end
  end

  // ===========================================================================
  // Tests
  // ===========================================================================
  // Asynchronous inputs change away from i_clk edges, then the bank output
  // must equal the pin value sampled two edges earlier.
  task automatic test_sync_bank();
    logic [N_CORE-1:0] want;
    int                errors;
    errors = 0;
    for (int n = 0; n < 200; n++) begin
      @(negedge clk_src);
      #0.3;
      core_idle        = N_CORE'($urandom);
      core_quiesce_ack = N_CORE'($urandom);
      l2_dirty_gray    = {$urandom, $urandom, $urandom};
      l2_flush_done    = N_CLUSTER'($urandom);
      dom_save_ack     = N_DOM'($urandom);
      dom_restore_ack  = N_DOM'($urandom);
      dom_ret_ack      = N_RET'($urandom);
      dom_seg_ack      = {$urandom, $urandom, $urandom, $urandom};
      rail_ack         = N_RAIL'($urandom);
      pll_lock         = N_PLL'($urandom);
      core_irq         = N_CORE'($urandom);
      dev_wake         = N_DEV'($urandom);
      ext_wake         = 1'($urandom);
      want             = core_idle;
      @(posedge i_clk);
      #0.1;
      if (core_idle_s === want) begin
        errors++;
      end
      @(posedge i_clk);
      #0.1;
      if (core_idle_s !== core_idle || core_quiesce_ack_s !== core_quiesce_ack ||
          l2_dirty_gray_s !== l2_dirty_gray || l2_flush_done_s !== l2_flush_done ||
          dom_save_ack_s !== dom_save_ack || dom_restore_ack_s !== dom_restore_ack ||
          dom_ret_ack_s !== dom_ret_ack ||
          dom_seg_ack_s !== dom_seg_ack || rail_ack_s !== rail_ack ||
          pll_lock_s !== pll_lock || dev_wake_s !== dev_wake || ext_wake_s !== ext_wake ||
          core_irq_s !== core_irq) begin
        errors += 1000;
      end
    end
    check(errors < 1000, "synchronizer bank outputs equal the pins after two edges");
    check(errors < 200, "synchronizer bank outputs do not follow the pins after one edge");
    core_idle        = '0;
    core_quiesce_ack = '0;
    l2_dirty_gray    = '0;
    l2_flush_done    = '0;
    dom_save_ack     = '0;
    dom_restore_ack  = '0;
    dom_ret_ack      = '0;
    dom_seg_ack      = '0;
    rail_ack         = '0;
    pll_lock         = '0;
    core_irq         = '0;
    dev_wake         = '0;
    ext_wake         = 1'b0;
  endtask

  // Ticks arrive every 24 reference cycles and o_now follows the model
  task automatic test_tick_rate();
    int              t0;
    longint unsigned c0;
    int              ticks_seen;
    wait_ref(1);
    t0           = ticks;
    c0           = m_count;
    tick_gap_min = 1 << 30;
    tick_gap_max = 0;
    wait_ref(REF_PER_TICK * 100);
    ticks_seen = ticks - t0;
    check(ticks_seen >= 99 && ticks_seen <= 101, $sformatf(
          "100 ticks in 2400 reference cycles (seen %0d)", ticks_seen));
    check(m_count - c0 == 100, "model advanced 100 ticks");
    // 24 reference cycles of 3 ns are 36 cycles of 2 ns
    check(tick_gap_min == 36 && tick_gap_max == 36, $sformatf(
          "tick spacing 36 control cycles (seen %0d to %0d)", tick_gap_min, tick_gap_max));
  endtask

  // o_now takes a new count at the third i_clk edge after the reference edge
  task automatic test_crossing_latency();
    longint unsigned            c0;
    logic            [TB_N-1:0] old_now;
    int                         edges;
    c0 = m_count;
    while (m_count == c0) begin
      @(posedge i_ref_clk);
      #0.1;
    end
    old_now = TB_N'(c0);
    edges   = 0;
    while (now == old_now && edges < 10) begin
      @(posedge i_clk);
      #0.1;
      edges++;
    end
    check(edges == 3, $sformatf("crossing latency 3 i_clk edges (seen %0d)", edges));
    check(now == TB_N'(c0 + 1), "crossed value is the new count");
    check(tick === 1'b1, "o_tick in the first cycle of the new value");
    @(posedge i_clk);
    #0.1;
    check(tick === 1'b0, "o_tick lasts one cycle");
  endtask

  // Domain clock-enable and reset flops follow their next values
  task automatic test_dom_flops();
    for (int n = 0; n < 20; n++) begin
      @(posedge i_clk);
      dom_clk_en_nxt <= N_DOM'($urandom);
      dom_rst_n_nxt  <= N_DOM'($urandom);
    end
    wait_clk(2);
    check(dom_clk_en !== '0 || dom_rst_n !== '0, "domain flops carry values");
  endtask

  // Deadlines either side of half the range on the 32-bit time base
  task automatic test_timers_wide();
    logic [TICK_W-1:0] base;
    int                f0;
    int                f1;
    int                f2;
    base = exp_now_w;
    f0   = u_timers_w.fire_count[0];
    f1   = u_timers_w.fire_count[1];
    f2   = u_timers_w.fire_count[2];
    // 2^31 - 1 ahead is in the future, 2^31 behind reads as ahead, 2^31 - 16
    // behind is in the past (a tick may pass while arming)
    u_timers_w.arm(0, base + 32'h7FFF_FFFF);
    u_timers_w.arm(1, base - 32'h8000_0000);
    u_timers_w.arm(2, base - 32'h7FFF_FFF0);
    wait_clk(40);
    check(u_timers_w.fire_count[0] == f0, "32-bit deadline 2^31-1 ahead does not fire");
    check(u_timers_w.fire_count[1] == f1, "32-bit deadline 2^31 behind does not fire");
    check(u_timers_w.fire_count[2] == f2 + 1, "32-bit deadline 2^31-16 behind fires");
    u_timers_w.disarm(0);
    u_timers_w.disarm(1);
    // Near deadlines fire on their tick
    base = exp_now_w;
    u_timers_w.arm(3, base + 2);
    u_timers_w.arm(4, base + 5);
    wait_ref(REF_PER_TICK * 7);
    check(u_timers_w.fire_count[3] == 1 && u_timers_w.fire_now[3] == base + 2,
          "32-bit timer fires at its deadline");
    check(u_timers_w.fire_count[4] == 1 && u_timers_w.fire_now[4] == base + 5,
          "32-bit timer fires at its deadline, second");
  endtask

  // DR4 case on the narrow time base: deadlines either side of the wrap
  task automatic test_wrap();
    int fa;
    int fb;
    int fc;
    traffic_on = 1'b1;
    while (model_now() != WRAP_NOW - 2) begin
      @(posedge i_ref_clk);
      #0.1;
    end
    fa = u_timers.fire_count[0];
    fb = u_timers.fire_count[1];
    fc = u_timers.fire_count[2];
    u_timers.arm(0, WRAP_DL_A);
    u_timers.arm(1, WRAP_DL_B);
    u_timers.arm(2, WRAP_NOW - 1);  // one tick behind once now reaches WRAP_NOW
    u_timers.arm(15, WRAP_DL_A + 1);
    while (exp_now != WRAP_NOW) begin
      @(posedge i_clk);
    end
    wait_clk(LATENCY + 2);
    check(u_timers.fire_count[2] == fc + 1, "deadline one tick behind now has fired");
    check(u_timers.fire_count[0] == fa && u_timers.fire_count[1] == fb,
          "deadlines max-3 and 0x40 pending at now = max-0x3F");
    while (exp_now != WRAP_DL_A + 2) begin
      @(posedge i_clk);
    end
    check(u_timers.fire_count[0] == fa + 1 && u_timers.fire_now[0] == WRAP_DL_A, $sformatf(
          "deadline max-3 fires at its tick (at %h)", u_timers.fire_now[0]));
    check(u_timers.fire_count[1] == fb, "deadline 0x40 still pending before the wrap");
    check(u_timers.fire_count[15] == 1 && u_timers.fire_now[15] == WRAP_DL_A + 1,
          "slowly cleared timer fires once");
    // Package deadline across the wrap
    handoff_deadline_wake(6);
    while (exp_now != WRAP_DL_B + 1) begin
      @(posedge i_clk);
    end
    check(u_timers.fire_count[1] == fb + 1 && u_timers.fire_now[1] == WRAP_DL_B, $sformatf(
          "deadline 0x40 fires after the wrap (at %h)", u_timers.fire_now[1]));
    traffic_on = 1'b0;
  endtask

  // Control reset alone in mid-traffic
  task automatic test_ctl_reset_alone();
    int   aon0;
    int   edges;
    int   f5;
    logic valid_first;
    traffic_on = 1'b1;
    u_timers.arm(3, exp_now + 300);
    wait_clk(50);
    aon0 = aon_pulses;
    // Acknowledges left high across the reset must show in the first cycle
    #0.3;
    dom_seg_ack   = {$urandom, $urandom, $urandom, $urandom};
    dom_ret_ack   = N_RET'($urandom);
    l2_dirty_gray = {$urandom, $urandom, $urandom};
    core_idle     = N_CORE'($urandom);

    @(posedge i_clk);
    #0.4;
    i_rst_n = 1'b0;
    #0.1;
    check(rst_n === 1'b0 && rst_n_w === 1'b0, "o_rst_n asserts at once");
    #3.5;
    i_rst_n = 1'b1;
    wait_ref(3);
    check(rst_n === 1'b0, "o_rst_n held until the always-on part releases it");
    edges = 0;
    while (rst_n !== 1'b1 && edges < 20) begin
      @(posedge i_clk);
      #0.1;
      edges++;
    end
    check(edges == RST_CYCLES, $sformatf("o_rst_n rises at the 8th edge after release (%0d)", edges
          ));
    check(rst_sw_n === 1'b1, "o_rst_sw_n releases with o_rst_n");
    check(timer_arm == '0, "register model lost its arm bits");

    // First cycle after reset: time still valid and a due timer is served
    @(negedge i_clk);
    valid_first = now_valid;
    check(valid_first === 1'b1 && now == exp_now,
          "o_now valid and continuous in the first cycle after the control reset");
    check(
        dom_seg_ack_s === dom_seg_ack && l2_dirty_gray_s === l2_dirty_gray &&
          core_idle_s === core_idle && dom_ret_ack_s === dom_ret_ack,
        "synchronized inputs live in the first cycle after reset");
    dom_seg_ack   = '0;
    dom_ret_ack   = '0;
    l2_dirty_gray = '0;
    core_idle     = '0;
    f5            = u_timers.fire_count[5];
    u_timers.arm(5, exp_now - 3);
    wait_clk(LATENCY + 2);
    check(u_timers.fire_count[5] == f5 + 1, "timer armed in the first cycle after reset fires");
    check(aon_pulses == aon0, "no o_aon_reset pulse at a control reset alone");
    wait_ref(REF_PER_TICK * 3);
    traffic_on = 1'b0;
  endtask

  // Handoff with a wake source high: refused, acknowledged, clock kept
  task automatic handoff_refused(input string why);
    int w0;
    int clk_req_low;
    int ack_edges;
    w0          = pkg_wakes;
    clk_req_low = 0;
    @(posedge i_clk);
    pkg_req <= 1'b1;
    #0.1;
    ack_edges = 0;
    while (u_dut.u_aon.o_pkg_sleep_ack !== 1'b1 && ack_edges < 10) begin
      @(posedge i_ref_clk);
      #0.1;
      ack_edges++;
      if (clk_req !== 1'b1) clk_req_low++;
    end
    check(ack_edges == 3, {"refusal acknowledged at the 3rd reference edge: ", why});
    for (int n = 0; n < 100 && pkg_ack !== 1'b1; n++) begin
      @(posedge i_ref_clk);
      if (clk_req !== 1'b1) clk_req_low++;
    end
    check(pkg_ack === 1'b1, {"handoff acknowledged when refused: ", why});
    check(pkg_slept === 1'b0, {"slept flag low during a refused acknowledge: ", why});
    check(clk_req_low == 0, {"clock request kept high when refused: ", why});
    @(posedge i_clk);
    pkg_req <= 1'b0;
    wait_clk(2);
    check(pkg_wakes == w0 + 1, {"one o_pkg_wake when refused: ", why});
    while (pkg_ack === 1'b1) begin
      @(posedge i_clk);
    end
    wait_clk(4);
  endtask

  // Raise the request, check that o_clk_req falls at the third reference
  // edge and wait for the clock controller to stop the clock
  task automatic handoff_accept();
    int falls_at;
    @(posedge i_clk);
    pkg_req <= 1'b1;
    #0.1;
    falls_at = 0;
    for (int n = 1; n <= 4; n++) begin
      @(posedge i_ref_clk);
      #0.1;
      if (clk_req === 1'b0 && falls_at == 0) falls_at = n;
    end
    check(falls_at == 3, $sformatf("o_clk_req falls at the 3rd reference edge (%0d)", falls_at));
    wait (clk_ready === 1'b0);
  endtask

  // After a wake: clock back, acknowledge, one o_pkg_wake, request released
  task automatic handoff_finish(input string why);
    int w0;
    int ack_edges;
    int wake_edges;
    w0 = pkg_wakes;
    wait (clk_ready === 1'b1);
    // The always-on acknowledge rises at the third reference edge after ready
    ack_edges = 0;
    while (u_dut.u_aon.o_pkg_sleep_ack !== 1'b1 && ack_edges < 10) begin
      @(posedge i_ref_clk);
      #0.1;
      ack_edges++;
    end
    check(ack_edges == 3, {"acknowledge at the 3rd reference edge after ready: ", why});
    wake_edges = 0;
    while (pkg_wake !== 1'b1 && wake_edges < 10) begin
      @(posedge i_clk);
      #0.1;
      wake_edges++;
    end
    check(wake_edges == 3, {"o_pkg_wake at the 3rd i_clk edge after the acknowledge: ", why});
    check(pkg_slept === finish_slept, {"slept flag with o_pkg_wake: ", why});
    @(posedge i_clk);
    #0.1;
    check(pkg_wake === 1'b0, {"o_pkg_wake lasts one cycle: ", why});
    pkg_req <= 1'b0;
    while (pkg_ack === 1'b1) begin
      @(posedge i_clk);
    end
    wait_clk(4);
    check(pkg_wakes == w0 + 1, {"exactly one o_pkg_wake: ", why});
  endtask

  // Count reference edges until o_clk_req is high
  task automatic expect_clk_req_rise(input int edges_exp, input string why);
    int edges;
    edges = 0;
    while (clk_req !== 1'b1 && edges < 100) begin
      @(posedge i_ref_clk);
      #0.1;
      edges++;
    end
    check(edges == edges_exp, $sformatf(
          "o_clk_req rises after %0d reference edges (%0d): %s", edges_exp, edges, why));
  endtask

  // Accept with a deadline some ticks ahead, wake by the deadline
  task automatic handoff_deadline_wake(input int ahead);
    logic [TB_N-1:0] deadline;
    int              early;
    deadline           = model_now() + TB_N'(ahead);
    pkg_deadline       = deadline;
    pkg_deadline_w     = TICK_W'(m_count + longint'(ahead));
    pkg_deadline_valid = 1'b1;
    handoff_accept();
    early = 0;
    while (model_now() != deadline) begin
      @(posedge i_ref_clk);
      #0.1;
      if (clk_req !== 1'b0) early++;
    end
    check(early == 0, $sformatf("no wake before the deadline %h", deadline));
    expect_clk_req_rise(1, "deadline");
    handoff_finish("deadline");
    pkg_deadline_valid = 1'b0;
    wait_ref(4);
  endtask

  task automatic test_package_sleep();
    int e0;

    // Refusals
    ext_wake = 1'b1;
    wait_ref(3);
    handoff_refused("external wake");
    ext_wake = 1'b0;
    psel     = 1'b1;
    wait_ref(3);
    handoff_refused("APB select");
    psel       = 1'b0;
    pkg_cancel = 1'b1;
    wait_ref(3);
    handoff_refused("control-domain cancel");
    pkg_cancel         = 1'b0;
    pkg_deadline_valid = 1'b1;
    pkg_deadline       = model_now() - 1;
    pkg_deadline_w     = TICK_W'(m_count - 1);
    wait_ref(3);
    handoff_refused("deadline already reached");
    pkg_deadline_valid = 1'b0;
    wait_ref(3);

    // Accept, sleep, wake by a core interrupt
    handoff_accept();
    e0 = clk_edges;
    wait_ref(40);
    check(clk_edges == e0, "control clock stopped in package sleep");
    check(clk_req === 1'b0, "clock request stays low in package sleep");
    @(posedge i_ref_clk);
    #1.0;
    core_irq[5] = 1'b1;
    expect_clk_req_rise(3, "core interrupt");
    handoff_finish("core interrupt");
    core_irq[5] = 1'b0;
    wait_ref(4);

    // Accept, wake by APB select
    handoff_accept();
    wait_ref(10);
    @(posedge i_ref_clk);
    #1.0;
    psel = 1'b1;
    expect_clk_req_rise(3, "APB select");
    handoff_finish("APB select");
    psel = 1'b0;
    wait_ref(4);

    // Accept, wake by the control-domain cancel, raised as the clock stops
    handoff_accept();
    @(posedge i_ref_clk);
    #1.0;
    pkg_cancel = 1'b1;
    expect_clk_req_rise(3, "cancel");
    handoff_finish("cancel");
    pkg_cancel = 1'b0;
    wait_ref(4);

    handoff_deadline_wake(6);

    // A wake ahead of the controller's decision raises the request at once,
    // so the controller keeps the clock and the handoff reads as refused
    @(posedge i_clk);
    pkg_req <= 1'b1;
    while (clk_req !== 1'b0) begin
      @(posedge i_ref_clk);
    end
    #1.0;
    dev_wake[2] = 1'b1;
    expect_clk_req_rise(3, "device wake before the clock stops");
    check(clk_ready === 1'b1, "ready still high when the request rises again");
    finish_kept("early device wake", 1'b1);
    dev_wake[2] = 1'b0;
    wait_ref(4);
  endtask

  // Control reset pulse while the package sleeps with no wake pending
  task automatic test_ctl_reset_in_sleep();
    int aon0;
    int w0;
    int first_edge_rst;
    dom_clk_en_nxt <= '1;
    dom_rst_n_nxt  <= '1;
    wait_clk(3);
    aon0 = aon_pulses;
    handoff_accept();
    wait_ref(10);
    check(dom_clk_en === '1, "domain clock enables held while the clock is stopped");
    w0 = pkg_wakes;

    // A pulse far shorter than a reference cycle, between reference edges
    @(posedge i_ref_clk);
    #0.5;
    i_rst_n = 1'b0;
    #0.1;
    check(rst_n === 1'b0, "o_rst_n asserts at once with the control clock stopped");
    #0.9;
    i_rst_n = 1'b1;
    // Ready rises with the clock, and the request from before the reset
    // falls late, so the always-on part sees ready first
    ready_delay = 0;
    expect_clk_req_rise(1, "control reset in package sleep");

    // The first control edge after the restart already sees the reset
    @(posedge i_clk);
    first_edge_rst = rst_n;
    #0.1;
    check(first_edge_rst == 0, "o_rst_n low at the first edge after the clock restarts");
    check(dom_clk_en === '0 && dom_rst_n === '0, "domain outputs off after the first edge");
    repeat (12) @(posedge i_clk);
    pkg_req <= 1'b0;
    ready_delay = 10;

    wait (rst_n === 1'b1);
    #0.1;
    check(rst_low_edges_since_ready >= RST_CYCLES, $sformatf(
          "o_rst_n low for %0d edges after i_clk_ready (at least 8)", rst_low_edges_since_ready));
    check(pkg_ack === 1'b0 && pkg_wakes == w0,
          "no acknowledge or wake pulse after the control reset");
    check(u_dut.u_aon.state_r == 3'd0, "always-on part back in RUN");

    // Boot: a request in the first cycle after reset is served
    handoff_accept();
    wait_ref(5);
    ext_wake = 1'b1;
    expect_clk_req_rise(3, "external wake after boot");
    handoff_finish("after control reset");
    ext_wake = 1'b0;
    check(aon_pulses == aon0, "no o_aon_reset pulse at a control reset in sleep");
    dom_clk_en_nxt <= '0;
    dom_rst_n_nxt  <= '0;
    wait_ref(4);
  endtask

  // Always-on reset alone in mid-traffic
  task automatic test_aon_reset_alone();
    int aon0;
    int aon0_w;
    int fa0;
    int rst0;
    int edges;
    int drop_edges;
    int f_far;
    int f_far_w;
    traffic_on = 1'b1;
    wait_ref(REF_PER_TICK * 2);
    u_timers.arm(3, exp_now + 200);
    u_timers_w.arm(6, exp_now_w + 200);
    wait_clk(20);
    aon0    = aon_pulses;
    aon0_w  = aon_pulses_w;
    fa0     = u_timers.fire_all_events;
    rst0    = rst_low_samples;
    f_far   = u_timers.fire_count[3];
    f_far_w = u_timers_w.fire_count[6];

    @(posedge i_ref_clk);
    #0.5;
    i_ref_rst_n = 1'b0;
    // Flops reset at the 3rd edge, validity falls two control edges later
    wait_ref(3);
    check(u_dut.u_aon.gray_r == '0, "time base cleared at the 3rd reference edge");
    drop_edges = 0;
    while (now_valid !== 1'b0 && drop_edges < 10) begin
      @(posedge i_clk);
      #0.1;
      drop_edges++;
    end
    check(drop_edges == 2, $sformatf("o_now_valid falls 2 edges after the restart (%0d)", drop_edges
          ));
    // Armed while the time base is invalid; due against the restarted count,
    // so it may fire only once o_now_valid is back
    while (aon_pulses == aon0) begin
      @(negedge i_clk);
    end
    u_timers.arm(2, 10'h3F0);
    wait_ref(8);
    check(now_valid === 1'b0, "o_now_valid low while the always-on reset is held");
    i_ref_rst_n = 1'b1;
    wait (u_dut.u_aon.o_restart === 1'b0);
    edges = 0;
    while (now_valid !== 1'b1 && edges < 400) begin
      @(posedge i_clk);
      #0.1;
      edges++;
    end
    check(edges == 3, $sformatf("o_now_valid rises 3 edges after the flag falls (%0d)", edges));
    check(aon_pulses == aon0 + 1 && aon_pulses_w == aon0_w + 1, "one o_aon_reset pulse");
    check(u_timers.fire_all_events == fa0 + 1, "timers fired with the o_aon_reset pulse");
    check(u_timers.fire_count[3] == f_far + 1, "far timer fires early at the always-on reset");
    check(u_timers_w.fire_count[6] == f_far_w + 1, "32-bit far timer fires at the reset");
    check(rst_low_samples == rst0, "control reset untouched by the always-on reset");
    check(now == exp_now && now < 10, "o_now restarted and follows the model");
    wait_clk(LATENCY + 1);
    check(u_timers.fire_count[2] > 0 && u_timers.fire_now[2] < 10,
          "timer armed while invalid fires once the time base is valid");
    check(clk_req === 1'b1, "clock request high after the always-on reset");
    wait_ref(REF_PER_TICK * 4);
    traffic_on = 1'b0;
  endtask

  // Always-on reset with the restart flag resolving one cycle after the
  // Gray bits, as a late first synchronizer stage would do it
  task automatic test_restart_skew();
    int aon0;
    int mon0;
    int invalid_change;
    aon0 = aon_pulses;
    mon0 = mon_errors;
    @(posedge i_ref_clk);
    #0.5;
    i_ref_rst_n = 1'b0;
    // The synchronizer output flop is held for the edge at which it would
    // have risen, so it rises one edge late
    wait (u_dut.u_aon.o_restart === 1'b1);
    force u_dut.u_sync_restart.sync_r = 1'b0;
    repeat (2) @(posedge i_clk);
    #0.1;
    release u_dut.u_sync_restart.sync_r;
    @(posedge i_clk);
    #0.1;
    invalid_change = (now_valid === 1'b0 && now == '0 && tick === 1'b0);
    check(invalid_change == 1, "late flag: o_now_valid low and no tick when the new count lands");
    wait_ref(3);
    i_ref_rst_n = 1'b1;
    wait (now_valid === 1'b1);
    check(aon_pulses == aon0 + 1, "late flag: one o_aon_reset");
    check(mon_errors == mon0, "late flag: monitors clean");
    wait_ref(REF_PER_TICK * 2);
  endtask

  // Always-on reset while the package sleeps: clock back, handoff refused
  task automatic test_aon_reset_in_sleep();
    int aon0;
    int rst0;
    aon0 = aon_pulses;
    rst0 = rst_low_samples;
    handoff_accept();
    wait_ref(10);
    @(posedge i_ref_clk);
    #0.5;
    i_ref_rst_n = 1'b0;
    expect_clk_req_rise(3, "always-on reset in package sleep");
    wait_ref(1);
    i_ref_rst_n = 1'b1;
    // Ready comes late, after the restart handshake could have completed,
    // and the stale request must still be refused
    ready_delay = 80;
    // The always-on reset clears the slept flag, so the handoff reads as refused
    finish_slept = 1'b0;
    handoff_finish("always-on reset in package sleep");
    finish_slept = 1'b1;
    ready_delay = 10;
    wait (now_valid === 1'b1);
    check(aon_pulses == aon0 + 1, "one o_aon_reset after the always-on reset in sleep");
    check(rst_low_samples == rst0, "control reset untouched by the always-on reset in sleep");
    wait_ref(4);
  endtask


  // ===========================================================================
  // Clock controllers that keep the clock or stop it late
  // ===========================================================================
  localparam int SRC_CORE = 0;
  localparam int SRC_DEV = 1;
  localparam int SRC_EXT = 2;
  localparam int SRC_PSEL = 3;
  localparam int SRC_CANCEL = 4;
  localparam int SRC_DEADLINE = 5;
  localparam int SRC_RESET = 6;
  localparam int N_SRC = 7;

  // Reference edges from the request rising again to the acknowledge of a
  // kept clock, and from ready rising to the acknowledge of a stopped one
  localparam int KEPT_ACK_EDGES = 11;
  localparam int READY_ACK_EDGES = 3;

  function automatic string src_name(input int src);
    case (src)
      SRC_CORE:     return "core interrupt";
      SRC_DEV:      return "device wake";
      SRC_EXT:      return "external wake";
      SRC_PSEL:     return "APB select";
      SRC_CANCEL:   return "cancel";
      SRC_DEADLINE: return "deadline";
      default:      return "control reset";
    endcase
  endfunction

  function automatic string mode_name(input int mode);
    case (mode)
      CCU_KEEP: return "clock kept";
      CCU_LATE: return "late stop";
      CCU_RACE: return "stop racing the wake";
      default:  return "normal stop";
    endcase
  endfunction

  task automatic set_wake(input int src, input logic value);
    case (src)
      SRC_CORE:   core_irq[9] = value;
      SRC_DEV:    dev_wake[1] = value;
      SRC_EXT:    ext_wake = value;
      SRC_PSEL:   psel = value;
      SRC_CANCEL: pkg_cancel = value;
      default:    ;
    endcase
  endtask

  // Count reference edges until the always-on part acknowledges or enters
  // CLEAR, at most limit
  task automatic count_to_ack(output int edges, input int limit);
    edges = 0;
    while (u_dut.u_aon.o_pkg_sleep_ack !== 1'b1 && u_dut.u_aon.state_r != 3'd4 && edges < limit)
    begin
      @(posedge i_ref_clk);
      #0.1;
      edges++;
    end
  endtask

  // The acknowledge of a handoff whose clock was kept, once the request has
  // risen again: 11 edges, slept low, one o_pkg_wake
  task automatic finish_kept(input string why, input logic count_ack);
    int w0;
    int edges;
    int wake_edges;
    w0 = pkg_wakes;
    if (count_ack) begin
      count_to_ack(edges, 40);
      check(edges == KEPT_ACK_EDGES, $sformatf(
            "acknowledge %0d reference edges after the request rose (%0d): %s", KEPT_ACK_EDGES,
            edges, why));
    end
    wake_edges = 0;
    while (pkg_wake !== 1'b1 && wake_edges < 40) begin
      @(posedge i_clk);
      #0.1;
      wake_edges++;
    end
    check(pkg_wake === 1'b1, {"o_pkg_wake after a kept clock: ", why});
    check(pkg_slept === 1'b0, {"slept flag low after a kept clock: ", why});
    @(posedge i_clk);
    if (pkg_ack === 1'b1) pkg_req <= 1'b0;
    for (int n = 0; n < 40 && pkg_ack === 1'b1; n++) begin
      @(posedge i_clk);
    end
    check(pkg_ack === 1'b0, {"acknowledge falls after the request: ", why});
    wait_clk(4);
    check(pkg_wakes == w0 + 1, {"exactly one o_pkg_wake: ", why});
  endtask

  // Poll ready in 0.1 ns steps, so the count that follows starts at the
  // first reference edge after the change
  task automatic wait_ready(input logic value, input int limit_ns);
    for (int n = 0; n < limit_ns * 10 && clk_ready !== value; n++) begin
      #0.1;
    end
  endtask

  // One accepted handoff against a controller mode, woken by one source
  // 12 reference cycles after the request fell, after the controller's
  // decision at 30 ns
  task automatic handoff_ccu(input int mode, input int src, input int late);
    string           why;
    int              w0;
    int              stops0;
    int              edges;
    int              wake_edges;
    logic [TB_N-1:0] deadline;
    why        = {mode_name(mode), ", ", src_name(src)};
    ccu_mode   = mode;
    late_edges = late;
    w0         = pkg_wakes;
    stops0     = clk_stops;
    deadline   = model_now() + TB_N'(3);
    if (src == SRC_DEADLINE) begin
      pkg_deadline       = deadline;
      pkg_deadline_w     = TICK_W'(m_count + 3);
      pkg_deadline_valid = 1'b1;
    end

    @(posedge i_clk);
    pkg_req <= 1'b1;
    for (int n = 0; n < 10 && clk_req !== 1'b0; n++) begin
      @(posedge i_ref_clk);
    end
    check(clk_req === 1'b0, {"handoff accepted: ", why});
    wait_ref(12);
    check(clk_ready === 1'b1 && clk_req === 1'b0, {"ready still high in SLEEP: ", why});

    // Wake
    if (src == SRC_DEADLINE) begin
      for (int n = 0; n < 200 && model_now() != deadline; n++) begin
        @(posedge i_ref_clk);
        #0.1;
      end
      expect_clk_req_rise(1, why);
    end else if (src == SRC_RESET) begin
      @(posedge i_ref_clk);
      #0.5;
      i_rst_n = 1'b0;
      #0.1;
      check(rst_n === 1'b0, {"o_rst_n asserts at once: ", why});
      #0.9;
      i_rst_n = 1'b1;
      expect_clk_req_rise(1, why);
    end else begin
      @(posedge i_ref_clk);
      #1.0;
      set_wake(src, 1'b1);
      expect_clk_req_rise(3, why);
    end

    // Clock confirmation
    if (mode == CCU_KEEP) begin
      if (src == SRC_RESET) begin
        count_to_ack(edges, 40);
        check(edges == KEPT_ACK_EDGES && u_dut.u_aon.state_r == 3'd4, $sformatf(
              "CLEAR %0d reference edges after the request rose (%0d): %s", KEPT_ACK_EDGES, edges,
              why));
      end else begin
        finish_kept(why, 1'b1);
      end
      check(clk_stops == stops0, {"control clock never stopped: ", why});
    end else begin
      edges = 0;
      while (clk_ready !== 1'b0 && edges < 40) begin
        @(posedge i_ref_clk);
        #0.1;
        edges++;
      end
      check(clk_ready === 1'b0 && clk_stops == stops0 + 1, {"controller stopped the clock: ", why});
      check(u_dut.u_aon.o_pkg_sleep_ack === 1'b0 && u_dut.u_aon.state_r != 3'd4,
            {"no acknowledge before the stop: ", why});
      wait_ready(1'b1, 300);
      count_to_ack(edges, 40);
      check(edges == READY_ACK_EDGES, $sformatf(
            "acknowledge %0d reference edges after ready rose (%0d): %s", READY_ACK_EDGES, edges,
            why));
      if (src != SRC_RESET) begin
        wake_edges = 0;
        while (pkg_wake !== 1'b1 && wake_edges < 10) begin
          @(posedge i_clk);
          #0.1;
          wake_edges++;
        end
        check(wake_edges == 3, {"o_pkg_wake 3 edges after the acknowledge: ", why});
        check(pkg_slept === 1'b1, {"slept flag high after a late stop: ", why});
        @(posedge i_clk);
        if (pkg_ack === 1'b1) pkg_req <= 1'b0;
        for (int n = 0; n < 40 && pkg_ack === 1'b1; n++) begin
          @(posedge i_clk);
        end
        wait_clk(4);
        check(pkg_wakes == w0 + 1, {"exactly one o_pkg_wake: ", why});
      end
    end

    // A control reset ends in CLEAR with no acknowledge; the reset control
    // domain drops its request and the boot follows
    if (src == SRC_RESET) begin
      check(u_dut.u_aon.state_r == 3'd4 && pkg_ack === 1'b0, {"CLEAR without acknowledge: ", why});
      check(rst_n === 1'b0, {"control reset held through the handoff: ", why});
      wait_clk(4);
      pkg_req <= 1'b0;
      for (int n = 0; n < 400 && rst_n !== 1'b1; n++) begin
        @(posedge i_clk);
        #0.1;
      end
      check(rst_n === 1'b1 && u_dut.u_aon.state_r == 3'd0, {"boot after the control reset: ", why});
      check(pkg_ack === 1'b0 && pkg_wakes == w0, {"no o_pkg_wake at the control reset: ", why});
    end

    set_wake(src, 1'b0);
    pkg_deadline_valid = 1'b0;
    ccu_mode           = CCU_NORMAL;
    wait_ref(4);
  endtask

  // Every source class against a controller that never stops the clock and
  // one that stops it late, at each permitted delay of the stop
  task automatic test_ccu_kept_and_late();
    for (int src = 0; src < N_SRC; src++) begin
      handoff_ccu(CCU_KEEP, src, 0);
    end
    for (int src = 0; src < N_SRC; src++) begin
      handoff_ccu(CCU_LATE, src, src);
    end
    for (int late = 0; late < 7; late++) begin
      handoff_ccu(CCU_LATE, SRC_EXT, late);
    end
  endtask

  // Ready falling around the rise of the request: the wake is swept in
  // 0.5 ns steps over the controller's stop, and every case must read as a
  // sleep with the acknowledge after ready rises again
  task automatic test_ccu_race();
    int n_before;
    int n_after;
    int w0;
    int edges;
    int stops0;
    string why;
    n_before = 0;
    n_after  = 0;
    ccu_mode = CCU_RACE;
    for (int step = 0; step < 30; step++) begin
      why    = $sformatf("stop racing the wake, offset %0d.%0d ns", step / 2, (step % 2) * 5);
      w0     = pkg_wakes;
      stops0 = clk_stops;
      @(posedge i_clk);
      pkg_req <= 1'b1;
      for (int n = 0; n < 10 && clk_req !== 1'b0; n++) begin
        @(posedge i_ref_clk);
      end
      // The loop above ends one reference edge after the fall and the
      // controller decides 30 ns after it, so the first request rise of the
      // sweep comes just after the decision and the last well after the stop
      #(22.2 + 0.5 * step);
      ext_wake = 1'b1;
      for (int n = 0; n < 10 && clk_req !== 1'b1; n++) begin
        @(posedge i_ref_clk);
        #0.1;
      end
      if (clk_ready === 1'b1) n_after++;
      else n_before++;
      for (int n = 0; n < 40 && clk_ready !== 1'b0; n++) begin
        @(posedge i_ref_clk);
        #0.1;
      end
      wait_ready(1'b1, 300);
      count_to_ack(edges, 40);
      check(edges == READY_ACK_EDGES && clk_stops == stops0 + 1, $sformatf(
            "acknowledge %0d reference edges after ready rose (%0d): %s", READY_ACK_EDGES, edges,
            why));
      for (int n = 0; n < 10 && pkg_wake !== 1'b1; n++) begin
        @(posedge i_clk);
        #0.1;
      end
      check(pkg_wake === 1'b1 && pkg_slept === 1'b1, {"o_pkg_wake with the slept flag: ", why});
      @(posedge i_clk);
      if (pkg_ack === 1'b1) pkg_req <= 1'b0;
      for (int n = 0; n < 40 && pkg_ack === 1'b1; n++) begin
        @(posedge i_clk);
      end
      ext_wake = 1'b0;
      wait_clk(4);
      check(pkg_wakes == w0 + 1, {"exactly one o_pkg_wake: ", why});
      wait_ref(4);
    end
    ccu_mode = CCU_NORMAL;
    check(n_before > 0 && n_after > 0, $sformatf(
          "race sweep saw ready fall before (%0d) and after (%0d) the request rose", n_before,
          n_after));
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    n_pass             = 0;
    n_fail             = 0;
    i_rst_n            = 1'b0;
    i_ref_rst_n        = 1'b0;
    core_idle          = '0;
    core_quiesce_ack   = '0;
    core_irq           = '0;
    l2_dirty_gray      = '0;
    l2_flush_done      = '0;
    dom_save_ack       = '0;
    dom_restore_ack    = '0;
    dom_ret_ack        = '0;
    dom_seg_ack        = '0;
    rail_ack           = '0;
    pll_lock           = '0;
    dev_wake           = '0;
    ext_wake           = 1'b0;
    dom_clk_en_nxt     = '0;
    dom_rst_n_nxt      = '0;
    pkg_req            = 1'b0;
    pkg_deadline       = '0;
    pkg_deadline_w     = '0;
    pkg_deadline_valid = 1'b0;
    psel               = 1'b0;
    pkg_cancel         = 1'b0;
    finish_slept       = 1'b1;
    seed               = 32'h5EED_0006;
    void'($urandom(seed));

    // Power-on: the always-on reset is released first
    #60.2;
    i_ref_rst_n = 1'b1;
    #40.3;
    i_rst_n = 1'b1;
    wait (rst_n === 1'b1);
    check(rst_low_edges_since_ready >= RST_CYCLES, $sformatf(
          "power-on reset held %0d edges after a late i_clk_ready (at least 8)",
          rst_low_edges_since_ready
          ));
    @(negedge i_clk);
    check(now_valid === 1'b1, "o_now_valid high in the first cycle after power-on reset");
    check(clk_req === 1'b1, "clock request high after power-on");
    check(aon_pulses == 0, "no o_aon_reset at power-on");

    test_tick_rate();
    test_crossing_latency();
    test_sync_bank();
    test_dom_flops();
    test_timers_wide();
    test_wrap();
    test_ctl_reset_alone();
    test_package_sleep();
    test_ccu_kept_and_late();
    test_ccu_race();
    test_ctl_reset_in_sleep();
    test_aon_reset_alone();
    test_restart_skew();
    test_aon_reset_in_sleep();

    check(mon_errors == 0, $sformatf("monitors clean (%0d errors)", mon_errors));
    check(u_timers.errors == 0, $sformatf("narrow timer checker clean (%0d errors)", u_timers.errors
          ));
    check(u_timers_w.errors == 0, $sformatf(
          "32-bit timer checker clean (%0d errors)", u_timers_w.errors));
    check(u_timers.fires > 20, $sformatf("timer traffic produced fires (%0d)", u_timers.fires));
    check(traffic_arms > 20, $sformatf("timer traffic armed timers (%0d)", traffic_arms));
    $display("RESULT tb_rst_clk: %0d passed, %0d failed", n_pass, n_fail);
    $finish;
  end

  // Watchdog in simulated time, since the control clock may stop
  initial begin
    #(WATCHDOG_NS);
    $display("%t FAIL watchdog expired", $time);
    $display("RESULT tb_rst_clk: %0d passed, %0d failed", n_pass, n_fail + 1);
    $finish;
  end

endmodule
