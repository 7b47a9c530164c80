// =============================================================================
// pnc_regs_rd.sv : register file read decode
// =============================================================================

module pnc_regs_rd
  import pnc_pkg::*;
  import pnc_regs_pkg::*;
(
    input logic [ADDR_W-1:0] i_addr,

    // Register and status sources
    /* verilator lint_off UNUSEDSIGNAL */  // pulse fields and retry read back as 0
    input cfg_t                                      i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input sts_t                                      i_sts,
    input logic [        N_IRQ-1:0]                  i_irq_status,
    input logic [        N_IRQ-1:0]                  i_irq_enable,
    input logic [  LOG_COUNT_W-1:0]                  i_log_count,
    input logic [  LOG_DROPS_W-1:0]                  i_log_drops,
    input logic [  PKG_ENTRY_W-1:0]                  i_pkg_entries,
    input logic [ENERGY_HIGH_W-1:0]                  i_energy_high,
    input logic [        N_RET-1:0][RET_COUNT_W-1:0] i_ret_entries,
    input logic [        N_RET-1:0][RET_COUNT_W-1:0] i_ret_promos,

    // Decoded access
    output logic [DATA_W-1:0] o_rd_word,
    output logic              o_hit,
    output logic              o_writable,
    output logic              o_is_log,
    output logic              o_is_leak
);

  // ===========================================================================
  // Plain views of the tables
  // ===========================================================================
  // Tables are read through plain copies of their struct members because
  // member selects with a variable index are not portable.
  logic     [        N_CORE-1:0][        TICK_W-1:0] deadline_view;
  be_coef_t [     N_BE_KIND-1:0]                     be_view;
  /* verilator lint_off UNUSEDSIGNAL */  // retention fields read through their own registers
  be_coef_t                                          be_sel;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [N_PLL*N_PSTATE-1:0][PSTATE_ENTRY_W-1:0] pstate_view;
  logic     [N_KIND*N_CLASS-1:0][      WEIGHT_W-1:0] weight_view;
  logic     [        DATA_W-1:0]                     rd_word;
  logic                                              hit;
  logic                                              writable;
  logic                                              is_log;
  logic                                              is_leak;

  assign deadline_view = i_cfg.timer_deadline;
  assign be_view       = i_cfg.be_shadow;
  assign pstate_view   = i_cfg.pstate;
  assign weight_view   = i_cfg.act_weight;
  assign be_sel        = be_view[i_addr[4]];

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
  logic [                 DATA_W-1:0]               ret_ctrl_word;
  logic                                             ret_count_hit;
  logic [                  DOM_W-1:0]               ret_count_idx;

  assign dom_state      = i_sts.dom_state;
  assign pll_freq       = i_sts.pll_freq;
  assign pll_ceil       = i_sts.pll_ceiling;
  assign rail_temp      = i_sts.rail_temp;
  assign pstate_req     = i_cfg.pstate_req;
  assign idle_pstate    = i_cfg.idle_pstate;
  assign idle_pstate_en = i_cfg.idle_pstate_en;
  assign pstate_sel     = pstate_view[i_addr[7:2]];
  assign sensor_map     = i_cfg.sensor_map;
  assign mode           = i_cfg.mode;
  assign cur_weight     = i_cfg.cur_weight;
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

    ret_ctrl_word        = '0;
    ret_ctrl_word[1:0]   = i_cfg.ret_en;
    ret_ctrl_word[5:4]   = i_cfg.ret_deep;
    ret_ctrl_word[11:8]  = i_cfg.ret_promo_shift[0];
    ret_ctrl_word[15:12] = i_cfg.ret_promo_shift[1];
    ret_ctrl_word[17:16] = i_cfg.ret_promo_dis;

    therm_pstate_word    = '0;
    for (int r = 0; r < N_RAIL; r++) begin
      therm_pstate_word[4*r+:PSTATE_W] = therm_pstate[r];
    end
  end

  // Retention counters of contexts 0 to 19, one word each
  assign ret_count_hit = (i_addr[11:2] >= A_RET_COUNT[11:2])
                      && (i_addr[11:2] < A_RET_COUNT[11:2] + 10'(N_RET));
  assign ret_count_idx = DOM_W'(i_addr[11:2] - A_RET_COUNT[11:2]);

  // ===========================================================================
  // Read decode
  // ===========================================================================
  always_comb begin
    rd_word  = '0;
    hit      = 1'b1;
    writable = 1'b1;
    is_log   = 1'b0;
    is_leak  = 1'b0;

    if (i_addr[11:10] == A_LEAK[11:10]) begin
      is_leak = 1'b1;
    end else if (i_addr[11:6] == A_TIMER_DL[11:6]) begin
      rd_word = deadline_view[i_addr[5:2]];
    end else if (i_addr[11:5] == A_BE_SET[11:5]) begin
      case (i_addr[3:2])
        2'd0:    rd_word = DATA_W'(be_sel.e_fixed);
        2'd1:    rd_word = {be_sel.recip, be_sel.e_line};
        2'd2:    rd_word = {8'h00, be_sel.c_line, be_sel.k_tick};
        default: rd_word = DATA_W'(be_sel.t_restore);
      endcase
    end else if (i_addr[11:5] == A_DOM_STATE[11:5]) begin
      writable = 1'b0;
      if (i_addr[4:2] < 3'(N_DOM_STATE_WORD)) begin
        rd_word = dom_state_words[DATA_W*i_addr[4:2]+:DATA_W];
      end else begin
        hit = 1'b0;
      end
    end else if (i_addr[11:4] == A_L2_DIRTY[11:4]) begin
      writable = 1'b0;
      case (i_addr[3:2])
        2'd0:    rd_word = DATA_W'(i_sts.l2_dirty[0]);
        2'd1:    rd_word = DATA_W'(i_sts.l2_dirty[1]);
        2'd2:    rd_word = DATA_W'(i_sts.l2_dirty[2]);
        default: rd_word = DATA_W'(i_sts.l2_dirty[3]);
      endcase
    end else if (i_addr[11:4] == A_PLL_FREQ[11:4]) begin
      writable = 1'b0;
      rd_word  = pll_freq_words[DATA_W*i_addr[3:2]+:DATA_W];
    end else if (i_addr[11:4] == A_PLL_CEIL[11:4]) begin
      writable = 1'b0;
      rd_word  = pll_ceil_words[DATA_W*i_addr[3:2]+:DATA_W];
    end else if (i_addr[11:8] == A_PSTATE[11:8]) begin
      if (i_addr[7:5] < 3'(N_PLL)) begin
        rd_word = {8'h00, pstate_sel[VID_W-1:0], 4'h0, pstate_sel[PSTATE_ENTRY_W-1:VID_W]};
      end else begin
        hit = 1'b0;
      end
    end else if (ret_count_hit) begin
      writable = 1'b0;
      rd_word  = {i_ret_promos[ret_count_idx], i_ret_entries[ret_count_idx]};
    end else if (i_addr[11:5] == A_ACT_WEIGHT[11:5]) begin
      rd_word = {4'h0, weight_view[{i_addr[4:2], 1'b1}], 4'h0, weight_view[{i_addr[4:2], 1'b0}]};
    end else begin
      case (i_addr)
        // Block
        A_ID: begin
          writable = 1'b0;
          rd_word  = ID_VALUE;
        end
        A_IRQ_STATUS: rd_word = DATA_W'(i_irq_status);
        A_IRQ_ENABLE: rd_word = DATA_W'(i_irq_enable);
        A_LOG_DATA: begin
          writable = 1'b0;
          is_log   = 1'b1;
        end
        A_LOG_STATUS: begin
          writable = 1'b0;
          rd_word  = {16'h0000, i_log_drops, 2'b00, i_log_count};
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
        A_TIMER_ARM, A_TIMER_DISARM: rd_word = DATA_W'(i_cfg.timer_arm);

        // Idle policy
        A_POLICY_MODE: rd_word = mode_word;
        A_POLICY_CTRL:
        rd_word = {8'h00, i_cfg.fallback_factor, 2'b00, i_cfg.conf_thresh, 2'b00, i_cfg.ma_len};
        A_POLICY_DELAY: rd_word = {i_cfg.uncore_delay, i_cfg.fixed_delay};
        A_STORM: rd_word = {8'h00, i_cfg.storm_thresh, i_cfg.storm_interval};
        A_BIN_EDGE01: rd_word = i_cfg.bin_edge[1:0];
        A_BIN_EDGE23: rd_word = i_cfg.bin_edge[3:2];
        A_BIN_EDGE45: rd_word = i_cfg.bin_edge[5:4];
        A_BIN_EDGE6: rd_word = DATA_W'(i_cfg.bin_edge[6]);

        // Break-even commit
        A_BE_COMMIT: rd_word = DATA_W'(i_cfg.be_commit);

        // Domains
        A_DOM_ON, A_DOM_OFF: rd_word = DATA_W'(i_cfg.sw_on);
        A_DOM_RETRY:         rd_word = '0;
        A_DOM_FAULT: begin
          writable = 1'b0;
          rd_word  = DATA_W'(i_sts.dom_faulted);
        end
        A_TIMEOUT0:          rd_word = {i_cfg.to_flush, i_cfg.to_quiesce};
        A_TIMEOUT1:          rd_word = {i_cfg.to_restore, i_cfg.to_save};
        A_TIMEOUT2:          rd_word = {i_cfg.to_ready, i_cfg.to_switch};
        A_TIMEOUT3:          rd_word = {i_cfg.to_pll, i_cfg.to_rail};
        A_TIMEOUT4:          rd_word = {i_cfg.to_rrestore, i_cfg.to_retain};
        A_RUSH_BUDGET:       rd_word = DATA_W'(i_cfg.rush_budget);
        A_SEG_COST:          rd_word = i_cfg.seg_cost;

        // Package sleep
        A_PKG_CTRL: rd_word = DATA_W'(i_cfg.pkg_sleep_en);
        A_PKG_STATUS: begin
          writable = 1'b0;
          rd_word  = {i_pkg_entries, (DATA_W - PKG_ENTRY_W)'(i_sts.pkg_state)};
        end
        A_PKG_RESIDENCY: begin
          writable = 1'b0;
          rd_word  = i_sts.pkg_residency;
        end

        // Retention
        A_RET_CTRL:  rd_word = ret_ctrl_word;
        A_RET_TBE:   rd_word = {be_view[1].t_be_ret, be_view[0].t_be_ret};
        A_RET_TX:    rd_word = DATA_W'(be_view[0].x_fixed);
        A_RET_X:     rd_word = {be_view[1].x_line, be_view[1].x_fixed};
        A_RET_PROMO: rd_word = i_cfg.ret_promo;
        A_RET_VID0:  rd_word = i_cfg.ret_vid[3:0];
        A_RET_VID1:  rd_word = DATA_W'(i_cfg.ret_vid[5:4]);
        A_RET_LEAK:  rd_word = i_cfg.ret_leak;

        // DVFS
        A_PSTATE_REQ:  rd_word = pstate_req_word;
        A_IDLE_PSTATE: rd_word = idle_pstate_word;
        A_RAIL_FLOOR0: rd_word = i_cfg.rail_floor[3:0];
        A_RAIL_FLOOR1: rd_word = DATA_W'(i_cfg.rail_floor[5:4]);
        A_RAIL_SLEEP0: rd_word = i_cfg.rail_sleep[3:0];
        A_RAIL_SLEEP1: rd_word = DATA_W'(i_cfg.rail_sleep[5:4]);
        A_DVFS_CTRL:   rd_word = {23'h0, i_cfg.llc_follow, i_cfg.io_vid};
        A_RAIL_VID0: begin
          writable = 1'b0;
          rd_word  = i_sts.rail_vid[3:0];
        end
        A_RAIL_VID1: begin
          writable = 1'b0;
          rd_word  = DATA_W'(i_sts.rail_vid[5:4]);
        end

        // Power estimation
        A_EST_CTRL: rd_word = DATA_W'(i_cfg.window_log2);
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
          rd_word  = i_energy_high;
        end
        A_ENERGY_SEL: begin
          rd_word                 = DATA_W'(i_cfg.energy_sel);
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
        A_CAP_CTRL: rd_word = {17'h0, i_cfg.cap_pll_mask, 7'h0, i_cfg.cap_en};
        A_CAP_LIMIT: rd_word = DATA_W'(i_cfg.power_limit);
        A_CAP_PI: rd_word = {4'h0, i_cfg.pi_ki, 4'h0, i_cfg.pi_kp};
        A_CAP_STEP: rd_word = {4'h0, i_cfg.cap_min_step, 8'h00, i_cfg.pi_band};
        A_THERM_LEVEL: rd_word = {6'h00, i_cfg.therm_crit, 6'h00, i_cfg.therm_hot};
        A_THERM_CTRL:
        rd_word = {i_cfg.therm_interval, 1'b0, i_cfg.therm_failsafe, 2'b00, i_cfg.therm_hyst};
        A_SENSOR_MAP0: rd_word = sensor_map_words[DATA_W-1:0];
        A_SENSOR_MAP1: rd_word = sensor_map_words[2*DATA_W-1:DATA_W];
        A_THERM_STATUS: begin
          writable = 1'b0;
          rd_word  = {18'h0, i_sts.therm_lost, 7'h0, i_sts.therm_trip};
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
        A_CUR_WEIGHT: rd_word = cur_weight_word;
        A_CUR_LIMIT0: rd_word = {4'h0, i_cfg.cur_limit[1], 4'h0, i_cfg.cur_limit[0]};
        A_CUR_LIMIT1: rd_word = {4'h0, i_cfg.cur_limit[3], 4'h0, i_cfg.cur_limit[2]};
        A_CUR_HYST: rd_word = DATA_W'(i_cfg.cur_hyst);
        A_CAP_STATUS: begin
          writable = 1'b0;
          rd_word  = {14'h0, i_sts.cap_hold, i_sts.cap_sat, i_sts.cap_frac};
        end
        A_THERM_PSTATE: begin
          writable = 1'b0;
          rd_word  = therm_pstate_word;
        end
        A_SENSOR_CTRL: rd_word = DATA_W'(i_cfg.sensor_stale_ticks);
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

  assign o_rd_word  = rd_word;
  assign o_hit      = hit;
  assign o_writable = writable;
  assign o_is_log   = is_log;
  assign o_is_leak  = is_leak;

endmodule
