// =============================================================================
// tb_regs.sv : unit testbench of the register file
// =============================================================================

module tb_regs;
  import pnc_pkg::*;

  // ===========================================================================
  // Constants of the register map, typed from the interface specification
  // ===========================================================================
  localparam int ACC_RW = 0;
  localparam int ACC_RO = 1;
  localparam int ACC_W1C = 2;
  localparam int ACC_W1S = 3;
  localparam int ACC_W1P = 4;
  localparam int ACC_RP = 5;

  localparam logic [11:0] R_ID = 12'h000;
  localparam logic [11:0] R_IRQ_STATUS = 12'h004;
  localparam logic [11:0] R_IRQ_ENABLE = 12'h008;
  localparam logic [11:0] R_LOG_DATA = 12'h010;
  localparam logic [11:0] R_LOG_STATUS = 12'h014;
  localparam logic [11:0] R_LOG_CTRL = 12'h018;
  localparam logic [11:0] R_NOW = 12'h040;
  localparam logic [11:0] R_NOW_STATUS = 12'h044;
  localparam logic [11:0] R_TIMER_ARM = 12'h048;
  localparam logic [11:0] R_TIMER_DISARM = 12'h04C;
  localparam logic [11:0] R_BE_COMMIT = 12'h160;
  localparam logic [11:0] R_DOM_ON = 12'h180;
  localparam logic [11:0] R_DOM_OFF = 12'h184;
  localparam logic [11:0] R_DOM_RETRY = 12'h188;
  localparam logic [11:0] R_DOM_FAULT = 12'h18C;
  localparam logic [11:0] R_RET_CTRL = 12'h300;
  localparam logic [11:0] R_RET_TBE = 12'h304;
  localparam logic [11:0] R_RET_TX = 12'h308;
  localparam logic [11:0] R_RET_X = 12'h30C;
  localparam logic [11:0] R_RET_COUNT = 12'h340;
  localparam logic [11:0] R_LEAK = 12'hC00;
  localparam int N_RET_CTX = 20;

  localparam int N_SRC = 29;
  localparam int CLEAR_CYCLES = 256;
  localparam int MAX_REGS = 256;
  localparam int WATCHDOG = 600000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                     clk;
  logic                     rst_n;
  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic    [     11:0]      paddr;
  logic    [     31:0]      pwdata;
  logic    [      3:0]      pstrb;
  logic    [      2:0]      pprot;
  logic    [     31:0]      prdata;
  logic                     pready;
  logic                     pslverr;
  logic                     init_done;
  logic                     apb_hold;
  logic                     leak_rd_en;
  logic    [      7:0]      leak_rd_addr;
  logic    [     15:0]      leak_rd_data;
  cfg_t                     cfg;
  sts_t                     sts;
  hw_upd_t                  hw;
  logic    [     31:0]      now;
  logic    [N_SRC-1:0]      evt_valid;
  logic    [N_SRC-1:0][4:0] evt_code;
  logic    [N_SRC-1:0][2:0] evt_arg;
  logic    [N_SRC-1:0]      evt_ack;
  logic    [N_IRQ-1:0]      irq_set;
  logic                     irq;
  logic    [N_RET_CTX-1:0]  ret_entry;
  logic    [N_RET_CTX-1:0]  promo_start;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  pnc_regs u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_psel        (psel),
      .i_penable     (penable),
      .i_pwrite      (pwrite),
      .i_paddr       (paddr),
      .i_pwdata      (pwdata),
      .i_pstrb       (pstrb),
      .i_pprot       (pprot),
      .o_prdata      (prdata),
      .o_pready      (pready),
      .o_pslverr     (pslverr),
      .i_init_done   (init_done),
      .i_apb_hold    (apb_hold),
      .i_leak_rd_en  (leak_rd_en),
      .i_leak_rd_addr(leak_rd_addr),
      .o_leak_rd_data(leak_rd_data),
      .o_cfg         (cfg),
      .i_sts         (sts),
      .i_hw          (hw),
      .i_now         (now),
      .i_evt_valid   (evt_valid),
      .i_evt_code    (evt_code),
      .i_evt_arg     (evt_arg),
      .o_evt_ack     (evt_ack),
      .i_irq_set     (irq_set),
      .o_irq         (irq),
      .i_ret_entry   (ret_entry),
      .i_promo_start (promo_start)
  );

  // ===========================================================================
  // Hardware inputs as plain vectors
  // ===========================================================================
  logic [N_CORE-1:0]       hw_fire;
  logic                    hw_committed;
  logic [ N_DEV-1:0]       hw_dev_wake;

  logic [      26:0][ 4:0] s_dom_state;
  logic [      26:0]       s_faulted;
  logic [       3:0][16:0] s_dirty;
  logic [      31:0]       s_now;
  logic                    s_now_valid;
  logic [       5:0][ 7:0] s_rail_vid;
  logic [       6:0][11:0] s_pll_freq;
  logic [       6:0][11:0] s_pll_ceil;
  logic [       5:0][ 9:0] s_rail_temp;
  logic [      31:0]       s_power;
  logic [      63:0]       s_energy;
  logic                    s_trip;
  logic [       5:0]       s_lost;
  logic [       3:0]       s_pkg_state;
  logic [      31:0]       s_pkg_res;
  logic [      63:0]       s_snap;
  logic                    s_snap_valid;
  logic [      15:0]       s_frac;
  logic                    s_sat;
  logic                    s_hold;
  logic [       5:0][ 2:0] s_therm_ps;
  logic [      15:0]       s_stale;
  logic [       3:0]       s_throttle;

  // Register-side model state read by the expected status words
  int                      m_ret_entries[N_RET_CTX];
  int                      m_ret_promos [N_RET_CTX];
  int                      m_entries;
  logic                    m_sleep_set;
  logic [      31:0]       m_energy_high;
  logic                    m_taken;
  logic                    m_req;

  always_comb begin
    hw.timer_fired  = hw_fire;
    hw.be_committed = hw_committed;
    hw.dev_wake     = hw_dev_wake;
  end

  always_comb begin
    sts                   = '0;
    sts.dom_state         = s_dom_state;
    sts.dom_faulted       = s_faulted;
    sts.l2_dirty          = s_dirty;
    sts.now               = s_now;
    sts.now_valid         = s_now_valid;
    sts.rail_vid          = s_rail_vid;
    sts.pll_freq          = s_pll_freq;
    sts.pll_ceiling       = s_pll_ceil;
    sts.rail_temp         = s_rail_temp;
    sts.pkg_power         = s_power;
    sts.pkg_energy        = s_energy;
    sts.therm_trip        = s_trip;
    sts.therm_lost        = s_lost;
    sts.pkg_state         = s_pkg_state;
    sts.pkg_residency     = s_pkg_res;
    sts.energy_snap       = s_snap;
    sts.energy_snap_valid = s_snap_valid;
    sts.cap_frac          = s_frac;
    sts.cap_sat           = s_sat;
    sts.cap_hold          = s_hold;
    sts.therm_pstate      = s_therm_ps;
    sts.sensor_stale      = s_stale;
    sts.throttle          = s_throttle;
  end

  // ===========================================================================
  // Configuration outputs as plain vectors
  // ===========================================================================
  logic     [ 3:0][ 2:0] c_mode;
  logic     [ 6:0][15:0] c_bin_edge;
  logic     [15:0][31:0] c_deadline;
  logic     [55:0][19:0] c_pstate;
  logic     [15:0][11:0] c_weight;
  logic     [ 6:0][ 2:0] c_pstate_req;
  logic     [ 6:0][ 2:0] c_idle_pstate;
  logic     [ 6:0]       c_idle_en;
  logic     [ 5:0][ 7:0] c_floor;
  logic     [ 5:0][ 7:0] c_sleep;
  logic     [15:0][ 2:0] c_sensor_map;
  logic     [ 3:0][ 5:0] c_cur_weight;
  logic     [ 3:0][11:0] c_cur_limit;
  logic     [ 3:0][ 7:0] c_seg_cost;
  be_coef_t              c_be0;
  be_coef_t              c_be1;
  logic     [ 1:0][ 3:0] c_ret_shift;
  logic     [ 1:0][15:0] c_ret_promo;
  logic     [ 5:0][ 7:0] c_ret_vid;
  logic     [ 1:0][15:0] c_ret_leak;

  assign c_mode        = cfg.mode;
  assign c_bin_edge    = cfg.bin_edge;
  assign c_deadline    = cfg.timer_deadline;
  assign c_pstate      = cfg.pstate;
  assign c_weight      = cfg.act_weight;
  assign c_pstate_req  = cfg.pstate_req;
  assign c_idle_pstate = cfg.idle_pstate;
  assign c_idle_en     = cfg.idle_pstate_en;
  assign c_floor       = cfg.rail_floor;
  assign c_sleep       = cfg.rail_sleep;
  assign c_sensor_map  = cfg.sensor_map;
  assign c_cur_weight  = cfg.cur_weight;
  assign c_cur_limit   = cfg.cur_limit;
  assign c_seg_cost    = cfg.seg_cost;
  assign c_be0         = cfg.be_shadow[0];
  assign c_be1         = cfg.be_shadow[1];
  assign c_ret_shift   = cfg.ret_promo_shift;
  assign c_ret_promo   = cfg.ret_promo;
  assign c_ret_vid     = cfg.ret_vid;
  assign c_ret_leak    = cfg.ret_leak;

  // Register word rebuilt from o_cfg following the field tables
  function automatic logic [31:0] cfg_word(input logic [11:0] a);
    logic     [31:0] w;
    logic     [19:0] entry;
    be_coef_t        b;
    int              i;
    w = '0;
    if (a >= 12'h080 && a <= 12'h0BC) begin
      w = c_deadline[(a-12'h080)>>2];
    end else if (a >= 12'h140 && a <= 12'h15C) begin
      b = a[4] ? c_be1 : c_be0;
      case (a[3:2])
        2'd0: w = {8'h00, b.e_fixed};
        2'd1: w = {b.recip, b.e_line};
        2'd2: w = {8'h00, b.c_line, b.k_tick};
        default: w = {16'h0000, b.t_restore};
      endcase
    end else if (a >= 12'h500 && a <= 12'h5DC) begin
      i     = (a - 12'h500) >> 2;
      entry = c_pstate[i];
      w     = {8'h00, entry[7:0], 4'h0, entry[19:8]};
    end else if (a >= 12'h620 && a <= 12'h63C) begin
      i = (a - 12'h620) >> 2;
      w = {4'h0, c_weight[2*i+1], 4'h0, c_weight[2*i]};
    end else begin
      case (a)
        12'h048, 12'h04C: w = {16'h0000, cfg.timer_arm};
        12'h100: w = {17'h0, c_mode[3], 1'b0, c_mode[2], 1'b0, c_mode[1], 1'b0, c_mode[0]};
        12'h104: w = {8'h0, cfg.fallback_factor, 2'b0, cfg.conf_thresh, 2'b0, cfg.ma_len};
        12'h108: w = {cfg.uncore_delay, cfg.fixed_delay};
        12'h10C: w = {8'h0, cfg.storm_thresh, cfg.storm_interval};
        12'h110: w = {c_bin_edge[1], c_bin_edge[0]};
        12'h114: w = {c_bin_edge[3], c_bin_edge[2]};
        12'h118: w = {c_bin_edge[5], c_bin_edge[4]};
        12'h11C: w = {16'h0, c_bin_edge[6]};
        12'h160: w = {31'h0, cfg.be_commit};
        12'h180, 12'h184: w = {5'h0, cfg.sw_on};
        12'h1C0: w = {cfg.to_flush, cfg.to_quiesce};
        12'h1C4: w = {cfg.to_restore, cfg.to_save};
        12'h1C8: w = {cfg.to_ready, cfg.to_switch};
        12'h1CC: w = {cfg.to_pll, cfg.to_rail};
        12'h1D0: w = {24'h0, cfg.rush_budget};
        12'h1D4: w = {c_seg_cost[3], c_seg_cost[2], c_seg_cost[1], c_seg_cost[0]};
        12'h1D8: w = {cfg.to_rrestore, cfg.to_retain};
        12'h300: begin
          w[1:0]   = cfg.ret_en;
          w[5:4]   = cfg.ret_deep;
          w[11:8]  = c_ret_shift[0];
          w[15:12] = c_ret_shift[1];
          w[17:16] = cfg.ret_promo_dis;
        end
        12'h304: w = {c_be1.t_be_ret, c_be0.t_be_ret};
        12'h308: w = {16'h0, c_be0.x_fixed};
        12'h30C: w = {c_be1.x_line, c_be1.x_fixed};
        12'h310: w = {c_ret_promo[1], c_ret_promo[0]};
        12'h314: w = {c_ret_vid[3], c_ret_vid[2], c_ret_vid[1], c_ret_vid[0]};
        12'h318: w = {16'h0, c_ret_vid[5], c_ret_vid[4]};
        12'h31C: w = {c_ret_leak[1], c_ret_leak[0]};
        12'h1E0: w = {31'h0, cfg.pkg_sleep_en};
        12'h400: begin
          for (int p = 0; p < 7; p++) w[4*p+:3] = c_pstate_req[p];
        end
        12'h404: begin
          for (int p = 0; p < 7; p++) w[4*p+:4] = {c_idle_en[p], c_idle_pstate[p]};
        end
        12'h408: w = {c_floor[3], c_floor[2], c_floor[1], c_floor[0]};
        12'h40C: w = {16'h0, c_floor[5], c_floor[4]};
        12'h410: w = {c_sleep[3], c_sleep[2], c_sleep[1], c_sleep[0]};
        12'h414: w = {16'h0, c_sleep[5], c_sleep[4]};
        12'h418: w = {23'h0, cfg.llc_follow, cfg.io_vid};
        12'h600: w = {28'h0, cfg.window_log2};
        12'h610: w = {27'h0, cfg.energy_sel};
        12'h700: w = {17'h0, cfg.cap_pll_mask, 7'h0, cfg.cap_en};
        12'h704: w = {16'h0, cfg.power_limit};
        12'h708: w = {4'h0, cfg.pi_ki, 4'h0, cfg.pi_kp};
        12'h70C: w = {4'h0, cfg.cap_min_step, 8'h0, cfg.pi_band};
        12'h720: w = {6'h0, cfg.therm_crit, 6'h0, cfg.therm_hot};
        12'h724: w = {cfg.therm_interval, 1'b0, cfg.therm_failsafe, 2'h0, cfg.therm_hyst};
        12'h728: begin
          for (int s = 0; s < 8; s++) w[4*s+:3] = c_sensor_map[s];
        end
        12'h72C: begin
          for (int s = 0; s < 8; s++) w[4*s+:3] = c_sensor_map[s+8];
        end
        12'h740: begin
          for (int k = 0; k < 4; k++) w[8*k+:6] = c_cur_weight[k];
        end
        12'h744: w = {4'h0, c_cur_limit[1], 4'h0, c_cur_limit[0]};
        12'h748: w = {4'h0, c_cur_limit[3], 4'h0, c_cur_limit[2]};
        12'h74C: w = {20'h0, cfg.cur_hyst};
        12'h758: w = {16'h0, cfg.sensor_stale_ticks};
        default: w = 32'hDEAD_BEEF;
      endcase
    end
    return w;
  endfunction

  // Status word expected for a read-only status register
  function automatic logic [31:0] sts_word(input logic [11:0] a);
    logic [31:0] w;
    int          i;
    w = '0;
    if (a >= 12'h1A0 && a <= 12'h1B8) begin
      i = (a - 12'h1A0) >> 2;
      for (int j = 0; j < 4; j++) begin
        if (4 * i + j < 27) w[8*j+:5] = s_dom_state[4*i+j];
      end
    end else if (a >= 12'h200 && a <= 12'h20C) begin
      w = {15'h0, s_dirty[(a-12'h200)>>2]};
    end else if (a >= 12'h430 && a <= 12'h43C) begin
      i = (a - 12'h430) >> 2;
      w[11:0] = s_pll_freq[2*i];
      if (2 * i + 1 < 7) w[27:16] = s_pll_freq[2*i+1];
    end else if (a >= 12'h440 && a <= 12'h44C) begin
      i = (a - 12'h440) >> 2;
      w[11:0] = s_pll_ceil[2*i];
      if (2 * i + 1 < 7) w[27:16] = s_pll_ceil[2*i+1];
    end else if (a >= R_RET_COUNT && a < R_RET_COUNT + 12'(4 * N_RET_CTX)) begin
      i = (a - R_RET_COUNT) >> 2;
      w = {16'(m_ret_promos[i]), 16'(m_ret_entries[i])};
    end else if (a >= 12'h734 && a <= 12'h73C) begin
      i = (a - 12'h734) >> 2;
      w = {6'h0, s_rail_temp[2*i+1], 6'h0, s_rail_temp[2*i]};
    end else begin
      case (a)
        12'h040: w = s_now;
        12'h044: w = {31'h0, s_now_valid};
        12'h18C: w = {5'h0, s_faulted};
        12'h420: w = {s_rail_vid[3], s_rail_vid[2], s_rail_vid[1], s_rail_vid[0]};
        12'h424: w = {16'h0, s_rail_vid[5], s_rail_vid[4]};
        12'h604: w = s_power;
        12'h1E4: w = {16'(m_entries), 12'h0, s_pkg_state};
        12'h1E8: w = s_pkg_res;
        12'h608: w = s_energy[31:0];
        12'h60C: w = m_energy_high;
        12'h614: w = s_snap[31:0];
        12'h618: w = s_snap[63:32];
        12'h730: w = {18'h0, s_lost, 7'h0, s_trip};
        12'h750: w = {14'h0, s_hold, s_sat, s_frac};
        12'h754: begin
          for (int r = 0; r < 6; r++) w[4*r+:3] = s_therm_ps[r];
        end
        12'h75C: w = {16'h0, s_stale};
        12'h760: w = {28'h0, s_throttle};
        default: w = 32'hDEAD_BEEF;
      endcase
    end
    return w;
  endfunction

  // ===========================================================================
  // Register table
  // ===========================================================================
  logic [11:0] reg_addr [MAX_REGS];
  logic [31:0] reg_reset[MAX_REGS];
  logic [31:0] reg_mask [MAX_REGS];
  int          reg_acc  [MAX_REGS];
  int          n_regs;

  task automatic add_reg(input logic [11:0] a, input logic [31:0] rst, input logic [31:0] mask,
                         input int acc);
    reg_addr[n_regs]  = a;
    reg_reset[n_regs] = rst;
    reg_mask[n_regs]  = mask;
    reg_acc[n_regs]   = acc;
    n_regs            = n_regs + 1;
  endtask

  task automatic build_table();
    n_regs = 0;
    // Block
    add_reg(12'h000, 32'h504E_0100, 32'h0, ACC_RO);
    add_reg(12'h004, 32'h0, 32'h7FF, ACC_W1C);
    add_reg(12'h008, 32'h0, 32'h7FF, ACC_RW);
    add_reg(12'h010, 32'h0, 32'h0, ACC_RP);
    add_reg(12'h014, 32'h0, 32'h0, ACC_RO);
    add_reg(12'h018, 32'h0, 32'h1, ACC_W1P);
    // Time base and timers
    add_reg(12'h040, 32'h0, 32'h0, ACC_RO);
    add_reg(12'h044, 32'h0, 32'h0, ACC_RO);
    add_reg(12'h048, 32'h0, 32'hFFFF, ACC_W1S);
    add_reg(12'h04C, 32'h0, 32'hFFFF, ACC_W1C);
    for (int i = 0; i < 16; i++) add_reg(12'h080 + 12'(4 * i), 32'h0, 32'hFFFF_FFFF, ACC_RW);
    // Idle policy
    add_reg(12'h100, 32'h0000_2222, 32'h0000_7777, ACC_RW);
    add_reg(12'h104, 32'h0020_2020, 32'h00FF_FF33, ACC_RW);
    add_reg(12'h108, 32'h0080_0040, 32'hFFFF_FFFF, ACC_RW);
    add_reg(12'h10C, 32'h0010_0400, 32'h00FF_FFFF, ACC_RW);
    add_reg(12'h110, 32'h0020_0010, 32'hFFFF_FFFF, ACC_RW);
    add_reg(12'h114, 32'h0080_0040, 32'hFFFF_FFFF, ACC_RW);
    add_reg(12'h118, 32'h0200_0100, 32'hFFFF_FFFF, ACC_RW);
    add_reg(12'h11C, 32'h0000_0400, 32'h0000_FFFF, ACC_RW);
    // Break-even
    add_reg(12'h140, 32'h0000_0800, 32'h00FF_FFFF, ACC_RW);
    add_reg(12'h144, 32'h0200_0100, 32'hFFFF_FFFF, ACC_RW);
    add_reg(12'h148, 32'h0010_8889, 32'h00FF_FFFF, ACC_RW);
    add_reg(12'h14C, 32'h0000_0004, 32'h0000_FFFF, ACC_RW);
    add_reg(12'h150, 32'h0000_4000, 32'h00FF_FFFF, ACC_RW);
    add_reg(12'h154, 32'h0100_0100, 32'hFFFF_FFFF, ACC_RW);
    add_reg(12'h158, 32'h0040_8889, 32'h00FF_FFFF, ACC_RW);
    add_reg(12'h15C, 32'h0000_0010, 32'h0000_FFFF, ACC_RW);
    add_reg(12'h160, 32'h0, 32'h1, ACC_W1S);
    // Domains
    add_reg(12'h180, 32'h0400_0000, 32'h07FF_FFFF, ACC_W1S);
    add_reg(12'h184, 32'h0400_0000, 32'h07FF_FFFF, ACC_W1C);
    add_reg(12'h188, 32'h0, 32'h07FF_FFFF, ACC_W1P);
    add_reg(12'h18C, 32'h0, 32'h0, ACC_RO);
    for (int i = 0; i < 7; i++) add_reg(12'h1A0 + 12'(4 * i), 32'h0, 32'h0, ACC_RO);
    add_reg(12'h1C0, 32'h0400_0100, 32'hFFFF_FFFF, ACC_RW);
    add_reg(12'h1C4, 32'h0100_0100, 32'hFFFF_FFFF, ACC_RW);
    add_reg(12'h1C8, 32'h1000_0100, 32'hFFFF_FFFF, ACC_RW);
    add_reg(12'h1CC, 32'h0800_1000, 32'hFFFF_FFFF, ACC_RW);
    add_reg(12'h1D0, 32'h0000_0010, 32'h0000_00FF, ACC_RW);
    add_reg(12'h1D4, 32'h0808_0804, 32'hFFFF_FFFF, ACC_RW);
    add_reg(12'h1D8, 32'h0100_0100, 32'hFFFF_FFFF, ACC_RW);
    add_reg(12'h1E0, 32'h0, 32'h1, ACC_RW);
    add_reg(12'h1E4, 32'h0, 32'h0, ACC_RO);
    add_reg(12'h1E8, 32'h0, 32'h0, ACC_RO);
    // L2
    for (int i = 0; i < 4; i++) add_reg(12'h200 + 12'(4 * i), 32'h0, 32'h0, ACC_RO);
    // Retention
    add_reg(12'h300, 32'h0000_2230, 32'h0003_FF33, ACC_RW);
    add_reg(12'h304, 32'h0010_0004, 32'hFFFF_FFFF, ACC_RW);
    add_reg(12'h308, 32'h0000_0040, 32'h0000_FFFF, ACC_RW);
    add_reg(12'h30C, 32'h0100_0100, 32'hFFFF_FFFF, ACC_RW);
    add_reg(12'h310, 32'h0400_0200, 32'hFFFF_FFFF, ACC_RW);
    add_reg(12'h314, 32'h3030_3030, 32'hFFFF_FFFF, ACC_RW);
    add_reg(12'h318, 32'h0000_3030, 32'h0000_FFFF, ACC_RW);
    add_reg(12'h31C, 32'h0, 32'hFFFF_FFFF, ACC_RW);
    for (int i = 0; i < N_RET_CTX; i++) add_reg(R_RET_COUNT + 12'(4 * i), 32'h0, 32'h0, ACC_RO);
    // DVFS
    add_reg(12'h400, 32'h0444_4444, 32'h0777_7777, ACC_RW);
    add_reg(12'h404, 32'h0, 32'h0FFF_FFFF, ACC_RW);
    add_reg(12'h408, 32'h3030_3030, 32'hFFFF_FFFF, ACC_RW);
    add_reg(12'h40C, 32'h0000_3030, 32'h0000_FFFF, ACC_RW);
    add_reg(12'h410, 32'h2020_2020, 32'hFFFF_FFFF, ACC_RW);
    add_reg(12'h414, 32'h0000_2020, 32'h0000_FFFF, ACC_RW);
    add_reg(12'h418, 32'h0000_0140, 32'h0000_01FF, ACC_RW);
    add_reg(12'h420, 32'h0, 32'h0, ACC_RO);
    add_reg(12'h424, 32'h0, 32'h0, ACC_RO);
    for (int i = 0; i < 4; i++) add_reg(12'h430 + 12'(4 * i), 32'h0, 32'h0, ACC_RO);
    for (int i = 0; i < 4; i++) add_reg(12'h440 + 12'(4 * i), 32'h0, 32'h0, ACC_RO);
    for (int p = 0; p < 7; p++) begin
      for (int e = 0; e < 8; e++) begin
        add_reg(12'h500 + 12'(32 * p + 4 * e),
                ((32'h30 + 32'(8 * e)) << 16) | (32'h80 * 32'(e + 1)), 32'h00FF_0FFF, ACC_RW);
      end
    end
    // Power estimation
    add_reg(12'h600, 32'h0000_0006, 32'h0000_000F, ACC_RW);
    add_reg(12'h604, 32'h0, 32'h0, ACC_RO);
    add_reg(12'h608, 32'h0, 32'h0, ACC_RO);
    add_reg(12'h60C, 32'h0, 32'h0, ACC_RO);
    add_reg(12'h610, 32'h0, 32'h1F, ACC_RW);
    add_reg(12'h614, 32'h0, 32'h0, ACC_RO);
    add_reg(12'h618, 32'h0, 32'h0, ACC_RO);
    for (int i = 0; i < 8; i++) add_reg(12'h620 + 12'(4 * i), 32'h0010_0010, 32'h0FFF_0FFF, ACC_RW);
    // Capping, thermal and current
    add_reg(12'h700, 32'h0000_0F00, 32'h0000_7F01, ACC_RW);
    add_reg(12'h704, 32'h0000_FFFF, 32'h0000_FFFF, ACC_RW);
    add_reg(12'h708, 32'h0010_0040, 32'h0FFF_0FFF, ACC_RW);
    add_reg(12'h70C, 32'h0010_0004, 32'h0FFF_00FF, ACC_RW);
    add_reg(12'h720, 32'h01A4_0168, 32'h03FF_03FF, ACC_RW);
    add_reg(12'h724, 32'h0400_0014, 32'hFFFF_73FF, ACC_RW);
    add_reg(12'h728, 32'h2211_1000, 32'h7777_7777, ACC_RW);
    add_reg(12'h72C, 32'h5544_3332, 32'h7777_7777, ACC_RW);
    add_reg(12'h730, 32'h0, 32'h0, ACC_RO);
    add_reg(12'h734, 32'h0, 32'h0, ACC_RO);
    add_reg(12'h738, 32'h0, 32'h0, ACC_RO);
    add_reg(12'h73C, 32'h0, 32'h0, ACC_RO);
    add_reg(12'h740, 32'h0804_0201, 32'h3F3F_3F3F, ACC_RW);
    add_reg(12'h744, 32'h0FFF_0FFF, 32'h0FFF_0FFF, ACC_RW);
    add_reg(12'h748, 32'h0FFF_0FFF, 32'h0FFF_0FFF, ACC_RW);
    add_reg(12'h74C, 32'h0000_0010, 32'h0000_0FFF, ACC_RW);
    add_reg(12'h750, 32'h0000_FFFF, 32'h0, ACC_RO);
    add_reg(12'h754, 32'h0077_7777, 32'h0, ACC_RO);
    add_reg(12'h758, 32'h0000_0100, 32'h0000_FFFF, ACC_RW);
    add_reg(12'h75C, 32'h0, 32'h0, ACC_RO);
    add_reg(12'h760, 32'h0, 32'h0, ACC_RO);
  endtask

  // Expected contents of every RW register held in o_cfg
  logic [31:0] exp_img[1024];
  logic        img_on [1024];

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================
  int          n_pass;
  int          n_fail;
  int          cycle;
  int          seed;

  task automatic chk(input logic ok, input string what);
    if (ok) begin
      n_pass = n_pass + 1;
    end else begin
      n_fail = n_fail + 1;
      if (n_fail <= 40) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic logic [31:0] rnd();
    seed = seed ^ (seed << 13);
    seed = seed ^ (seed >>> 17);
    seed = seed ^ (seed << 5);
    return seed;
  endfunction

  function automatic logic [31:0] strb_mask(input logic [3:0] s);
    return {{8{s[3]}}, {8{s[2]}}, {8{s[1]}}, {8{s[0]}}};
  endfunction

  always @(posedge clk) begin
    cycle = cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog expired at cycle %0d", cycle);
      $display("RESULT tb_regs: %0d passed, %0d failed", n_pass, n_fail + 1);
      $finish;
    end
  end

  // Time base seen by the log: one tick per cycle
  always @(posedge clk) begin
    #1 now = now + 32'd1;
  end

  // ===========================================================================
  // Reset release helper: a hook of n holds reset low for n - 1 cycles
  // ===========================================================================
  int rst_hold;

  always @(posedge clk) begin
    #3;
    if (rst_hold > 0) begin
      rst_hold = rst_hold - 1;
      if (rst_hold == 0) rst_n = 1'b1;
    end
  end

  // ===========================================================================
  // Event sources: each holds one event until acknowledged
  // ===========================================================================
  int               src_pend [N_SRC];
  int               src_seq  [N_SRC];
  logic [N_SRC-1:0] ack_seen;

  logic [4:0] src_force[N_SRC];

  function automatic logic [4:0] src_code(input int s, input int n);
    if (src_force[s] != 5'd0) return src_force[s];
    return 5'(1 + ((s * 7 + n * 3) % 24));
  endfunction

  // Codes that set the TIMEOUT interrupt: 4 to 11, FLUSH_ERR, TO_RETAIN and
  // TO_RRESTORE
  function automatic logic timeout_code(input logic [4:0] code);
    return (code >= 5'd4 && code <= 5'd11) || code == 5'd20 || code == 5'd22 || code == 5'd23;
  endfunction

  function automatic logic [2:0] src_arg(input int s, input int n);
    return 3'((s * 5 + n) % 8);
  endfunction

  always @(posedge clk) begin
    #2;
    for (int s = 0; s < N_SRC; s++) begin
      if (!rst_n) begin
        src_pend[s] = 0;
      end else if (ack_seen[s] && src_pend[s] > 0) begin
        src_pend[s] = src_pend[s] - 1;
        src_seq[s]  = src_seq[s] + 1;
      end
      evt_valid[s] = src_pend[s] > 0;
      evt_code[s]  = src_code(s, src_seq[s]);
      evt_arg[s]   = src_arg(s, src_seq[s]);
    end
    ack_seen = '0;
  end

  // ===========================================================================
  // Reference model of the log and interrupts, one update per cycle
  // ===========================================================================
  logic        model_on;
  int          m_last;
  int          m_head;
  int          m_tail;
  int          m_count;
  int          m_drops;
  logic [ 4:0] m_code       [32];
  logic [ 2:0] m_arg        [32];
  logic [ 4:0] m_src        [32];
  logic [17:0] m_time       [32];
  logic [N_IRQ-1:0] m_status;
  logic [N_IRQ-1:0] m_enable;
  logic        m_irq;
  logic [31:0] exp_log_word;
  int          m_pushed;
  int          m_dropped;

  task automatic model_reset();
    m_taken       = 1'b0;
    m_energy_high = '0;
    m_last        = N_SRC - 1;
    m_head        = 0;
    m_tail        = 0;
    m_count       = 0;
    m_drops       = 0;
    m_status      = '0;
    m_enable      = '0;
    m_irq         = 1'b0;
    m_pushed      = 0;
    m_dropped     = 0;
  endtask

  always @(negedge clk) begin : monitor
    logic             acc;
    logic             pop;
    logic             clear;
    logic [N_IRQ-1:0] set;
    logic [N_IRQ-1:0] w1c;
    logic             en_wr;
    logic [N_SRC-1:0] grant;
    int               g;
    int               count0;
    logic [     31:0] wmask;

    ack_seen = evt_ack;

    // Package sleep entries: rising edges of the PKG_SLEEP interrupt cause
    if (!rst_n) begin
      m_req       = 1'b0;
      m_entries   = 0;
      m_sleep_set = 1'b0;
    end else begin
      if (irq_set[IRQ_PKG_SLEEP] && !m_sleep_set) m_entries = (m_entries + 1) % 65536;
      m_sleep_set = irq_set[IRQ_PKG_SLEEP];
    end

    // Retention counters: one count per pulse cycle, wrapping at 2^16
    for (int x = 0; x < N_RET_CTX; x++) begin
      if (!rst_n) begin
        m_ret_entries[x] = 0;
        m_ret_promos[x]  = 0;
      end else begin
        if (ret_entry[x]) m_ret_entries[x] = (m_ret_entries[x] + 1) % 65536;
        if (promo_start[x]) m_ret_promos[x] = (m_ret_promos[x] + 1) % 65536;
      end
    end

    if (!rst_n) begin
      model_reset();
    end else if (model_on) begin
      // Round-robin pick after the last source taken
      grant = '0;
      g     = -1;
      for (int i = 1; i <= N_SRC; i++) begin
        if (g < 0 && evt_valid[(m_last+i)%N_SRC]) g = (m_last + i) % N_SRC;
      end
      if (g >= 0) grant[g] = 1'b1;
      chk(evt_ack == grant, $sformatf("ack valid=%h expected %h seen %h", evt_valid, grant, evt_ack
          ));
      chk(irq == m_irq, $sformatf(
          "o_irq expected %b seen %b (status %h enable %h)", m_irq, irq, m_status, m_enable));

      // Register side events, accepted in the first cycle with the request
      // register set (PSEL high in the cycle before without PREADY) and the
      // hold low, normally the access phase
      wmask = strb_mask(pstrb);
      acc   = m_req && !m_taken && !apb_hold && pprot[0];
      if (pready) begin
        m_taken = 1'b0;
      end else if (m_req && !apb_hold) begin
        m_taken = 1'b1;
      end
      if (acc && !pwrite && paddr[11:2] == 10'(12'h608 >> 2)) m_energy_high = s_energy[63:32];
      pop = acc && !pwrite && (paddr[11:2] == R_LOG_DATA[11:2]);
      clear = acc && pwrite && (paddr[11:2] == R_LOG_CTRL[11:2]) && pwdata[0] && pstrb[0];
      w1c = (acc && pwrite && paddr[11:2] == R_IRQ_STATUS[11:2]) ? N_IRQ'(pwdata & wmask) : '0;
      en_wr = acc && pwrite && (paddr[11:2] == R_IRQ_ENABLE[11:2]);
      set = irq_set;

      count0 = m_count;
      if (clear) begin
        m_head  = m_tail;
        m_count = 0;
        m_drops = 0;
        count0  = 0;
      end
      if (pop) begin
        if (m_count > 0) begin
          exp_log_word = {1'b1, m_arg[m_head], m_code[m_head], m_src[m_head], m_time[m_head]};
          m_head       = (m_head + 1) % 32;
          m_count      = m_count - 1;
        end else begin
          exp_log_word = '0;
        end
      end
      if (g >= 0) begin
        if (count0 == 32) begin
          if (m_drops < 255) m_drops = m_drops + 1;
          set[IRQ_LOG_OVF] = 1'b1;
          m_dropped = m_dropped + 1;
        end else begin
          m_code[m_tail] = evt_code[g];
          m_arg[m_tail]  = evt_arg[g];
          m_src[m_tail]  = 5'(g);
          m_time[m_tail] = now[17:0];
          m_tail         = (m_tail + 1) % 32;
          m_count        = m_count + 1;
          m_pushed       = m_pushed + 1;
          if (count0 == 0) set[IRQ_LOG] = 1'b1;
        end
        if (timeout_code(evt_code[g])) set[IRQ_TIMEOUT] = 1'b1;
        if (evt_code[g] == 5'd21) set[IRQ_STALE] = 1'b1;
        if (evt_code[g] == 5'd24) set[IRQ_UNCORR] = 1'b1;
        m_last = g;
      end

      m_irq    = (m_status & m_enable) != '0;
      m_status = (m_status & ~w1c) | set;
      if (en_wr) m_enable = (m_enable & ~N_IRQ'(wmask)) | N_IRQ'(pwdata & wmask);
    end
    m_req = rst_n && psel && !pready;
  end

  // ===========================================================================
  // APB master
  // ===========================================================================
  // Hooks applied for one cycle in the access phase of the next transfer,
  // which is its accept cycle when nothing holds it
  logic        hook_en;
  logic        hook_live;
  logic [15:0] hook_fire;
  logic        hook_committed;
  logic [ 4:0] hook_dev_wake;
  logic [N_IRQ-1:0] hook_irq_set;
  int          hook_src;
  int          hook_rst_setup;
  int          hook_rst_access;

  // Called at a drive point (1 time unit after a rising edge)
  task automatic apb_xfer(input logic write, input logic [11:0] a, input logic [31:0] wd,
                          input logic [3:0] strb, input logic [2:0] prot, output logic [31:0] rd,
                          output logic err, output int waits);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = a;
    pwdata  = wd;
    pstrb   = write ? strb : 4'h0;
    pprot   = prot;
    if (hook_rst_setup > 0) begin
      rst_n          = 1'b0;
      rst_hold       = hook_rst_setup;
      hook_rst_setup = 0;
    end

    @(posedge clk);
    #1;
    penable = 1'b1;
    if (hook_en) begin
      hw_fire      = hook_fire;
      hw_committed = hook_committed;
      hw_dev_wake  = hook_dev_wake;
      irq_set      = hook_irq_set;
      if (hook_src >= 0) src_pend[hook_src] = src_pend[hook_src] + 1;
      hook_en   = 1'b0;
      hook_src  = -1;
      hook_live = 1'b1;
    end
    if (hook_rst_access > 0) begin
      rst_n           = 1'b0;
      rst_hold        = hook_rst_access;
      hook_rst_access = 0;
    end

    waits = 0;
    @(negedge clk);
    while (!pready && waits < 5000) begin
      waits = waits + 1;
      @(negedge clk);
    end
    rd  = prdata;
    err = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  always @(posedge clk) begin
    if (hook_live) begin
      #1;
      hw_fire      = '0;
      hw_committed = 1'b0;
      hw_dev_wake  = '0;
      irq_set      = '0;
      hook_live    = 1'b0;
    end
  end

  task automatic idle(input int n);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic wr(input logic [11:0] a, input logic [31:0] d);
    logic [31:0] r;
    logic        e;
    int          w;
    apb_xfer(1'b1, a, d, 4'hF, 3'b001, r, e, w);
    chk(!e && w == 0 && r == 0, $sformatf(
        "write %h <- %h: err %b waits %0d prdata %h", a, d, e, w, r));
  endtask

  task automatic rd_chk(input logic [11:0] a, input logic [31:0] exp, input string what);
    logic [31:0] r;
    logic        e;
    int          w;
    int          exp_w;
    exp_w = (a == R_LOG_DATA || a >= R_LEAK) ? 1 : 0;
    apb_xfer(1'b0, a, 32'h0, 4'h0, 3'b001, r, e, w);
    chk(!e && w == exp_w && r == exp, $sformatf(
        "%s read %h: expected %h waits %0d, seen %h err %b waits %0d", what, a, exp, exp_w, r, e, w
        ));
  endtask

  task automatic rd_val(input logic [11:0] a, output logic [31:0] r);
    logic e;
    int   w;
    apb_xfer(1'b0, a, 32'h0, 4'h0, 3'b001, r, e, w);
    chk(!e, $sformatf("read %h gave PSLVERR", a));
  endtask

  task automatic expect_err(input logic write, input logic [11:0] a, input logic [31:0] d,
                            input logic [2:0] prot, input string what);
    logic [31:0] r;
    logic        e;
    int          w;
    apb_xfer(write, a, d, 4'hF, prot, r, e, w);
    chk(e && w == 0 && r == 0, $sformatf(
        "%s %s %h prot %b: expected PSLVERR with 0, seen err %b data %h waits %0d",
        what,
        write ? "write" : "read",
        a,
        prot,
        e,
        r,
        w
        ));
  endtask

  // Every RW register in o_cfg against the expected image
  task automatic check_image(input string what);
    int bad;
    bad = 0;
    for (int i = 0; i < 1024; i++) begin
      if (img_on[i] && cfg_word(12'(4 * i)) !== exp_img[i]) begin
        if (bad < 4) begin
          $display("  image %s: %h expected %h seen %h", what, 12'(4 * i), exp_img[i], cfg_word(
                   12'(4 * i)));
        end
        bad = bad + 1;
      end
    end
    chk(bad == 0, $sformatf("o_cfg image after %s: %0d words differ", what, bad));
  endtask

  task automatic image_reset();
    for (int i = 0; i < 1024; i++) img_on[i] = 1'b0;
    for (int i = 0; i < n_regs; i++) begin
      if (reg_acc[i] == ACC_RW || (reg_acc[i] == ACC_W1S && reg_addr[i] != 12'h048)) begin
        img_on[reg_addr[i][11:2]]  = 1'b1;
        exp_img[reg_addr[i][11:2]] = reg_reset[i];
      end
    end
    img_on[R_IRQ_ENABLE[11:2]] = 1'b0;
    img_on[R_TIMER_ARM[11:2]]  = 1'b1;
    exp_img[R_TIMER_ARM[11:2]] = 32'h0;
  endtask

  // Reset with init_done low, then release; model enabled once ready
  task automatic reset_dut(input int hold);
    model_on  = 1'b0;
    rst_n     = 1'b0;
    init_done = 1'b0;
    idle(hold);
    rst_n = 1'b1;
  endtask

  task automatic wait_ready();
    init_done = 1'b1;
    idle(CLEAR_CYCLES + 2);
    model_reset();
    model_on = 1'b1;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_init_timing();
    logic [31:0] r;
    logic        e;
    int          w;

    // First cycle after reset with init done: held by the RAM clearing
    model_on  = 1'b0;
    rst_n     = 1'b0;
    init_done = 1'b1;
    idle(3);
    rst_n = 1'b1;
    apb_xfer(1'b0, R_ID, 32'h0, 4'h0, 3'b001, r, e, w);
    chk(w == CLEAR_CYCLES - 1 && r == 32'h504E_0100 && !e, $sformatf(
        "first access after reset: waits %0d expected %0d, data %h err %b", w, CLEAR_CYCLES - 1, r,
        e));

    // Init done late: accepted and answered in the cycle init done rises
    reset_dut(3);
    fork
      apb_xfer(1'b1, 12'h108, 32'h1234_5678, 4'hF, 3'b001, r, e, w);
      begin
        idle(300);
        chk(!pready, "PREADY high before init done");
        init_done = 1'b1;
      end
    join
    chk(w == 299 && !e, $sformatf("access held by init done: waits %0d expected 299, err %b", w, e
        ));
    idle(1);
    chk(cfg.fixed_delay == 16'h5678 && cfg.uncore_delay == 16'h1234, $sformatf(
        "write held by init done: POLICY_DELAY in o_cfg %h", cfg_word(12'h108)));
    reset_dut(2);
    wait_ready();
  endtask

  task automatic test_reset_values();
    logic [31:0] exp;
    for (int i = 0; i < n_regs; i++) begin
      exp = reg_reset[i];
      rd_chk(reg_addr[i], exp, "reset value");
      if (reg_acc[i] == ACC_RW && reg_addr[i] != R_IRQ_ENABLE) begin
        chk(cfg_word(reg_addr[i]) == exp, $sformatf(
            "reset value in o_cfg of %h: expected %h seen %h",
            reg_addr[i],
            exp,
            cfg_word(
                reg_addr[i]
            )
            ));
      end
    end
    chk(cfg.retry == '0 && cfg.timer_arm == '0 && cfg.be_commit == 1'b0,
        "reset value of pulse and arm bits");
    chk(!irq && !pready && !pslverr, "reset value of o_irq, PREADY, PSLVERR");
  endtask

  task automatic test_leak_reset();
    int bad;
    logic [31:0] r;
    bad = 0;
    for (int i = 0; i < 256; i++) begin
      rd_val(R_LEAK + 12'(4 * i), r);
      if (r != 0) bad = bad + 1;
    end
    chk(bad == 0, $sformatf("leakage table cleared after reset: %0d entries nonzero", bad));
  endtask

  task automatic test_rw_walk();
    logic [31:0] pat;
    logic [11:0] a;
    for (int i = 0; i < n_regs; i++) begin
      if (reg_acc[i] == ACC_RW) begin
        a = reg_addr[i];
        for (int b = 0; b < 64; b++) begin
          pat = (b < 32) ? (32'h1 << b) : ~(32'h1 << (b - 32));
          wr(a, pat);
          rd_chk(a, pat & reg_mask[i], "walking pattern");
          if (a != R_IRQ_ENABLE) begin
            chk(cfg_word(a) == (pat & reg_mask[i]), $sformatf(
                "walking %h in o_cfg of %h: seen %h", pat, a, cfg_word(a)));
          end
        end
        wr(a, reg_reset[i]);
        check_image($sformatf("walking %h", a));
      end
    end
  endtask

  task automatic test_ro();
    logic [31:0] prior;
    for (int i = 0; i < n_regs; i++) begin
      if (reg_acc[i] == ACC_RO || reg_acc[i] == ACC_RP) begin
        rd_val(reg_addr[i], prior);
        expect_err(1'b1, reg_addr[i], 32'hFFFF_FFFF, 3'b001, "read-only");
        rd_chk(reg_addr[i], prior, "after write to read-only");
      end
    end
    check_image("read-only writes");
  endtask

  function automatic logic [11:0] hole(input int i);
    case (i)
      0:       return 12'h00C;
      1:       return 12'h01C;
      2:       return 12'h03C;
      3:       return 12'h050;
      4:       return 12'h07C;
      5:       return 12'h0C0;
      6:       return 12'h120;
      7:       return 12'h164;
      8:       return 12'h190;
      9:       return 12'h19C;
      10:      return 12'h1BC;
      11:      return 12'h1DC;
      12:      return 12'h210;
      13:      return 12'h3FC;
      14:      return 12'h41C;
      15:      return 12'h428;
      16:      return 12'h450;
      17:      return 12'h5E0;
      18:      return 12'h5FC;
      19:      return 12'h61C;
      20:      return 12'h640;
      21:      return 12'h710;
      22:      return 12'h764;
      23:      return 12'h1EC;
      24:      return 12'h7FC;
      25:      return 12'h2FC;
      26:      return 12'h320;
      27:      return 12'h33C;
      28:      return 12'h390;
      29:      return 12'h3F8;
      default: return 12'hBFC;
    endcase
  endfunction

  task automatic test_unmapped();
    for (int i = 0; i < 31; i++) begin
      expect_err(1'b0, hole(i), 32'h0, 3'b001, "unmapped");
      expect_err(1'b1, hole(i), 32'hFFFF_FFFF, 3'b001, "unmapped");
    end
    check_image("unmapped writes");
  endtask

  task automatic test_pprot();
    logic [31:0] r;
    // Unprivileged accesses fail and change nothing
    expect_err(1'b1, 12'h108, 32'hA5A5_A5A5, 3'b000, "unprivileged");
    expect_err(1'b1, 12'h108, 32'hA5A5_A5A5, 3'b110, "unprivileged");
    expect_err(1'b0, 12'h108, 32'h0, 3'b000, "unprivileged");
    expect_err(1'b1, R_LEAK, 32'hFFFF, 3'b000, "unprivileged");
    check_image("unprivileged writes");
    rd_chk(R_LEAK, 32'h0, "leak after unprivileged write");

    // An unprivileged read of the log does not remove an entry
    src_pend[3] = 1;
    idle(3);
    expect_err(1'b0, R_LOG_DATA, 32'h0, 3'b010, "unprivileged");
    rd_chk(R_LOG_STATUS, 32'h1, "log count after unprivileged read");

    // PPROT[2:1] are ignored
    apb_xfer_chk_ok(1'b1, 12'h108, 32'h0011_0022, 3'b111);
    exp_img[12'h108>>2] = 32'h0011_0022;
    rd_val(R_LOG_DATA, r);
    chk(r == exp_log_word && r[31], $sformatf(
        "privileged log read: expected %h seen %h", exp_log_word, r));
    wr(12'h108, 32'h0080_0040);
    exp_img[12'h108>>2] = 32'h0080_0040;
    check_image("PPROT");
    wr(R_IRQ_STATUS, 32'h7FF);
  endtask

  task automatic apb_xfer_chk_ok(input logic write, input logic [11:0] a, input logic [31:0] d,
                                 input logic [2:0] prot);
    logic [31:0] r;
    logic        e;
    int          w;
    apb_xfer(write, a, d, 4'hF, prot, r, e, w);
    chk(!e && w == 0, $sformatf("access %h prot %b: err %b waits %0d", a, prot, e, w));
  endtask

  task automatic test_pstrb();
    logic [31:0] r;
    logic        e;
    int          w;
    logic [31:0] old;
    logic [31:0] pat;
    logic [31:0] m;
    logic [11:0] addrs[5];
    logic [31:0] masks[5];
    addrs[0] = 12'h108;
    addrs[1] = 12'h084;
    addrs[2] = 12'h144;
    addrs[3] = 12'h524;
    addrs[4] = 12'h724;
    masks[0] = 32'hFFFF_FFFF;
    masks[1] = 32'hFFFF_FFFF;
    masks[2] = 32'hFFFF_FFFF;
    masks[3] = 32'h00FF_0FFF;
    masks[4] = 32'hFFFF_73FF;
    for (int k = 0; k < 5; k++) begin
      for (int s = 0; s < 16; s++) begin
        rd_val(addrs[k], old);
        pat = rnd();
        apb_xfer(1'b1, addrs[k], pat, 4'(s), 3'b001, r, e, w);
        m = strb_mask(4'(s));
        rd_chk(addrs[k], ((old & ~m) | (pat & m)) & masks[k], $sformatf("PSTRB %h", s));
        exp_img[addrs[k][11:2]] = ((old & ~m) | (pat & m)) & masks[k];
      end
    end
    check_image("PSTRB writes");

    // Set and clear registers honour the byte lanes too
    apb_xfer(1'b1, R_DOM_ON, 32'hFFFF_FFFF, 4'b0010, 3'b001, r, e, w);
    chk(cfg.sw_on == 27'h400_FF00, $sformatf("DOM_ON with PSTRB 0010: sw_on %h", cfg.sw_on));
    apb_xfer(1'b1, R_DOM_OFF, 32'hFFFF_FFFF, 4'b0010, 3'b001, r, e, w);
    chk(cfg.sw_on == 27'h400_0000, $sformatf("DOM_OFF with PSTRB 0010: sw_on %h", cfg.sw_on));
  endtask

  task automatic test_set_clear();
    logic [31:0] r;
    logic        e;
    int          w;

    // Timer arm bits
    wr(R_TIMER_ARM, 32'h0000_00F0);
    wr(R_TIMER_ARM, 32'hFFFF_0003);
    rd_chk(R_TIMER_ARM, 32'h0000_00F3, "TIMER_ARM set");
    rd_chk(R_TIMER_DISARM, 32'h0000_00F3, "TIMER_DISARM reads arm bits");
    chk(cfg.timer_arm == 16'h00F3, $sformatf("timer_arm %h", cfg.timer_arm));
    wr(R_TIMER_DISARM, 32'h0000_0011);
    rd_chk(R_TIMER_ARM, 32'h0000_00E2, "TIMER_DISARM clear");
    wr(R_TIMER_DISARM, 32'hFFFF_FFFF);
    chk(cfg.timer_arm == 16'h0, "timer_arm after disarm all");

    // Domain on requests
    wr(R_DOM_ON, 32'h0000_0005);
    rd_chk(R_DOM_ON, 32'h0400_0005, "DOM_ON set");
    wr(R_DOM_OFF, 32'h0400_0001);
    rd_chk(R_DOM_OFF, 32'h0000_0004, "DOM_OFF clear");
    chk(cfg.sw_on == 27'h000_0004, $sformatf("sw_on %h", cfg.sw_on));
    wr(R_DOM_ON, 32'h0400_0000);
    wr(R_DOM_OFF, 32'h0000_0004);
    chk(cfg.sw_on == 27'h400_0000, $sformatf("sw_on back to reset %h", cfg.sw_on));

    // Commit bit stays until the unit reports the copy
    wr(R_BE_COMMIT, 32'h1);
    rd_chk(R_BE_COMMIT, 32'h1, "BE_COMMIT set");
    wr(R_BE_COMMIT, 32'h0);
    rd_chk(R_BE_COMMIT, 32'h1, "BE_COMMIT write 0 has no effect");
    hw_committed = 1'b1;
    idle(1);
    hw_committed = 1'b0;
    rd_chk(R_BE_COMMIT, 32'h0, "BE_COMMIT cleared by hardware");

    // Retry pulse: one cycle, in the access cycle of the write
    apb_xfer_retry(32'h0123_4567);
    rd_chk(R_DOM_RETRY, 32'h0, "DOM_RETRY reads 0");

    // Interrupt status clear
    irq_set = 11'h355;
    idle(1);
    irq_set = 11'h000;
    rd_chk(R_IRQ_STATUS, 32'h355, "IRQ_STATUS set by inputs");
    wr(R_IRQ_STATUS, 32'h0000_0114);
    rd_chk(R_IRQ_STATUS, 32'h241, "IRQ_STATUS W1C");
    apb_xfer(1'b1, R_IRQ_STATUS, 32'hFFFF_FFFF, 4'b1100, 3'b001, r, e, w);
    rd_chk(R_IRQ_STATUS, 32'h241, "IRQ_STATUS W1C without lanes 0 and 1");
    apb_xfer(1'b1, R_IRQ_STATUS, 32'hFFFF_FFFF, 4'b0010, 3'b001, r, e, w);
    rd_chk(R_IRQ_STATUS, 32'h041, "IRQ_STATUS W1C of lane 1 only");
    wr(R_IRQ_STATUS, 32'hFFFF_FFFF);
    rd_chk(R_IRQ_STATUS, 32'h0, "IRQ_STATUS cleared");

    // Log clear reads 0
    rd_chk(R_LOG_CTRL, 32'h0, "LOG_CTRL reads 0");
  endtask

  task automatic apb_xfer_retry(input logic [31:0] d);
    logic [31:0] r;
    logic        e;
    int          w;
    logic [26:0] seen_access;
    logic [26:0] seen_after;
    fork
      apb_xfer(1'b1, R_DOM_RETRY, d, 4'hF, 3'b001, r, e, w);
      begin
        @(negedge clk);
        chk(cfg.retry == '0, "retry low in the setup cycle");
        @(negedge clk);
        chk(cfg.retry == '0, "retry low in the accept cycle");
        @(negedge clk);
        seen_access = cfg.retry;
        @(negedge clk);
        seen_after = cfg.retry;
      end
    join
    chk(seen_access == d[26:0] && seen_after == '0, $sformatf(
        "DOM_RETRY %h: pulse %h then %h", d, seen_access, seen_after));
  endtask

  task automatic test_hw_updates();
    // A fire clears only its own arm bit
    wr(R_TIMER_ARM, 32'h0000_8421);
    hw_fire = 16'h0401;
    idle(1);
    hw_fire = '0;
    rd_chk(R_TIMER_ARM, 32'h0000_8020, "arm bits after fire");
    wr(R_TIMER_DISARM, 32'hFFFF);

    // A device wake sets and keeps its on request
    hw_dev_wake = 5'b00110;
    idle(1);
    hw_dev_wake = '0;
    idle(2);
    rd_chk(R_DOM_ON, 32'h0580_0000, "DOM_ON after device wakes 1 and 2");
    wr(R_DOM_OFF, 32'h0180_0000);
    rd_chk(R_DOM_ON, 32'h0400_0000, "DOM_ON after release");
  endtask

  task automatic test_collisions();
    logic [31:0] r;
    logic        e;
    int          w;
    logic [15:0] arm_seen[3];

    // Arm write and fire of the same timer: low for one cycle, then armed
    wr(R_TIMER_ARM, 32'h0000_0006);
    hook_en        = 1'b1;
    hook_fire      = 16'h0006;
    hook_committed = 1'b0;
    hook_dev_wake  = '0;
    hook_irq_set   = '0;
    fork
      apb_xfer(1'b1, R_TIMER_ARM, 32'h0000_0002, 4'hF, 3'b001, r, e, w);
      begin
        // Accept cycle, then the two cycles after it
        @(negedge clk);
        @(negedge clk);
        arm_seen[0] = cfg.timer_arm;
        @(negedge clk);
        arm_seen[1] = cfg.timer_arm;
        @(negedge clk);
        arm_seen[2] = cfg.timer_arm;
      end
    join
    chk(arm_seen[0] == 16'h0006 && arm_seen[1] == 16'h0000 && arm_seen[2] == 16'h0002, $sformatf(
        "fire with arm write: timer_arm %h %h %h, expected 0006 0000 0002",
        arm_seen[0],
        arm_seen[1],
        arm_seen[2]
        ));
    rd_chk(R_TIMER_ARM, 32'h0000_0002, "fire with arm write: written bit armed, other cleared");

    // Disarm right after a re-arm
    hook_en   = 1'b1;
    hook_fire = 16'h0002;
    apb_xfer(1'b1, R_TIMER_ARM, 32'h0000_0002, 4'hF, 3'b001, r, e, w);
    apb_xfer(1'b1, R_TIMER_DISARM, 32'h0000_0002, 4'hF, 3'b001, r, e, w);
    rd_chk(R_TIMER_ARM, 32'h0000_0000, "disarm after a re-arm");

    // Disarm write and fire: cleared
    wr(R_TIMER_ARM, 32'h0000_0003);
    hook_en   = 1'b1;
    hook_fire = 16'h0001;
    apb_xfer(1'b1, R_TIMER_DISARM, 32'h0000_0001, 4'hF, 3'b001, r, e, w);
    rd_chk(R_TIMER_ARM, 32'h0000_0002, "fire with disarm write");
    wr(R_TIMER_DISARM, 32'hFFFF);

    // Commit write and commit done: stays set
    wr(R_BE_COMMIT, 32'h1);
    hook_en        = 1'b1;
    hook_fire      = '0;
    hook_committed = 1'b1;
    apb_xfer(1'b1, R_BE_COMMIT, 32'h1, 4'hF, 3'b001, r, e, w);
    rd_chk(R_BE_COMMIT, 32'h1, "commit done with commit write");
    hook_en        = 1'b1;
    hook_committed = 1'b1;
    apb_xfer(1'b1, 12'h144, 32'h0200_0100, 4'hF, 3'b001, r, e, w);
    exp_img[12'h144>>2] = 32'h0200_0100;
    rd_chk(R_BE_COMMIT, 32'h0, "commit done with another write");

    // Release and device wake of the same domain: set
    wr(R_DOM_ON, 32'h00C0_0000);
    hook_en        = 1'b1;
    hook_committed = 1'b0;
    hook_dev_wake  = 5'b00001;
    apb_xfer(1'b1, R_DOM_OFF, 32'h00C0_0000, 4'hF, 3'b001, r, e, w);
    rd_chk(R_DOM_ON, 32'h0440_0000, "device wake with release: woken bit set, other cleared");
    wr(R_DOM_OFF, 32'h0040_0000);

    // Interrupt set and clear of the same bit: set
    irq_set = 11'h303;
    idle(1);
    irq_set       = '0;
    hook_en       = 1'b1;
    hook_dev_wake = '0;
    hook_irq_set  = 11'h201;
    apb_xfer(1'b1, R_IRQ_STATUS, 32'h303, 4'hF, 3'b001, r, e, w);
    rd_chk(R_IRQ_STATUS, 32'h201, "interrupt set with clear: set bits stay, others cleared");
    wr(R_IRQ_STATUS, 32'h7FF);
  endtask

  task automatic test_status();
    for (int it = 0; it < 3; it++) begin
      for (int d = 0; d < 27; d++) s_dom_state[d] = 5'(rnd());
      s_faulted = 27'(rnd());
      for (int c = 0; c < 4; c++) s_dirty[c] = 17'(rnd());
      s_now       = rnd();
      s_now_valid = rnd() & 1;
      for (int r = 0; r < 6; r++) s_rail_vid[r] = 8'(rnd());
      for (int p = 0; p < 7; p++) s_pll_freq[p] = 12'(rnd());
      for (int p = 0; p < 7; p++) s_pll_ceil[p] = 12'(rnd());
      for (int r = 0; r < 6; r++) s_rail_temp[r] = 10'(rnd());
      s_power     = rnd();
      s_energy    = {rnd(), rnd()};
      s_trip      = rnd() & 1;
      s_lost      = 6'(rnd());
      s_pkg_state = 4'(rnd());
      s_pkg_res   = rnd();
      s_snap      = {rnd(), rnd()};
      s_frac      = 16'(rnd());
      s_sat       = rnd() & 1;
      s_hold      = rnd() & 1;
      for (int r = 0; r < 6; r++) s_therm_ps[r] = 3'(rnd());
      s_stale    = 16'(rnd());
      s_throttle = 4'(rnd());
      for (int i = 0; i < n_regs; i++) begin
        if (reg_acc[i] == ACC_RO && reg_addr[i] != R_ID && reg_addr[i] != R_LOG_STATUS) begin
          rd_chk(reg_addr[i], sts_word(reg_addr[i]), "status");
        end
      end
    end
  endtask

  // ===========================================================================
  // Retention registers
  // ===========================================================================
  // The coefficient words write only their own fields of the two break-even
  // sets, and the core set keeps a slope of 0
  task automatic test_ret_sets();
    be_coef_t core_before;
    be_coef_t l2_before;
    core_before = c_be0;
    l2_before   = c_be1;
    wr(R_RET_TX, 32'hFFFF_FFFF);
    chk(c_be0.x_fixed == 16'hFFFF && c_be0.x_line == 16'h0, $sformatf(
        "RET_TX: core x_fixed %h x_line %h", c_be0.x_fixed, c_be0.x_line));
    chk(c_be1 == l2_before, "RET_TX leaves the L2 set alone");
    wr(R_RET_X, 32'h1234_5678);
    chk(c_be1.x_fixed == 16'h5678 && c_be1.x_line == 16'h1234, $sformatf(
        "RET_X: L2 x_fixed %h x_line %h", c_be1.x_fixed, c_be1.x_line));
    wr(R_RET_TBE, 32'h9ABC_DEF0);
    chk(c_be0.t_be_ret == 16'hDEF0 && c_be1.t_be_ret == 16'h9ABC, $sformatf(
        "RET_TBE: t_be_ret %h %h", c_be0.t_be_ret, c_be1.t_be_ret));
    chk(c_be0.x_line == 16'h0, "core x_line after every retention write");
    chk({c_be0.e_fixed, c_be0.e_line, c_be0.recip, c_be0.c_line, c_be0.k_tick, c_be0.t_restore}
        == {core_before.e_fixed, core_before.e_line, core_before.recip, core_before.c_line,
            core_before.k_tick, core_before.t_restore}, "retention writes keep the core set");
    chk({c_be1.e_fixed, c_be1.e_line, c_be1.recip, c_be1.c_line, c_be1.k_tick, c_be1.t_restore}
        == {l2_before.e_fixed, l2_before.e_line, l2_before.recip, l2_before.c_line,
            l2_before.k_tick, l2_before.t_restore}, "retention writes keep the L2 set");

    // A write of the break-even words leaves the retention fields alone
    wr(12'h14C, 32'h0000_0777);
    wr(12'h15C, 32'h0000_0888);
    chk(c_be0.t_be_ret == 16'hDEF0 && c_be0.x_fixed == 16'hFFFF && c_be1.t_be_ret == 16'h9ABC
        && c_be1.x_fixed == 16'h5678 && c_be1.x_line == 16'h1234,
        "BE_RESTORE writes keep the retention fields");

    wr(12'h14C, 32'h0000_0004);
    wr(12'h15C, 32'h0000_0010);
    wr(R_RET_TX, 32'h0000_0040);
    wr(R_RET_X, 32'h0100_0100);
    wr(R_RET_TBE, 32'h0010_0004);
    check_image("retention coefficient writes");
  endtask

  task automatic check_ret_counts(input string what);
    for (int x = 0; x < N_RET_CTX; x++) begin
      rd_chk(R_RET_COUNT + 12'(4 * x), {16'(m_ret_promos[x]), 16'(m_ret_entries[x])}, $sformatf(
             "%s: RET_COUNT[%0d]", what, x));
    end
  endtask

  task automatic test_ret_counters();
    int          least;
    logic [31:0] r;
    logic [15:0] entries5;
    logic [15:0] promos19;

    // Random pulses, several contexts in one cycle, some back to back
    for (int k = 0; k < 400; k++) begin
      ret_entry   = N_RET_CTX'(rnd()) & N_RET_CTX'(rnd());
      promo_start = N_RET_CTX'(rnd()) & N_RET_CTX'(rnd()) & N_RET_CTX'(rnd());
      idle(1);
    end
    ret_entry   = '0;
    promo_start = '0;
    idle(1);
    least = 65536;
    for (int x = 0; x < N_RET_CTX; x++) begin
      if (m_ret_entries[x] < least) least = m_ret_entries[x];
      if (m_ret_promos[x] < least) least = m_ret_promos[x];
    end
    chk(least > 20, $sformatf("every counter pulsed, fewest pulses %0d", least));
    check_ret_counts("random pulses");

    // Both halves wrap at 2^16, each context on its own
    rd_val(R_RET_COUNT + 12'(4 * 5), r);
    entries5 = r[15:0];
    rd_val(R_RET_COUNT + 12'(4 * 19), r);
    promos19 = r[31:16];
    ret_entry   = 20'h0_0020;
    promo_start = 20'h8_0000;
    idle(65536 + 3);
    ret_entry   = '0;
    promo_start = '0;
    idle(1);
    rd_chk(R_RET_COUNT + 12'(4 * 5), {16'(m_ret_promos[5]), entries5 + 16'd3},
           "RET_COUNT[5].ENTRIES after 65539 entries");
    rd_val(R_RET_COUNT + 12'(4 * 19), r);
    chk(r[31:16] == promos19 + 16'd3, $sformatf(
        "RET_COUNT[19].PROMOTIONS after 65539 promotions: %h from %h", r[31:16], promos19));
    check_ret_counts("wrap");

    // A control reset clears them
    reset_dut(3);
    wait_ready();
    image_reset();
    check_ret_counts("after reset");
    for (int x = 0; x < N_RET_CTX; x++) begin
      chk(m_ret_entries[x] == 0 && m_ret_promos[x] == 0, "counter model cleared by reset");
    end
  endtask

  task automatic test_ret_irq();
    int n;

    wr(R_LOG_CTRL, 32'h1);
    wr(R_IRQ_STATUS, 32'h7FF);
    wr(R_IRQ_ENABLE, 32'(1 << IRQ_UNCORR));

    // RET_LOST stored: UNCORR and LOG
    src_force[3] = 5'd24;
    src_pend[3]  = 1;
    idle(4);
    rd_chk(R_IRQ_STATUS, 32'h401, "IRQ_STATUS after RET_LOST");
    chk(irq, "o_irq from UNCORR");
    drain_log(4, n);
    chk(n == 1, $sformatf("RET_LOST entries: %0d", n));
    wr(R_IRQ_STATUS, 32'h400);
    idle(2);
    chk(!irq, "o_irq after UNCORR clear");

    // TO_RETAIN and TO_RRESTORE: TIMEOUT only
    src_force[4] = 5'd22;
    src_pend[4]  = 1;
    idle(4);
    rd_chk(R_IRQ_STATUS, 32'h005, "IRQ_STATUS after TO_RETAIN");
    chk(!irq, "o_irq with only UNCORR enabled");
    wr(R_LOG_CTRL, 32'h1);
    wr(R_IRQ_STATUS, 32'h7FF);
    src_force[5] = 5'd23;
    src_pend[5]  = 1;
    idle(4);
    rd_chk(R_IRQ_STATUS, 32'h005, "IRQ_STATUS after TO_RRESTORE");

    // RET_LOST dropped by a full log: UNCORR and LOG_OVF
    wr(R_LOG_CTRL, 32'h1);
    src_force[6] = 5'd1;
    src_pend[6]  = 32;
    idle(40);
    rd_chk(R_LOG_STATUS, 32'h0000_0020, "log filled with GATED");
    wr(R_IRQ_STATUS, 32'h7FF);
    src_pend[3] = 1;
    idle(4);
    rd_chk(R_IRQ_STATUS, 32'h402, "IRQ_STATUS after a dropped RET_LOST");
    rd_chk(R_LOG_STATUS, 32'h0000_0120, "dropped RET_LOST counted");
    chk(irq, "o_irq from a dropped RET_LOST");

    for (int s = 0; s < N_SRC; s++) src_force[s] = 5'd0;
    wr(R_LOG_CTRL, 32'h1);
    wr(R_IRQ_STATUS, 32'h7FF);
    wr(R_IRQ_ENABLE, 32'h0);
  endtask

  task automatic test_leak();
    logic [31:0] r;
    logic        e;
    int          w;
    logic [31:0] exp[256];
    for (int i = 0; i < 256; i++) begin
      exp[i] = (i * 40503 + 7) & 32'hFFFF;
      wr(R_LEAK + 12'(4 * i), 32'hABCD_0000 | exp[i]);
    end
    for (int i = 0; i < 256; i++) rd_chk(R_LEAK + 12'(4 * i), exp[i], "leakage entry");

    // Byte lanes of an entry
    apb_xfer(1'b1, R_LEAK + 12'h010, 32'hFFFF_5A00, 4'b0010, 3'b001, r, e, w);
    rd_chk(R_LEAK + 12'h010, {16'h0, 8'h5A, exp[4][7:0]}, "leakage lane 1");
    apb_xfer(1'b1, R_LEAK + 12'h010, 32'hFFFF_00C3, 4'b1101, 3'b001, r, e, w);
    rd_chk(R_LEAK + 12'h010, 32'h0000_5AC3, "leakage lane 0");
    apb_xfer(1'b1, R_LEAK + 12'h010, 32'h1234_5678, 4'b0000, 3'b001, r, e, w);
    chk(!e && w == 0, "leakage write with PSTRB 0");
    rd_chk(R_LEAK + 12'h010, 32'h0000_5AC3, "leakage PSTRB 0");

    // Walking ones and zeros on one entry
    for (int b = 0; b < 64; b++) begin
      r = (b < 32) ? (32'h1 << b) : ~(32'h1 << (b - 32));
      wr(R_LEAK + 12'h3FC, r);
      rd_chk(R_LEAK + 12'h3FC, r & 32'hFFFF, "leakage walking");
    end
    check_image("leakage writes");
  endtask

  task automatic test_back_to_back();
    logic [31:0] r;
    logic        e;
    int          w;
    int          t0;
    // Ten transfers with no idle cycle take two cycles each, one more per RAM read
    t0 = cycle;
    apb_xfer(1'b1, 12'h10C, 32'h0011_2233, 4'hF, 3'b001, r, e, w);
    apb_xfer(1'b0, 12'h10C, 32'h0, 4'h0, 3'b001, r, e, w);
    chk(r == 32'h0011_2233 && w == 0, $sformatf("back-to-back read after write: %h waits %0d", r, w
        ));
    apb_xfer(1'b1, R_LEAK + 12'h020, 32'h0000_BEEF, 4'hF, 3'b001, r, e, w);
    apb_xfer(1'b0, R_LEAK + 12'h020, 32'h0, 4'h0, 3'b001, r, e, w);
    chk(r == 32'h0000_BEEF && w == 1, $sformatf("back-to-back RAM read: %h waits %0d", r, w));
    apb_xfer(1'b0, 12'h10C, 32'h0, 4'h0, 3'b001, r, e, w);
    chk(r == 32'h0011_2233 && w == 0, "back-to-back read after RAM read");
    apb_xfer(1'b1, 12'h1C4, 32'h0300_0400, 4'hF, 3'b001, r, e, w);
    apb_xfer(1'b1, 12'h1C4, 32'h0500_0600, 4'hF, 3'b001, r, e, w);
    apb_xfer(1'b0, 12'h1C4, 32'h0, 4'h0, 3'b001, r, e, w);
    chk(r == 32'h0500_0600, $sformatf("back-to-back writes: %h", r));
    apb_xfer(1'b0, 12'h7FC, 32'h0, 4'h0, 3'b001, r, e, w);
    chk(e && w == 0, "back-to-back error");
    apb_xfer(1'b0, R_ID, 32'h0, 4'h0, 3'b001, r, e, w);
    chk(!e && r == 32'h504E_0100, "back-to-back read after error");
    chk(cycle - t0 == 21, $sformatf(
        "ten back-to-back transfers took %0d cycles, expected 21", cycle - t0));
    wr(12'h10C, 32'h0010_0400);
    wr(12'h1C4, 32'h0100_0100);
    exp_img[12'h10C>>2] = 32'h0010_0400;
    exp_img[12'h1C4>>2] = 32'h0100_0100;
    check_image("back-to-back");
  endtask

  task automatic drain_log(input int max, output int n);
    logic [31:0] r;
    n = 0;
    r = 32'h8000_0000;
    while (r[31] && n < max) begin
      rd_val(R_LOG_DATA, r);
      chk(r == exp_log_word, $sformatf("log entry %0d: expected %h seen %h", n, exp_log_word, r));
      if (r[31]) n = n + 1;
    end
  endtask

  task automatic test_log();
    int          n;
    logic [31:0] r;
    logic        e;
    int          w;

    wr(R_IRQ_ENABLE, 32'h7FF);
    wr(R_IRQ_STATUS, 32'h7FF);

    // All sources at once: round-robin order, one per cycle
    for (int s = 0; s < N_SRC; s++) src_pend[s] = 1;
    idle(N_SRC + 4);
    rd_chk(R_LOG_STATUS, 32'(N_SRC), "log count after one event of every source");
    drain_log(40, n);
    chk(n == N_SRC, $sformatf("drained %0d entries, expected %0d", n, N_SRC));
    wr(R_IRQ_STATUS, 32'h7FF);

    // Uneven sources, pops interleaved with pushes
    for (int k = 0; k < 6; k++) begin
      src_pend[rnd()%N_SRC] = 1 + (rnd() % 3);
      src_pend[rnd()%N_SRC] = 1;
      idle(rnd() % 5);
      rd_val(R_LOG_DATA, r);
      chk(r == exp_log_word, $sformatf("interleaved log read: expected %h seen %h", exp_log_word, r
          ));
    end
    idle(20);
    drain_log(64, n);

    // Overflow: 32 kept, the rest dropped and counted
    wr(R_IRQ_STATUS, 32'h7FF);
    for (int s = 0; s < N_SRC; s++) src_pend[s] = 2;
    idle(2 * N_SRC + 4);
    rd_chk(R_LOG_STATUS, {16'h0, 8'(2 * N_SRC - 32), 2'b0, 6'd32}, "log full with its drops");
    rd_val(R_IRQ_STATUS, r);
    chk(r[IRQ_LOG_OVF] && r[IRQ_LOG], $sformatf("IRQ_STATUS after overflow %h", r));

    // Push into a full log in the cycle of a read: dropped
    hook_en        = 1'b1;
    hook_fire      = '0;
    hook_committed = 1'b0;
    hook_dev_wake  = '0;
    hook_irq_set   = '0;
    hook_src       = 9;
    apb_xfer(1'b0, R_LOG_DATA, 32'h0, 4'h0, 3'b001, r, e, w);
    chk(r == exp_log_word && r[31], $sformatf(
        "read of full log: expected %h seen %h", exp_log_word, r));
    rd_chk(R_LOG_STATUS, {16'h0, 8'(2 * N_SRC - 31), 2'b0, 6'd31},
           "push into full log in the cycle of a read");

    // Drop counter saturates
    for (int s = 0; s < N_SRC; s++) src_pend[s] = 12;
    idle(12 * N_SRC + 4);
    rd_chk(R_LOG_STATUS, {16'h0, 8'd255, 2'b0, 6'd32}, "drop counter saturated");
    drain_log(40, n);
    chk(n == 32, $sformatf("drained %0d entries after overflow, expected 32", n));

    // Push and pop in one cycle
    src_pend[4] = 1;
    src_pend[5] = 1;
    idle(4);
    hook_en  = 1'b1;
    hook_src = 20;
    apb_xfer(1'b0, R_LOG_DATA, 32'h0, 4'h0, 3'b001, r, e, w);
    chk(r == exp_log_word && r[31], "read with push in the same cycle");
    rd_chk(R_LOG_STATUS, {16'h0, 8'(m_drops), 8'd2}, "count after push and pop in one cycle");
    drain_log(8, n);

    // Read of an empty log with a push in the same cycle
    wr(R_IRQ_STATUS, 32'h7FF);
    hook_en  = 1'b1;
    hook_src = N_SRC - 1;
    apb_xfer(1'b0, R_LOG_DATA, 32'h0, 4'h0, 3'b001, r, e, w);
    chk(r == 32'h0, $sformatf("read of empty log with push: %h", r));
    rd_chk(R_LOG_STATUS, {16'h0, 8'(m_drops), 8'd1}, "count after empty read with push");
    drain_log(8, n);

    // Clear with a push in the same cycle keeps only the new event
    src_pend[1] = 3;
    idle(6);
    hook_en  = 1'b1;
    hook_src = 12;
    apb_xfer(1'b1, R_LOG_CTRL, 32'h1, 4'h1, 3'b001, r, e, w);
    rd_chk(R_LOG_STATUS, 32'h1, "clear with push");
    drain_log(8, n);
    chk(n == 1, $sformatf("entries after clear with push: %0d", n));
    chk(m_pushed > 0 && m_dropped > 200, $sformatf(
        "model saw %0d pushes and %0d drops", m_pushed, m_dropped));
    wr(R_IRQ_STATUS, 32'h7FF);
  endtask

  task automatic test_irq();
    logic [ 4:0] code;
    logic [31:0] status;

    // Enable gating and the two-cycle output delay
    wr(R_IRQ_ENABLE, 32'h0);
    wr(R_IRQ_STATUS, 32'h7FF);
    for (int b = 0; b < N_IRQ; b++) begin
      irq_set = N_IRQ'(1 << b);
      idle(1);
      irq_set = '0;
      idle(3);
      chk(!irq, $sformatf("o_irq with bit %0d disabled", b));
      wr(R_IRQ_ENABLE, 32'(1 << b));
      idle(1);
      chk(irq, $sformatf("o_irq with bit %0d enabled", b));
      wr(R_IRQ_STATUS, 32'(1 << b));
      idle(1);
      chk(!irq, $sformatf("o_irq after clear of bit %0d", b));
      wr(R_IRQ_ENABLE, 32'h0);
    end

    // Log interrupts: first entry and timeout codes
    wr(R_IRQ_ENABLE, 32'h7FF);
    src_pend[0] = 1;
    idle(4);
    code = src_code(0, src_seq[0] - 1);
    rd_chk(R_IRQ_STATUS, (32'h1 << IRQ_LOG) | (timeout_code(code) ? 32'h4 : 32'h0)
           | ((code == 5'd24) ? 32'h400 : 32'h0), "IRQ_STATUS after first event");
    wr(R_IRQ_STATUS, 32'h7FF);
    src_pend[0] = 1;
    idle(4);
    rd_val(R_IRQ_STATUS, status);
    chk(!status[IRQ_LOG], "IRQ_LOG not set by an event into a non-empty log");
    wr(R_LOG_CTRL, 32'h1);
    wr(R_IRQ_STATUS, 32'h7FF);
    for (int s = 0; s < 20; s++) src_pend[s%N_SRC] = 1;
    idle(24);
    wr(R_LOG_CTRL, 32'h1);
    wr(R_IRQ_STATUS, 32'h7FF);
    wr(R_IRQ_ENABLE, 32'h0);
  endtask


  // ===========================================================================
  // Estimation controls: EST_CTRL.CLEAR and ENERGY_SEL
  // ===========================================================================
  // Samples a cfg pulse in the setup cycle of a write, its accept cycle (the
  // access phase) and the cycle after
  task automatic write_watch(input logic [11:0] a, input logic [31:0] d, input logic [3:0] strb,
                             input int which, output logic [2:0] seen);
    logic [31:0] r;
    logic        e;
    int          w;
    fork
      apb_xfer(1'b1, a, d, strb, 3'b001, r, e, w);
      begin
        for (int k = 0; k < 3; k++) begin
          @(negedge clk);
          seen[k] = (which == 0) ? cfg.energy_clear : cfg.energy_sel_wr;
        end
      end
    join
    @(posedge clk);
    #1;
    chk(!e && w == 0, $sformatf("write %h <- %h strobes %b: err %b waits %0d", a, d, strb, e, w));
  endtask

  task automatic test_est_pulses();
    logic [2:0] seen;

    // CLEAR gives one pulse in the cycle after the accept, WINDOW is written
    write_watch(12'h600, 32'h0000_0103, 4'hF, 0, seen);
    chk(seen == 3'b100, $sformatf("EST_CTRL.CLEAR pulse: seen %b expected 100", seen));
    chk(cfg.window_log2 == 4'd3, $sformatf("EST_CTRL.WINDOW with CLEAR: %h", cfg.window_log2));
    rd_chk(12'h600, 32'h0000_0003, "EST_CTRL reads CLEAR as 0");
    write_watch(12'h600, 32'h0000_0006, 4'hF, 0, seen);
    chk(seen == 3'b000, $sformatf("EST_CTRL write of CLEAR 0: seen %b", seen));
    write_watch(12'h600, 32'h0000_0105, 4'b0001, 0, seen);
    chk(seen == 3'b000, $sformatf("EST_CTRL.CLEAR with lane 1 off: seen %b", seen));
    rd_chk(12'h600, 32'h0000_0005, "EST_CTRL after lane 0 write");
    wr(12'h600, 32'h0000_0006);
    exp_img[12'h600>>2] = 32'h0000_0006;

    // ENERGY_SEL: DOM written, one write pulse, VALID follows the unit
    write_watch(12'h610, 32'h8000_0013, 4'hF, 1, seen);
    chk(seen == 3'b100, $sformatf("ENERGY_SEL write pulse: seen %b expected 100", seen));
    chk(cfg.energy_sel == 5'h13, $sformatf("ENERGY_SEL.DOM in o_cfg: %h", cfg.energy_sel));
    rd_chk(12'h610, 32'h0000_0013, "ENERGY_SEL with VALID low");
    s_snap_valid = 1'b1;
    rd_chk(12'h610, 32'h8000_0013, "ENERGY_SEL with VALID high");
    write_watch(12'h610, 32'h0000_001F, 4'b0000, 1, seen);
    chk(seen == 3'b000 && cfg.energy_sel == 5'h13, $sformatf(
        "ENERGY_SEL write with PSTRB 0: pulse %b DOM %h", seen, cfg.energy_sel));
    write_watch(12'h610, 32'h0000_001F, 4'b1110, 1, seen);
    chk(seen == 3'b000 && cfg.energy_sel == 5'h13, $sformatf(
        "ENERGY_SEL write without lane 0: pulse %b DOM %h", seen, cfg.energy_sel));
    write_watch(12'h610, 32'h0000_0000, 4'b0001, 1, seen);
    chk(seen == 3'b100 && cfg.energy_sel == 5'h00, $sformatf(
        "ENERGY_SEL write of lane 0: pulse %b DOM %h", seen, cfg.energy_sel));
    s_snap_valid = 1'b0;
    check_image("estimation controls");
  endtask

  // ===========================================================================
  // PKG_ENERGY: LO read captures the upper half for the next HI read
  // ===========================================================================
  task automatic test_energy_snapshot();
    logic [31:0] r;
    logic        e;
    int          w;

    s_energy = 64'h1111_2222_3333_4444;
    rd_chk(12'h608, 32'h3333_4444, "PKG_ENERGY_LO");
    s_energy = 64'h5555_6666_7777_8888;
    rd_chk(12'h60C, 32'h1111_2222, "PKG_ENERGY_HI after LO, energy moved on");
    rd_chk(12'h60C, 32'h1111_2222, "PKG_ENERGY_HI read twice");
    rd_chk(12'h608, 32'h7777_8888, "PKG_ENERGY_LO second");
    rd_chk(12'h60C, 32'h5555_6666, "PKG_ENERGY_HI second");

    // Carry out of the low half right after the accept cycle of the LO read
    s_energy = 64'h0000_0009_FFFF_FFFF;
    fork
      apb_xfer(1'b0, 12'h608, 32'h0, 4'h0, 3'b001, r, e, w);
      begin
        @(posedge clk);
        @(posedge clk);
        #1 s_energy = 64'h0000_000A_0000_0000;
      end
    join
    chk(r == 32'hFFFF_FFFF && !e, $sformatf("PKG_ENERGY_LO before a carry: %h", r));
    rd_chk(12'h60C, 32'h0000_0009, "PKG_ENERGY_HI of the same value as LO");

    // An LO read with an error captures nothing
    expect_err(1'b0, 12'h608, 32'h0, 3'b000, "unprivileged");
    rd_chk(12'h60C, 32'h0000_0009, "PKG_ENERGY_HI after an unprivileged LO read");
    s_energy = '0;
  endtask

  // ===========================================================================
  // PKG_STATUS.ENTRIES counts package sleep entries and wraps
  // ===========================================================================
  task automatic test_pkg_entries();
    logic [31:0] entries_before;
    logic [31:0] entries_after;

    s_pkg_state = 4'h5;
    rd_val(12'h1E4, entries_before);
    for (int k = 0; k < 3; k++) begin
      irq_set[IRQ_PKG_SLEEP] = 1'b1;
      idle(1);
      irq_set[IRQ_PKG_SLEEP] = 1'b0;
      idle(1 + k);
    end
    irq_set[IRQ_PKG_SLEEP] = 1'b1;
    idle(2);
    irq_set[IRQ_PKG_SLEEP] = 1'b0;
    idle(1);
    rd_val(12'h1E4, entries_after);
    chk(entries_after[31:16] == entries_before[31:16] + 16'd4 && entries_after[15:0] == 16'h0005,
        $sformatf("PKG_STATUS after four entries: before %h after %h", entries_before, entries_after
        ));
    rd_chk(12'h1E4, sts_word(12'h1E4), "PKG_STATUS against the model");

    // 65536 entries later the count is back where it was
    for (int k = 0; k < 65536; k++) begin
      irq_set[IRQ_PKG_SLEEP] = 1'b1;
      idle(1);
      irq_set[IRQ_PKG_SLEEP] = 1'b0;
      idle(1);
    end
    rd_chk(12'h1E4, entries_after, "PKG_STATUS.ENTRIES wraps after 65536 entries");
    wr(R_IRQ_STATUS, 32'h7FF);
    s_pkg_state = '0;
  endtask

  // ===========================================================================
  // i_apb_hold: no transfer accepted while high, an accepted one completes
  // ===========================================================================
  // Starts a transfer with the hold high and drops it after n cycles
  task automatic xfer_held(input logic write, input logic [11:0] a, input logic [31:0] d, int n,
                           output logic [31:0] r, output int w, output int ready_seen);
    logic e;
    apb_hold   = 1'b1;
    ready_seen = 0;
    fork
      apb_xfer(write, a, d, 4'hF, 3'b001, r, e, w);
      begin
        repeat (n) begin
          @(negedge clk);
          if (pready) ready_seen = ready_seen + 1;
        end
        @(posedge clk);
        #1 apb_hold = 1'b0;
      end
    join
    chk(!e, $sformatf("held transfer %h: PSLVERR", a));
  endtask

  task automatic test_hold();
    logic [31:0] r;
    logic        e;
    int          w;
    int          seen;
    int          n;
    logic [15:0] delay_mid;

    // Held from its setup cycle: accepted and answered in the first cycle with
    // the hold low
    for (int k = 1; k <= 4; k++) begin
      xfer_held(1'b1, 12'h108, 32'h0100_0000 * k + 32'h33, k, r, w, seen);
      chk(w == k - 1 && seen == 0, $sformatf(
          "write held %0d cycles: waits %0d, PREADY seen %0d times while held", k, w, seen));
      rd_chk(12'h108, 32'h0100_0000 * k + 32'h33, "write carried out after the hold");
    end

    // A held write changes nothing while held
    apb_hold = 1'b1;
    fork
      apb_xfer(1'b1, 12'h108, 32'h0077_0066, 4'hF, 3'b001, r, e, w);
      begin
        idle(6);
        delay_mid = cfg.fixed_delay;
        apb_hold  = 1'b0;
      end
    join
    chk(delay_mid == 16'h0033 && cfg.fixed_delay == 16'h0066 && w == 5, $sformatf(
        "held write: POLICY_DELAY low half %h while held, %h after, waits %0d",
        delay_mid,
        cfg.fixed_delay,
        w
        ));

    // Hold rising in the cycle after the accept (the access phase): the
    // accepted transfer completes
    for (int k = 0; k < 3; k++) begin
      fork
        apb_xfer(1'b0, (k == 0) ? 12'h108 : (k == 1) ? R_LOG_DATA : R_LEAK + 12'h040, 32'h0, 4'h0,
                 3'b001, r, e, w);
        begin
          @(posedge clk);
          @(posedge clk);
          #1 apb_hold = 1'b1;
        end
      join
      chk(!e && w == ((k == 0) ? 0 : 1), $sformatf(
          "transfer %0d accepted before the hold: waits %0d err %b", k, w, e));
      if (k == 0) chk(r == 32'h0077_0066, $sformatf("read completing under hold: %h", r));
      if (k == 1) chk(r == exp_log_word, $sformatf("log read completing under hold: %h", r));

      // The next transfer waits for the hold to fall
      n = 2 + k;
      fork
        apb_xfer(1'b0, R_ID, 32'h0, 4'h0, 3'b001, r, e, w);
        begin
          idle(n);
          apb_hold = 1'b0;
        end
      join
      chk(!e && w == n - 1 && r == 32'h504E_0100, $sformatf(
          "read posted under hold %0d cycles: waits %0d data %h", n, w, r));
    end

    // A held log read removes no entry until accepted
    src_pend[11] = 1;
    idle(4);
    apb_hold = 1'b1;
    fork
      apb_xfer(1'b0, R_LOG_DATA, 32'h0, 4'h0, 3'b001, r, e, w);
      begin
        idle(5);
        chk(u_dut.log_count == 1, "held log read keeps its entry");
        apb_hold = 1'b0;
      end
    join
    chk(r[31] && r == exp_log_word && w == 5, $sformatf(
        "held log read: %h expected %h waits %0d", r, exp_log_word, w));

    // Back-to-back writes under a hold that toggles every cycle
    fork
      for (int k = 0; k < 8; k++) begin
        apb_xfer(1'b1, 12'h080 + 12'(4 * k), 32'hC0DE_0000 + k, 4'hF, 3'b001, r, e, w);
        chk(!e, "write under a toggling hold");
      end
      repeat (40) begin
        apb_hold = !apb_hold;
        @(posedge clk);
        #1;
      end
    join
    apb_hold = 1'b0;
    for (int k = 0; k < 8; k++) begin
      rd_chk(12'h080 + 12'(4 * k), 32'hC0DE_0000 + k, "write under a toggling hold");
      exp_img[(12'h080>>2)+k] = 32'hC0DE_0000 + k;
    end
    wr(12'h108, 32'h0080_0040);
    exp_img[12'h108>>2] = 32'h0080_0040;
    check_image("hold");
  endtask

  // ===========================================================================
  // Estimation read port of the leakage table
  // ===========================================================================
  logic [15:0] leak_img[256];

  // Estimation reads of n entries from first, one per cycle, checked in the
  // cycle after each
  task automatic est_burst(input int first, input int n, input int step);
    int a;
    for (int i = 0; i < n; i++) begin
      a            = (first + step * i) % 256;
      leak_rd_en   = 1'b1;
      leak_rd_addr = 8'(a);
      @(posedge clk);
      #1 leak_rd_en = 1'b0;
      chk(leak_rd_data == leak_img[a], $sformatf(
          "estimation read of entry %0d: expected %h seen %h", a, leak_img[a], leak_rd_data));
    end
  endtask

  // An APB access of the leakage window with estimation reads in the n cycles
  // from its access phase, where it would be accepted
  task automatic leak_meet(input logic write, input int entry, input logic [15:0] d,
                           input int est_entry, input int n, output logic [31:0] r, output int w);
    logic e;
    fork
      apb_xfer(write, R_LEAK + 12'(4 * entry), {16'hFFFF, d}, 4'hF, 3'b001, r, e, w);
      begin
        @(posedge clk);
        #1 est_burst(est_entry, n, 1);
      end
    join
    chk(!e, "leakage access meeting an estimation read: PSLVERR");
  endtask

  task automatic test_leak_port();
    logic [31:0] r;
    int          w;
    logic        e_unused;
    int          ent;
    int          est;
    int          cnt;
    logic        wrt;
    logic [15:0] d;

    for (int i = 0; i < 256; i++) begin
      leak_img[i] = 16'(i * 257 + 16'h1234);
      wr(R_LEAK + 12'(4 * i), {16'h0, leak_img[i]});
    end

    // Estimation reads alone, one per cycle, and with gaps
    est_burst(0, 256, 1);
    est_burst(3, 40, 7);
    for (int i = 0; i < 6; i++) begin
      est_burst(i * 31, 1, 1);
      idle(i % 3);
    end

    // A read meeting one estimation read in its accept cycle: one more wait
    leak_meet(1'b0, 3, 16'h0, 7, 1, r, w);
    chk(r == {16'h0, leak_img[3]} && w == 2, $sformatf(
        "leakage read meeting one estimation read: %h waits %0d, expected %h waits 2",
        r,
        w,
        leak_img[3]
        ));

    // Two estimation reads in a row: two more waits
    leak_meet(1'b0, 200, 16'h0, 9, 2, r, w);
    chk(r == {16'h0, leak_img[200]} && w == 3, $sformatf(
        "leakage read meeting two estimation reads: %h waits %0d", r, w));

    // A write meeting an estimation read of the same entry: the read sees
    // the old value, the write lands one cycle later
    leak_meet(1'b1, 5, 16'hBEEF, 5, 1, r, w);
    chk(w == 1, $sformatf("leakage write meeting an estimation read: waits %0d", w));
    leak_img[5] = 16'hBEEF;
    est_burst(5, 1, 1);
    rd_chk(R_LEAK + 12'h014, 32'h0000_BEEF, "leakage write after meeting an estimation read");

    // A write meeting three estimation reads
    leak_meet(1'b1, 6, 16'hCAFE, 4, 3, r, w);
    chk(w == 3, $sformatf("leakage write meeting three estimation reads: waits %0d", w));
    leak_img[6] = 16'hCAFE;
    est_burst(4, 4, 1);

    // Estimation read in the wait state of an APB read: no effect on either
    fork
      apb_xfer(1'b0, R_LEAK + 12'h100, 32'h0, 4'h0, 3'b001, r, e_unused, w);
      begin
        @(posedge clk);
        @(posedge clk);
        #1 est_burst(70, 2, 1);
      end
    join
    chk(r == {16'h0, leak_img[64]} && w == 1, $sformatf(
        "leakage read with an estimation read in its wait state: %h waits %0d", r, w));

    // Estimation read beside register accesses and a log read
    fork
      begin
        wr(12'h10C, 32'h0012_3456);
        rd_chk(12'h10C, 32'h0012_3456, "register access beside estimation reads");
        rd_chk(R_LOG_DATA, 32'h0, "log read beside estimation reads");
      end
      est_burst(100, 6, 1);
    join
    wr(12'h10C, 32'h0010_0400);

    // Random mix of APB leakage reads and writes against estimation reads
    for (int k = 0; k < 200; k++) begin
      ent = rnd() % 256;
      est = rnd() % 256;
      cnt = rnd() % 3;
      wrt = rnd() & 1;
      d   = 16'(rnd());
      if (cnt == 0) begin
        apb_xfer(wrt, R_LEAK + 12'(4 * ent), {16'h0, d}, 4'hF, 3'b001, r, e_unused, w);
      end else begin
        leak_meet(wrt, ent, d, est, cnt, r, w);
      end
      chk(w == (wrt ? cnt : cnt + 1), $sformatf(
          "random leakage %s of %0d meeting %0d estimation reads: waits %0d",
          wrt ? "write" : "read",
          ent,
          cnt,
          w
          ));
      if (wrt) begin
        leak_img[ent] = d;
      end else begin
        chk(r == {16'h0, leak_img[ent]}, $sformatf(
            "random leakage read of %0d: %h expected %h", ent, r, leak_img[ent]));
      end
    end
    est_burst(0, 256, 1);
  endtask

  // Estimation reads while the table is cleared after a reset return 0
  task automatic test_leak_port_clear();
    int bad;
    reset_dut(3);
    idle(10);
    bad = 0;
    for (int i = 0; i < 20; i++) begin
      leak_rd_en   = 1'b1;
      leak_rd_addr = 8'(200 + i);
      @(posedge clk);
      #1 leak_rd_en = 1'b0;
      if (leak_rd_data != 16'h0) bad = bad + 1;
    end
    chk(bad == 0, $sformatf("estimation reads during clearing: %0d nonzero", bad));
    wait_ready();
    image_reset();
    for (int i = 0; i < 256; i++) leak_img[i] = 16'h0;
    est_burst(0, 256, 1);
  endtask

  task automatic test_reset_mid_transfer();
    logic [31:0] r;
    logic        e;
    int          w;

    // Log and interrupts hold state before the reset
    src_pend[2] = 3;
    irq_set     = 11'h3FF;
    idle(1);
    irq_set = '0;
    wr(12'h70C, 32'h0ABC_0012);
    wr(R_TIMER_ARM, 32'h0000_FFFF);
    idle(6);
    model_on = 1'b0;

    // Reset in the setup cycle of a write: the write is carried out after
    // clearing, on reset state
    hook_rst_setup = 3;
    apb_xfer(1'b1, 12'h108, 32'h0909_0707, 4'hF, 3'b001, r, e, w);
    chk(w == 1 + CLEAR_CYCLES && !e, $sformatf(
        "write with reset in setup: waits %0d expected %0d", w, 1 + CLEAR_CYCLES));
    idle(1);
    image_reset();
    exp_img[12'h108>>2] = 32'h0909_0707;
    check_image("reset in setup cycle");
    rd_chk(R_LOG_STATUS, 32'h0, "log emptied by reset");
    rd_chk(R_IRQ_STATUS, 32'h0, "IRQ_STATUS reset");
    rd_chk(R_TIMER_ARM, 32'h0, "TIMER_ARM reset");
    test_leak_reset();

    // Reset in the wait state of a log read, the cycle after its accept: the
    // read is repeated on the empty log after clearing
    model_reset();
    model_on    = 1'b1;
    src_pend[7] = 2;
    idle(4);
    model_on = 1'b0;
    fork
      apb_xfer(1'b0, R_LOG_DATA, 32'h0, 4'h0, 3'b001, r, e, w);
      begin
        @(posedge clk);
        @(posedge clk);
        #1;
        rst_n    = 1'b0;
        rst_hold = 3;
      end
    join
    chk(r == 32'h0 && !e && w == 2 + CLEAR_CYCLES + 2, $sformatf(
        "log read with reset in wait: data %h waits %0d expected %0d", r, w, 2 + CLEAR_CYCLES + 2));

    // Reset in the access cycle of a write: no response while the reset is
    // low, and the write is carried out on reset state after clearing
    hook_rst_access = 3;
    apb_xfer(1'b1, 12'h108, 32'h5555_AAAA, 4'hF, 3'b001, r, e, w);
    chk(w == 2 + CLEAR_CYCLES && !e, $sformatf(
        "write with reset in its access cycle: waits %0d expected %0d", w, 2 + CLEAR_CYCLES));
    rd_chk(12'h108, 32'h5555_AAAA, "write carried out after a reset in its access cycle");
    wr(12'h108, 32'h0080_0040);
    image_reset();
    model_reset();
    model_on = 1'b1;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    n_pass          = 0;
    n_fail          = 0;
    cycle           = 0;
    seed            = 32'h1F2E_3D4C;
    now             = 32'h0003_FFF0;
    rst_n           = 1'b0;
    init_done       = 1'b0;
    psel            = 1'b0;
    penable         = 1'b0;
    pwrite          = 1'b0;
    paddr           = '0;
    pwdata          = '0;
    pstrb           = '0;
    pprot           = '0;
    hw_fire         = '0;
    hw_committed    = 1'b0;
    hw_dev_wake     = '0;
    irq_set         = '0;
    ret_entry       = '0;
    promo_start     = '0;
    evt_valid       = '0;
    evt_code        = '0;
    evt_arg         = '0;
    ack_seen        = '0;
    rst_hold        = 0;
    model_on        = 1'b0;
    hook_en         = 1'b0;
    hook_live       = 1'b0;
    hook_src        = -1;
    hook_rst_setup  = 0;
    hook_rst_access = 0;
    s_dom_state     = '0;
    s_faulted       = '0;
    s_dirty         = '0;
    s_now           = '0;
    s_now_valid     = 1'b0;
    s_rail_vid      = '0;
    s_pll_freq      = '0;
    s_pll_ceil      = '0;
    s_rail_temp     = '0;
    s_power         = '0;
    s_energy        = '0;
    s_trip          = 1'b0;
    s_lost          = '0;
    s_pkg_state     = '0;
    s_pkg_res       = '0;
    s_snap          = '0;
    s_snap_valid    = 1'b0;
    s_sat           = 1'b0;
    s_hold          = 1'b0;
    s_stale         = '0;
    s_throttle      = '0;
    apb_hold        = 1'b0;
    leak_rd_en      = 1'b0;
    leak_rd_addr    = '0;
    m_entries       = 0;
    m_sleep_set     = 1'b0;

    // Capping status of an uncapped loop, as the register table gives
    s_frac          = 16'hFFFF;
    s_therm_ps      = {6{3'd7}};
    for (int s = 0; s < N_SRC; s++) begin
      src_pend[s]  = 0;
      src_seq[s]   = 0;
      src_force[s] = 5'd0;
    end
    model_reset();
    build_table();
    image_reset();

    idle(4);
    test_init_timing();
    test_reset_values();
    test_leak_reset();
    test_rw_walk();
    test_ro();
    test_unmapped();
    test_pprot();
    test_pstrb();
    test_set_clear();
    test_hw_updates();
    test_collisions();
    test_status();
    test_ret_sets();
    test_ret_counters();
    test_leak();
    test_back_to_back();
    test_log();
    test_irq();
    test_ret_irq();
    test_est_pulses();
    test_energy_snapshot();
    test_pkg_entries();
    test_hold();
    test_leak_port();
    test_leak_port_clear();
    test_reset_mid_transfer();
    check_image("end");

    $display("RESULT tb_regs: %0d passed, %0d failed", n_pass, n_fail);
    $finish;
  end

endmodule
