// =============================================================================
// pnc_regs.sv : APB4 register file, event log and interrupts
// =============================================================================

module pnc_regs
  import pnc_pkg::*;
#(
    localparam int N_VID_BUCKET  = 8,
    localparam int N_TEMP_BUCKET = 8,
    localparam int LEAK_DEPTH    = N_KIND * N_VID_BUCKET * N_TEMP_BUCKET,
    localparam int LEAK_ADDR_W   = $clog2(LEAK_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    /* verilator lint_off UNUSEDSIGNAL */  // byte offset and PPROT[2:1] are ignored
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,
    input  logic                  i_init_done,
    input  logic                  i_apb_hold,

    // Estimation read port of the leakage table
    input  logic                   i_leak_rd_en,
    input  logic [LEAK_ADDR_W-1:0] i_leak_rd_addr,
    output logic [     LEAK_W-1:0] o_leak_rd_data,

    // Units
    output cfg_t                 o_cfg,
    input  sts_t                 i_sts,
    input  hw_upd_t              i_hw,
    /* verilator lint_off UNUSEDSIGNAL */  // log entries keep the low time bits only
    input  logic    [TICK_W-1:0] i_now,
    /* verilator lint_on UNUSEDSIGNAL */

    // Event log sources and interrupts
    input  logic [N_LOG_SRC-1:0]                 i_evt_valid,
    input  logic [N_LOG_SRC-1:0][EVT_CODE_W-1:0] i_evt_code,
    output logic [N_LOG_SRC-1:0]                 o_evt_ack,
    input  logic [    N_IRQ-1:0]                 i_irq_set,
    output logic                                 o_irq
);

  // ===========================================================================
  // Register map
  // ===========================================================================
  localparam int ADDR_W = APB_ADDR_W;
  localparam int DATA_W = APB_DATA_W;

  // Block
  localparam logic [ADDR_W-1:0] A_ID = 12'h000;
  localparam logic [ADDR_W-1:0] A_IRQ_STATUS = 12'h004;
  localparam logic [ADDR_W-1:0] A_IRQ_ENABLE = 12'h008;
  localparam logic [ADDR_W-1:0] A_LOG_DATA = 12'h010;
  localparam logic [ADDR_W-1:0] A_LOG_STATUS = 12'h014;
  localparam logic [ADDR_W-1:0] A_LOG_CTRL = 12'h018;

  // Time base and wake timers
  localparam logic [ADDR_W-1:0] A_NOW = 12'h040;
  localparam logic [ADDR_W-1:0] A_NOW_STATUS = 12'h044;
  localparam logic [ADDR_W-1:0] A_TIMER_ARM = 12'h048;
  localparam logic [ADDR_W-1:0] A_TIMER_DISARM = 12'h04C;
  localparam logic [ADDR_W-1:0] A_TIMER_DL = 12'h080;

  // Idle policy
  localparam logic [ADDR_W-1:0] A_POLICY_MODE = 12'h100;
  localparam logic [ADDR_W-1:0] A_POLICY_CTRL = 12'h104;
  localparam logic [ADDR_W-1:0] A_POLICY_DELAY = 12'h108;
  localparam logic [ADDR_W-1:0] A_STORM = 12'h10C;
  localparam logic [ADDR_W-1:0] A_BIN_EDGE01 = 12'h110;
  localparam logic [ADDR_W-1:0] A_BIN_EDGE23 = 12'h114;
  localparam logic [ADDR_W-1:0] A_BIN_EDGE45 = 12'h118;
  localparam logic [ADDR_W-1:0] A_BIN_EDGE6 = 12'h11C;

  // Break-even
  localparam logic [ADDR_W-1:0] A_BE_SET = 12'h140;
  localparam logic [ADDR_W-1:0] A_BE_COMMIT = 12'h160;

  // Domains
  localparam logic [ADDR_W-1:0] A_DOM_ON = 12'h180;
  localparam logic [ADDR_W-1:0] A_DOM_OFF = 12'h184;
  localparam logic [ADDR_W-1:0] A_DOM_RETRY = 12'h188;
  localparam logic [ADDR_W-1:0] A_DOM_FAULT = 12'h18C;
  localparam logic [ADDR_W-1:0] A_DOM_STATE = 12'h1A0;
  localparam logic [ADDR_W-1:0] A_TIMEOUT0 = 12'h1C0;
  localparam logic [ADDR_W-1:0] A_TIMEOUT1 = 12'h1C4;
  localparam logic [ADDR_W-1:0] A_TIMEOUT2 = 12'h1C8;
  localparam logic [ADDR_W-1:0] A_TIMEOUT3 = 12'h1CC;
  localparam logic [ADDR_W-1:0] A_RUSH_BUDGET = 12'h1D0;
  localparam logic [ADDR_W-1:0] A_SEG_COST = 12'h1D4;
  localparam logic [ADDR_W-1:0] A_PKG_CTRL = 12'h1E0;
  localparam logic [ADDR_W-1:0] A_PKG_STATUS = 12'h1E4;
  localparam logic [ADDR_W-1:0] A_PKG_RESIDENCY = 12'h1E8;

  // L2
  localparam logic [ADDR_W-1:0] A_L2_DIRTY = 12'h200;

  // DVFS
  localparam logic [ADDR_W-1:0] A_PSTATE_REQ = 12'h400;
  localparam logic [ADDR_W-1:0] A_IDLE_PSTATE = 12'h404;
  localparam logic [ADDR_W-1:0] A_RAIL_FLOOR0 = 12'h408;
  localparam logic [ADDR_W-1:0] A_RAIL_FLOOR1 = 12'h40C;
  localparam logic [ADDR_W-1:0] A_RAIL_SLEEP0 = 12'h410;
  localparam logic [ADDR_W-1:0] A_RAIL_SLEEP1 = 12'h414;
  localparam logic [ADDR_W-1:0] A_DVFS_CTRL = 12'h418;
  localparam logic [ADDR_W-1:0] A_RAIL_VID0 = 12'h420;
  localparam logic [ADDR_W-1:0] A_RAIL_VID1 = 12'h424;
  localparam logic [ADDR_W-1:0] A_PLL_FREQ = 12'h430;
  localparam logic [ADDR_W-1:0] A_PLL_CEIL = 12'h440;
  localparam logic [ADDR_W-1:0] A_PSTATE = 12'h500;

  // Power estimation
  localparam logic [ADDR_W-1:0] A_EST_CTRL = 12'h600;
  localparam logic [ADDR_W-1:0] A_PKG_POWER = 12'h604;
  localparam logic [ADDR_W-1:0] A_PKG_ENERGY_L = 12'h608;
  localparam logic [ADDR_W-1:0] A_PKG_ENERGY_H = 12'h60C;
  localparam logic [ADDR_W-1:0] A_ENERGY_SEL = 12'h610;
  localparam logic [ADDR_W-1:0] A_DOM_ENERGY_L = 12'h614;
  localparam logic [ADDR_W-1:0] A_DOM_ENERGY_H = 12'h618;
  localparam logic [ADDR_W-1:0] A_ACT_WEIGHT = 12'h620;

  // Capping, thermal and current
  localparam logic [ADDR_W-1:0] A_CAP_CTRL = 12'h700;
  localparam logic [ADDR_W-1:0] A_CAP_LIMIT = 12'h704;
  localparam logic [ADDR_W-1:0] A_CAP_PI = 12'h708;
  localparam logic [ADDR_W-1:0] A_CAP_STEP = 12'h70C;
  localparam logic [ADDR_W-1:0] A_THERM_LEVEL = 12'h720;
  localparam logic [ADDR_W-1:0] A_THERM_CTRL = 12'h724;
  localparam logic [ADDR_W-1:0] A_SENSOR_MAP0 = 12'h728;
  localparam logic [ADDR_W-1:0] A_SENSOR_MAP1 = 12'h72C;
  localparam logic [ADDR_W-1:0] A_THERM_STATUS = 12'h730;
  localparam logic [ADDR_W-1:0] A_RAIL_TEMP0 = 12'h734;
  localparam logic [ADDR_W-1:0] A_RAIL_TEMP1 = 12'h738;
  localparam logic [ADDR_W-1:0] A_RAIL_TEMP2 = 12'h73C;
  localparam logic [ADDR_W-1:0] A_CUR_WEIGHT = 12'h740;
  localparam logic [ADDR_W-1:0] A_CUR_LIMIT0 = 12'h744;
  localparam logic [ADDR_W-1:0] A_CUR_LIMIT1 = 12'h748;
  localparam logic [ADDR_W-1:0] A_CUR_HYST = 12'h74C;
  localparam logic [ADDR_W-1:0] A_CAP_STATUS = 12'h750;
  localparam logic [ADDR_W-1:0] A_THERM_PSTATE = 12'h754;
  localparam logic [ADDR_W-1:0] A_SENSOR_CTRL = 12'h758;
  localparam logic [ADDR_W-1:0] A_SENSOR_STATUS = 12'h75C;
  localparam logic [ADDR_W-1:0] A_CUR_STATUS = 12'h760;

  // Leakage table window
  localparam logic [ADDR_W-1:0] A_LEAK = 12'hC00;

  localparam logic [DATA_W-1:0] ID_VALUE = 32'h504E_0100;

  // Event log entry
  localparam int LOG_DEPTH = 32;
  localparam int LOG_TIME_W = 18;
  localparam int LOG_SRC_W = $clog2(N_LOG_SRC);
  localparam int LOG_ENTRY_W = EVT_CODE_W + LOG_SRC_W + LOG_TIME_W;
  localparam int LOG_COUNT_W = $clog2(LOG_DEPTH) + 1;
  localparam int LOG_VALID_BIT = 31;
  localparam int LOG_CODE_LSB = 24;
  localparam int LOG_SRC_LSB = 18;

  // Leakage RAM, one 8-bit lane per write strobe
  localparam int N_LEAK_LANE = LEAK_W / 8;

  localparam int N_DOM_STATE_WORD = (N_DOM + 3) / 4;

  // Register fields
  localparam int EST_CLEAR_BIT = 8;
  localparam int SNAP_VALID_BIT = 31;
  localparam int PKG_ENTRY_W = 16;

  // ===========================================================================
  // Reset values
  // ===========================================================================
  function automatic cfg_t cfg_reset();
    cfg_t                                        c;
    logic [N_PLL*N_PSTATE-1:0][FREQ_W+VID_W-1:0] table_init;

    for (int i = 0; i < N_PLL * N_PSTATE; i++) begin
      table_init[i] = {FREQ_W'(12'h080 * (i % N_PSTATE + 1)), VID_W'(8'h30 + 8 * (i % N_PSTATE))};
    end

    c = '0;
    c.mode = {N_CLUSTER{MODE_FIXED}};
    c.ma_len = 2'd0;
    c.bin_edge = {16'h0400, 16'h0200, 16'h0100, 16'h0080, 16'h0040, 16'h0020, 16'h0010};
    c.conf_thresh = 2'd2;
    c.fallback_factor = {N_BE_KIND{8'h20}};
    c.fixed_delay = 16'h0040;
    c.storm_interval = 16'h0400;
    c.storm_thresh = 8'h10;
    c.uncore_delay = 16'h0080;

    c.be_shadow = {
      {24'h00_4000, 16'h0100, 16'h0100, 8'h40, 16'h8889, 16'h0010},
      {24'h00_0800, 16'h0100, 16'h0200, 8'h10, 16'h8889, 16'h0004}
    };

    c.sw_on = N_DOM'(1) << DOM_IO;

    c.to_quiesce = 16'h0100;
    c.to_flush = 16'h0400;
    c.to_save = 16'h0100;
    c.to_restore = 16'h0100;
    c.to_switch = 16'h0100;
    c.to_ready = 16'h1000;
    c.to_rail = 16'h1000;
    c.to_pll = 16'h0800;

    c.rush_budget = 8'h10;
    c.seg_cost = {8'h08, 8'h08, 8'h08, 8'h04};

    c.pstate = table_init;
    c.pstate_req = {N_PLL{3'd4}};
    c.rail_floor = {N_RAIL{8'h30}};
    c.rail_sleep = {N_RAIL{8'h20}};
    c.io_vid = 8'h40;
    c.llc_follow = 1'b1;

    c.act_weight = {(N_KIND * N_CLASS) {12'h010}};
    c.window_log2 = 4'd6;

    c.cap_pll_mask = 7'h0F;
    c.power_limit = 16'hFFFF;
    c.pi_kp = 12'h040;
    c.pi_ki = 12'h010;
    c.pi_band = 8'h04;
    c.cap_min_step = 12'h010;

    c.therm_hot = 10'h168;
    c.therm_hyst = 10'h014;
    c.therm_crit = 10'h1A4;
    c.sensor_map = {
      3'd5, 3'd5, 3'd4, 3'd4, 3'd3, 3'd3, 3'd3, 3'd2, 3'd2, 3'd2, 3'd1, 3'd1, 3'd1, 3'd0, 3'd0, 3'd0
    };
    c.therm_interval = 16'h0400;
    c.sensor_stale_ticks = 16'h0100;

    c.cur_weight = {6'd8, 6'd4, 6'd2, 6'd1};
    c.cur_limit = {N_CLUSTER{12'hFFF}};
    c.cur_hyst = 12'h010;
    return c;
  endfunction

  // ===========================================================================
  // Transfer acceptance
  // ===========================================================================
  // A transfer is accepted in its first cycle with PSEL high once the slave is
  // ready and not held, normally its setup phase. Its response flops are
  // loaded at the end of that cycle, or one cycle later for a RAM read. An
  // estimation read of the leakage table holds off an access of its window.
  logic              clear_done_r;
  logic              pready_r;
  logic              pslverr_r;
  logic [DATA_W-1:0] prdata_r;
  logic              slow_r;
  logic              slow_log_r;
  logic              ready;
  logic              busy;
  logic              accept;
  logic [ADDR_W-1:0] addr;
  logic              hit;
  logic              writable;
  logic              is_log;
  logic              is_leak;
  logic              error;
  logic              wr_en;
  logic              rd_en;
  logic              log_read;
  logic [DATA_W-1:0] rd_word;
  logic [DATA_W-1:0] wmask;
  logic [DATA_W-1:0] wbits;
  logic [DATA_W-1:0] merged;

  assign ready    = i_init_done && clear_done_r && !i_apb_hold;
  assign busy     = pready_r || slow_r || (is_leak && i_leak_rd_en);
  assign accept   = i_psel && ready && !busy;
  assign addr     = {i_paddr[ADDR_W-1:2], 2'b00};

  assign error    = !i_pprot[0] || !hit || (i_pwrite && !writable);
  assign wr_en    = accept && i_pwrite && !error;
  assign rd_en    = accept && !i_pwrite && !error;
  assign log_read = rd_en && is_log;

  always_comb begin
    for (int b = 0; b < DATA_W / 8; b++) begin
      wmask[8*b+:8] = {8{i_pstrb[b]}};
    end
  end

  assign wbits  = i_pwdata & wmask;
  assign merged = (rd_word & ~wmask) | wbits;

  // ===========================================================================
  // Register state and plain views of its tables
  // ===========================================================================
  // Tables are read and written through plain copies of their struct members
  // because member selects with a variable index are not portable.
  localparam int PSTATE_ENTRY_W = FREQ_W + VID_W;

  cfg_t                                               cfg_r;
  cfg_t                                               cfg_nxt;
  logic     [         N_CORE-1:0][        TICK_W-1:0] deadline_view;
  logic     [         N_CORE-1:0][        TICK_W-1:0] deadline_new;
  be_coef_t [      N_BE_KIND-1:0]                     be_view;
  be_coef_t [      N_BE_KIND-1:0]                     be_new;
  be_coef_t                                           be_sel;
  be_coef_t                                           be_upd;
  logic     [ N_PLL*N_PSTATE-1:0][PSTATE_ENTRY_W-1:0] pstate_view;
  logic     [ N_PLL*N_PSTATE-1:0][PSTATE_ENTRY_W-1:0] pstate_new;
  logic     [ N_KIND*N_CLASS-1:0][      WEIGHT_W-1:0] weight_view;
  logic     [ N_KIND*N_CLASS-1:0][      WEIGHT_W-1:0] weight_new;
  logic     [          N_IRQ-1:0]                     irq_status_r;
  logic     [          N_IRQ-1:0]                     irq_status_nxt;
  logic     [          N_IRQ-1:0]                     irq_enable_r;
  logic                                               irq_r;
  logic     [    LOG_COUNT_W-1:0]                     log_count;
  logic     [                7:0]                     log_drops;
  logic     [    PKG_ENTRY_W-1:0]                     pkg_entries_r;
  logic                                               pkg_sleep_set_r;
  logic     [ENERGY_W-DATA_W-1:0]                     energy_high_r;

  assign deadline_view = cfg_r.timer_deadline;
  assign be_view       = cfg_r.be_shadow;
  assign pstate_view   = cfg_r.pstate;
  assign weight_view   = cfg_r.act_weight;
  assign be_sel        = be_view[addr[4]];

  // ===========================================================================
  // Packed read words
  // ===========================================================================
  logic [                  N_DOM-1:0][         4:0] dom_state;
  logic [                  N_PLL-1:0][  FREQ_W-1:0] pll_freq;
  logic [                  N_PLL-1:0][  FREQ_W-1:0] pll_ceil;
  logic [                 N_RAIL-1:0][  TEMP_W-1:0] rail_temp;
  logic [                  N_PLL-1:0][PSTATE_W-1:0] pstate_req;
  logic [                  N_PLL-1:0][PSTATE_W-1:0] idle_pstate;
  logic [                  N_PLL-1:0]               idle_pstate_en;
  logic [         PSTATE_ENTRY_W-1:0]               pstate_sel;
  logic [               N_SENSOR-1:0][  RAIL_W-1:0] sensor_map;
  logic [              N_CLUSTER-1:0][  MODE_W-1:0] mode;
  logic [                N_CLASS-1:0][         5:0] cur_weight;
  logic [N_DOM_STATE_WORD*DATA_W-1:0]               dom_state_words;
  logic [               4*DATA_W-1:0]               pll_freq_words;
  logic [               4*DATA_W-1:0]               pll_ceil_words;
  logic [               3*DATA_W-1:0]               rail_temp_words;
  logic [                 DATA_W-1:0]               pstate_req_word;
  logic [                 DATA_W-1:0]               idle_pstate_word;
  logic [               2*DATA_W-1:0]               sensor_map_words;
  logic [                 DATA_W-1:0]               mode_word;
  logic [                 DATA_W-1:0]               cur_weight_word;
  logic [                 N_RAIL-1:0][PSTATE_W-1:0] therm_pstate;
  logic [                 DATA_W-1:0]               therm_pstate_word;

  assign dom_state      = i_sts.dom_state;
  assign pll_freq       = i_sts.pll_freq;
  assign pll_ceil       = i_sts.pll_ceiling;
  assign rail_temp      = i_sts.rail_temp;
  assign pstate_req     = cfg_r.pstate_req;
  assign idle_pstate    = cfg_r.idle_pstate;
  assign idle_pstate_en = cfg_r.idle_pstate_en;
  assign pstate_sel     = pstate_view[addr[7:2]];
  assign sensor_map     = cfg_r.sensor_map;
  assign mode           = cfg_r.mode;
  assign cur_weight     = cfg_r.cur_weight;
  assign therm_pstate   = i_sts.therm_pstate;

  always_comb begin
    dom_state_words = '0;
    for (int d = 0; d < N_DOM; d++) begin
      dom_state_words[8*d+:5] = dom_state[d];
    end

    pll_freq_words   = '0;
    pll_ceil_words   = '0;
    pstate_req_word  = '0;
    idle_pstate_word = '0;
    for (int p = 0; p < N_PLL; p++) begin
      pll_freq_words[16*p+:FREQ_W]    = pll_freq[p];
      pll_ceil_words[16*p+:FREQ_W]    = pll_ceil[p];
      pstate_req_word[4*p+:PSTATE_W]  = pstate_req[p];
      idle_pstate_word[4*p+:PSTATE_W] = idle_pstate[p];
      idle_pstate_word[4*p+PSTATE_W]  = idle_pstate_en[p];
    end

    rail_temp_words = '0;
    for (int r = 0; r < N_RAIL; r++) begin
      rail_temp_words[16*r+:TEMP_W] = rail_temp[r];
    end

    sensor_map_words = '0;
    for (int n = 0; n < N_SENSOR; n++) begin
      sensor_map_words[4*n+:RAIL_W] = sensor_map[n];
    end

    mode_word = '0;
    for (int k = 0; k < N_CLUSTER; k++) begin
      mode_word[4*k+:MODE_W] = mode[k];
    end

    cur_weight_word = '0;
    for (int a = 0; a < N_CLASS; a++) begin
      cur_weight_word[8*a+:6] = cur_weight[a];
    end

    therm_pstate_word = '0;
    for (int r = 0; r < N_RAIL; r++) begin
      therm_pstate_word[4*r+:PSTATE_W] = therm_pstate[r];
    end
  end

  // ===========================================================================
  // Read decode
  // ===========================================================================
  always_comb begin
    rd_word  = '0;
    hit      = 1'b1;
    writable = 1'b1;
    is_log   = 1'b0;
    is_leak  = 1'b0;

    if (addr[11:10] == A_LEAK[11:10]) begin
      is_leak = 1'b1;
    end else if (addr[11:6] == A_TIMER_DL[11:6]) begin
      rd_word = deadline_view[addr[5:2]];
    end else if (addr[11:5] == A_BE_SET[11:5]) begin
      case (addr[3:2])
        2'd0:    rd_word = DATA_W'(be_sel.e_fixed);
        2'd1:    rd_word = {be_sel.recip, be_sel.e_line};
        2'd2:    rd_word = {8'h00, be_sel.c_line, be_sel.k_tick};
        default: rd_word = DATA_W'(be_sel.t_restore);
      endcase
    end else if (addr[11:5] == A_DOM_STATE[11:5]) begin
      writable = 1'b0;
      if (addr[4:2] < 3'(N_DOM_STATE_WORD)) begin
        rd_word = dom_state_words[DATA_W*addr[4:2]+:DATA_W];
      end else begin
        hit = 1'b0;
      end
    end else if (addr[11:4] == A_L2_DIRTY[11:4]) begin
      writable = 1'b0;
      case (addr[3:2])
        2'd0:    rd_word = DATA_W'(i_sts.l2_dirty[0]);
        2'd1:    rd_word = DATA_W'(i_sts.l2_dirty[1]);
        2'd2:    rd_word = DATA_W'(i_sts.l2_dirty[2]);
        default: rd_word = DATA_W'(i_sts.l2_dirty[3]);
      endcase
    end else if (addr[11:4] == A_PLL_FREQ[11:4]) begin
      writable = 1'b0;
      rd_word  = pll_freq_words[DATA_W*addr[3:2]+:DATA_W];
    end else if (addr[11:4] == A_PLL_CEIL[11:4]) begin
      writable = 1'b0;
      rd_word  = pll_ceil_words[DATA_W*addr[3:2]+:DATA_W];
    end else if (addr[11:8] == A_PSTATE[11:8]) begin
      if (addr[7:5] < 3'(N_PLL)) begin
        rd_word = {8'h00, pstate_sel[VID_W-1:0], 4'h0, pstate_sel[PSTATE_ENTRY_W-1:VID_W]};
      end else begin
        hit = 1'b0;
      end
    end else if (addr[11:5] == A_ACT_WEIGHT[11:5]) begin
      rd_word = {4'h0, weight_view[{addr[4:2], 1'b1}], 4'h0, weight_view[{addr[4:2], 1'b0}]};
    end else begin
      case (addr)
        // Block
        A_ID: begin
          writable = 1'b0;
          rd_word  = ID_VALUE;
        end
        A_IRQ_STATUS: rd_word = DATA_W'(irq_status_r);
        A_IRQ_ENABLE: rd_word = DATA_W'(irq_enable_r);
        A_LOG_DATA: begin
          writable = 1'b0;
          is_log   = 1'b1;
        end
        A_LOG_STATUS: begin
          writable = 1'b0;
          rd_word  = {16'h0000, log_drops, 2'b00, log_count};
        end
        A_LOG_CTRL:   rd_word = '0;

        // Time base and wake timers
        A_NOW: begin
          writable = 1'b0;
          rd_word  = i_sts.now;
        end
        A_NOW_STATUS: begin
          writable = 1'b0;
          rd_word  = DATA_W'(i_sts.now_valid);
        end
        A_TIMER_ARM, A_TIMER_DISARM: rd_word = DATA_W'(cfg_r.timer_arm);

        // Idle policy
        A_POLICY_MODE: rd_word = mode_word;
        A_POLICY_CTRL:
        rd_word = {8'h00, cfg_r.fallback_factor, 2'b00, cfg_r.conf_thresh, 2'b00, cfg_r.ma_len};
        A_POLICY_DELAY: rd_word = {cfg_r.uncore_delay, cfg_r.fixed_delay};
        A_STORM: rd_word = {8'h00, cfg_r.storm_thresh, cfg_r.storm_interval};
        A_BIN_EDGE01: rd_word = cfg_r.bin_edge[1:0];
        A_BIN_EDGE23: rd_word = cfg_r.bin_edge[3:2];
        A_BIN_EDGE45: rd_word = cfg_r.bin_edge[5:4];
        A_BIN_EDGE6: rd_word = DATA_W'(cfg_r.bin_edge[6]);

        // Break-even commit
        A_BE_COMMIT: rd_word = DATA_W'(cfg_r.be_commit);

        // Domains
        A_DOM_ON, A_DOM_OFF: rd_word = DATA_W'(cfg_r.sw_on);
        A_DOM_RETRY:         rd_word = '0;
        A_DOM_FAULT: begin
          writable = 1'b0;
          rd_word  = DATA_W'(i_sts.dom_faulted);
        end
        A_TIMEOUT0:          rd_word = {cfg_r.to_flush, cfg_r.to_quiesce};
        A_TIMEOUT1:          rd_word = {cfg_r.to_restore, cfg_r.to_save};
        A_TIMEOUT2:          rd_word = {cfg_r.to_ready, cfg_r.to_switch};
        A_TIMEOUT3:          rd_word = {cfg_r.to_pll, cfg_r.to_rail};
        A_RUSH_BUDGET:       rd_word = DATA_W'(cfg_r.rush_budget);
        A_SEG_COST:          rd_word = cfg_r.seg_cost;

        // Package sleep
        A_PKG_CTRL: rd_word = DATA_W'(cfg_r.pkg_sleep_en);
        A_PKG_STATUS: begin
          writable = 1'b0;
          rd_word  = {pkg_entries_r, (DATA_W - PKG_ENTRY_W)'(i_sts.pkg_state)};
        end
        A_PKG_RESIDENCY: begin
          writable = 1'b0;
          rd_word  = i_sts.pkg_residency;
        end

        // DVFS
        A_PSTATE_REQ:  rd_word = pstate_req_word;
        A_IDLE_PSTATE: rd_word = idle_pstate_word;
        A_RAIL_FLOOR0: rd_word = cfg_r.rail_floor[3:0];
        A_RAIL_FLOOR1: rd_word = DATA_W'(cfg_r.rail_floor[5:4]);
        A_RAIL_SLEEP0: rd_word = cfg_r.rail_sleep[3:0];
        A_RAIL_SLEEP1: rd_word = DATA_W'(cfg_r.rail_sleep[5:4]);
        A_DVFS_CTRL:   rd_word = {23'h0, cfg_r.llc_follow, cfg_r.io_vid};
        A_RAIL_VID0: begin
          writable = 1'b0;
          rd_word  = i_sts.rail_vid[3:0];
        end
        A_RAIL_VID1: begin
          writable = 1'b0;
          rd_word  = DATA_W'(i_sts.rail_vid[5:4]);
        end

        // Power estimation
        A_EST_CTRL: rd_word = DATA_W'(cfg_r.window_log2);
        A_PKG_POWER: begin
          writable = 1'b0;
          rd_word  = i_sts.pkg_power;
        end
        A_PKG_ENERGY_L: begin
          writable = 1'b0;
          rd_word  = i_sts.pkg_energy[31:0];
        end
        A_PKG_ENERGY_H: begin
          writable = 1'b0;
          rd_word  = energy_high_r;
        end
        A_ENERGY_SEL: begin
          rd_word                 = DATA_W'(cfg_r.energy_sel);
          rd_word[SNAP_VALID_BIT] = i_sts.energy_snap_valid;
        end
        A_DOM_ENERGY_L: begin
          writable = 1'b0;
          rd_word  = i_sts.energy_snap[31:0];
        end
        A_DOM_ENERGY_H: begin
          writable = 1'b0;
          rd_word  = i_sts.energy_snap[63:32];
        end

        // Capping, thermal and current
        A_CAP_CTRL:    rd_word = {17'h0, cfg_r.cap_pll_mask, 7'h0, cfg_r.cap_en};
        A_CAP_LIMIT:   rd_word = DATA_W'(cfg_r.power_limit);
        A_CAP_PI:      rd_word = {4'h0, cfg_r.pi_ki, 4'h0, cfg_r.pi_kp};
        A_CAP_STEP:    rd_word = {4'h0, cfg_r.cap_min_step, 8'h00, cfg_r.pi_band};
        A_THERM_LEVEL: rd_word = {6'h00, cfg_r.therm_crit, 6'h00, cfg_r.therm_hot};
        A_THERM_CTRL:  rd_word = {cfg_r.therm_interval, 6'h00, cfg_r.therm_hyst};
        A_SENSOR_MAP0: rd_word = sensor_map_words[DATA_W-1:0];
        A_SENSOR_MAP1: rd_word = sensor_map_words[2*DATA_W-1:DATA_W];
        A_THERM_STATUS: begin
          writable = 1'b0;
          rd_word  = DATA_W'(i_sts.therm_trip);
        end
        A_RAIL_TEMP0: begin
          writable = 1'b0;
          rd_word  = rail_temp_words[DATA_W-1:0];
        end
        A_RAIL_TEMP1: begin
          writable = 1'b0;
          rd_word  = rail_temp_words[2*DATA_W-1:DATA_W];
        end
        A_RAIL_TEMP2: begin
          writable = 1'b0;
          rd_word  = rail_temp_words[3*DATA_W-1:2*DATA_W];
        end
        A_CUR_WEIGHT:  rd_word = cur_weight_word;
        A_CUR_LIMIT0:  rd_word = {4'h0, cfg_r.cur_limit[1], 4'h0, cfg_r.cur_limit[0]};
        A_CUR_LIMIT1:  rd_word = {4'h0, cfg_r.cur_limit[3], 4'h0, cfg_r.cur_limit[2]};
        A_CUR_HYST:    rd_word = DATA_W'(cfg_r.cur_hyst);
        A_CAP_STATUS: begin
          writable = 1'b0;
          rd_word  = {14'h0, i_sts.cap_hold, i_sts.cap_sat, i_sts.cap_frac};
        end
        A_THERM_PSTATE: begin
          writable = 1'b0;
          rd_word  = therm_pstate_word;
        end
        A_SENSOR_CTRL: rd_word = DATA_W'(cfg_r.sensor_stale_ticks);
        A_SENSOR_STATUS: begin
          writable = 1'b0;
          rd_word  = DATA_W'(i_sts.sensor_stale);
        end
        A_CUR_STATUS: begin
          writable = 1'b0;
          rd_word  = DATA_W'(i_sts.throttle);
        end

        default: hit = 1'b0;
      endcase
    end
  end

  // ===========================================================================
  // Register writes and hardware updates
  // ===========================================================================
  logic [     N_PLL-1:0][PSTATE_W-1:0] pstate_req_new;
  logic [     N_PLL-1:0][PSTATE_W-1:0] idle_pstate_new;
  logic [     N_PLL-1:0]               idle_pstate_en_new;
  logic [N_SENSOR/2-1:0][  RAIL_W-1:0] sensor_map_new;
  logic [ N_CLUSTER-1:0][  MODE_W-1:0] mode_new;
  logic [   N_CLASS-1:0][         5:0] cur_weight_new;

  // Field unpacking of the written word
  always_comb begin
    for (int p = 0; p < N_PLL; p++) begin
      pstate_req_new[p]     = merged[4*p+:PSTATE_W];
      idle_pstate_new[p]    = merged[4*p+:PSTATE_W];
      idle_pstate_en_new[p] = merged[4*p+PSTATE_W];
    end
    for (int n = 0; n < N_SENSOR / 2; n++) begin
      sensor_map_new[n] = merged[4*n+:RAIL_W];
    end
    for (int k = 0; k < N_CLUSTER; k++) begin
      mode_new[k] = merged[4*k+:MODE_W];
    end
    for (int a = 0; a < N_CLASS; a++) begin
      cur_weight_new[a] = merged[8*a+:6];
    end
  end

  // Table updates
  always_comb begin
    be_upd = be_sel;
    case (addr[3:2])
      2'd0: be_upd.e_fixed = merged[E_FIXED_W-1:0];
      2'd1: begin
        be_upd.e_line = merged[15:0];
        be_upd.recip  = merged[31:16];
      end
      2'd2: begin
        be_upd.k_tick = merged[15:0];
        be_upd.c_line = merged[23:16];
      end
      default: be_upd.t_restore = merged[15:0];
    endcase

    deadline_new                  = deadline_view;
    deadline_new[addr[5:2]]       = merged;
    be_new                        = be_view;
    be_new[addr[4]]               = be_upd;
    pstate_new                    = pstate_view;
    pstate_new[addr[7:2]]         = {merged[FREQ_W-1:0], merged[16+:VID_W]};
    weight_new                    = weight_view;
    weight_new[{addr[4:2], 1'b0}] = merged[WEIGHT_W-1:0];
    weight_new[{addr[4:2], 1'b1}] = merged[16+:WEIGHT_W];
  end

  // A timer fires again only after its arm bit has been seen low, so an arm
  // write in the cycle of its fire clears the bit for one cycle and sets it
  // again in the next.
  logic [N_CORE-1:0] arm_set;
  logic [N_CORE-1:0] arm_clear;
  logic [N_CORE-1:0] rearm_r;

  assign arm_set   = (wr_en && (addr == A_TIMER_ARM)) ? wbits[N_CORE-1:0] : '0;
  assign arm_clear = (wr_en && (addr == A_TIMER_DISARM)) ? wbits[N_CORE-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rearm_r <= '0;
    end else begin
      rearm_r <= arm_set & i_hw.timer_fired;
    end
  end

  always_comb begin
    cfg_nxt = cfg_r;

    // Hardware updates
    cfg_nxt.retry = '0;
    cfg_nxt.energy_clear = 1'b0;
    cfg_nxt.energy_sel_wr = 1'b0;
    cfg_nxt.timer_arm = (((cfg_r.timer_arm | arm_set) & ~i_hw.timer_fired) | rearm_r) & ~arm_clear;
    cfg_nxt.be_commit = cfg_r.be_commit & ~i_hw.be_committed;

    if (!wr_en || is_leak) begin
      // no register write in this cycle
    end else if (addr[11:6] == A_TIMER_DL[11:6]) begin
      cfg_nxt.timer_deadline = deadline_new;
    end else if (addr[11:5] == A_BE_SET[11:5]) begin
      cfg_nxt.be_shadow = be_new;
    end else if (addr[11:8] == A_PSTATE[11:8]) begin
      cfg_nxt.pstate = pstate_new;
    end else if (addr[11:5] == A_ACT_WEIGHT[11:5]) begin
      cfg_nxt.act_weight = weight_new;
    end else begin
      case (addr)
        // Idle policy
        A_POLICY_MODE: cfg_nxt.mode = mode_new;
        A_POLICY_CTRL: begin
          cfg_nxt.ma_len          = merged[1:0];
          cfg_nxt.conf_thresh     = merged[5:4];
          cfg_nxt.fallback_factor = merged[23:8];
        end
        A_POLICY_DELAY: begin
          cfg_nxt.fixed_delay  = merged[15:0];
          cfg_nxt.uncore_delay = merged[31:16];
        end
        A_STORM: begin
          cfg_nxt.storm_interval = merged[15:0];
          cfg_nxt.storm_thresh   = merged[23:16];
        end
        A_BIN_EDGE01:  cfg_nxt.bin_edge[1:0] = merged;
        A_BIN_EDGE23:  cfg_nxt.bin_edge[3:2] = merged;
        A_BIN_EDGE45:  cfg_nxt.bin_edge[5:4] = merged;
        A_BIN_EDGE6:   cfg_nxt.bin_edge[6] = merged[15:0];

        // Break-even commit: a write of 1 wins over the hardware clear
        A_BE_COMMIT: cfg_nxt.be_commit = cfg_nxt.be_commit | wbits[0];

        // Domains
        A_DOM_ON:      cfg_nxt.sw_on = cfg_r.sw_on | wbits[N_DOM-1:0];
        A_DOM_OFF:     cfg_nxt.sw_on = cfg_r.sw_on & ~wbits[N_DOM-1:0];
        A_DOM_RETRY:   cfg_nxt.retry = wbits[N_DOM-1:0];
        A_TIMEOUT0: begin
          cfg_nxt.to_quiesce = merged[15:0];
          cfg_nxt.to_flush   = merged[31:16];
        end
        A_TIMEOUT1: begin
          cfg_nxt.to_save    = merged[15:0];
          cfg_nxt.to_restore = merged[31:16];
        end
        A_TIMEOUT2: begin
          cfg_nxt.to_switch = merged[15:0];
          cfg_nxt.to_ready  = merged[31:16];
        end
        A_TIMEOUT3: begin
          cfg_nxt.to_rail = merged[15:0];
          cfg_nxt.to_pll  = merged[31:16];
        end
        A_RUSH_BUDGET: cfg_nxt.rush_budget = merged[COST_W-1:0];
        A_SEG_COST:    cfg_nxt.seg_cost = merged;
        A_PKG_CTRL:    cfg_nxt.pkg_sleep_en = merged[0];

        // DVFS
        A_PSTATE_REQ:  cfg_nxt.pstate_req = pstate_req_new;
        A_IDLE_PSTATE: begin
          cfg_nxt.idle_pstate    = idle_pstate_new;
          cfg_nxt.idle_pstate_en = idle_pstate_en_new;
        end
        A_RAIL_FLOOR0: cfg_nxt.rail_floor[3:0] = merged;
        A_RAIL_FLOOR1: cfg_nxt.rail_floor[5:4] = merged[15:0];
        A_RAIL_SLEEP0: cfg_nxt.rail_sleep[3:0] = merged;
        A_RAIL_SLEEP1: cfg_nxt.rail_sleep[5:4] = merged[15:0];
        A_DVFS_CTRL: begin
          cfg_nxt.io_vid     = merged[7:0];
          cfg_nxt.llc_follow = merged[8];
        end

        // Power estimation
        A_EST_CTRL: begin
          cfg_nxt.window_log2  = merged[3:0];
          cfg_nxt.energy_clear = wbits[EST_CLEAR_BIT];
        end
        A_ENERGY_SEL: begin
          cfg_nxt.energy_sel    = merged[DOM_W-1:0];
          cfg_nxt.energy_sel_wr = i_pstrb[0];
        end

        // Capping, thermal and current
        A_CAP_CTRL: begin
          cfg_nxt.cap_en       = merged[0];
          cfg_nxt.cap_pll_mask = merged[14:8];
        end
        A_CAP_LIMIT:   cfg_nxt.power_limit = merged[15:0];
        A_CAP_PI: begin
          cfg_nxt.pi_kp = merged[11:0];
          cfg_nxt.pi_ki = merged[27:16];
        end
        A_CAP_STEP: begin
          cfg_nxt.pi_band      = merged[7:0];
          cfg_nxt.cap_min_step = merged[27:16];
        end
        A_THERM_LEVEL: begin
          cfg_nxt.therm_hot  = merged[9:0];
          cfg_nxt.therm_crit = merged[25:16];
        end
        A_THERM_CTRL: begin
          cfg_nxt.therm_hyst     = merged[9:0];
          cfg_nxt.therm_interval = merged[31:16];
        end
        A_SENSOR_MAP0: cfg_nxt.sensor_map[7:0] = sensor_map_new;
        A_SENSOR_MAP1: cfg_nxt.sensor_map[15:8] = sensor_map_new;
        A_CUR_WEIGHT:  cfg_nxt.cur_weight = cur_weight_new;
        A_CUR_LIMIT0: begin
          cfg_nxt.cur_limit[0] = merged[11:0];
          cfg_nxt.cur_limit[1] = merged[27:16];
        end
        A_CUR_LIMIT1: begin
          cfg_nxt.cur_limit[2] = merged[11:0];
          cfg_nxt.cur_limit[3] = merged[27:16];
        end
        A_CUR_HYST:    cfg_nxt.cur_hyst = merged[11:0];
        A_SENSOR_CTRL: cfg_nxt.sensor_stale_ticks = merged[DUR_W-1:0];

        default: ;
      endcase
    end

    // A device wake sets its on request after any write of the same cycle
    cfg_nxt.sw_on = cfg_nxt.sw_on | (N_DOM'(i_hw.dev_wake) << DEV_BASE);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= cfg_reset();
    end else begin
      cfg_r <= cfg_nxt;
    end
  end

  assign o_cfg = cfg_r;

  // ===========================================================================
  // Package energy snapshot and package sleep entries
  // ===========================================================================
  // A PKG_ENERGY_LO read keeps the upper half of the same value for the next
  // PKG_ENERGY_HI read. An entry is counted on the rising edge of its
  // interrupt cause.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      energy_high_r   <= '0;
      pkg_entries_r   <= '0;
      pkg_sleep_set_r <= 1'b0;
    end else begin
      if (rd_en && (addr == A_PKG_ENERGY_L)) begin
        energy_high_r <= i_sts.pkg_energy[ENERGY_W-1:DATA_W];
      end
      pkg_sleep_set_r <= i_irq_set[IRQ_PKG_SLEEP];
      if (i_irq_set[IRQ_PKG_SLEEP] && !pkg_sleep_set_r) begin
        pkg_entries_r <= pkg_entries_r + PKG_ENTRY_W'(1);
      end
    end
  end

  // ===========================================================================
  // Event log
  // ===========================================================================
  logic                   log_pop;
  logic                   log_clear;
  logic                   log_entry_valid;
  logic [LOG_ENTRY_W-1:0] log_entry;
  logic                   log_first;
  logic                   log_dropped;
  logic                   log_timeout;
  logic [     DATA_W-1:0] log_word;

  assign log_pop   = rd_en && is_log;
  assign log_clear = wr_en && (addr == A_LOG_CTRL) && wbits[0];

  pnc_regs_log #(
      .N_SRC (N_LOG_SRC),
      .DEPTH (LOG_DEPTH),
      .TIME_W(LOG_TIME_W)
  ) u_log (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_evt_valid  (i_evt_valid),
      .i_evt_code   (i_evt_code),
      .o_evt_ack    (o_evt_ack),
      .i_time       (i_now[LOG_TIME_W-1:0]),
      .i_pop        (log_pop),
      .i_clear      (log_clear),
      .o_entry_valid(log_entry_valid),
      .o_entry      (log_entry),
      .o_count      (log_count),
      .o_drops      (log_drops),
      .o_first      (log_first),
      .o_dropped    (log_dropped),
      .o_timeout    (log_timeout)
  );

  always_comb begin
    log_word = '0;
    if (log_entry_valid) begin
      log_word[LOG_VALID_BIT]            = 1'b1;
      log_word[LOG_CODE_LSB+:EVT_CODE_W] = log_entry[LOG_ENTRY_W-1-:EVT_CODE_W];
      log_word[LOG_SRC_LSB+:LOG_SRC_W]   = log_entry[LOG_TIME_W+:LOG_SRC_W];
      log_word[LOG_TIME_W-1:0]           = log_entry[LOG_TIME_W-1:0];
    end
  end

  // ===========================================================================
  // Leakage table RAM
  // ===========================================================================
  // The RAM contents are unknown at power-up, so every entry is written with
  // zero after each control reset before the first transfer is accepted.
  logic [LEAK_ADDR_W-1:0]      clear_addr_r;
  logic [N_LEAK_LANE-1:0]      leak_en;
  logic                        leak_we;
  logic [LEAK_ADDR_W-1:0]      leak_addr;
  logic [N_LEAK_LANE-1:0][7:0] leak_wdata;
  logic [N_LEAK_LANE-1:0][7:0] leak_rdata;
  logic                        leak_go;
  logic                        leak_read_r;

  assign leak_go = accept && !error && is_leak;
  assign leak_we = !clear_done_r || (leak_go && i_pwrite);

  always_comb begin
    if (!clear_done_r) begin
      leak_addr = clear_addr_r;
    end else if (i_leak_rd_en) begin
      leak_addr = i_leak_rd_addr;
    end else begin
      leak_addr = addr[LEAK_ADDR_W+1:2];
    end
  end

  for (genvar l = 0; l < N_LEAK_LANE; l++) begin : g_leak
    assign leak_en[l] = !clear_done_r || i_leak_rd_en || (leak_go && (!i_pwrite || i_pstrb[l]));
    assign leak_wdata[l] = clear_done_r ? i_pwdata[8*l+:8] : 8'h00;

    pnc_ram_sp #(
        .DEPTH(LEAK_DEPTH),
        .WIDTH(8)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (leak_en[l]),
        .i_we   (leak_we),
        .i_addr (leak_addr),
        .i_wdata(leak_wdata[l]),
        .o_rdata(leak_rdata[l])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_addr_r <= '0;
      clear_done_r <= 1'b0;
    end else if (!clear_done_r) begin
      clear_addr_r <= clear_addr_r + LEAK_ADDR_W'(1);
      clear_done_r <= clear_addr_r == '1;
    end
  end

  // An estimation read during the clearing returns 0, the value being written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leak_read_r <= 1'b0;
    end else begin
      leak_read_r <= i_leak_rd_en && clear_done_r;
    end
  end

  assign o_leak_rd_data = leak_read_r ? LEAK_W'(leak_rdata) : '0;

  // ===========================================================================
  // APB response
  // ===========================================================================
  // Register accesses and error responses have no wait state
  logic fast_done;

  assign fast_done = accept && !log_read && (error || !is_leak);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r   <= 1'b0;
      pslverr_r  <= 1'b0;
      prdata_r   <= '0;
      slow_r     <= 1'b0;
      slow_log_r <= 1'b0;
    end else begin
      pready_r   <= fast_done || (leak_go && i_pwrite) || slow_r;
      pslverr_r  <= accept && error;
      slow_r     <= log_read || (leak_go && !i_pwrite);
      slow_log_r <= log_read;

      if (slow_r) begin
        prdata_r <= slow_log_r ? log_word : DATA_W'(leak_rdata);
      end else if (accept) begin
        prdata_r <= rd_en ? rd_word : '0;
      end
    end
  end

  assign o_pready  = pready_r;
  assign o_pslverr = pslverr_r;
  assign o_prdata  = prdata_r;

  // ===========================================================================
  // Interrupts
  // ===========================================================================
  logic [N_IRQ-1:0] irq_set;
  logic [N_IRQ-1:0] irq_clear;

  always_comb begin
    irq_set              = i_irq_set;
    irq_set[IRQ_LOG]     = irq_set[IRQ_LOG] | log_first;
    irq_set[IRQ_LOG_OVF] = irq_set[IRQ_LOG_OVF] | log_dropped;
    irq_set[IRQ_TIMEOUT] = irq_set[IRQ_TIMEOUT] | log_timeout;
  end

  assign irq_clear      = (wr_en && (addr == A_IRQ_STATUS)) ? wbits[N_IRQ-1:0] : '0;
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_r        <= (irq_status_r & irq_enable_r) != '0;
      if (wr_en && (addr == A_IRQ_ENABLE)) begin
        irq_enable_r <= merged[N_IRQ-1:0];
      end
    end
  end

  assign o_irq = irq_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  a_pready_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !o_pready);

  a_pready_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);

  a_pslverr_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);

  a_pready_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_init_done
  ) && !$past(
      i_init_done, 2
  ) |-> !o_pready);

  a_pready_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !clear_done_r |-> !o_pready);

  a_log_one_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) log_read |=> !o_pready ##1 o_pready);

  a_leak_read_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    leak_go && !i_pwrite |=> !o_pready ##1 o_pready);

  a_leak_write_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leak_go && i_pwrite |=> o_pready);

  a_leak_priority :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_leak_rd_en |-> !leak_go);

  a_leak_est_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_leak_rd_en && clear_done_r |-> !leak_we && leak_en == '1 && leak_addr == i_leak_rd_addr);

  a_leak_deferred :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && is_leak && i_leak_rd_en |-> !accept);

  a_hold_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_hold |-> !accept);

  a_hold_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_hold && !slow_r |=> !o_pready);

  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == $past(
      (irq_status_r & irq_enable_r) != '0
  ));

  a_retry_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg.retry != '0 |=> o_cfg.retry == '0
    || $past(
      wr_en && addr == A_DOM_RETRY
  ));
`endif
`endif

endmodule
