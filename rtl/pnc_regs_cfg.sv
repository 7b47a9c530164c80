// =============================================================================
// pnc_regs_cfg.sv : configuration registers and their hardware updates
// =============================================================================

module pnc_regs_cfg
  import pnc_pkg::*;
  import pnc_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Accepted register write
    input logic              i_wr_en,
    input logic [ADDR_W-1:0] i_addr,
    input logic [DATA_W-1:0] i_merged,
    input logic [DATA_W-1:0] i_wbits,
    input logic              i_strb0,

    // Hardware updates and configuration
    input  hw_upd_t i_hw,
    output cfg_t    o_cfg
);

  // ===========================================================================
  // Reset values
  // ===========================================================================
  function automatic cfg_t cfg_reset();
    cfg_t                                            c;
    be_coef_t                                        be_core;
    be_coef_t                                        be_l2;
    logic     [N_PLL*N_PSTATE-1:0][FREQ_W+VID_W-1:0] table_init;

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

    be_core = '0;
    be_core.e_fixed = 24'h00_0800;
    be_core.e_line = 16'h0100;
    be_core.recip = 16'h0200;
    be_core.c_line = 8'h10;
    be_core.k_tick = 16'h8889;
    be_core.t_restore = 16'h0004;
    be_core.t_be_ret = 16'h0004;
    be_core.x_fixed = 16'h0040;

    be_l2 = '0;
    be_l2.e_fixed = 24'h00_4000;
    be_l2.e_line = 16'h0100;
    be_l2.recip = 16'h0100;
    be_l2.c_line = 8'h40;
    be_l2.k_tick = 16'h8889;
    be_l2.t_restore = 16'h0010;
    be_l2.t_be_ret = 16'h0010;
    be_l2.x_fixed = 16'h0100;
    be_l2.x_line = 16'h0100;

    c.be_shadow = {be_l2, be_core};

    c.sw_on = N_DOM'(1) << DOM_IO;

    c.to_quiesce = 16'h0100;
    c.to_flush = 16'h0400;
    c.to_save = 16'h0100;
    c.to_restore = 16'h0100;
    c.to_switch = 16'h0100;
    c.to_ready = 16'h1000;
    c.to_rail = 16'h1000;
    c.to_pll = 16'h0800;
    c.to_retain = 16'h0100;
    c.to_rrestore = 16'h0100;

    c.ret_deep = '1;
    c.ret_promo_shift = {N_BE_KIND{4'h2}};
    c.ret_promo = {16'h0400, 16'h0200};
    c.ret_vid = {N_RAIL{8'h30}};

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
    c.therm_failsafe = '0;
    c.sensor_stale_ticks = 16'h0100;

    c.cur_weight = {6'd8, 6'd4, 6'd2, 6'd1};
    c.cur_limit = {N_CLUSTER{12'hFFF}};
    c.cur_hyst = 12'h010;
    return c;
  endfunction

  // ===========================================================================
  // Plain views of the tables
  // ===========================================================================
  // Tables are written through plain copies of their struct members because
  // member selects with a variable index are not portable.
  cfg_t                                              cfg_r;
  cfg_t                                              cfg_nxt;
  logic     [        N_CORE-1:0][        TICK_W-1:0] deadline_view;
  logic     [        N_CORE-1:0][        TICK_W-1:0] deadline_new;
  be_coef_t [     N_BE_KIND-1:0]                     be_view;
  be_coef_t [     N_BE_KIND-1:0]                     be_new;
  be_coef_t                                          be_sel;
  be_coef_t                                          be_upd;
  be_coef_t [     N_BE_KIND-1:0]                     be_ret_new;
  logic     [N_PLL*N_PSTATE-1:0][PSTATE_ENTRY_W-1:0] pstate_view;
  logic     [N_PLL*N_PSTATE-1:0][PSTATE_ENTRY_W-1:0] pstate_new;
  logic     [N_KIND*N_CLASS-1:0][      WEIGHT_W-1:0] weight_view;
  logic     [N_KIND*N_CLASS-1:0][      WEIGHT_W-1:0] weight_new;

  assign deadline_view = cfg_r.timer_deadline;
  assign be_view       = cfg_r.be_shadow;
  assign pstate_view   = cfg_r.pstate;
  assign weight_view   = cfg_r.act_weight;
  assign be_sel        = be_view[i_addr[4]];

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
      pstate_req_new[p]     = i_merged[4*p+:PSTATE_W];
      idle_pstate_new[p]    = i_merged[4*p+:PSTATE_W];
      idle_pstate_en_new[p] = i_merged[4*p+PSTATE_W];
    end
    for (int n = 0; n < N_SENSOR / 2; n++) begin
      sensor_map_new[n] = i_merged[4*n+:RAIL_W];
    end
    for (int k = 0; k < N_CLUSTER; k++) begin
      mode_new[k] = i_merged[4*k+:MODE_W];
    end
    for (int a = 0; a < N_CLASS; a++) begin
      cur_weight_new[a] = i_merged[8*a+:6];
    end
  end

  // Table updates
  always_comb begin
    be_upd = be_sel;
    case (i_addr[3:2])
      2'd0: be_upd.e_fixed = i_merged[E_FIXED_W-1:0];
      2'd1: begin
        be_upd.e_line = i_merged[15:0];
        be_upd.recip  = i_merged[31:16];
      end
      2'd2: begin
        be_upd.k_tick = i_merged[15:0];
        be_upd.c_line = i_merged[23:16];
      end
      default: be_upd.t_restore = i_merged[15:0];
    endcase

    // The core set has no slope: its T_x is the constant RET_TX.CORE
    be_ret_new = be_view;
    case (i_addr)
      A_RET_TBE: begin
        be_ret_new[0].t_be_ret = i_merged[15:0];
        be_ret_new[1].t_be_ret = i_merged[31:16];
      end
      A_RET_TX: be_ret_new[0].x_fixed = i_merged[15:0];
      default: begin
        be_ret_new[1].x_fixed = i_merged[15:0];
        be_ret_new[1].x_line  = i_merged[31:16];
      end
    endcase

    deadline_new                    = deadline_view;
    deadline_new[i_addr[5:2]]       = i_merged;
    be_new                          = be_view;
    be_new[i_addr[4]]               = be_upd;
    pstate_new                      = pstate_view;
    pstate_new[i_addr[7:2]]         = {i_merged[FREQ_W-1:0], i_merged[16+:VID_W]};
    weight_new                      = weight_view;
    weight_new[{i_addr[4:2], 1'b0}] = i_merged[WEIGHT_W-1:0];
    weight_new[{i_addr[4:2], 1'b1}] = i_merged[16+:WEIGHT_W];
  end

  // A timer fires again only after its arm bit has been seen low, so an arm
  // write in the cycle of its fire clears the bit for one cycle and sets it
  // again in the next.
  logic [N_CORE-1:0] arm_set;
  logic [N_CORE-1:0] arm_clear;
  logic [N_CORE-1:0] rearm_r;

  assign arm_set   = (i_wr_en && (i_addr == A_TIMER_ARM)) ? i_wbits[N_CORE-1:0] : '0;
  assign arm_clear = (i_wr_en && (i_addr == A_TIMER_DISARM)) ? i_wbits[N_CORE-1:0] : '0;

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

    if (!i_wr_en) begin
      // no register write in this cycle
    end else if (i_addr[11:6] == A_TIMER_DL[11:6]) begin
      cfg_nxt.timer_deadline = deadline_new;
    end else if (i_addr[11:5] == A_BE_SET[11:5]) begin
      cfg_nxt.be_shadow = be_new;
    end else if (i_addr[11:8] == A_PSTATE[11:8]) begin
      cfg_nxt.pstate = pstate_new;
    end else if (i_addr[11:5] == A_ACT_WEIGHT[11:5]) begin
      cfg_nxt.act_weight = weight_new;
    end else begin
      case (i_addr)
        // Idle policy
        A_POLICY_MODE: cfg_nxt.mode = mode_new;
        A_POLICY_CTRL: begin
          cfg_nxt.ma_len          = i_merged[1:0];
          cfg_nxt.conf_thresh     = i_merged[5:4];
          cfg_nxt.fallback_factor = i_merged[23:8];
        end
        A_POLICY_DELAY: begin
          cfg_nxt.fixed_delay  = i_merged[15:0];
          cfg_nxt.uncore_delay = i_merged[31:16];
        end
        A_STORM: begin
          cfg_nxt.storm_interval = i_merged[15:0];
          cfg_nxt.storm_thresh   = i_merged[23:16];
        end
        A_BIN_EDGE01:  cfg_nxt.bin_edge[1:0] = i_merged;
        A_BIN_EDGE23:  cfg_nxt.bin_edge[3:2] = i_merged;
        A_BIN_EDGE45:  cfg_nxt.bin_edge[5:4] = i_merged;
        A_BIN_EDGE6:   cfg_nxt.bin_edge[6] = i_merged[15:0];

        // Break-even commit: a write of 1 wins over the hardware clear
        A_BE_COMMIT: cfg_nxt.be_commit = cfg_nxt.be_commit | i_wbits[0];

        // Domains
        A_DOM_ON:      cfg_nxt.sw_on = cfg_r.sw_on | i_wbits[N_DOM-1:0];
        A_DOM_OFF:     cfg_nxt.sw_on = cfg_r.sw_on & ~i_wbits[N_DOM-1:0];
        A_DOM_RETRY:   cfg_nxt.retry = i_wbits[N_DOM-1:0];
        A_TIMEOUT0: begin
          cfg_nxt.to_quiesce = i_merged[15:0];
          cfg_nxt.to_flush   = i_merged[31:16];
        end
        A_TIMEOUT1: begin
          cfg_nxt.to_save    = i_merged[15:0];
          cfg_nxt.to_restore = i_merged[31:16];
        end
        A_TIMEOUT2: begin
          cfg_nxt.to_switch = i_merged[15:0];
          cfg_nxt.to_ready  = i_merged[31:16];
        end
        A_TIMEOUT3: begin
          cfg_nxt.to_rail = i_merged[15:0];
          cfg_nxt.to_pll  = i_merged[31:16];
        end
        A_TIMEOUT4: begin
          cfg_nxt.to_retain   = i_merged[15:0];
          cfg_nxt.to_rrestore = i_merged[31:16];
        end
        A_RUSH_BUDGET: cfg_nxt.rush_budget = i_merged[COST_W-1:0];
        A_SEG_COST:    cfg_nxt.seg_cost = i_merged;
        A_PKG_CTRL:    cfg_nxt.pkg_sleep_en = i_merged[0];

        // Retention
        A_RET_CTRL: begin
          cfg_nxt.ret_en             = i_merged[1:0];
          cfg_nxt.ret_deep           = i_merged[5:4];
          cfg_nxt.ret_promo_shift[0] = i_merged[11:8];
          cfg_nxt.ret_promo_shift[1] = i_merged[15:12];
          cfg_nxt.ret_promo_dis      = i_merged[17:16];
        end
        A_RET_TBE, A_RET_TX, A_RET_X: cfg_nxt.be_shadow = be_ret_new;
        A_RET_PROMO: cfg_nxt.ret_promo = i_merged;
        A_RET_VID0: cfg_nxt.ret_vid[3:0] = i_merged;
        A_RET_VID1: cfg_nxt.ret_vid[5:4] = i_merged[15:0];
        A_RET_LEAK: cfg_nxt.ret_leak = i_merged;

        // DVFS
        A_PSTATE_REQ:  cfg_nxt.pstate_req = pstate_req_new;
        A_IDLE_PSTATE: begin
          cfg_nxt.idle_pstate    = idle_pstate_new;
          cfg_nxt.idle_pstate_en = idle_pstate_en_new;
        end
        A_RAIL_FLOOR0: cfg_nxt.rail_floor[3:0] = i_merged;
        A_RAIL_FLOOR1: cfg_nxt.rail_floor[5:4] = i_merged[15:0];
        A_RAIL_SLEEP0: cfg_nxt.rail_sleep[3:0] = i_merged;
        A_RAIL_SLEEP1: cfg_nxt.rail_sleep[5:4] = i_merged[15:0];
        A_DVFS_CTRL: begin
          cfg_nxt.io_vid     = i_merged[7:0];
          cfg_nxt.llc_follow = i_merged[8];
        end

        // Power estimation
        A_EST_CTRL: begin
          cfg_nxt.window_log2  = i_merged[3:0];
          cfg_nxt.energy_clear = i_wbits[EST_CLEAR_BIT];
        end
        A_ENERGY_SEL: begin
          cfg_nxt.energy_sel    = i_merged[DOM_W-1:0];
          cfg_nxt.energy_sel_wr = i_strb0;
        end

        // Capping, thermal and current
        A_CAP_CTRL: begin
          cfg_nxt.cap_en       = i_merged[0];
          cfg_nxt.cap_pll_mask = i_merged[14:8];
        end
        A_CAP_LIMIT:   cfg_nxt.power_limit = i_merged[15:0];
        A_CAP_PI: begin
          cfg_nxt.pi_kp = i_merged[11:0];
          cfg_nxt.pi_ki = i_merged[27:16];
        end
        A_CAP_STEP: begin
          cfg_nxt.pi_band      = i_merged[7:0];
          cfg_nxt.cap_min_step = i_merged[27:16];
        end
        A_THERM_LEVEL: begin
          cfg_nxt.therm_hot  = i_merged[9:0];
          cfg_nxt.therm_crit = i_merged[25:16];
        end
        A_THERM_CTRL: begin
          cfg_nxt.therm_hyst     = i_merged[9:0];
          cfg_nxt.therm_failsafe = i_merged[14:12];
          cfg_nxt.therm_interval = i_merged[31:16];
        end
        A_SENSOR_MAP0: cfg_nxt.sensor_map[7:0] = sensor_map_new;
        A_SENSOR_MAP1: cfg_nxt.sensor_map[15:8] = sensor_map_new;
        A_CUR_WEIGHT:  cfg_nxt.cur_weight = cur_weight_new;
        A_CUR_LIMIT0: begin
          cfg_nxt.cur_limit[0] = i_merged[11:0];
          cfg_nxt.cur_limit[1] = i_merged[27:16];
        end
        A_CUR_LIMIT1: begin
          cfg_nxt.cur_limit[2] = i_merged[11:0];
          cfg_nxt.cur_limit[3] = i_merged[27:16];
        end
        A_CUR_HYST:    cfg_nxt.cur_hyst = i_merged[11:0];
        A_SENSOR_CTRL: cfg_nxt.sensor_stale_ticks = i_merged[DUR_W-1:0];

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

endmodule
