// =============================================================================
// pnc_top.sv : Panacade-PMU power management subsystem top level
// =============================================================================

module pnc_top
  import pnc_pkg::*;
(
    // Clocks and resets
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ref_clk,
    input logic i_ref_rst_n,

    // APB4 slave
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,
    output logic                  o_irq,

    // Cores
    input  logic [N_CORE-1:0] i_core_idle,
    output logic [N_CORE-1:0] o_core_quiesce_req,
    input  logic [N_CORE-1:0] i_core_quiesce_ack,

    // Activity events, one-cycle pulses per domain and class
    input logic [N_DOM-1:0][N_CLASS-1:0] i_dom_activity,

    // Cluster L2 caches
    input  logic [N_CLUSTER-1:0][DIRTY_W-1:0] i_l2_dirty_gray,
    output logic [N_CLUSTER-1:0]              o_l2_flush_req,
    output logic [N_CLUSTER-1:0]              o_l2_flush_abort,
    input  logic [N_CLUSTER-1:0]              i_l2_flush_done,

    // Power domains
    output logic [N_DOM-1:0]            o_dom_clk_en,
    output logic [N_DOM-1:0]            o_dom_iso,
    output logic [N_DOM-1:0]            o_dom_rst_n,
    output logic [N_DOM-1:0]            o_dom_save_req,
    input  logic [N_DOM-1:0]            i_dom_save_ack,
    output logic [N_DOM-1:0]            o_dom_restore_req,
    input  logic [N_DOM-1:0]            i_dom_restore_ack,
    output logic [N_DOM-1:0][N_SEG-1:0] o_dom_seg_en,
    input  logic [N_DOM-1:0][N_SEG-1:0] i_dom_seg_ack,

    // Retention handshake of the cores and L2s
    output logic [N_RET-1:0] o_dom_ret_req,
    input  logic [N_RET-1:0] i_dom_ret_ack,

    // Voltage regulators
    output logic [N_RAIL-1:0][VID_W-1:0] o_rail_vid,
    output logic [N_RAIL-1:0]            o_rail_req,
    input  logic [N_RAIL-1:0]            i_rail_ack,

    // PLLs
    output logic [N_PLL-1:0][FREQ_W-1:0] o_pll_freq,
    output logic [N_PLL-1:0]             o_pll_update,
    output logic [N_PLL-1:0]             o_pll_en,
    input  logic [N_PLL-1:0]             i_pll_lock,

    // Thermal sensors
    input logic [N_SENSOR-1:0][TEMP_W-1:0] i_sensor_temp,
    input logic [N_SENSOR-1:0]             i_sensor_valid,

    // Wake sources
    input logic [N_CORE-1:0] i_core_irq,
    input logic [ N_DEV-1:0] i_dev_wake,
    input logic              i_ext_wake,

    // Limits
    output logic                 o_thermal_trip,
    output logic [N_CLUSTER-1:0] o_cluster_throttle,

    // Control clock request to the clock controller
    output logic o_clk_req,
    input  logic i_clk_ready
);

  // ===========================================================================
  // Shared nets
  // ===========================================================================
  logic                                      rst_n;
  logic                                      rst_sw_n;
  logic       [     TICK_W-1:0]              now;
  logic                                      now_valid;
  logic                                      tick;
  logic                                      aon_reset;
  logic       [     N_CORE-1:0]              timer_fire;

  cfg_t                                      cfg;
  logic       [N_DP_CLIENT-1:0]              dp_gnt;
  logic       [N_DP_CLIENT-1:0]              dp_res_valid;
  logic       [     DP_R_W-1:0]              dp_res;
  sts_t                                      sts;
  hw_upd_t                                   hw_upd;

  // Synchronized inputs
  logic       [     N_CORE-1:0]              core_idle_s;
  logic       [     N_CORE-1:0]              core_quiesce_ack_s;
  logic       [     N_CORE-1:0]              core_irq_s;
  logic       [  N_CLUSTER-1:0][DIRTY_W-1:0] l2_dirty_gray_s;
  logic       [  N_CLUSTER-1:0]              l2_flush_done_s;
  logic       [      N_DOM-1:0]              dom_save_ack_s;
  logic       [      N_DOM-1:0]              dom_restore_ack_s;
  logic       [      N_DOM-1:0][  N_SEG-1:0] dom_seg_ack_s;
  logic       [      N_RET-1:0]              dom_ret_ack_s;
  logic       [     N_RAIL-1:0]              rail_ack_s;
  logic       [      N_PLL-1:0]              pll_lock_s;
  logic       [      N_DEV-1:0]              dev_wake_s;
  logic                                      ext_wake_s;

  // Idle monitor to predictor
  logic       [      N_CTX-1:0]              ctx_idle;
  evt_tag_t   [      N_CTX-1:0]              ctx_tag;
  logic                                      ievt_valid;
  logic       [      CTX_W-1:0]              ievt_ctx;
  logic                                      ievt_entry;
  evt_tag_t                                  ievt_tag;
  logic       [      DUR_W-1:0]              ievt_dur;
  logic       [      BIN_W-1:0]              ievt_bin;
  logic       [     HIST_W-1:0]              ievt_hist;
  logic       [      DUR_W-1:0]              ievt_ma;
  logic                                      ievt_ma_valid;
  logic                                      ievt_demoted;

  // Predictor and break-even
  logic                                      be_req;
  logic       [      CTX_W-1:0]              be_req_ctx;
  logic                                      be_res_valid;
  logic       [      CTX_W-1:0]              be_res_ctx;
  logic       [      DUR_W-1:0]              be_res_tbe;
  logic       [      DUR_W-1:0]              be_res_fallback;
  logic                                      be_req_ret;
  logic       [      DUR_W-1:0]              be_res_tx;
  logic       [      DUR_W-1:0]              be_res_tbe_ret;
  logic       [      DUR_W-1:0]              be_core_tx;
  logic                                      dec_valid;
  logic       [      CTX_W-1:0]              dec_ctx;
  logic       [      DUR_W-1:0]              dec_wait;
  logic                                      dec_deep;
  logic       [      DUR_W-1:0]              dec_promo;

  // Shared datapath clients
  logic       [N_DP_CLIENT-1:0]              dp_req;
  dp_op_t     [N_DP_CLIENT-1:0]              dp_op;

  // Power estimation
  logic       [   ENERGY_W-1:0]              pkg_energy;
  logic       [   ENERGY_W-1:0]              energy_snap;
  logic                                      energy_snap_valid;

  // Flush interfaces
  logic       [  N_CLUSTER-1:0][DIRTY_W-1:0] l2_dirty;
  logic       [  N_CLUSTER-1:0]              flush_go;
  logic       [  N_CLUSTER-1:0]              flush_busy;
  logic       [  N_CLUSTER-1:0]              flush_done;
  logic       [  N_CLUSTER-1:0]              flush_error;
  logic       [  N_CLUSTER-1:0]              flush_pause;

  // Voltage and frequency scaling
  logic       [      N_PLL-1:0]              pll_relock;
  logic       [     N_RAIL-1:0][  VID_W-1:0] rail_vid_now;
  logic       [      N_PLL-1:0][ FREQ_W-1:0] pll_freq_now;

  // Sequencers and tree
  logic       [      N_DOM-1:0]              dom_wake;
  logic       [      N_DOM-1:0]              dom_entry_ok;
  logic       [      N_DOM-1:0]              dom_iso_ok;
  logic       [      N_DOM-1:0]              dom_parent_pg;
  logic       [      N_DOM-1:0]              dom_parent_clk;
  logic       [      N_DOM-1:0]              dom_parent_iso_off;
  logic       [      N_DOM-1:0]              dom_seg_req;
  logic       [      N_DOM-1:0]              dom_seg_grant;
  logic       [      N_DOM-1:0]              dom_ready;
  logic       [      N_DOM-1:0]              dom_off;
  logic       [      N_DOM-1:0]              dom_gated;
  logic       [      N_DOM-1:0]              dom_pwr_good;
  logic       [      N_DOM-1:0]              dom_clk_on;
  logic       [      N_DOM-1:0]              dom_awake;
  logic       [      N_DOM-1:0]              dom_faulted;
  logic       [      N_DOM-1:0]              dom_promote;
  logic       [     N_CORE-1:0]              core_promote;
  logic       [      N_DOM-1:0]              dom_clk_en_nxt;
  logic       [      N_DOM-1:0]              dom_rst_n_nxt;
  seq_state_e [      N_DOM-1:0]              dom_state;

  // Retention status of the sequencers and retention rules of the tree
  logic       [      N_DOM-1:0]              dom_down;
  logic       [      N_DOM-1:0]              dom_ret;
  logic       [      N_DOM-1:0]              dom_ret_busy;
  logic       [      N_DOM-1:0]              dom_committed;
  logic       [      N_DOM-1:0]              dom_ret_fail;
  logic       [      N_DOM-1:0]              dom_deep;
  logic       [      N_DOM-1:0]              dom_deep_hold;
  logic       [      N_DOM-1:0]              dom_flush_hold;
  logic       [      N_DOM-1:0]              dom_run;
  logic       [      N_DOM-1:0]              dom_lost;
  logic       [      N_DOM-1:0]              dom_ret_vid_ok;
  logic       [      N_RET-1:0]              ret_entry;
  logic       [      N_RET-1:0]              promo_start;
  logic       [      N_DOM-1:0]              dep_ret_ok;
  logic       [      N_DOM-1:0]              dep_depth_off;
  logic       [     N_CORE-1:0]              dep_promote_deep;
  logic       [      N_DOM-1:0]              dep_promote_now;
  logic       [      N_DOM-1:0]              dep_parent_run;
  logic       [      N_DOM-1:0]              dep_parent_lost;
  logic       [      N_DOM-1:0]              dep_child_ret_fail;
  logic       [      N_DOM-1:0]              dep_child_ret_busy;
  // Only the core sequencers drive a quiesce request
  // verilator lint_off UNUSEDSIGNAL
  logic       [      N_DOM-1:0]              dom_quiesce_req;
  // verilator lint_on UNUSEDSIGNAL

  // Event log sources: one per domain, the package and the limits
  localparam int N_EVT_SRC = N_LOG_SRC;
  logic [  N_EVT_SRC-1:0]                 evt_valid;
  logic [  N_EVT_SRC-1:0][EVT_CODE_W-1:0] evt_code;
  logic [  N_EVT_SRC-1:0][ EVT_ARG_W-1:0] evt_arg;
  logic [  N_EVT_SRC-1:0]                 evt_ack;
  logic [      N_IRQ-1:0]                 irq_set;
  logic                                   dvfs_evt_valid;
  logic [ EVT_CODE_W-1:0]                 dvfs_evt_code;
  logic [  EVT_ARG_W-1:0]                 dvfs_evt_arg;
  logic                                   dvfs_evt_ack;

  // Package sleep
  logic                                   apb_hold;
  logic                                   pkg_dvfs_sleep;
  logic                                   pkg_sleep_ready;
  logic                                   pkg_req;
  logic [     TICK_W-1:0]                 pkg_deadline;
  logic                                   pkg_deadline_valid;
  logic                                   pkg_cancel;
  logic                                   pkg_ack;
  logic                                   pkg_wake;
  logic                                   pkg_slept;
  logic                                   pkg_irq_sleep;
  logic                                   pkg_irq_wake;
  logic [PKG_STATE_W-1:0]                 pkg_state;
  logic [     TICK_W-1:0]                 pkg_residency;

  // Capping, thermal limits and current throttle
  logic [      N_PLL-1:0][    FREQ_W-1:0] ceiling;
  logic [     N_RAIL-1:0][  PSTATE_W-1:0] therm_pstate;
  logic [     N_RAIL-1:0]                 therm_lost;
  logic [     FRAC_W-1:0]                 cap_frac;
  logic                                   cap_sat;
  logic                                   cap_hold;
  logic                                   irq_trip;
  logic                                   irq_hot;
  logic                                   irq_cap_sat;
  logic                                   irq_stale;

  // Package power and rail temperatures
  logic [    POWER_W-1:0]                 pkg_power;
  logic                                   pkg_power_valid;
  logic [     N_RAIL-1:0][    TEMP_W-1:0] rail_temp;
  logic [     N_RAIL-1:0]                 rail_temp_valid;
  logic [   N_SENSOR-1:0]                 sensor_stale;
  logic [     N_RAIL-1:0]                 rail_lost;

  // Post-reset RAM clearing
  logic                                   idle_init_done;
  logic                                   predict_init_done;
  logic                                   init_done;

  // ===========================================================================
  // Resets, time base, timers and synchronizers
  // ===========================================================================
  pnc_rst_clk u_rst_clk (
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
      .i_timer_deadline    (cfg.timer_deadline),
      .i_timer_arm         (cfg.timer_arm),
      .o_timer_fire        (timer_fire),
      .i_core_idle         (i_core_idle),
      .i_core_quiesce_ack  (i_core_quiesce_ack),
      .i_core_irq          (i_core_irq),
      .i_l2_dirty_gray     (i_l2_dirty_gray),
      .i_l2_flush_done     (i_l2_flush_done),
      .i_dom_save_ack      (i_dom_save_ack),
      .i_dom_restore_ack   (i_dom_restore_ack),
      .i_dom_ret_ack       (i_dom_ret_ack),
      .i_dom_seg_ack       (i_dom_seg_ack),
      .i_rail_ack          (i_rail_ack),
      .i_pll_lock          (i_pll_lock),
      .i_dev_wake          (i_dev_wake),
      .i_ext_wake          (i_ext_wake),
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
      .o_dom_clk_en        (o_dom_clk_en),
      .o_dom_rst_n         (o_dom_rst_n),
      .i_pkg_sleep_req     (pkg_req),
      .i_pkg_deadline      (pkg_deadline),
      .i_pkg_deadline_valid(pkg_deadline_valid),
      .o_pkg_sleep_ack     (pkg_ack),
      .o_pkg_wake          (pkg_wake),
      .o_pkg_slept         (pkg_slept),
      .i_pkg_cancel        (pkg_cancel),
      .i_psel              (i_psel),
      .o_clk_req           (o_clk_req),
      .i_clk_ready         (i_clk_ready)
  );

  // ===========================================================================
  // Register file, event log and interrupts
  // ===========================================================================
  assign init_done = idle_init_done & predict_init_done;

  // Estimation read port of the leakage table
  logic              leak_rd_en;
  logic [       7:0] leak_rd_addr;
  logic [LEAK_W-1:0] leak_rd_data;

  pnc_regs u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .i_pstrb       (i_pstrb),
      .i_pprot       (i_pprot),
      .o_prdata      (o_prdata),
      .o_pready      (o_pready),
      .o_pslverr     (o_pslverr),
      .i_init_done   (init_done),
      .i_apb_hold    (apb_hold),
      .i_leak_rd_en  (leak_rd_en),
      .i_leak_rd_addr(leak_rd_addr),
      .o_leak_rd_data(leak_rd_data),
      .o_cfg         (cfg),
      .i_sts         (sts),
      .i_hw          (hw_upd),
      .i_now         (now),
      .i_evt_valid   (evt_valid),
      .i_evt_code    (evt_code),
      .i_evt_arg     (evt_arg),
      .o_evt_ack     (evt_ack),
      .i_irq_set     (irq_set),
      .o_irq         (o_irq),
      .i_ret_entry   (ret_entry),
      .i_promo_start (promo_start)
  );

  // ===========================================================================
  // Idle decision path
  // ===========================================================================
  pnc_idle_mon u_idle_mon (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_ma_len        (cfg.ma_len),
      .i_bin_edge      (cfg.bin_edge),
      .i_storm_interval(cfg.storm_interval),
      .i_storm_thresh  (cfg.storm_thresh),
      .i_now           (now),
      .i_now_valid     (now_valid),
      .i_tick          (tick),
      .i_aon_reset     (aon_reset),
      .i_core_idle     (core_idle_s),
      .i_core_wake     (dom_wake[N_CORE-1:0]),
      .i_core_awake    (dom_awake[N_CORE-1:0]),
      .i_core_down     (dom_down[N_CORE-1:0]),
      .i_l2_wake       (dom_wake[DOM_L2_0+:N_CLUSTER]),
      .i_l2_awake      (dom_awake[DOM_L2_0+:N_CLUSTER]),
      .o_ctx_idle      (ctx_idle),
      .o_ctx_tag       (ctx_tag),
      .o_evt_valid     (ievt_valid),
      .o_evt_ctx       (ievt_ctx),
      .o_evt_entry     (ievt_entry),
      .o_evt_tag       (ievt_tag),
      .o_evt_dur       (ievt_dur),
      .o_evt_bin       (ievt_bin),
      .o_evt_hist      (ievt_hist),
      .o_evt_ma        (ievt_ma),
      .o_evt_ma_valid  (ievt_ma_valid),
      .o_evt_demoted   (ievt_demoted),
      .o_init_done     (idle_init_done)
  );

  pnc_predict u_predict (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_mode           (cfg.mode),
      .i_conf_thresh    (cfg.conf_thresh),
      .i_fixed_delay    (cfg.fixed_delay),
      .i_bin_edge       (cfg.bin_edge),
      .i_ret_en         (cfg.ret_en),
      .i_ret_deep       (cfg.ret_deep),
      .i_ret_promo_shift(cfg.ret_promo_shift),
      .i_ret_promo_dis  (cfg.ret_promo_dis),
      .i_ret_promo      (cfg.ret_promo),
      .i_timer_deadline (cfg.timer_deadline),
      .i_timer_arm      (cfg.timer_arm),
      .i_now            (now),
      .i_ctx_idle       (ctx_idle),
      .i_ctx_tag        (ctx_tag),
      .i_evt_valid      (ievt_valid),
      .i_evt_ctx        (ievt_ctx),
      .i_evt_entry      (ievt_entry),
      .i_evt_tag        (ievt_tag),
      .i_evt_dur        (ievt_dur),
      .i_evt_bin        (ievt_bin),
      .i_evt_hist       (ievt_hist),
      .i_evt_ma         (ievt_ma),
      .i_evt_ma_valid   (ievt_ma_valid),
      .i_evt_demoted    (ievt_demoted),
      .o_be_req         (be_req),
      .o_be_ctx         (be_req_ctx),
      .o_be_ret         (be_req_ret),
      .i_be_valid       (be_res_valid),
      .i_be_ctx         (be_res_ctx),
      .i_be_tbe         (be_res_tbe),
      .i_be_fallback    (be_res_fallback),
      .i_be_tx          (be_res_tx),
      .i_be_tbe_ret     (be_res_tbe_ret),
      .i_core_tx        (be_core_tx),
      .o_dec_valid      (dec_valid),
      .o_dec_ctx        (dec_ctx),
      .o_dec_wait       (dec_wait),
      .o_dec_deep       (dec_deep),
      .o_dec_promo      (dec_promo),
      .o_init_done      (predict_init_done)
  );

  pnc_breakeven u_breakeven (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_be_shadow      (cfg.be_shadow),
      .i_be_commit      (cfg.be_commit),
      .o_be_committed   (hw_upd.be_committed),
      .i_fallback_factor(cfg.fallback_factor),
      .i_l2_dirty       (l2_dirty),
      .i_req            (be_req),
      .i_req_ctx        (be_req_ctx),
      .i_req_ret        (be_req_ret),
      .o_res_valid      (be_res_valid),
      .o_res_ctx        (be_res_ctx),
      .o_res_tbe        (be_res_tbe),
      .o_res_fallback   (be_res_fallback),
      .o_res_tx         (be_res_tx),
      .o_res_tbe_ret    (be_res_tbe_ret),
      .o_core_tx        (be_core_tx),
      .i_dp_req         (dp_req),
      .i_dp_op          (dp_op),
      .o_dp_gnt         (dp_gnt),
      .o_dp_res_valid   (dp_res_valid),
      .o_dp_res         (dp_res)
  );

  // ===========================================================================
  // L2 flush interfaces
  // ===========================================================================
  // The flush watchdog pauses while the cluster PLL relocks
  assign flush_pause = pll_relock[PLL_CL0+:N_CLUSTER];

  for (genvar c = 0; c < N_CLUSTER; c++) begin : g_flush
    pnc_flush_if u_flush_if (
        .i_clk            (i_clk),
        .i_rst_n          (rst_n),
        .i_to_flush       (cfg.to_flush),
        .i_dirty_gray_s   (l2_dirty_gray_s[c]),
        .o_dirty          (l2_dirty[c]),
        .i_go             (flush_go[c]),
        .i_pause          (flush_pause[c]),
        .o_busy           (flush_busy[c]),
        .o_done           (flush_done[c]),
        .o_error          (flush_error[c]),
        .o_l2_flush_req   (o_l2_flush_req[c]),
        .o_l2_flush_abort (o_l2_flush_abort[c]),
        .i_l2_flush_done_s(l2_flush_done_s[c])
    );
  end

  // ===========================================================================
  // Domain sequencers
  // ===========================================================================
  for (genvar d = 0; d < N_DOM; d++) begin : g_seq
    localparam int CLUSTER = dom_cluster(d);
    localparam bit IS_L2 = dom_kind(d) == KIND_L2;

    logic             dec_hit;
    logic [N_SEG-1:0] seg_en;
    // Only an L2 sequencer starts a flush
    // verilator lint_off UNUSEDSIGNAL
    logic             flush_go_d;
    // verilator lint_on UNUSEDSIGNAL

    // Only the core and L2 sequencers retain
    // verilator lint_off UNUSEDSIGNAL
    logic             ret_req;
    logic             ret_entry_d;
    logic             promo_start_d;
    // verilator lint_on UNUSEDSIGNAL
    logic             ret_ack;
    logic             promote_deep;

    logic             promote;
    logic             idle;
    logic             quiesce_ack;
    logic             flush_busy_d;
    logic             flush_done_d;
    logic             flush_error_d;
    logic             dirty_zero;

    assign dec_hit = dec_valid && dom_has_ctx(d) && (dec_ctx == CTX_W'(dom_ctx(d)));

    // Core-only and L2-only inputs
    if (d < N_CORE) begin : g_core_in
      assign promote      = core_promote[d];
      assign promote_deep = dep_promote_deep[d];
      assign idle         = core_idle_s[d];
      assign quiesce_ack  = core_quiesce_ack_s[d];
    end else begin : g_other_in
      assign promote      = 1'b0;
      assign promote_deep = 1'b0;
      assign idle         = 1'b1;
      assign quiesce_ack  = 1'b0;
    end

    if (d < N_RET) begin : g_ret
      assign ret_ack          = dom_ret_ack_s[d];
      assign o_dom_ret_req[d] = ret_req;
      assign ret_entry[d]     = ret_entry_d;
      assign promo_start[d]   = promo_start_d;
    end else begin : g_no_ret
      assign ret_ack = 1'b0;
    end

    if (IS_L2) begin : g_l2_in
      assign flush_busy_d  = flush_busy[CLUSTER];
      assign flush_done_d  = flush_done[CLUSTER];
      assign flush_error_d = flush_error[CLUSTER];
      assign dirty_zero    = l2_dirty[CLUSTER] == '0;
    end else begin : g_other_flush
      assign flush_busy_d  = 1'b0;
      assign flush_done_d  = 1'b0;
      assign flush_error_d = 1'b0;
      assign dirty_zero    = 1'b1;
    end

    pnc_domain_seq #(
        .DOM(d)
    ) u_seq (
        .i_clk           (i_clk),
        .i_rst_n         (rst_n),
        .i_rst_sw_n      (rst_sw_n),
        .i_tick          (tick),
        .i_sw_on         (cfg.sw_on[d]),
        .i_retry         (cfg.retry[d]),
        .i_to_quiesce    (cfg.to_quiesce),
        .i_to_save       (cfg.to_save),
        .i_to_restore    (cfg.to_restore),
        .i_to_switch     (cfg.to_switch),
        .i_to_ready      (cfg.to_ready),
        .i_to_retain     (cfg.to_retain),
        .i_to_rrestore   (cfg.to_rrestore),
        .i_uncore_delay  (cfg.uncore_delay),
        .i_dec_valid     (dec_hit),
        .i_dec_wait      (dec_wait),
        .i_dec_deep      (dec_deep),
        .i_dec_promo     (dec_promo),
        .i_promote       (promote),
        .i_wake          (dom_wake[d]),
        .i_entry_ok      (dom_entry_ok[d]),
        .i_iso_ok        (dom_iso_ok[d]),
        .i_parent_pg     (dom_parent_pg[d]),
        .i_parent_clk    (dom_parent_clk[d]),
        .i_parent_iso_off(dom_parent_iso_off[d]),
        .o_seg_req       (dom_seg_req[d]),
        .i_seg_grant     (dom_seg_grant[d]),
        .i_ready         (dom_ready[d]),
        .i_ret_ok        (dep_ret_ok[d]),
        .i_depth_off     (dep_depth_off[d]),
        .i_promote_deep  (promote_deep),
        .i_promote_now   (dep_promote_now[d]),
        .i_parent_run    (dep_parent_run[d]),
        .i_parent_lost   (dep_parent_lost[d]),
        .i_child_ret_fail(dep_child_ret_fail[d]),
        .i_child_ret_busy(dep_child_ret_busy[d]),
        .i_ret_vid_ok    (dom_ret_vid_ok[d]),
        .i_idle          (idle),
        .i_quiesce_ack   (quiesce_ack),
        .i_save_ack      (dom_save_ack_s[d]),
        .i_restore_ack   (dom_restore_ack_s[d]),
        .i_seg_ack       (dom_seg_ack_s[d]),
        .i_ret_ack       (ret_ack),
        .o_flush_go      (flush_go_d),
        .i_flush_busy    (flush_busy_d),
        .i_flush_done    (flush_done_d),
        .i_flush_error   (flush_error_d),
        .i_dirty_zero    (dirty_zero),
        .o_quiesce_req   (dom_quiesce_req[d]),
        .o_iso           (o_dom_iso[d]),
        .o_save_req      (o_dom_save_req[d]),
        .o_restore_req   (o_dom_restore_req[d]),
        .o_seg_en        (seg_en),
        .o_ret_req       (ret_req),
        .o_clk_en_nxt    (dom_clk_en_nxt[d]),
        .o_rst_n_nxt     (dom_rst_n_nxt[d]),
        .o_state         (dom_state[d]),
        .o_off           (dom_off[d]),
        .o_gated         (dom_gated[d]),
        .o_pwr_good      (dom_pwr_good[d]),
        .o_clk_on        (dom_clk_on[d]),
        .o_awake         (dom_awake[d]),
        .o_faulted       (dom_faulted[d]),
        .o_promote       (dom_promote[d]),
        .o_down          (dom_down[d]),
        .o_ret           (dom_ret[d]),
        .o_ret_busy      (dom_ret_busy[d]),
        .o_committed     (dom_committed[d]),
        .o_ret_fail      (dom_ret_fail[d]),
        .o_deep          (dom_deep[d]),
        .o_deep_hold     (dom_deep_hold[d]),
        .o_flush_hold    (dom_flush_hold[d]),
        .o_run           (dom_run[d]),
        .o_lost          (dom_lost[d]),
        .o_ret_entry     (ret_entry_d),
        .o_promo_start   (promo_start_d),
        .o_evt_valid     (evt_valid[d]),
        .o_evt_code      (evt_code[d]),
        .i_evt_ack       (evt_ack[d])
    );

    // Domain events carry no argument
    assign evt_arg[d] = '0;

    assign o_dom_seg_en[d] = seg_en;

    if (IS_L2) begin : g_l2
      assign flush_go[CLUSTER] = flush_go_d;
    end
  end

  assign o_core_quiesce_req = dom_quiesce_req[N_CORE-1:0];

  // ===========================================================================
  // Domain tree and rush current
  // ===========================================================================
  pnc_dep u_dep (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_rush_budget   (cfg.rush_budget),
      .i_seg_cost      (cfg.seg_cost),
      .i_sw_on         (cfg.sw_on),
      .i_core_idle     (core_idle_s),
      .i_core_irq      (core_irq_s),
      .i_timer_fire    (timer_fire),
      .i_dev_wake      (dev_wake_s),
      .i_ext_wake      (ext_wake_s),
      .i_off           (dom_off),
      .i_gated         (dom_gated),
      .i_pwr_good      (dom_pwr_good),
      .i_clk_on        (dom_clk_on),
      .i_iso           (o_dom_iso),
      .i_awake         (dom_awake),
      .i_promote       (dom_promote),
      .i_down          (dom_down),
      .i_ret           (dom_ret),
      .i_ret_busy      (dom_ret_busy),
      .i_committed     (dom_committed),
      .i_ret_fail      (dom_ret_fail),
      .i_deep          (dom_deep),
      .i_deep_hold     (dom_deep_hold),
      .i_flush_hold    (dom_flush_hold),
      .i_run           (dom_run),
      .i_lost          (dom_lost),
      .i_seg_req       (dom_seg_req),
      .i_seg_en        (o_dom_seg_en),
      .i_seg_ack       (dom_seg_ack_s),
      .o_wake          (dom_wake),
      .o_entry_ok      (dom_entry_ok),
      .o_iso_ok        (dom_iso_ok),
      .o_parent_pg     (dom_parent_pg),
      .o_parent_clk    (dom_parent_clk),
      .o_parent_iso_off(dom_parent_iso_off),
      .o_core_promote  (core_promote),
      .o_seg_grant     (dom_seg_grant),
      .o_ret_ok        (dep_ret_ok),
      .o_depth_off     (dep_depth_off),
      .o_promote_deep  (dep_promote_deep),
      .o_promote_now   (dep_promote_now),
      .o_parent_run    (dep_parent_run),
      .o_parent_lost   (dep_parent_lost),
      .o_child_ret_fail(dep_child_ret_fail),
      .o_child_ret_busy(dep_child_ret_busy)
  );

  // ===========================================================================
  // Voltage and frequency scaling
  // ===========================================================================
  pnc_dvfs u_dvfs (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_pstate        (cfg.pstate),
      .i_pstate_req    (cfg.pstate_req),
      .i_idle_pstate   (cfg.idle_pstate),
      .i_idle_pstate_en(cfg.idle_pstate_en),
      .i_rail_floor    (cfg.rail_floor),
      .i_rail_sleep    (cfg.rail_sleep),
      .i_io_vid        (cfg.io_vid),
      .i_llc_follow    (cfg.llc_follow),
      .i_to_rail       (cfg.to_rail),
      .i_to_pll        (cfg.to_pll),
      .i_dom_state     (dom_state),
      .i_ceiling       (ceiling),
      .i_pkg_sleep     (pkg_dvfs_sleep),
      .i_dom_down      (dom_down),
      .i_dom_ret       (dom_ret),
      .i_ret_vid       (cfg.ret_vid),
      .o_rail_vid      (o_rail_vid),
      .o_rail_req      (o_rail_req),
      .i_rail_ack      (rail_ack_s),
      .o_pll_freq      (o_pll_freq),
      .o_pll_update    (o_pll_update),
      .o_pll_en        (o_pll_en),
      .i_pll_lock      (pll_lock_s),
      .o_dom_ready     (dom_ready),
      .o_dom_ret_vid_ok(dom_ret_vid_ok),
      .o_pll_relock    (pll_relock),
      .o_rail_vid_now  (rail_vid_now),
      .o_pll_freq_now  (pll_freq_now),
      .o_sleep_ready   (pkg_sleep_ready),
      .o_evt_valid     (dvfs_evt_valid),
      .o_evt_code      (dvfs_evt_code),
      .o_evt_arg       (dvfs_evt_arg),
      .i_evt_ack       (dvfs_evt_ack)
  );

  // ===========================================================================
  // Activity register
  // ===========================================================================
  // The pulses are registered here once for the estimate and the throttle,
  // so that no pin drives a counter or an adder tree.
  logic [N_DOM-1:0][N_CLASS-1:0] dom_activity_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      dom_activity_r <= '0;
    end else begin
      dom_activity_r <= i_dom_activity;
    end
  end

  // ===========================================================================
  // Sensor front end and power estimation
  // ===========================================================================
  pnc_sensor u_sensor (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_tick           (tick),
      .i_sensor_temp    (i_sensor_temp),
      .i_sensor_valid   (i_sensor_valid),
      .i_sensor_map     (cfg.sensor_map),
      .i_stale_ticks    (cfg.sensor_stale_ticks),
      .o_rail_temp      (rail_temp),
      .o_rail_temp_valid(rail_temp_valid),
      .o_rail_lost      (rail_lost),
      .o_sensor_stale   (sensor_stale)
  );

  pnc_power_est u_power_est (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_tick             (tick),
      .i_window_log2      (cfg.window_log2),
      .i_act_weight       (cfg.act_weight),
      .i_energy_clear     (cfg.energy_clear),
      .i_energy_sel       (cfg.energy_sel),
      .i_energy_sel_wr    (cfg.energy_sel_wr),
      .i_dom_activity     (dom_activity_r),
      .i_dom_state        (dom_state),
      .i_rail_vid         (rail_vid_now),
      .i_rail_temp        (rail_temp),
      .i_rail_temp_valid  (rail_temp_valid),
      .i_dom_ret          (dom_ret),
      .i_dom_down         (dom_down),
      .i_ret_leak         (cfg.ret_leak),
      .o_leak_rd_en       (leak_rd_en),
      .o_leak_rd_addr     (leak_rd_addr),
      .i_leak_rd_data     (leak_rd_data),
      .o_dp_req           (dp_req[DP_EST]),
      .o_dp_op            (dp_op[DP_EST]),
      .i_dp_gnt           (dp_gnt[DP_EST]),
      .i_dp_res_valid     (dp_res_valid[DP_EST]),
      .i_dp_res           (dp_res),
      .o_pkg_power        (pkg_power),
      .o_pkg_power_valid  (pkg_power_valid),
      .o_pkg_energy       (pkg_energy),
      .o_energy_snap      (energy_snap),
      .o_energy_snap_valid(energy_snap_valid)
  );

  // ===========================================================================
  // Power cap, thermal limits and current throttle
  // ===========================================================================
  pnc_cap u_cap (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_tick            (tick),
      .i_cap_en          (cfg.cap_en),
      .i_cap_pll_mask    (cfg.cap_pll_mask),
      .i_power_limit     (cfg.power_limit),
      .i_pi_kp           (cfg.pi_kp),
      .i_pi_ki           (cfg.pi_ki),
      .i_pi_band         (cfg.pi_band),
      .i_cap_min_step    (cfg.cap_min_step),
      .i_therm_hot       (cfg.therm_hot),
      .i_therm_hyst      (cfg.therm_hyst),
      .i_therm_crit      (cfg.therm_crit),
      .i_therm_interval  (cfg.therm_interval),
      .i_therm_failsafe  (cfg.therm_failsafe),
      .i_cur_weight      (cfg.cur_weight),
      .i_cur_limit       (cfg.cur_limit),
      .i_cur_hyst        (cfg.cur_hyst),
      .i_pstate          (cfg.pstate),
      .i_pkg_power       (pkg_power),
      .i_pkg_power_valid (pkg_power_valid),
      .i_rail_temp       (rail_temp),
      .i_rail_temp_valid (rail_temp_valid),
      .i_sensor_stale    (sensor_stale),
      .i_rail_lost       (rail_lost),
      .i_core_activity   (dom_activity_r[DOM_CORE0+:N_CORE]),
      .i_pll_relock      (pll_relock),
      .i_rail_vid        (rail_vid_now),
      .o_ceiling         (ceiling),
      .o_therm_pstate    (therm_pstate),
      .o_cap_frac        (cap_frac),
      .o_cap_sat         (cap_sat),
      .o_cap_hold        (cap_hold),
      .o_thermal_trip    (o_thermal_trip),
      .o_therm_lost      (therm_lost),
      .o_cluster_throttle(o_cluster_throttle),
      .o_dp_req          (dp_req[DP_CAP]),
      .o_dp_op           (dp_op[DP_CAP]),
      .i_dp_gnt          (dp_gnt[DP_CAP]),
      .i_dp_res_valid    (dp_res_valid[DP_CAP]),
      .i_dp_res          (dp_res),
      .o_evt_valid       (evt_valid[EVT_SRC_LIMIT]),
      .o_evt_code        (evt_code[EVT_SRC_LIMIT]),
      .o_evt_arg         (evt_arg[EVT_SRC_LIMIT]),
      .i_evt_ack         (evt_ack[EVT_SRC_LIMIT]),
      .o_irq_trip        (irq_trip),
      .o_irq_hot         (irq_hot),
      .o_irq_cap_sat     (irq_cap_sat),
      .o_irq_stale       (irq_stale)
  );

  // ===========================================================================
  // Package sleep sequence and package event source
  // ===========================================================================
  pnc_pkg_seq u_pkg_seq (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_en            (cfg.pkg_sleep_en),
      .i_sw_on         (cfg.sw_on),
      .i_off           (dom_off),
      .i_faulted       (dom_faulted),
      .i_wake_any      (dom_wake[DOM_FABRIC]),
      .i_psel          (i_psel),
      .i_now           (now),
      .i_now_valid     (now_valid),
      .i_timer_arm     (cfg.timer_arm),
      .i_timer_deadline(cfg.timer_deadline),
      .o_dvfs_sleep    (pkg_dvfs_sleep),
      .i_pll_en        (o_pll_en),
      .i_dvfs_ready    (pkg_sleep_ready),
      .o_apb_hold      (apb_hold),
      .o_handoff_req   (pkg_req),
      .o_deadline      (pkg_deadline),
      .o_deadline_valid(pkg_deadline_valid),
      .o_cancel        (pkg_cancel),
      .i_handoff_ack   (pkg_ack),
      .i_wake_pulse    (pkg_wake),
      .i_slept         (pkg_slept),
      .o_state         (pkg_state),
      .o_residency     (pkg_residency),
      .o_irq_sleep     (pkg_irq_sleep),
      .o_irq_wake      (pkg_irq_wake),
      .i_aon_reset     (aon_reset),
      .i_dvfs_evt_valid(dvfs_evt_valid),
      .i_dvfs_evt_code (dvfs_evt_code),
      .i_dvfs_evt_arg  (dvfs_evt_arg),
      .o_dvfs_evt_ack  (dvfs_evt_ack),
      .o_evt_valid     (evt_valid[EVT_SRC_PKG]),
      .o_evt_code      (evt_code[EVT_SRC_PKG]),
      .o_evt_arg       (evt_arg[EVT_SRC_PKG]),
      .i_evt_ack       (evt_ack[EVT_SRC_PKG])
  );

  // ===========================================================================
  // Status, hardware updates and interrupt sources
  // ===========================================================================
  assign hw_upd.timer_fired = timer_fire;
  assign hw_upd.dev_wake    = dev_wake_s;

  always_comb begin
    irq_set                = '0;
    irq_set[IRQ_AON_RST]   = aon_reset;
    irq_set[IRQ_TRIP]      = irq_trip;
    irq_set[IRQ_HOT]       = irq_hot;
    irq_set[IRQ_CAP_SAT]   = irq_cap_sat;
    irq_set[IRQ_STALE]     = irq_stale;
    irq_set[IRQ_PKG_SLEEP] = pkg_irq_sleep;
    irq_set[IRQ_PKG_WAKE]  = pkg_irq_wake;
  end

  always_comb begin
    sts                   = '0;
    sts.dom_state         = dom_state;
    sts.dom_faulted       = dom_faulted;
    sts.l2_dirty          = l2_dirty;
    sts.now               = now;
    sts.now_valid         = now_valid;
    sts.rail_vid          = rail_vid_now;
    sts.pll_freq          = pll_freq_now;
    sts.pll_ceiling       = ceiling;
    sts.rail_temp         = rail_temp;
    sts.therm_pstate      = therm_pstate;
    sts.sensor_stale      = sensor_stale;
    sts.pkg_power         = pkg_power;
    sts.pkg_energy        = pkg_energy;
    sts.energy_snap       = energy_snap;
    sts.energy_snap_valid = energy_snap_valid;
    sts.cap_frac          = cap_frac;
    sts.cap_sat           = cap_sat;
    sts.cap_hold          = cap_hold;
    sts.throttle          = o_cluster_throttle;
    sts.therm_trip        = o_thermal_trip;
    sts.therm_lost        = therm_lost;
    sts.pkg_state         = pkg_state;
    sts.pkg_residency     = pkg_residency;
  end


  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  // A decision names an existing context
  assert property (@(posedge i_clk) disable iff (!rst_n) dec_valid |-> dec_ctx < CTX_W'(N_CTX));

  // The package event source holds its event until the log takes it
  assert property (@(posedge i_clk) disable iff (!rst_n)
                   evt_valid[EVT_SRC_PKG] && !evt_ack[EVT_SRC_PKG] |=> evt_valid[EVT_SRC_PKG]);
`endif
`endif

endmodule
