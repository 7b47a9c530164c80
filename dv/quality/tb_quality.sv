// =============================================================================
// tb_quality.sv : idle-trace replay and energy measurement
// =============================================================================

module tb_quality;
  import pnc_pkg::*;
  import pnc_qual_energy_pkg::*;

  // ===========================================================================
  // Run settings
  // ===========================================================================
  // +TRACE=file +FAMILY=name +MODE=table|fixed +CUT=ticks (0 = whole trace)
  // +CLK_PER_TICK=n control cycles per tick (480 at nominal rates)
  // +FALLBACK=n +FALLBACK_L2=n core and L2 fallback factors of the table
  // mode, Q4.4 in decimal (16 = 1.0)
  // +RET=1 enables retention for cores and L2s with the settings below
  // +EVENT_LOG=1 prints one line per idle event
  localparam int CLK_HALF = 1042;
  localparam int TRACE_START = 1000;
  localparam int MAX_LINES = 16384;
  localparam int TAIL_TICKS = 4;

  // Policy settings of the measured modes
  localparam int FALLBACK_Q44 = 'h10;
  localparam int FALLBACK_L2_Q44 = 'h02;
  localparam int CONF_THRESH = 2;
  localparam int MA_LEN = 0;
  localparam int FIXED_DELAY = CORE_E_FIXED / (CORE_P_CG - CORE_P_OFF);
  localparam int UNCORE_DELAY = 16'h0080;

  // Retention settings: the fixed delay is the core's R break-even, the
  // fallback wait before R is T_be_ret, the default depth is R, and an R
  // promotes after T_x (a clean L2's for the constant PC)
  localparam int FIXED_DELAY_RET = int'(PROG_TBE_RET_CORE);
  localparam int FALLBACK_RET_Q44 = 'h10;
  localparam int PROMO_SHIFT = 0;
  localparam int PROMO_CORE = int'(PROG_TX_CORE);
  localparam int PROMO_L2 = int'(PROG_X_FIXED);
  localparam int BIN_EDGE[7] = '{20, 40, 128, 256, 512, 1024, 2048};

  // Register offsets
  localparam int R_ID = 12'h000;
  localparam int R_NOW = 12'h040;
  localparam int R_TIMER_ARM = 12'h048;
  localparam int R_TIMER_DISARM = 12'h04C;
  localparam int R_TIMER_DL = 12'h080;
  localparam int R_POLICY_MODE = 12'h100;
  localparam int R_POLICY_CTRL = 12'h104;
  localparam int R_POLICY_DELAY = 12'h108;
  localparam int R_BIN_EDGE01 = 12'h110;
  localparam int R_BE_E_FIXED = 12'h140;
  localparam int R_BE_ENERGY = 12'h144;
  localparam int R_BE_FLUSH = 12'h148;
  localparam int R_BE_RESTORE = 12'h14C;
  localparam int R_BE_COMMIT = 12'h160;
  localparam int R_DOM_ON = 12'h180;
  localparam int R_DOM_OFF = 12'h184;
  localparam int R_RET_CTRL = 12'h300;
  localparam int R_RET_TBE = 12'h304;
  localparam int R_RET_TX = 12'h308;
  localparam int R_RET_X = 12'h30C;
  localparam int R_RET_PROMO = 12'h310;
  localparam int R_RET_COUNT = 12'h340;

  string trace_path;
  string family;
  string mode_name;
  int    cut_ticks;
  int    clk_per_tick_arg;
  int    ref_half;
  real   clk_per_tick;
  int    mode_code;
  int    fallback;
  int    fallback_l2;
  int    ret_on;
  int    fixed_delay;
  string run_name;

  initial begin
    if (!$value$plusargs("TRACE=%s", trace_path)) trace_path = "dv/tests/cases/trace_bimodal.txt";
    if (!$value$plusargs("FAMILY=%s", family)) family = "bimodal";
    if (!$value$plusargs("MODE=%s", mode_name)) mode_name = "table";
    if (!$value$plusargs("CUT=%d", cut_ticks)) cut_ticks = 0;
    if (!$value$plusargs("CLK_PER_TICK=%d", clk_per_tick_arg)) clk_per_tick_arg = CLK_PER_TICK;
    if (!$value$plusargs("RET=%d", ret_on)) ret_on = 0;
    if (!$value$plusargs("FALLBACK=%d", fallback))
      fallback = (ret_on != 0) ? FALLBACK_RET_Q44 : FALLBACK_Q44;
    if (!$value$plusargs("FALLBACK_L2=%d", fallback_l2))
      fallback_l2 = (ret_on != 0) ? FALLBACK_RET_Q44 : FALLBACK_L2_Q44;
    fixed_delay = (ret_on != 0) ? FIXED_DELAY_RET : FIXED_DELAY;
    run_name    = (ret_on != 0) ? "quality_ret" : "quality";

    // The reference period is one unit off a multiple of the control
    // period, so the clocks stay asynchronous and drift in phase.
    ref_half     = (clk_per_tick_arg * 2 * CLK_HALF) / 48 + 1;
    clk_per_tick = 48.0 * real'(ref_half) / (2.0 * real'(CLK_HALF));
  end

  // ===========================================================================
  // Clocks
  // ===========================================================================
  logic i_clk;
  logic i_ref_clk;

  initial begin
    i_clk = 1'b0;
    forever #(CLK_HALF) i_clk = ~i_clk;
  end

  initial begin
    i_ref_clk = 1'b0;
    #(CLK_HALF / 3 + 1);
    forever #(ref_half) i_ref_clk = ~i_ref_clk;
  end

  // ===========================================================================
  // Ports of the design
  // ===========================================================================
  logic                               i_rst_n;
  logic                               i_ref_rst_n;
  logic                               por_n;
  logic                               i_psel;
  logic                               i_penable;
  logic                               i_pwrite;
  logic [APB_ADDR_W-1:0]              i_paddr;
  logic [APB_DATA_W-1:0]              i_pwdata;
  logic [           3:0]              i_pstrb;
  logic [           2:0]              i_pprot;
  logic [APB_DATA_W-1:0]              o_prdata;
  logic                               o_pready;
  logic                               o_pslverr;
  logic                               o_irq;
  logic [    N_CORE-1:0]              i_core_idle;
  logic [    N_CORE-1:0]              o_core_quiesce_req;
  logic [    N_CORE-1:0]              i_core_quiesce_ack;
  logic [     N_DOM-1:0][N_CLASS-1:0] i_dom_activity;
  logic [ N_CLUSTER-1:0][DIRTY_W-1:0] i_l2_dirty_gray;
  logic [ N_CLUSTER-1:0]              o_l2_flush_req;
  logic [ N_CLUSTER-1:0]              o_l2_flush_abort;
  logic [ N_CLUSTER-1:0]              i_l2_flush_done;
  logic [     N_DOM-1:0]              o_dom_clk_en;
  logic [     N_DOM-1:0]              o_dom_iso;
  logic [     N_DOM-1:0]              o_dom_rst_n;
  logic [     N_DOM-1:0]              o_dom_save_req;
  logic [     N_DOM-1:0]              i_dom_save_ack;
  logic [     N_DOM-1:0]              o_dom_restore_req;
  logic [     N_DOM-1:0]              i_dom_restore_ack;
  logic [ N_RET-1:0]              o_dom_ret_req;
  logic [ N_RET-1:0]              i_dom_ret_ack;
  logic [     N_DOM-1:0][  N_SEG-1:0] o_dom_seg_en;
  logic [     N_DOM-1:0][  N_SEG-1:0] i_dom_seg_ack;
  logic [    N_RAIL-1:0][  VID_W-1:0] o_rail_vid;
  logic [    N_RAIL-1:0]              o_rail_req;
  logic [    N_RAIL-1:0]              i_rail_ack;
  logic [     N_PLL-1:0][ FREQ_W-1:0] o_pll_freq;
  logic [     N_PLL-1:0]              o_pll_update;
  logic [     N_PLL-1:0]              o_pll_en;
  logic [     N_PLL-1:0]              i_pll_lock;
  logic [  N_SENSOR-1:0][ TEMP_W-1:0] i_sensor_temp;
  logic [  N_SENSOR-1:0]              i_sensor_valid;
  logic [    N_CORE-1:0]              i_core_irq;
  logic [     N_DEV-1:0]              i_dev_wake;
  logic                               i_ext_wake;
  logic                               o_thermal_trip;
  logic [ N_CLUSTER-1:0]              o_cluster_throttle;
  logic                               o_clk_req;
  logic                               i_clk_ready;

  assign i_sensor_temp  = '0;
  assign i_sensor_valid = '0;
  assign i_dev_wake     = '0;
  assign i_ext_wake     = 1'b0;

  // ===========================================================================
  // Model settings and status
  // ===========================================================================
  // Acknowledge delays are in control cycles. Every domain is checked for
  // state lost without a save and for isolation released before a restore.
  logic [N_CORE-1:0]              core_wfi;
  logic [      15:0]              core_qdelay           [N_CORE];
  logic [      15:0]              core_wake_delay       [N_CORE];
  logic [       7:0]              core_act_rate         [N_CORE];
  logic [ N_SEG-1:0][       15:0] dom_on_delay          [ N_DOM];
  logic [ N_SEG-1:0][       15:0] dom_off_delay         [ N_DOM];
  logic [ N_SEG-1:0]              dom_stuck_on          [ N_DOM];
  logic [ N_SEG-1:0]              dom_stuck_off         [ N_DOM];
  logic [      15:0]              dom_save_delay        [ N_DOM];
  logic [      15:0]              dom_restore_delay     [ N_DOM];
  logic [      15:0]              dom_release_delay     [ N_DOM];
  logic [ N_DOM-1:0]              dom_save_stuck;
  logic [ N_DOM-1:0]              dom_restore_stuck;
  logic [      15:0]              dom_ret_delay         [ N_DOM];
  logic [      15:0]              dom_ret_rel_delay     [ N_DOM];
  logic [ N_DOM-1:0]              dom_ret_stuck_low;
  logic [ N_DOM-1:0]              dom_ret_stuck_high;
  logic [      15:0]              dom_ret_drop_after    [ N_DOM];
  logic [ N_DOM-1:0]              dom_ret_drop;
  logic [ N_DOM-1:0]              dom_ret_take_late;
  logic [ VID_W-1:0]              rail_boot_vid         [N_RAIL];
  logic [      15:0]              rail_slew             [N_RAIL];
  logic [      15:0]              rail_settle           [N_RAIL];
  logic [N_RAIL-1:0]              rail_stuck;
  logic [N_RAIL-1:0]              rail_withhold;
  logic [N_RAIL-1:0]              rail_withheld;
  logic [      15:0]              pll_lock_cycles       [ N_PLL];
  logic [ N_PLL-1:0]              pll_stuck;
  logic [ N_PLL-1:0]              pll_withhold;
  logic [ N_DOM-1:0][N_CLASS-1:0] uncore_activity;
  logic [N_CORE-1:0]              core_awake;
  logic [N_CORE-1:0]              core_executing;
  logic [N_CORE-1:0][       31:0] core_wakes;
  logic [ N_DOM-1:0]              dom_pg;
  logic [ N_DOM-1:0]              dom_off;
  logic [ N_DOM-1:0]              dom_saved;
  logic [ N_DOM-1:0]              dom_unsaved;
  logic [ N_DOM-1:0]              dom_need_restore;
  logic [ N_DOM-1:0]              dom_state_lost;
  logic [ N_DOM-1:0][       15:0] dom_err_lost;
  logic [ N_DOM-1:0][       15:0] dom_err_exposed;
  logic [ N_DOM-1:0][       15:0] dom_saves;
  logic [ N_DOM-1:0][       15:0] dom_restores;
  logic [ N_DOM-1:0]              dom_ret_held;
  logic [ N_DOM-1:0][       15:0] dom_ret_captures;
  logic [ N_DOM-1:0][       15:0] dom_ret_puts;
  logic [ N_DOM-1:0][       15:0] dom_ret_drops;
  logic [ N_DOM-1:0][       15:0] dom_err_ret_order;
  logic [ N_DOM-1:0][       15:0] dom_err_token;
  logic [ N_DOM-1:0][       15:0] dom_token_checks;
  logic [N_RAIL-1:0][  VID_W-1:0] rail_vout;
  logic [N_RAIL-1:0][       15:0] rail_moves;
  logic [ N_PLL-1:0][ FREQ_W-1:0] pll_freq_out;
  logic [ N_PLL-1:0][       15:0] pll_relocks;
  logic [N_CORE-1:0]              core_busy;
  logic [N_CORE-1:0][       15:0] core_resp_last;
  logic [ N_DOM-1:0][  N_SEG-1:0] dom_seg_busy;
  logic [ N_DOM-1:0]              dom_save_busy;
  logic [ N_DOM-1:0]              dom_restore_busy;
  logic [ N_DOM-1:0][       15:0] dom_on_resp_last;
  logic [ N_DOM-1:0][       15:0] dom_restore_resp_last;
  logic [N_RAIL-1:0]              rail_busy;
  logic [N_RAIL-1:0][       15:0] rail_resp_last;
  logic [ N_PLL-1:0]              pll_busy;
  logic [ N_PLL-1:0]              pll_withheld;
  logic [ N_PLL-1:0][       15:0] pll_resp_last;
  logic                           bfm_rand_en;
  logic [      31:0]              bfm_seed;
  logic                           chk_en;

  always_comb begin
    for (int c = 0; c < N_CORE; c++) begin
      core_qdelay[c]     = 16'd4;
      core_wake_delay[c] = 16'd0;
      core_act_rate[c]   = 8'd0;
    end
    for (int d = 0; d < N_DOM; d++) begin
      dom_on_delay[d]      = {N_SEG{16'd4}};
      dom_off_delay[d]     = {N_SEG{16'd3}};
      dom_stuck_on[d]      = '0;
      dom_stuck_off[d]     = '0;
      dom_save_delay[d]    = 16'd5;
      dom_restore_delay[d] = 16'd5;
      dom_release_delay[d] = 16'd1;
      dom_ret_delay[d]      = 16'd3;
      dom_ret_rel_delay[d]  = 16'd3;
      dom_ret_drop_after[d] = 16'd0;
    end
    dom_save_stuck     = '0;
    dom_restore_stuck  = '0;
    dom_ret_stuck_low  = '0;
    dom_ret_stuck_high = '0;
    dom_ret_drop       = '0;
    dom_ret_take_late  = '0;
    for (int r = 0; r < N_RAIL; r++) begin
      rail_boot_vid[r] = 8'h30;
      rail_slew[r]     = 16'd2;
      rail_settle[r]   = 16'd4;
    end
    rail_stuck    = '0;
    rail_withhold = '0;
    for (int p = 0; p < N_PLL; p++) pll_lock_cycles[p] = 16'd40;
    pll_stuck       = '0;
    pll_withhold    = '0;
    uncore_activity = '0;
    bfm_rand_en     = 1'b0;
    bfm_seed        = '0;
  end

  // ===========================================================================
  // Design, core, domain, regulator and PLL models
  // ===========================================================================
  pnc_harness u_harness (.*);

  // ===========================================================================
  // Core stimulus
  // ===========================================================================
  // The replay raises a core's trace idle level at an entry and counts an
  // exit in exit_seq. Each new exit raises the interrupt, which stays high
  // until the core executes again; WFI is requested only with no wake owed.
  logic [N_CORE-1:0] trace_idle;
  int                exit_seq   [N_CORE];
  int                exit_served[N_CORE];

  for (genvar c = 0; c < N_CORE; c++) begin : g_core
    assign core_wfi[c] = trace_idle[c] && !i_core_irq[c] && (exit_seq[c] == exit_served[c]);

    always @(posedge i_clk) begin
      if (!i_rst_n) begin
        i_core_irq[c] <= 1'b0;
      end else if (!i_core_irq[c] && exit_seq[c] != exit_served[c]) begin
        i_core_irq[c]  <= 1'b1;
        exit_served[c] <= exit_seq[c];
      end else if (i_core_irq[c] && core_executing[c]) begin
        i_core_irq[c] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // L2 drivers
  // ===========================================================================
  // One line per control cycle is the fastest a Gray count may move, so
  // the flush of FLUSH_CYC_PER_LINE nominal cycles per line is scaled to the
  // run's cycles per tick: 480 / (4 x cycles per tick) lines per cycle.
  logic [N_CLUSTER-1:0][DIRTY_W-1:0] l2_target;
  logic [N_CLUSTER-1:0][DIRTY_W-1:0] l2_dirty;
  logic [N_CLUSTER-1:0]              l2_line_flushed;
  int                                flush_num;
  int                                flush_den;

  initial begin
    flush_num = CLK_PER_TICK;
    flush_den = FLUSH_CYC_PER_LINE * clk_per_tick_arg;
  end

  for (genvar k = 0; k < N_CLUSTER; k++) begin : g_l2
    pnc_qual_l2 u_l2 (
        .i_clk         (i_clk),
        .i_cold_rst_n  (i_rst_n),
        .i_clk_en      (o_dom_clk_en[DOM_L2_0+k]),
        .i_rst_n       (o_dom_rst_n[DOM_L2_0+k]),
        .i_iso         (o_dom_iso[DOM_L2_0+k]),
        .i_pwr_good    (dom_pg[DOM_L2_0+k]),
        .i_retained    (o_dom_ret_req[DOM_L2_0+k]),
        .o_dirty_gray  (i_l2_dirty_gray[k]),
        .i_flush_req   (o_l2_flush_req[k]),
        .i_flush_abort (o_l2_flush_abort[k]),
        .o_flush_done  (i_l2_flush_done[k]),
        .i_target      (l2_target[k]),
        .i_writing     (|core_executing[k*CORES_PER_CLUSTER+:CORES_PER_CLUSTER]),
        .i_flush_num   (flush_num),
        .i_flush_den   (flush_den),
        .o_dirty       (l2_dirty[k]),
        .o_line_flushed(l2_line_flushed[k])
    );
  end

  // ===========================================================================
  // Regulators, PLLs and clock controller
  // ===========================================================================
  int rail_moves_start;
  int pll_relocks_start;

  function automatic int sum_moves();
    int n;
    n = 0;
    for (int r = 0; r < N_RAIL; r++) n += int'(rail_moves[r]);
    return n;
  endfunction

  function automatic int sum_relocks();
    int n;
    n = 0;
    for (int p = 0; p < N_PLL; p++) n += int'(pll_relocks[p]);
    return n;
  endfunction

  // Ready follows the request two reference cycles later, and the control
  // clock is never stopped because the fabric is held on.
  logic [1:0] ccu_q;

  always @(posedge i_ref_clk) begin
    if (!por_n) begin
      ccu_q       <= '0;
      i_clk_ready <= 1'b0;
    end else begin
      ccu_q       <= {ccu_q[0], o_clk_req};
      i_clk_ready <= ccu_q[1];
    end
  end

  // ===========================================================================
  // APB master
  // ===========================================================================
  pnc_apb_bfm u_apb (
      .i_clk    (i_clk),
      .o_psel   (i_psel),
      .o_penable(i_penable),
      .o_pwrite (i_pwrite),
      .o_paddr  (i_paddr),
      .o_pwdata (i_pwdata),
      .o_pstrb  (i_pstrb),
      .o_pprot  (i_pprot),
      .i_prdata (o_prdata),
      .i_pready (o_pready),
      .i_pslverr(o_pslverr)
  );

  // ===========================================================================
  // Energy meter
  // ===========================================================================
  logic                                   acct_en;
  logic [N_CORE+N_CLUSTER-1:0][N_SEG-1:0] meter_seg_en;
  logic [N_CORE+N_CLUSTER-1:0]            meter_clk_en;
  logic [N_CORE+N_CLUSTER-1:0]            meter_ret_req;
  logic [N_CORE+N_CLUSTER-1:0]            meter_lines;

  assign meter_seg_en  = o_dom_seg_en[N_CORE+N_CLUSTER-1:0];
  assign meter_clk_en  = o_dom_clk_en[N_CORE+N_CLUSTER-1:0];
  assign meter_ret_req = o_dom_ret_req;
  assign meter_lines  = {l2_line_flushed, {N_CORE{1'b0}}};

  pnc_qual_meter u_meter (
      .i_clk         (i_clk),
      .i_en          (acct_en),
      .i_seg_en      (meter_seg_en),
      .i_clk_en      (meter_clk_en),
      .i_ret_req     (meter_ret_req),
      .i_line_flushed(meter_lines)
  );

  // ===========================================================================
  // Reference tick count
  // ===========================================================================
  // Ticks land at reference edges 2 + 24k (k >= 1) after the always-on reset
  // pin rises, as in the block's time base.
  int ref_edges;
  int ref_ticks;
  int cyc;

  always @(posedge i_ref_clk) begin
    if (!i_ref_rst_n) begin
      ref_edges <= 0;
      ref_ticks <= 0;
    end else begin
      ref_edges <= ref_edges + 1;
      if (ref_edges + 1 > 2 && ((ref_edges + 1 - 2) % 24) == 0) ref_ticks <= ref_ticks + 1;
    end
  end

  initial cyc = 0;
  always @(posedge i_clk) cyc <= cyc + 1;

  // ===========================================================================
  // Event observer
  // ===========================================================================
  // For every core and cluster idle event the pins give the clock stop, the
  // end of the pre-flush wait (save request of a core, flush request of an
  // L2, or the retention request) and the switch-off. Each wait that ends
  // inside the window must be one the mode allows, which is the fixed delay,
  // or in table mode 0 or the fixed delay. A core's wait may also be cut
  // when its L2 stops its clock with a wait of 0 (cluster promotion). With
  // retention an L2 may end its wait late, within a few cycles of the last
  // switch-off of a core of its cluster, because it starts its retain step
  // only once every core is committed and its flush only once no core is
  // busy with retention.
  // +EVENT_LOG prints one line per event, with times in cycles from its
  // start (-1 for none).
  localparam int N_OBS = N_CORE + N_CLUSTER;
  localparam int WAIT_SLACK = 16;
  localparam int PROMOTE_SLACK = 16;
  localparam int L2_RET_SLACK = 32;

  logic [    N_OBS-1:0] obs_idle;
  logic [    N_OBS-1:0] obs_idle_q;
  logic [    N_OBS-1:0] obs_end_q;
  int                   obs_start    [    N_OBS];
  int                   obs_cg_at    [    N_OBS];
  int                   obs_end_at   [    N_OBS];
  int                   obs_off_at   [    N_OBS];
  int                   obs_dirty_min[    N_OBS];
  int                   obs_dirty_max[    N_OBS];
  int                   l2_clk_stop  [N_CLUSTER];
  int                   l2_core_off  [N_CLUSTER];
  logic [   N_CORE-1:0] core_pwr_q;
  logic [N_CLUSTER-1:0] l2_clk_q;
  int                   event_log;
  int                   n_waits;
  int                   n_wait_bad;

  always_comb begin
    for (int c = 0; c < N_CORE; c++) obs_idle[c] = trace_idle[c];
    for (int k = 0; k < N_CLUSTER; k++)
    obs_idle[N_CORE+k] = &trace_idle[k*CORES_PER_CLUSTER+:CORES_PER_CLUSTER];
  end

  initial begin
    if (!$value$plusargs("EVENT_LOG=%d", event_log)) event_log = 0;
    n_waits    = 0;
    n_wait_bad = 0;
  end

  function automatic logic wait_near(input int seen_cyc, input longint unsigned ticks);
    real seen;
    seen = real'(seen_cyc) / clk_per_tick;
    return seen >= real'(ticks) - 1.0 - 0.01 && seen <= real'(ticks) + real'(WAIT_SLACK) / clk_per_tick;
  endfunction

  task automatic check_wait(input int d);
    int              seen;
    int              k;
    logic            ok;
    k    = (d < N_CORE) ? d / CORES_PER_CLUSTER : d - N_CORE;
    seen = obs_end_at[d] - obs_cg_at[d];
    if (mode_code == int'(MODE_FIXED)) begin
      ok = wait_near(seen, longint'(fixed_delay));
    end else begin
      ok   = wait_near(seen, 0) || wait_near(seen, longint'(fixed_delay));
    end
    if (!ok && d < N_CORE && l2_clk_stop[k] >= obs_start[d] + obs_cg_at[d]
        && obs_start[d] + obs_end_at[d] - l2_clk_stop[k] <= PROMOTE_SLACK)
      ok = 1'b1;
    if (!ok && ret_on != 0 && d >= N_CORE && l2_core_off[k] >= obs_start[d] + obs_cg_at[d]
        && obs_start[d] + obs_end_at[d] - l2_core_off[k] <= L2_RET_SLACK)
      ok = 1'b1;
    n_waits++;
    if (!ok) begin
      n_wait_bad++;
      if (n_wait_bad <= 10)
        $display(
            "%0t FAIL wait of context %0d: idle from cycle %0d, dirty %0d to %0d, clock stop +%0d, wait %0.2f ticks, mode %s allows %s",
            $time,
            d,
            obs_start[d],
            obs_dirty_min[d],
            obs_dirty_max[d],
            obs_cg_at[d],
            real'(seen) / clk_per_tick,
            mode_name,
            (mode_code == int'(MODE_FIXED)) ? $sformatf(
                "%0d", fixed_delay
            ) : $sformatf(
                "0 or %0d", fixed_delay
            )
        );
    end
  endtask

  always @(posedge i_clk) begin
    logic powered;
    logic wait_end;
    int   dirty;
    for (int k = 0; k < N_CLUSTER; k++) begin
      if (l2_clk_q[k] && !o_dom_clk_en[DOM_L2_0+k]) l2_clk_stop[k] = cyc;
      l2_clk_q[k] = o_dom_clk_en[DOM_L2_0+k];
    end
    for (int c = 0; c < N_CORE; c++) begin
      powered = (o_dom_seg_en[c] & N_SEG'((1 << dom_segs(c)) - 1)) != '0;
      if (core_pwr_q[c] && !powered) l2_core_off[c/CORES_PER_CLUSTER] = cyc;
      core_pwr_q[c] = powered;
    end
    for (int d = 0; d < N_OBS; d++) begin
      powered  = (o_dom_seg_en[d] & N_SEG'((1 << dom_segs(d)) - 1)) != '0;
      wait_end = ((d < N_CORE) ? o_dom_save_req[d] : o_l2_flush_req[d-N_CORE]) || o_dom_ret_req[d];
      dirty    = (d < N_CORE) ? 0 : int'(l2_dirty[d-N_CORE]);
      if (obs_idle[d] && !obs_idle_q[d]) begin
        obs_start[d]     = cyc;
        obs_cg_at[d]     = -1;
        obs_end_at[d]    = -1;
        obs_off_at[d]    = -1;
        obs_dirty_min[d] = dirty;
        obs_dirty_max[d] = dirty;
      end
      if (obs_idle[d]) begin
        if (obs_cg_at[d] < 0) begin
          if (dirty < obs_dirty_min[d]) obs_dirty_min[d] = dirty;
          if (dirty > obs_dirty_max[d]) obs_dirty_max[d] = dirty;
          if (!o_dom_clk_en[d]) obs_cg_at[d] = cyc - obs_start[d];
        end
        if (obs_cg_at[d] >= 0 && obs_end_at[d] < 0 && wait_end && !obs_end_q[d]) begin
          obs_end_at[d] = cyc - obs_start[d];
          if (acct_en) check_wait(d);
        end
        if (obs_off_at[d] < 0 && !powered) obs_off_at[d] = cyc - obs_start[d];
      end
      if (!obs_idle[d] && obs_idle_q[d] && acct_en && event_log != 0)
        $display(
            "EVENT %0d start %0d len %0d dirty %0d %0d cg %0d wait_end %0d off %0d",
            d,
            obs_start[d],
            cyc - obs_start[d],
            obs_dirty_min[d],
            obs_dirty_max[d],
            obs_cg_at[d],
            obs_end_at[d],
            obs_off_at[d]
        );
      obs_idle_q[d] = obs_idle[d];
      obs_end_q[d]  = wait_end;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  int n_pass;
  int n_fail;

  task automatic check(input logic ok, input string what);
    if (ok === 1'b1) begin
      n_pass++;
    end else begin
      n_fail++;
      $display("%0t FAIL [cycle %0d] %s", $time, cyc, what);
    end
  endtask

  // ===========================================================================
  // Register access
  // ===========================================================================
  // Each access returns 1 time unit after its last edge, as stimulus does.
  task automatic reg_wr(input int addr, input logic [31:0] data);
    logic [31:0] unused;
    logic        err;
    u_apb.xfer(1'b1, APB_ADDR_W'(addr), data, 4'hF, unused, err);
    #1;
    check(!err, $sformatf("write 0x%03x completes without PSLVERR", addr));
  endtask

  task automatic reg_rd(input int addr, output logic [31:0] data);
    logic err;
    u_apb.xfer(1'b0, APB_ADDR_W'(addr), '0, 4'h0, data, err);
    #1;
    check(!err, $sformatf("read 0x%03x completes without PSLVERR", addr));
  endtask

  // ===========================================================================
  // Trace
  // ===========================================================================
  int    n_lines;
  int    ln_tick       [MAX_LINES];
  int    ln_core       [MAX_LINES];
  int    ln_edge       [MAX_LINES];
  int    ln_armed      [MAX_LINES];
  int    ln_deadline   [MAX_LINES];
  int    ln_wake       [MAX_LINES];
  int    ln_dirty      [MAX_LINES];
  logic  ln_keep       [MAX_LINES];
  string header_family;

  task automatic load_trace();
    int    fd;
    int    code;
    string line;
    int    f_tick;
    int    f_core;
    int    f_edge;
    int    f_armed;
    int    f_deadline;
    int    f_wake;
    int    f_dirty;
    int    f_seed;
    string f_name;
    n_lines       = 0;
    header_family = "";
    fd            = $fopen(trace_path, "r");
    check(fd != 0, $sformatf("trace %s opens", trace_path));
    if (fd == 0) return;
    while (!$feof(
        fd
    )) begin
      line = "";
      code = $fgets(line, fd);
      if (code == 0 || line.len() == 0) continue;
      if (line.getc(0) == "#") begin
        if ($sscanf(line, "# family %s seed %d", f_name, f_seed) == 2) header_family = f_name;
        continue;
      end
      code = $sscanf(line, "%d %d %d %d %d %d %d", f_tick, f_core, f_edge, f_armed, f_deadline,
                     f_wake, f_dirty);
      if (code != 7) continue;
      if (n_lines >= MAX_LINES) begin
        check(1'b0, $sformatf("trace holds at most %0d lines", MAX_LINES));
        break;
      end
      ln_tick[n_lines]     = f_tick;
      ln_core[n_lines]     = f_core;
      ln_edge[n_lines]     = f_edge;
      ln_armed[n_lines]    = f_armed;
      ln_deadline[n_lines] = f_deadline;
      ln_wake[n_lines]     = f_wake;
      ln_dirty[n_lines]    = f_dirty;
      n_lines++;
    end
    $fclose(fd);
    check(n_lines > 0, $sformatf("trace %s holds idle edges", trace_path));
    check(header_family == family, $sformatf(
          "trace header names family %s (seen %s)", family, header_family));
  endtask

  // ===========================================================================
  // Prefix, window and oracle
  // ===========================================================================
  // A prefix of CUT ticks keeps the edges before TRACE_START + CUT. An event
  // still idle at the cut is ended there by an interrupt, in the replay and
  // in the oracle alike. The window runs from TRACE_START to TAIL_TICKS past
  // the cut, or past the last edge of a whole trace, so that the last wakes
  // complete inside it, and every core runs outside its idle events.
  int cut_at;
  int win_end;
  int n_core_events;
  int n_cluster_events;
  int n_clipped;
  int core_events[N_CORE];
  real oracle_core;
  real oracle_l2;
  real cgonly_core;
  real cgonly_l2;
  real pgonly_core;
  real pgonly_l2;
  real busy_core;
  real busy_l2;
  int oracle_core_pg;
  int oracle_l2_pg;
  int oracle_core_ret;
  int oracle_l2_ret;

  task automatic plan_window();
    int idle_of[N_CORE];
    int last_tick;
    logic [N_CORE-1:0] open_event;
    int c;

    // Keep or clip every line
    last_tick  = TRACE_START;
    open_event = '0;
    n_clipped  = 0;
    for (int i = 0; i < n_lines; i++) begin
      c          = ln_core[i];
      ln_keep[i] = (cut_ticks == 0) || (ln_tick[i] < TRACE_START + cut_ticks);
      if (ln_keep[i]) begin
        open_event[c] = (ln_edge[i] == 1);
        if (ln_tick[i] > last_tick) last_tick = ln_tick[i];
      end
    end
    if (cut_ticks > 0) begin
      cut_at  = TRACE_START + cut_ticks;
      win_end = cut_at + TAIL_TICKS;
      for (int i = 0; i < N_CORE; i++) if (open_event[i]) n_clipped++;
    end else begin
      cut_at  = last_tick + 1;
      win_end = last_tick + TAIL_TICKS;
    end
    check(n_lines == 0 || ln_tick[0] >= TRACE_START, $sformatf(
          "trace starts at or after tick %0d", TRACE_START));
    check(cut_ticks > 0 || open_event == '0, "every event of a whole trace ends");
  endtask

  // Oracle, bounds and busy energy from the kept lines and the clipped ends
  task automatic plan_oracle();
    int  start_of [N_CORE];
    int  cl_idle  [N_CLUSTER];
    int  cl_start [N_CLUSTER];
    int  cl_dirty [N_CLUSTER];
    logic [N_CORE-1:0] idle_now;
    real span;
    real idle_core [N_CORE];
    real idle_l2   [N_CLUSTER];
    int  c;
    int  k;
    int  t;

    span = real'(win_end - TRACE_START);
    for (int i = 0; i < N_CORE; i++) begin
      idle_core[i]   = 0.0;
      core_events[i] = 0;
      start_of[i]    = 0;
    end
    for (int i = 0; i < N_CLUSTER; i++) begin
      cl_idle[i]  = 0;
      cl_start[i] = 0;
      cl_dirty[i] = 0;
      idle_l2[i]  = 0.0;
    end
    idle_now         = '0;
    oracle_core      = 0.0;
    oracle_l2        = 0.0;
    cgonly_core      = 0.0;
    cgonly_l2        = 0.0;
    pgonly_core      = 0.0;
    pgonly_l2        = 0.0;
    oracle_core_pg   = 0;
    oracle_l2_pg     = 0;
    oracle_core_ret  = 0;
    oracle_l2_ret    = 0;
    n_core_events    = 0;
    n_cluster_events = 0;

    // Kept lines, then one clipped exit per event still open at the cut
    for (int i = 0; i <= n_lines + N_CORE; i++) begin
      if (i < n_lines) begin
        if (!ln_keep[i]) continue;
        c = ln_core[i];
        if (ln_edge[i] == 1) begin
          k           = c / CORES_PER_CLUSTER;
          start_of[c] = ln_tick[i];
          idle_now[c] = 1'b1;
          cl_idle[k]++;
          if (cl_idle[k] == CORES_PER_CLUSTER) begin
            cl_start[k] = ln_tick[i];
            cl_dirty[k] = ln_dirty[i];
          end
          continue;
        end
        t = ln_tick[i];
      end else if (i < n_lines + N_CORE) begin
        c = i - n_lines;
        if (!idle_now[c]) continue;
        t = cut_at;
      end else begin
        break;
      end
      add_exit(c, t, start_of, cl_idle, cl_start, cl_dirty, idle_core, idle_l2);
      idle_now[c] = 1'b0;
    end

    // Busy time runs at full power in every policy
    busy_core = 0.0;
    busy_l2   = 0.0;
    for (int i = 0; i < N_CORE; i++) busy_core += p_run(CLASS_CORE) * (span - idle_core[i]);
    for (int i = 0; i < N_CLUSTER; i++) busy_l2 += p_run(CLASS_L2) * (span - idle_l2[i]);
  endtask

  task automatic add_exit(input int c, input int t, input int start_of[N_CORE],
                          inout int cl_idle[N_CLUSTER], input int cl_start[N_CLUSTER],
                          input int cl_dirty[N_CLUSTER], inout real idle_core[N_CORE],
                          inout real idle_l2[N_CLUSTER]);
    real    dur;
    int     k;
    depth_e depth;
    k   = c / CORES_PER_CLUSTER;
    dur = real'(t - start_of[c]);
    idle_core[c] += dur;
    core_events[c]++;
    n_core_events++;
    if (ret_on != 0) begin
      depth = oracle_depth(CLASS_CORE, dur, 0);
      oracle_core += cost_depth(CLASS_CORE, dur, 0, depth);
      if (depth == DEPTH_OFF) oracle_core_pg++;
      if (depth == DEPTH_RET) oracle_core_ret++;
    end else begin
      oracle_core += cost_oracle(CLASS_CORE, dur, 0);
      if (oracle_gates(CLASS_CORE, dur, 0)) oracle_core_pg++;
    end
    cgonly_core += cost_cg(CLASS_CORE, dur);
    pgonly_core += cost_pg(CLASS_CORE, dur, 0);
    if (cl_idle[k] == CORES_PER_CLUSTER) begin
      dur = real'(t - cl_start[k]);
      idle_l2[k] += dur;
      n_cluster_events++;
      if (ret_on != 0) begin
        depth = oracle_depth(CLASS_L2, dur, cl_dirty[k]);
        oracle_l2 += cost_depth(CLASS_L2, dur, cl_dirty[k], depth);
        if (depth == DEPTH_OFF) oracle_l2_pg++;
        if (depth == DEPTH_RET) oracle_l2_ret++;
      end else begin
        oracle_l2 += cost_oracle(CLASS_L2, dur, cl_dirty[k]);
        if (oracle_gates(CLASS_L2, dur, cl_dirty[k])) oracle_l2_pg++;
      end
      cgonly_l2 += cost_cg(CLASS_L2, dur);
      pgonly_l2 += cost_pg(CLASS_L2, dur, cl_dirty[k]);
    end
    cl_idle[k]--;
  endtask

  // ===========================================================================
  // Coefficient consistency
  // ===========================================================================
  // The block's break-even from the programmed words must equal the model's
  // break-even up to the flooring of its three terms.
  task automatic check_coefficients();
    be_coef_t        core_coef;
    be_coef_t        l2_coef;
    real             model;
    longint          block;
    logic            ok;
    longint unsigned core_wait;
    longint unsigned l2_wait;
    longint unsigned l2_wait_next;
    core_coef = prog_coef(CLASS_CORE);
    l2_coef   = prog_coef(CLASS_L2);
    check(block_tbe(core_coef, 0) == longint'(model_tbe(CLASS_CORE, 0)), $sformatf(
          "core break-even of the block (%0d) equals the model's (%0.2f)",
          block_tbe(
              core_coef, 0
          ),
          model_tbe(
              CLASS_CORE, 0
          )
          ));
    ok = 1'b1;
    for (int d = 0; d < 65536; d += 257) begin
      model = model_tbe(CLASS_L2, d);
      block = longint'(block_tbe(l2_coef, d));
      if (real'(block) > model + 0.001 || real'(block) < model - 2.0) begin
        ok = 1'b0;
        $display("L2 break-even at %0d dirty lines: block %0d, model %0.3f", d, block, model);
      end
    end
    check(ok, "L2 break-even of the block is the model's, floored, for dirty counts 0 to 65535");
    check(FIXED_DELAY == int'(block_tbe(core_coef, 0)), "fixed delay is the core break-even");
    if (ret_on != 0) check_ret_coefficients();

    // Default L2 factor: largest one whose clean-L2 wait is within the core's
    core_wait    = block_fallback(block_tbe(core_coef, 0), FALLBACK_Q44);
    l2_wait      = block_fallback(block_tbe(l2_coef, 0), FALLBACK_L2_Q44);
    l2_wait_next = block_fallback(block_tbe(l2_coef, 0), FALLBACK_L2_Q44 + 1);
    check(l2_wait <= core_wait && l2_wait_next > core_wait, $sformatf(
          "L2 factor %0h: clean-L2 wait %0d ticks, next factor %0d ticks, core wait %0d ticks",
          FALLBACK_L2_Q44,
          l2_wait,
          l2_wait_next,
          core_wait
          ));
  endtask

  // The retention words must give the model's break-even times, and the
  // model's T_be_ret and T_x must be the crossings of its own event costs.
  // The order of the thresholds makes the oracle meet the tree rule: a
  // cluster event lies inside an event of each of its cores, and a core is
  // never shallower than its L2 at any duration.
  task automatic check_ret_coefficients();
    logic   ok;
    real    model;
    real    tbe_ret;
    longint block;
    for (int cls = CLASS_CORE; cls <= CLASS_L2; cls++) begin
      tbe_ret = model_tbe_ret(cls);
      block   = (cls == CLASS_CORE) ? longint'(PROG_TBE_RET_CORE) : longint'(PROG_TBE_RET_L2);
      check(real'(block) == tbe_ret, $sformatf(
            "T_be_ret of kind %0d: programmed %0d, model %0.3f", cls, block, tbe_ret));
      check(cost_ret(cls, tbe_ret) > cost_cg(cls, tbe_ret) - 0.001
              && cost_ret(cls, tbe_ret) < cost_cg(cls, tbe_ret) + 0.001, $sformatf(
            "R and clock gating cost the same at T_be_ret of kind %0d", cls));
      check(block_fallback(block, fallback_q44(cls)) == longint'(block), $sformatf(
            "fallback wait before R of kind %0d is T_be_ret", cls));
    end
    check(real'(PROG_TX_CORE) == model_tx(CLASS_CORE, 0), $sformatf(
          "core T_x: programmed %0d, model %0.3f", PROG_TX_CORE, model_tx(CLASS_CORE, 0)));
    ok = 1'b1;
    for (int d = 0; d < 65536; d += 257) begin
      model = model_tx(CLASS_L2, d);
      block = longint'(block_tx(PROG_X_FIXED, PROG_X_LINE, d));
      if (real'(block) > model + 0.001 || real'(block) < model - 3.0) ok = 1'b0;
      if (cost_pg(CLASS_L2, model, d) < cost_ret(CLASS_L2, model) - 0.01
          || cost_pg(CLASS_L2, model, d) > cost_ret(CLASS_L2, model) + 0.01)
        ok = 1'b0;
      if (model < model_tbe(CLASS_L2, d) || model < model_tx(CLASS_CORE, 0)) ok = 1'b0;
      if (!ok) begin
        $display("L2 T_x at %0d dirty lines: block %0d, model %0.3f", d, block, model);
        break;
      end
    end
    check(ok, "L2 T_x of the block is the model's, floored, and OFF and R cost the same there");
    check(cost_pg(CLASS_CORE, model_tx(CLASS_CORE, 0), 0) > cost_ret(
          CLASS_CORE, model_tx(CLASS_CORE, 0)) - 0.001 && cost_pg(
          CLASS_CORE, model_tx(CLASS_CORE, 0), 0) < cost_ret(
          CLASS_CORE, model_tx(CLASS_CORE, 0)) + 0.001,
          "OFF and R of a core cost the same at its T_x");
    check(model_tbe_ret(CLASS_CORE) <= model_tbe_ret(CLASS_L2)
            && model_tbe_ret(CLASS_CORE) < model_tx(CLASS_CORE, 0)
            && model_tbe(CLASS_CORE, 0) < model_tx(CLASS_CORE, 0),
          "core thresholds lie below the L2's, in the order T_be_ret, T_be, T_x");
    check(FIXED_DELAY_RET == int'(PROG_TBE_RET_CORE), "fixed delay with R is the core T_be_ret");
  endtask

  function automatic int fallback_q44(input int cls);
    return (cls == CLASS_CORE) ? fallback : fallback_l2;
  endfunction

  // ===========================================================================
  // Boot and configuration
  // ===========================================================================
  task automatic power_on();
    por_n       = 1'b0;
    i_rst_n     = 1'b0;
    i_ref_rst_n = 1'b0;
    acct_en     = 1'b0;
    chk_en      = 1'b0;
    trace_idle  = '0;
    timer_armed = '0;
    obs_idle_q  = '0;
    obs_end_q   = '0;
    l2_clk_q    = '0;
    for (int k = 0; k < N_CLUSTER; k++) l2_clk_stop[k] = -1;
    for (int k = 0; k < N_CLUSTER; k++) l2_core_off[k] = -1;
    core_pwr_q = '0;
    l2_target = '0;
    for (int c = 0; c < N_CORE; c++) begin
      exit_seq[c]    = 0;
      exit_served[c] = 0;
    end
    repeat (4) @(posedge i_ref_clk);
    por_n = 1'b1;
    repeat (3) @(posedge i_ref_clk);
    #(ref_half / 2 + 17);
    i_ref_rst_n = 1'b1;
    repeat (4) @(posedge i_clk);
    #(CLK_HALF / 3);
    i_rst_n = 1'b1;
  endtask

  function automatic logic dom_running(input int d);
    logic r;
    r = o_dom_clk_en[d] && o_dom_rst_n[d] && !o_dom_iso[d] && dom_pg[d];
    if (d < N_CORE) r = r && !o_core_quiesce_req[d];
    return r;
  endfunction

  task automatic wait_running(input logic [N_DOM-1:0] mask, input string what);
    int   spent;
    logic up;
    spent = 0;
    forever begin
      up = 1'b1;
      for (int d = 0; d < N_DOM; d++) if (mask[d] && !dom_running(d)) up = 1'b0;
      if (up || spent >= 20000) break;
      @(posedge i_clk);
      spent++;
    end
    check(up, $sformatf("%s: domains 0x%07h reach running", what, mask));
  endtask

  task automatic configure();
    logic     [     31:0] data;
    be_coef_t             coef;
    logic     [N_DOM-1:0] measured;
    logic     [N_DOM-1:0] held;
    int                   n;

    // Policy
    mode_code = (mode_name == "table") ? int'(MODE_TABLE) : int'(MODE_FIXED);
    check(mode_name == "table" || mode_name == "fixed", $sformatf("mode %s is known", mode_name));
    data = '0;
    for (int k = 0; k < N_CLUSTER; k++) data[4*k+:3] = 3'(mode_code);
    reg_wr(R_POLICY_MODE, data);
    reg_wr(R_POLICY_CTRL, {
           8'h0, 8'(fallback_l2), 8'(fallback), 2'b00, 2'(CONF_THRESH), 2'b00, 2'(MA_LEN)});
    reg_wr(R_POLICY_DELAY, {16'(UNCORE_DELAY), 16'(fixed_delay)});
    for (int e = 0; e < 7; e += 2) begin
      data = {(e + 1 < 7) ? 16'(BIN_EDGE[e+1]) : 16'h0, 16'(BIN_EDGE[e])};
      reg_wr(R_BIN_EDGE01 + 2 * e, data);
    end

    // Break-even coefficients, core set then L2 set
    for (int s = 0; s < N_BE_KIND; s++) begin
      coef = prog_coef((s == 0) ? CLASS_CORE : CLASS_L2);
      reg_wr(R_BE_E_FIXED + 16 * s, {8'h0, coef.e_fixed});
      reg_wr(R_BE_ENERGY + 16 * s, {coef.recip, coef.e_line});
      reg_wr(R_BE_FLUSH + 16 * s, {8'h0, coef.c_line, coef.k_tick});
      reg_wr(R_BE_RESTORE + 16 * s, {16'h0, coef.t_restore});
    end
    if (ret_on != 0) begin
      reg_wr(R_RET_TBE, {PROG_TBE_RET_L2, PROG_TBE_RET_CORE});
      reg_wr(R_RET_TX, {16'h0, PROG_TX_CORE});
      reg_wr(R_RET_X, {PROG_X_LINE, PROG_X_FIXED});
    end
    reg_wr(R_BE_COMMIT, 32'h1);
    n = 0;
    do begin
      reg_rd(R_BE_COMMIT, data);
      n++;
    end while (data[0] && n < 100);
    check(!data[0], "BE_COMMIT clears after the commit");

    // Retention for both kinds, default depth R
    if (ret_on != 0) begin
      reg_wr(R_RET_PROMO, {16'(PROMO_L2), 16'(PROMO_CORE)});
      reg_wr(R_RET_CTRL, {14'h0, 2'b00, 4'(PROMO_SHIFT), 4'(PROMO_SHIFT), 2'b00, 2'b00, 2'b00,
                          2'b11});
      reg_rd(R_RET_CTRL, data);
      check(data[17:0] == 18'h00003, $sformatf("RET_CTRL reads back 0x%05h", data[17:0]));
    end

    // Every core and L2 powered, then released; LLC, fabric and I/O held on
    measured = '0;
    for (int d = 0; d < N_CORE + N_CLUSTER; d++) measured[d] = 1'b1;
    held             = '0;
    held[DOM_LLC]    = 1'b1;
    held[DOM_FABRIC] = 1'b1;
    held[DOM_IO]     = 1'b1;
    reg_wr(R_DOM_ON, 32'(measured | held));
    wait_running(measured | held, "power-up of every core and L2");
    reg_wr(R_DOM_OFF, 32'(measured));
  endtask

  // ===========================================================================
  // Replay
  // ===========================================================================
  // Trace tick t runs at harness tick t - TRACE_START + tick0. Lines of one
  // tick are applied a few cycles after the tick has crossed into the block.
  int                tick0;
  int                deferred;
  logic [N_CORE-1:0] timer_armed;

  function automatic int to_run_tick(input int t);
    return t - TRACE_START + tick0;
  endfunction

  // Stimulus changes 1 time unit after a control clock edge, so that every
  // process clocked on that edge sees the old value whatever its order.
  task automatic wait_tick(input int t, input int cycles);
    while (ref_ticks < t) @(posedge i_ref_clk);
    repeat (cycles) @(posedge i_clk);
    #1;
  endtask

  task automatic replay();
    int c;
    for (int i = 0; i < n_lines; i++) begin
      if (!ln_keep[i]) continue;
      if (ref_ticks < to_run_tick(ln_tick[i])) begin
        wait_tick(to_run_tick(ln_tick[i]), 6);
      end
      c = ln_core[i];
      l2_target[c/CORES_PER_CLUSTER] = DIRTY_W'(ln_dirty[i]);
      if (ln_edge[i] == 0) begin
        trace_idle[c]  = 1'b0;
        timer_armed[c] = 1'b0;
        exit_seq[c]++;
        if (ln_armed[i] != 0 && ln_wake[i] == 0) reg_wr(R_TIMER_DISARM, 32'(1) << c);
      end else begin
        if (ln_armed[i] != 0) begin
          reg_wr(R_TIMER_DL + 4 * c, 32'(to_run_tick(ln_deadline[i])));
          reg_wr(R_TIMER_ARM, 32'(1) << c);
          timer_armed[c] = 1'b1;
        end
        if (exit_seq[c] != exit_served[c] || i_core_irq[c]) deferred++;
        trace_idle[c] = 1'b1;
      end
    end

    // Events still idle at the cut end there
    if (cut_ticks > 0) begin
      wait_tick(to_run_tick(cut_at), 6);
      for (int i = 0; i < N_CORE; i++) begin
        if (!trace_idle[i]) continue;
        trace_idle[i] = 1'b0;
        exit_seq[i]++;
        if (timer_armed[i]) reg_wr(R_TIMER_DISARM, 32'(1) << i);
      end
    end
  endtask

  // ===========================================================================
  // Watchdog
  // ===========================================================================
  // The run may take its window plus 2000 ticks of boot and slack.
  int   wd_limit;
  logic finished;

  always @(posedge i_ref_clk) begin
    if (!finished && wd_limit > 0 && ref_ticks > wd_limit) begin
      n_fail++;
      $display("%0t FAIL watchdog: run still going at tick %0d (cycle %0d)", $time, ref_ticks, cyc);
      report_and_finish(1'b0);
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================
  real run_core;
  real run_l2;
  longint run_core_off;
  longint run_l2_off;
  longint run_lines;
  longint run_core_ret;
  longint run_l2_ret;
  int     blk_ret_entries;
  int     blk_promotions;

  task automatic account();
    longint window_cyc;
    logic   ok;
    run_core     = 0.0;
    run_l2       = 0.0;
    run_core_off = 0;
    run_l2_off   = 0;
    run_lines    = 0;
    run_core_ret = 0;
    run_l2_ret   = 0;
    window_cyc   = u_meter.cyc_run[0] + u_meter.cyc_cg[0] + u_meter.cyc_off[0] + u_meter.cyc_ret[0];
    ok           = 1'b1;
    for (int d = 0; d < N_CORE + N_CLUSTER; d++) begin
      if (u_meter.cyc_run[d] + u_meter.cyc_cg[d] + u_meter.cyc_off[d] + u_meter.cyc_ret[d]
          != window_cyc)
        ok = 1'b0;
      if (d < N_CORE) begin
        run_core += cost_run(
            CLASS_CORE,
            u_meter.cyc_run[d],
            u_meter.cyc_cg[d],
            u_meter.cyc_off[d],
            clk_per_tick,
            u_meter.n_off[d],
            u_meter.n_lines[d],
            u_meter.cyc_ret[d],
            u_meter.n_ret[d]
        );
        run_core_off += u_meter.n_off[d];
        run_core_ret += u_meter.n_ret[d];
      end else begin
        run_l2 += cost_run(
            CLASS_L2,
            u_meter.cyc_run[d],
            u_meter.cyc_cg[d],
            u_meter.cyc_off[d],
            clk_per_tick,
            u_meter.n_off[d],
            u_meter.n_lines[d],
            u_meter.cyc_ret[d],
            u_meter.n_ret[d]
        );
        run_l2_off += u_meter.n_off[d];
        run_l2_ret += u_meter.n_ret[d];
        run_lines += u_meter.n_lines[d];
      end
    end
    check(ok, "every domain is metered for the whole window");
    check(
        real'(window_cyc) > clk_per_tick * real'(win_end - TRACE_START) - 2.0
          && real'(window_cyc) < clk_per_tick * real'(win_end - TRACE_START) + 2.0,
        $sformatf("metered window of %0d cycles spans %0d ticks", window_cyc, win_end - TRACE_START
        ));
  endtask

  // The block counts R entries and promotions since reset, and no domain
  // idles before the window, so its entries must match the meter's R
  // switch-offs (16-bit counters, far from wrapping in a prefix run).
  task automatic read_ret_counts();
    logic [31:0] data;
    blk_ret_entries = 0;
    blk_promotions  = 0;
    for (int x = 0; x < N_RET; x++) begin
      reg_rd(R_RET_COUNT + 4 * x, data);
      blk_ret_entries += int'(data[15:0]);
      blk_promotions += int'(data[31:16]);
    end
    check(longint'(blk_ret_entries) == run_core_ret + run_l2_ret, $sformatf(
          "R entries counted by the block (%0d) equal the R switch-offs metered (%0d)",
          blk_ret_entries,
          run_core_ret + run_l2_ret
          ));
  endtask

  // Totals are busy energy plus idle energy. The idle figures (total less
  // the busy energy at full power) show the policies apart more sharply.
  task automatic report_and_finish(input logic measured);
    real busy;
    real oracle;
    real run;
    if (finished) return;
    finished = 1'b1;
    if (measured) begin
      busy   = busy_core + busy_l2;
      oracle = busy + oracle_core + oracle_l2;
      run    = run_core + run_l2;
      $display(
          "NOTE quality %s %s: %0d cycles per tick (%0.3f), window %0d ticks, %0d core and %0d cluster events, %0d clipped at the cut, %0d entries deferred",
          family, mode_name, clk_per_tick_arg, clk_per_tick, win_end - TRACE_START, n_core_events,
          n_cluster_events, n_clipped, deferred);
      $display(
          "NOTE quality %s %s: cores %0.0f, L2 %0.0f, idle %0.0f, %0d core and %0d L2 switch-offs, %0d lines flushed",
          family, mode_name, run_core, run_l2, run - busy, run_core_off, run_l2_off, run_lines);
      $display("NOTE quality %s %s: %0d regulator moves and %0d PLL relocks in the window", family,
               mode_name, sum_moves() - rail_moves_start, sum_relocks() - pll_relocks_start);
      if (ret_on != 0) begin
        $display(
            "NOTE quality %s %s: %0d core and %0d L2 R entries metered, %0d R entries and %0d promotions counted by the block",
            family, mode_name, run_core_ret, run_l2_ret, blk_ret_entries, blk_promotions);
        $display("NOTE quality %s oracle: %0d core and %0d L2 events in R", family,
                 oracle_core_ret, oracle_l2_ret);
      end
      $display(
          "NOTE quality %s oracle: cores %0.0f, L2 %0.0f, idle %0.0f, %0d core and %0d L2 events gated",
          family, busy_core + oracle_core, busy_l2 + oracle_l2, oracle - busy, oracle_core_pg,
          oracle_l2_pg);
      $display(
          "NOTE quality %s bounds: clock gating only %0.0f (idle %0.0f), gating at once %0.0f (idle %0.0f)",
          family, busy + cgonly_core + cgonly_l2, cgonly_core + cgonly_l2,
          busy + pgonly_core + pgonly_l2, pgonly_core + pgonly_l2);
      $display("MEASURE %s %s %s %0.0f", run_name, family, mode_name, run);
      $display("MEASURE %s %s oracle %0.0f", run_name, family, oracle);
      $display("MEASURE %s_idle %s %s %0.0f", run_name, family, mode_name, run - busy);
      $display("MEASURE %s_idle %s oracle %0.0f", run_name, family, oracle - busy);
    end
    $display("RESULT %s_%s_%s: %0d passed, %0d failed", run_name, family, mode_name, n_pass,
             n_fail);
    $finish;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    logic [31:0] data;
    logic        ok;
    n_pass   = 0;
    n_fail   = 0;
    deferred = 0;
    finished = 1'b0;
    wd_limit = 0;
`ifdef VERILATOR
    $assertoff;
`endif
    power_on();
`ifdef VERILATOR
    $asserton;
`endif
    load_trace();
    plan_window();
    plan_oracle();
    check_coefficients();
    wd_limit = win_end - TRACE_START + 2000;

    // Boot, time base and configuration
    reg_rd(R_ID, data);
    repeat (8) @(posedge i_clk);
    #1;
    chk_en = 1'b1;
    wait_running(BOOT_MASK, "boot");
    reg_rd(R_NOW, data);
    check(int'(data) == ref_ticks || int'(data) + 1 == ref_ticks, $sformatf(
          "NOW (%0d) matches the harness tick count (%0d)", data, ref_ticks));
    configure();

    // Replay inside the metered window
    tick0 = ref_ticks + 2;
    wait_tick(tick0, 1);
    acct_en           = 1'b1;
    rail_moves_start  = sum_moves();
    pll_relocks_start = sum_relocks();
    replay();
    wait_tick(to_run_tick(win_end), 1);
    acct_en = 1'b0;

    // Every event ended with a wake and every core runs again
    ok = 1'b1;
    for (int c = 0; c < N_CORE; c++) begin
      if (!core_executing[c] || int'(core_wakes[c]) != core_events[c]) begin
        ok = 1'b0;
        $display("core %0d: executing %0b, %0d wakes for %0d trace events", c, core_executing[c],
                 core_wakes[c], core_events[c]);
      end
    end
    check(ok, "every core woke once per trace event and runs at the end of the window");
    ok = 1'b1;
    for (int d = 0; d < N_DOM; d++) if (dom_err_lost[d] != 0 || dom_err_exposed[d] != 0) ok = 1'b0;
    check(ok, "no domain lost unsaved state or exposed state before its restore");
    check(u_apb.n_timeout == 0, "every APB transfer completed");
    check(n_waits > 0 && n_wait_bad == 0, $sformatf(
          "each of %0d pre-flush waits seen at the pins is one the mode allows (%0d not)",
          n_waits,
          n_wait_bad
          ));
    account();
    if (ret_on != 0) read_ret_counts();
    report_and_finish(1'b1);
  end

endmodule
