// =============================================================================
// pnc_pkg.sv : Panacade-PMU types and domain table
// =============================================================================

package pnc_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int N_CORE = 16;
  localparam int N_CLUSTER = 4;
  localparam int CORES_PER_CLUSTER = 4;
  localparam int N_CTX = 20;
  localparam int N_DOM = 27;
  localparam int N_RAIL = 6;
  localparam int N_PLL = 7;
  localparam int N_SEG = 4;
  localparam int N_PSTATE = 8;
  localparam int N_SENSOR = 16;
  localparam int N_DEV = 5;
  localparam int N_CLASS = 4;
  localparam int N_KIND = 4;
  localparam int N_BIN = 8;
  localparam int N_BE_KIND = 2;
  localparam int N_RET = 20;

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int TICK_W = 32;
  localparam int DUR_W = 16;
  localparam int DIRTY_W = 17;
  localparam int VID_W = 8;
  localparam int FREQ_W = 12;
  localparam int TEMP_W = 10;
  localparam int PSTATE_W = 3;
  localparam int BIN_W = 3;
  localparam int HIST_W = 3 * BIN_W;
  localparam int CONF_W = 2;
  localparam int CTX_W = 5;
  localparam int DOM_W = 5;
  localparam int RAIL_W = 3;
  localparam int KIND_W = 2;
  localparam int MODE_W = 3;
  localparam int EVT_TAG_W = 2;
  localparam int TIMEOUT_W = 16;
  localparam int COST_W = 8;
  localparam int WEIGHT_W = 12;
  localparam int LEAK_W = 16;
  localparam int ENERGY_W = 64;
  localparam int POWER_W = 32;
  localparam int FRAC_W = 16;
  localparam int PKG_STATE_W = 4;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int EVT_CODE_W = 5;
  localparam int EVT_ARG_W = 3;

  // Break-even coefficient fields
  localparam int E_FIXED_W = 24;
  localparam int E_LINE_W = 16;
  localparam int RECIP_W = 16;
  localparam int C_LINE_W = 8;
  localparam int K_TICK_W = 16;
  localparam int FACTOR_W = 8;

  // Saturated duration that also stands for an infinite wait
  localparam logic [DUR_W-1:0] WAIT_INF = '1;

  // ===========================================================================
  // Domain ids
  // ===========================================================================
  localparam int DOM_CORE0 = 0;
  localparam int DOM_L2_0 = 16;
  localparam int DOM_LLC = 20;
  localparam int DOM_FABRIC = 21;
  localparam int DOM_GPU = 22;
  localparam int DOM_GPU_S0 = 23;
  localparam int DOM_GPU_S1 = 24;
  localparam int DOM_NPU = 25;
  localparam int DOM_IO = 26;
  localparam int DOM_NONE = 31;

  // Device wake inputs, in domain order from DOM_GPU
  localparam int DEV_BASE = DOM_GPU;

  // Domains powered by the boot sequence after a control reset
  localparam logic [N_DOM-1:0] BOOT_MASK = (N_DOM'(1) << DOM_FABRIC)
                                        | (N_DOM'(1) << DOM_LLC)
                                        | (N_DOM'(1) << DOM_L2_0)
                                        | (N_DOM'(1) << DOM_CORE0)
                                        | (N_DOM'(1) << DOM_IO);

  // ===========================================================================
  // Rails and PLLs
  // ===========================================================================
  localparam int RAIL_CL0 = 0;
  localparam int RAIL_GFX = 4;
  localparam int RAIL_SOC = 5;

  localparam int PLL_CL0 = 0;
  localparam int PLL_UNCORE = 4;
  localparam int PLL_GPU = 5;
  localparam int PLL_NPU = 6;
  localparam int PLL_NONE = 7;

  // ===========================================================================
  // Enumerations
  // ===========================================================================
  typedef enum logic [KIND_W-1:0] {
    KIND_CORE   = 2'd0,
    KIND_L2     = 2'd1,
    KIND_UNCORE = 2'd2,
    KIND_DEVICE = 2'd3
  } kind_e;

  typedef enum logic [MODE_W-1:0] {
    MODE_NEVER  = 3'd0,
    MODE_ALWAYS = 3'd1,
    MODE_FIXED  = 3'd2,
    MODE_STORM  = 3'd3,
    MODE_MAVG   = 3'd4,
    MODE_TABLE  = 3'd5
  } mode_e;

  // Idle event tag, a step per entry of a context
  typedef logic [EVT_TAG_W-1:0] evt_tag_t;

  // Sequencer state, also read back through DOM_STATE
  typedef enum logic [4:0] {
    SEQ_OFF        = 5'd0,
    SEQ_X_SEG      = 5'd1,
    SEQ_X_CLK      = 5'd2,
    SEQ_X_RST      = 5'd3,
    SEQ_X_RESTORE  = 5'd4,
    SEQ_X_ISO      = 5'd5,
    SEQ_X_QUIESCE  = 5'd6,
    SEQ_RUN        = 5'd7,
    SEQ_N_HOLD     = 5'd8,
    SEQ_N_QUIESCE  = 5'd9,
    SEQ_N_CLKGATE  = 5'd10,
    SEQ_N_WAIT     = 5'd11,
    SEQ_N_FLUSH    = 5'd12,
    SEQ_N_SAVE     = 5'd13,
    SEQ_N_ISO      = 5'd14,
    SEQ_N_RST      = 5'd15,
    SEQ_N_SWOFF    = 5'd16,
    SEQ_A_UNWIND   = 5'd17,
    SEQ_FAULT      = 5'd18,
    SEQ_X_HOLD     = 5'd19,
    SEQ_N_RETAIN   = 5'd20,
    SEQ_RET        = 5'd21,
    SEQ_X_RRESTORE = 5'd22,
    SEQ_R_FAULT    = 5'd23,
    SEQ_R_LOST     = 5'd24
  } seq_state_e;

  // Event log codes
  typedef enum logic [EVT_CODE_W-1:0] {
    EVT_NONE         = 5'd0,
    EVT_GATED        = 5'd1,
    EVT_RUNNING      = 5'd2,
    EVT_ABORT        = 5'd3,
    EVT_TO_QUIESCE   = 5'd4,
    EVT_TO_FLUSH     = 5'd5,
    EVT_TO_SAVE      = 5'd6,
    EVT_TO_SWITCH    = 5'd7,
    EVT_TO_RESTORE   = 5'd8,
    EVT_TO_READY     = 5'd9,
    EVT_TO_RAIL      = 5'd10,
    EVT_TO_PLL       = 5'd11,
    EVT_THERM_TRIP   = 5'd12,
    EVT_AON_RESET    = 5'd13,
    EVT_PKG_SLEEP    = 5'd14,
    EVT_PKG_WAKE     = 5'd15,
    EVT_THERM_LIMIT  = 5'd16,
    EVT_CAP_SAT      = 5'd17,
    EVT_SENSOR_STALE = 5'd18,
    EVT_PKG_REFUSED  = 5'd19,
    EVT_FLUSH_ERR    = 5'd20,
    EVT_SENSOR_LOST  = 5'd21,
    EVT_TO_RETAIN    = 5'd22,
    EVT_TO_RRESTORE  = 5'd23,
    EVT_RET_LOST     = 5'd24
  } evt_code_e;

  // Interrupt status bits
  localparam int IRQ_LOG = 0;
  localparam int IRQ_LOG_OVF = 1;
  localparam int IRQ_TIMEOUT = 2;
  localparam int IRQ_TRIP = 3;
  localparam int IRQ_AON_RST = 4;
  localparam int IRQ_HOT = 5;
  localparam int IRQ_PKG_WAKE = 6;
  localparam int IRQ_PKG_SLEEP = 7;
  localparam int IRQ_CAP_SAT = 8;
  localparam int IRQ_STALE = 9;
  localparam int IRQ_UNCORR = 10;
  localparam int N_IRQ = 11;

  // Event log sources beyond the domains
  localparam int EVT_SRC_PKG = N_DOM;
  localparam int EVT_SRC_LIMIT = N_DOM + 1;
  localparam int N_LOG_SRC = N_DOM + 2;

  // ===========================================================================
  // Domain table
  // ===========================================================================
  function automatic kind_e dom_kind(input int d);
    if (d < DOM_L2_0) return KIND_CORE;
    if (d < DOM_LLC) return KIND_L2;
    if (d <= DOM_FABRIC) return KIND_UNCORE;
    return KIND_DEVICE;
  endfunction

  function automatic int dom_parent(input int d);
    if (d < DOM_L2_0) return DOM_L2_0 + d / CORES_PER_CLUSTER;
    if (d < DOM_LLC) return DOM_LLC;
    if (d == DOM_LLC) return DOM_FABRIC;
    if (d == DOM_FABRIC) return DOM_NONE;
    if (d == DOM_GPU_S0 || d == DOM_GPU_S1) return DOM_GPU;
    return DOM_FABRIC;
  endfunction

  function automatic int dom_rail(input int d);
    if (d < DOM_L2_0) return RAIL_CL0 + d / CORES_PER_CLUSTER;
    if (d < DOM_LLC) return RAIL_CL0 + d - DOM_L2_0;
    if (d >= DOM_GPU && d <= DOM_GPU_S1) return RAIL_GFX;
    return RAIL_SOC;
  endfunction

  function automatic int dom_pll(input int d);
    if (d < DOM_L2_0) return PLL_CL0 + d / CORES_PER_CLUSTER;
    if (d < DOM_LLC) return PLL_CL0 + d - DOM_L2_0;
    if (d <= DOM_FABRIC) return PLL_UNCORE;
    if (d <= DOM_GPU_S1) return PLL_GPU;
    if (d == DOM_NPU) return PLL_NPU;
    return PLL_NONE;
  endfunction

  function automatic int dom_cluster(input int d);
    if (d < DOM_L2_0) return d / CORES_PER_CLUSTER;
    if (d < DOM_LLC) return d - DOM_L2_0;
    return 0;
  endfunction

  function automatic int dom_segs(input int d);
    if (d < DOM_L2_0) return 2;
    if (d == DOM_GPU || d == DOM_IO) return 2;
    return 4;
  endfunction

  // Context of a core or L2 domain: cores 0-15, clusters 16-19
  function automatic int dom_ctx(input int d);
    return d;
  endfunction

  function automatic logic dom_has_ctx(input int d);
    return d < DOM_LLC;
  endfunction

  // ===========================================================================
  // Configuration from the register file
  // ===========================================================================
  typedef struct packed {
    logic [E_FIXED_W-1:0] e_fixed;
    logic [E_LINE_W-1:0]  e_line;
    logic [RECIP_W-1:0]   recip;
    logic [C_LINE_W-1:0]  c_line;
    logic [K_TICK_W-1:0]  k_tick;
    logic [DUR_W-1:0]     t_restore;
    logic [DUR_W-1:0]     t_be_ret;
    logic [DUR_W-1:0]     x_fixed;
    logic [DUR_W-1:0]     x_line;
  } be_coef_t;

  typedef struct packed {
    logic [FREQ_W-1:0] freq;
    logic [VID_W-1:0]  vid;
  } pstate_t;

  typedef struct packed {
    // Idle policy
    logic [N_CLUSTER-1:0][MODE_W-1:0]   mode;
    logic [1:0]                         ma_len;
    logic [N_BIN-2:0][DUR_W-1:0]        bin_edge;
    logic [CONF_W-1:0]                  conf_thresh;
    logic [N_BE_KIND-1:0][FACTOR_W-1:0] fallback_factor;
    logic [DUR_W-1:0]                   fixed_delay;
    logic [DUR_W-1:0]                   storm_interval;
    logic [7:0]                         storm_thresh;
    logic [DUR_W-1:0]                   uncore_delay;

    // Break-even shadow coefficients and commit
    be_coef_t [N_BE_KIND-1:0] be_shadow;
    logic                     be_commit;

    // Wake timers
    logic [N_CORE-1:0][TICK_W-1:0] timer_deadline;
    logic [N_CORE-1:0]             timer_arm;

    // Domain control
    logic [N_DOM-1:0] sw_on;
    logic [N_DOM-1:0] retry;
    logic             pkg_sleep_en;

    // Handshake timeouts in units of 16 control cycles, zero disables
    logic [TIMEOUT_W-1:0] to_quiesce;
    logic [TIMEOUT_W-1:0] to_flush;
    logic [TIMEOUT_W-1:0] to_save;
    logic [TIMEOUT_W-1:0] to_restore;
    logic [TIMEOUT_W-1:0] to_switch;
    logic [TIMEOUT_W-1:0] to_ready;
    logic [TIMEOUT_W-1:0] to_rail;
    logic [TIMEOUT_W-1:0] to_pll;
    logic [TIMEOUT_W-1:0] to_retain;
    logic [TIMEOUT_W-1:0] to_rrestore;

    // Retention
    logic [N_BE_KIND-1:0]             ret_en;
    logic [N_BE_KIND-1:0]             ret_deep;
    logic [N_BE_KIND-1:0][3:0]        ret_promo_shift;
    logic [N_BE_KIND-1:0]             ret_promo_dis;
    logic [N_BE_KIND-1:0][DUR_W-1:0]  ret_promo;
    logic [N_RAIL-1:0][VID_W-1:0]     ret_vid;
    logic [N_BE_KIND-1:0][LEAK_W-1:0] ret_leak;

    // Rush current
    logic [COST_W-1:0]             rush_budget;
    logic [N_KIND-1:0][COST_W-1:0] seg_cost;

    // DVFS
    pstate_t [N_PLL-1:0][N_PSTATE-1:0] pstate;
    logic [N_PLL-1:0][PSTATE_W-1:0]    pstate_req;
    logic [N_PLL-1:0][PSTATE_W-1:0]    idle_pstate;
    logic [N_PLL-1:0]                  idle_pstate_en;
    logic [N_RAIL-1:0][VID_W-1:0]      rail_floor;
    logic [N_RAIL-1:0][VID_W-1:0]      rail_sleep;
    logic [VID_W-1:0]                  io_vid;
    logic                              llc_follow;

    // Power estimation
    logic [N_KIND-1:0][N_CLASS-1:0][WEIGHT_W-1:0] act_weight;
    logic [3:0]                                   window_log2;
    logic                                         energy_clear;
    logic [DOM_W-1:0]                             energy_sel;
    logic                                         energy_sel_wr;

    // Power capping
    logic              cap_en;
    logic [N_PLL-1:0]  cap_pll_mask;
    logic [15:0]       power_limit;
    logic [11:0]       pi_kp;
    logic [11:0]       pi_ki;
    logic [7:0]        pi_band;
    logic [FREQ_W-1:0] cap_min_step;

    // Thermal
    logic [TEMP_W-1:0]               therm_hot;
    logic [TEMP_W-1:0]               therm_hyst;
    logic [TEMP_W-1:0]               therm_crit;
    logic [N_SENSOR-1:0][RAIL_W-1:0] sensor_map;
    logic [DUR_W-1:0]                therm_interval;
    logic [PSTATE_W-1:0]             therm_failsafe;
    logic [DUR_W-1:0]                sensor_stale_ticks;

    // Current throttle
    logic [N_CLASS-1:0][5:0]    cur_weight;
    logic [N_CLUSTER-1:0][11:0] cur_limit;
    logic [11:0]                cur_hyst;
  } cfg_t;

  // ===========================================================================
  // Status to the register file
  // ===========================================================================
  typedef struct packed {
    logic [N_DOM-1:0][4:0]             dom_state;
    logic [N_DOM-1:0]                  dom_faulted;
    logic [N_CLUSTER-1:0][DIRTY_W-1:0] l2_dirty;
    logic [TICK_W-1:0]                 now;
    logic                              now_valid;
    logic [N_RAIL-1:0][VID_W-1:0]      rail_vid;
    logic [N_PLL-1:0][FREQ_W-1:0]      pll_freq;
    logic [N_PLL-1:0][FREQ_W-1:0]      pll_ceiling;
    logic [N_RAIL-1:0][TEMP_W-1:0]     rail_temp;
    logic [N_RAIL-1:0][PSTATE_W-1:0]   therm_pstate;
    logic [N_SENSOR-1:0]               sensor_stale;
    logic [POWER_W-1:0]                pkg_power;
    logic [ENERGY_W-1:0]               pkg_energy;
    logic [ENERGY_W-1:0]               energy_snap;
    logic                              energy_snap_valid;
    logic [FRAC_W-1:0]                 cap_frac;
    logic                              cap_sat;
    logic                              cap_hold;
    logic [N_CLUSTER-1:0]              throttle;
    logic                              therm_trip;
    logic [N_RAIL-1:0]                 therm_lost;
    logic [PKG_STATE_W-1:0]            pkg_state;
    logic [TICK_W-1:0]                 pkg_residency;
  } sts_t;

  // Hardware updates of register bits
  typedef struct packed {
    logic [N_CORE-1:0] timer_fired;
    logic              be_committed;
    logic [N_DEV-1:0]  dev_wake;
  } hw_upd_t;

  // ===========================================================================
  // Shared datapath client operation: result = sat((a * b) >> shift) + c)
  // ===========================================================================
  localparam int DP_A_W = 26;
  localparam int DP_B_W = 16;
  localparam int DP_C_W = 32;
  localparam int DP_R_W = 32;
  localparam int DP_SHIFT_W = 5;
  localparam int N_DP_CLIENT = 2;
  // Client indices
  localparam int DP_EST = 0;
  localparam int DP_CAP = 1;

  typedef struct packed {
    logic [DP_A_W-1:0]     a;
    logic [DP_B_W-1:0]     b;
    logic [DP_SHIFT_W-1:0] shift;
    logic [DP_C_W-1:0]     c;
  } dp_op_t;

  // ===========================================================================
  // Event log entry
  // ===========================================================================
  typedef struct packed {
    logic [EVT_CODE_W-1:0] code;
    logic [DOM_W-1:0]      dom;
  } evt_t;

endpackage
