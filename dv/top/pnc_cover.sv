// =============================================================================
// pnc_cover.sv : test plan cover points seen at the pins
// =============================================================================

module pnc_cover
  import pnc_pkg::*;
(
    input logic i_clk,
    input logic i_por_n,
    input logic i_rst_n,
    input logic i_ref_rst_n,

    // APB
    input logic                  i_psel,
    input logic                  i_penable,
    input logic                  i_pwrite,
    input logic [APB_ADDR_W-1:0] i_paddr,
    input logic [APB_DATA_W-1:0] i_pwdata,
    input logic [           3:0] i_pstrb,
    input logic [APB_DATA_W-1:0] i_prdata,
    input logic                  i_pready,
    input logic                  i_pslverr,

    // Cores and L2s
    input logic [   N_CORE-1:0] i_core_idle,
    input logic [   N_CORE-1:0] i_core_quiesce_req,
    input logic [   N_CORE-1:0] i_core_quiesce_ack,
    input logic [N_CLUSTER-1:0] i_l2_flush_req,
    input logic [N_CLUSTER-1:0] i_l2_flush_abort,
    input logic [N_CLUSTER-1:0] i_l2_flush_done,

    // Domains
    input logic [N_DOM-1:0]            i_dom_clk_en,
    input logic [N_DOM-1:0]            i_dom_iso,
    input logic [N_DOM-1:0]            i_dom_rst_n,
    input logic [N_DOM-1:0]            i_dom_save_req,
    input logic [N_DOM-1:0]            i_dom_save_ack,
    input logic [N_DOM-1:0]            i_dom_restore_req,
    input logic [N_DOM-1:0]            i_dom_restore_ack,
    input logic [N_RET-1:0]            i_dom_ret_req,
    input logic [N_RET-1:0]            i_dom_ret_ack,
    input logic [N_DOM-1:0][N_SEG-1:0] i_dom_seg_en,
    input logic [N_DOM-1:0][N_SEG-1:0] i_dom_seg_ack,

    // Rails, PLLs, limits and clock request
    input logic [N_RAIL-1:0][VID_W-1:0] i_rail_vid,
    input logic [N_RAIL-1:0]             i_rail_req,
    input logic [ N_PLL-1:0] i_pll_update,
    input logic [ N_PLL-1:0] i_pll_en,
    input logic [ N_PLL-1:0] i_pll_lock,
    input logic              i_thermal_trip,
    input logic              i_clk_req,

    // Wake sources
    input logic [N_CORE-1:0] i_core_irq,
    input logic [ N_DEV-1:0] i_dev_wake,
    input logic              i_ext_wake
);

  // ===========================================================================
  // Names
  // ===========================================================================
  localparam int N_CTX_DOM = DOM_LLC;
  localparam int QUIET_CYCLES = 64;

  // Deepest entry edge seen at a domain's pins
  localparam logic [2:0] DEPTH_NONE = 3'd0;
  localparam logic [2:0] DEPTH_QUIESCE = 3'd1;
  localparam logic [2:0] DEPTH_CLKGATE = 3'd2;
  localparam logic [2:0] DEPTH_FLUSH = 3'd3;
  localparam logic [2:0] DEPTH_SAVE = 3'd4;
  localparam logic [2:0] DEPTH_ISO = 3'd5;
  localparam logic [2:0] DEPTH_RST = 3'd6;

  // Entry step in which a wake landed
  localparam int STEP_QUIESCE = 0;
  localparam int STEP_CLKGATE = 1;
  localparam int STEP_WAIT = 2;
  localparam int STEP_FLUSH = 3;
  localparam int STEP_FLUSH_LATE = 4;
  localparam int STEP_SAVE = 5;
  localparam int STEP_ISO = 6;
  localparam int STEP_COMMIT = 7;
  localparam int STEP_SWOFF = 8;
  localparam int N_STEP = 9;

  localparam logic [APB_ADDR_W-1:0] A_LOG_DATA = 12'h010;
  localparam logic [APB_ADDR_W-1:0] A_POLICY_MODE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] A_POLICY_LAST = 12'h11C;
  localparam logic [APB_ADDR_W-1:0] A_DOM_STATE4 = 12'h1B0;
  localparam logic [APB_ADDR_W-1:0] A_PKG_CTRL = 12'h1E0;
  localparam logic [APB_ADDR_W-1:0] A_TIMEOUT3 = 12'h1CC;
  localparam logic [APB_ADDR_W-1:0] A_PSTATE_REQ = 12'h400;
  localparam logic [APB_ADDR_W-1:0] A_RAIL_FLOOR0 = 12'h408;
  localparam logic [APB_ADDR_W-1:0] A_RAIL_FLOOR1 = 12'h40C;
  localparam logic [APB_ADDR_W-1:0] A_RAIL_SLEEP0 = 12'h410;
  localparam logic [APB_ADDR_W-1:0] A_RAIL_SLEEP1 = 12'h414;
  localparam int SEQ_HOLD_CODE = 8;

  // ===========================================================================
  // APB transfers
  // ===========================================================================
  logic                  apb_done;
  logic                  apb_wr;
  logic                  apb_rd;
  logic [APB_ADDR_W-1:0] apb_addr;
  logic [APB_DATA_W-1:0] apb_mask;
  logic [APB_DATA_W-1:0] wr_mode;
  logic [APB_DATA_W-1:0] wr_pstate;
  logic [APB_DATA_W-1:0] mode_r;
  logic [APB_DATA_W-1:0] pstate_r;
  logic [APB_DATA_W-1:0] floor0_r;
  logic [APB_DATA_W-1:0] floor1_r;
  logic [APB_DATA_W-1:0] sleep0_r;
  logic [APB_DATA_W-1:0] sleep1_r;
  logic                  log_valid;
  logic [EVT_CODE_W-1:0] log_code;
  logic [ EVT_ARG_W-1:0] log_arg;

  assign apb_done = i_psel && i_penable && i_pready && !i_pslverr && i_rst_n;
  assign apb_wr = apb_done && i_pwrite;
  assign apb_rd = apb_done && !i_pwrite;
  assign apb_addr = {i_paddr[APB_ADDR_W-1:2], 2'b00};
  for (genvar b = 0; b < 4; b++) begin : g_mask
    assign apb_mask[8*b+:8] = {8{i_pstrb[b]}};
  end
  assign wr_mode = (mode_r & ~apb_mask) | (i_pwdata & apb_mask);
  assign wr_pstate = (pstate_r & ~apb_mask) | (i_pwdata & apb_mask);
  assign log_valid = apb_rd && apb_addr == A_LOG_DATA && i_prdata[31];
  assign log_code = i_prdata[27:23];
  assign log_arg = i_prdata[30:28];

  function automatic logic [APB_DATA_W-1:0] apb_merge(input logic [APB_DATA_W-1:0] old);
    return (old & ~apb_mask) | (i_pwdata & apb_mask);
  endfunction

  // Copies of the registers that the points depend on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r   <= 32'h0000_2222;
      pstate_r <= 32'h0444_4444;
      floor0_r <= 32'h3030_3030;
      floor1_r <= 32'h0000_3030;
      sleep0_r <= 32'h2020_2020;
      sleep1_r <= 32'h0000_2020;
    end else begin
      if (apb_wr && apb_addr == A_POLICY_MODE) mode_r <= wr_mode;
      if (apb_wr && apb_addr == A_PSTATE_REQ) pstate_r <= wr_pstate;
      if (apb_wr && apb_addr == A_RAIL_FLOOR0) floor0_r <= apb_merge(floor0_r);
      if (apb_wr && apb_addr == A_RAIL_FLOOR1) floor1_r <= apb_merge(floor1_r);
      if (apb_wr && apb_addr == A_RAIL_SLEEP0) sleep0_r <= apb_merge(sleep0_r);
      if (apb_wr && apb_addr == A_RAIL_SLEEP1) sleep1_r <= apb_merge(sleep1_r);
    end
  end

  // ===========================================================================
  // Domain views
  // ===========================================================================
  logic [N_DOM-1:0] segs_on;
  logic [N_DOM-1:0] segs_off;
  logic [N_DOM-1:0] run_pins;
  logic [N_DOM-1:0] wake_pin;
  logic [N_DOM-1:0] clk_q;
  logic [N_DOM-1:0] iso_q;
  logic [N_DOM-1:0] rst_q;
  logic [N_DOM-1:0] save_q;
  logic [N_DOM-1:0] segs_off_q;
  logic [N_DOM-1:0] run_q;
  logic [N_CORE-1:0] qreq_q;
  logic [N_CLUSTER-1:0] freq_q;
  logic [N_CLUSTER-1:0] fabort_q;
  logic [N_CORE-1:0] idle_q;

  for (genvar d = 0; d < N_DOM; d++) begin : g_view
    localparam int SEGS = dom_segs(d);
    assign segs_on[d]  = &i_dom_seg_en[d][SEGS-1:0];
    assign segs_off[d] = ~|i_dom_seg_en[d][SEGS-1:0];
    if (d < DOM_L2_0) begin : g_core
      assign run_pins[d] = segs_on[d] && i_dom_clk_en[d] && !i_dom_iso[d] && i_dom_rst_n[d]
          && !i_dom_save_req[d] && !i_dom_restore_req[d] && !i_core_quiesce_req[d];
      assign wake_pin[d] = i_core_irq[d] || (d == DOM_CORE0 && i_ext_wake);
    end else if (d < DOM_LLC) begin : g_l2
      assign run_pins[d] = segs_on[d] && i_dom_clk_en[d] && !i_dom_iso[d] && i_dom_rst_n[d]
          && !i_dom_save_req[d] && !i_dom_restore_req[d] && !i_l2_flush_req[d-DOM_L2_0];
      assign wake_pin[d] = |i_core_irq[CORES_PER_CLUSTER*(d-DOM_L2_0)+:CORES_PER_CLUSTER]
          || (d == DOM_L2_0 && i_ext_wake);
    end else begin : g_other
      assign run_pins[d] = segs_on[d] && i_dom_clk_en[d] && !i_dom_iso[d] && i_dom_rst_n[d];
      assign wake_pin[d] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    clk_q      <= i_dom_clk_en;
    iso_q      <= i_dom_iso;
    rst_q      <= i_dom_rst_n;
    save_q     <= i_dom_save_req;
    segs_off_q <= segs_off;
    run_q      <= run_pins;
    qreq_q     <= i_core_quiesce_req;
    freq_q     <= i_l2_flush_req;
    fabort_q   <= i_l2_flush_abort;
    idle_q     <= i_core_idle;
  end

  // ===========================================================================
  // Entry tracking per core and L2
  // ===========================================================================
  // An entry opens at its first pin edge (quiesce request of a core, clock
  // stop of an L2) and closes when the segments switch off, when the reset
  // released after the commit cycle, when a core's quiesce request falls, or
  // when the pins have shown a running domain for QUIET_CYCLES cycles. An
  // entry that closes without a switch-off and saw its wake pin is a wake
  // in the step after its deepest edge. An L2's hold for its cores shows at
  // no pin of its own, so it is taken from a DOM_STATE read.
  logic [N_CTX_DOM-1:0][N_STEP-1:0] wake_step;
  logic [N_CLUSTER-1:0]             l2_hold_wake;

  for (genvar d = 0; d < N_CTX_DOM; d++) begin : g_entry
    localparam bit IS_CORE = d < DOM_L2_0;
    localparam int CLUSTER = IS_CORE ? d / CORES_PER_CLUSTER : d - DOM_L2_0;
    logic        open_r;
    logic [ 2:0] depth_r;
    logic [ 7:0] gap_r;
    logic        gap_done_r;
    logic        fabort_r;
    logic        wake_r;
    logic [ 7:0] quiet_r;
    logic        start;
    logic        close_gated;
    logic        close_abort;
    logic        quiesce_fall;
    logic [ 2:0] depth_nxt;
    logic        flush_rise;
    logic        flush_abort;
    logic        seen_wake;

    if (IS_CORE) begin : g_core
      assign start        = run_q[d] && !qreq_q[d] && i_core_quiesce_req[d];
      assign quiesce_fall = qreq_q[d] && !i_core_quiesce_req[d];
      assign flush_rise   = 1'b0;
      assign flush_abort  = 1'b0;
    end else begin : g_l2
      assign start        = run_q[d] && clk_q[d] && !i_dom_clk_en[d];
      assign quiesce_fall = 1'b0;
      assign flush_rise   = !freq_q[CLUSTER] && i_l2_flush_req[CLUSTER];
      assign flush_abort  = !fabort_q[CLUSTER] && i_l2_flush_abort[CLUSTER];
    end

    always_comb begin
      depth_nxt = depth_r;
      if (IS_CORE && depth_nxt < DEPTH_QUIESCE) depth_nxt = DEPTH_QUIESCE;
      if (clk_q[d] && !i_dom_clk_en[d] && depth_nxt < DEPTH_CLKGATE) depth_nxt = DEPTH_CLKGATE;
      if (flush_rise && depth_nxt < DEPTH_FLUSH) depth_nxt = DEPTH_FLUSH;
      if (!save_q[d] && i_dom_save_req[d] && depth_nxt < DEPTH_SAVE) depth_nxt = DEPTH_SAVE;
      if (!iso_q[d] && i_dom_iso[d] && depth_nxt < DEPTH_ISO) depth_nxt = DEPTH_ISO;
      if (rst_q[d] && !i_dom_rst_n[d]) depth_nxt = DEPTH_RST;
    end

    assign seen_wake = wake_r || wake_pin[d];
    assign close_gated = open_r && !segs_off_q[d] && segs_off[d];
    assign close_abort = open_r && !close_gated && seen_wake
        && ((depth_r == DEPTH_RST && i_dom_rst_n[d] && segs_on[d])
            || (depth_r != DEPTH_RST && (quiesce_fall || quiet_r == 8'(QUIET_CYCLES))));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        open_r     <= 1'b0;
        depth_r    <= DEPTH_NONE;
        gap_r      <= '0;
        gap_done_r <= 1'b0;
        fabort_r   <= 1'b0;
        wake_r     <= 1'b0;
        quiet_r    <= '0;
      end else if (!open_r) begin
        open_r     <= start;
        depth_r    <= IS_CORE ? DEPTH_QUIESCE : DEPTH_CLKGATE;
        gap_r      <= IS_CORE ? 8'd0 : 8'd1;
        gap_done_r <= 1'b0;
        fabort_r   <= 1'b0;
        wake_r     <= wake_pin[d];
        quiet_r    <= '0;
      end else begin
        depth_r  <= depth_nxt;
        fabort_r <= fabort_r || flush_abort;
        wake_r   <= seen_wake;
        if (!i_dom_clk_en[d] && !gap_done_r) gap_r <= gap_r + 8'd1;
        if (i_dom_clk_en[d] && gap_r != 0) gap_done_r <= 1'b1;
        quiet_r <= run_pins[d] ? ((quiet_r == 8'(QUIET_CYCLES)) ? quiet_r : quiet_r + 8'd1) : '0;
        if (close_gated || quiesce_fall || (depth_r == DEPTH_RST && i_dom_rst_n[d])
            || (run_pins[d] && quiet_r == 8'(QUIET_CYCLES)))
          open_r <= 1'b0;
      end
    end

    always_comb begin
      wake_step[d] = '0;
      if (close_gated && wake_pin[d]) wake_step[d][STEP_SWOFF] = 1'b1;
      if (close_abort) begin
        case (depth_r)
          DEPTH_QUIESCE: wake_step[d][STEP_QUIESCE] = 1'b1;
          DEPTH_CLKGATE: wake_step[d][(gap_r == 8'd1) ? STEP_CLKGATE : STEP_WAIT] = 1'b1;
          DEPTH_FLUSH:   wake_step[d][fabort_r ? STEP_FLUSH : STEP_FLUSH_LATE] = 1'b1;
          DEPTH_SAVE:    wake_step[d][STEP_SAVE] = 1'b1;
          DEPTH_ISO:     wake_step[d][STEP_ISO] = 1'b1;
          DEPTH_RST:     wake_step[d][STEP_COMMIT] = 1'b1;
          default:       ;
        endcase
      end
    end
  end

  // L2 hold: a DOM_STATE read shows the L2 in N_HOLD, and then one of its
  // cores returns to running by a wake while the L2 clock never stopped.
  for (genvar c = 0; c < N_CLUSTER; c++) begin : g_hold
    localparam int D = DOM_L2_0 + c;
    logic hold_r;
    logic core_back;
    assign core_back = |(qreq_q[CORES_PER_CLUSTER*c+:CORES_PER_CLUSTER]
        & ~i_core_quiesce_req[CORES_PER_CLUSTER*c+:CORES_PER_CLUSTER]);
    assign l2_hold_wake[c] = hold_r && core_back && wake_pin[D];
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_dom_clk_en[D] || l2_hold_wake[c]) hold_r <= 1'b0;
      else if (apb_rd && apb_addr == A_DOM_STATE4 && i_prdata[8*c+:5] == 5'(SEQ_HOLD_CODE))
        hold_r <= 1'b1;
    end
  end

  // ===========================================================================
  // Policy, modes and P-states
  // ===========================================================================
  logic [N_CLUSTER-1:0] cluster_idle;
  logic [N_CLUSTER-1:0] mode_change;
  logic [N_CLUSTER-1:0] pstate_change;
  logic [N_PLL-1:0]     pll_change;
  logic [      5:0]     mode_idle_end;
  logic [      5:0]     mode_gated;

  for (genvar c = 0; c < N_CLUSTER; c++) begin : g_cluster
    assign cluster_idle[c] = |(i_core_idle[CORES_PER_CLUSTER*c+:CORES_PER_CLUSTER]
        & ~segs_off[CORES_PER_CLUSTER*c+:CORES_PER_CLUSTER]);
    assign mode_change[c] = apb_wr && apb_addr == A_POLICY_MODE
        && wr_mode[4*c+:MODE_W] != mode_r[4*c+:MODE_W];
  end
  for (genvar p = 0; p < N_PLL; p++) begin : g_pll
    assign pll_change[p] = apb_wr && apb_addr == A_PSTATE_REQ
        && wr_pstate[4*p+:PSTATE_W] != pstate_r[4*p+:PSTATE_W];
  end
  assign pstate_change = pll_change[N_CLUSTER-1:0] & i_l2_flush_req;

  always_comb begin
    int mode;
    mode_idle_end = '0;
    mode_gated    = '0;
    for (int d = 0; d < N_CORE; d++) begin
      mode = int'(mode_r[4*(d/CORES_PER_CLUSTER)+:MODE_W]);
      if (mode < 6 && idle_q[d] && !i_core_idle[d]) mode_idle_end[mode] = 1'b1;
      if (mode < 6 && !segs_off_q[d] && segs_off[d]) mode_gated[mode] = 1'b1;
    end
  end

  // ===========================================================================
  // Package sleep
  // ===========================================================================
  // With every segment off, an entry shows as a PLL disable or as a rail
  // request at a sleep VID that differs from the floor, because outside
  // package sleep such a rail is held at its floor. An entry after a wake
  // that enabled no PLL shows only the rail requests. The entry ends when
  // the clock request falls (accepted), or is refused when before that a
  // segment or PLL is enabled, or a rail that has gone to its sleep VID is
  // requested at another VID. A trip counts from the start of the dwell,
  // the first cycle with every domain off while PKG_CTRL.EN is set.
  logic                           all_off;
  logic [ N_PLL-1:0]              pll_en_q;
  logic [N_RAIL-1:0]              rail_req_q;
  logic [N_RAIL-1:0][  VID_W-1:0] rail_floor;
  logic [N_RAIL-1:0][  VID_W-1:0] rail_sleep;
  logic [N_RAIL-1:0]              rail_rise;
  logic [N_RAIL-1:0]              rail_to_sleep;
  logic [N_RAIL-1:0]              rail_back;
  logic [N_RAIL-1:0]              rail_at_sleep_r;
  logic                           clk_req_q;
  logic                           thermal_trip_q;
  logic                           pkg_open_r;
  logic                           pkg_wake_seen_r;
  logic                           pkg_psel_seen_r;
  logic                           pkg_aon_seen_r;
  logic                           pkg_entry;
  logic                           pkg_refused;
  logic                           pkg_trip;
  logic                           pkg_en_r;
  logic                           wake_pins;
  logic                           asleep_r;
  logic [       5:0]              sleep_src_r;
  logic [       5:0]              sleep_src;
  logic                           sleep_wake;

  assign rail_floor = {floor1_r[15:0], floor0_r};
  assign rail_sleep = {sleep1_r[15:0], sleep0_r};
  for (genvar r = 0; r < N_RAIL; r++) begin : g_rail_sleep
    assign rail_rise[r] = !rail_req_q[r] && i_rail_req[r];
    assign rail_to_sleep[r] = rail_rise[r] && i_rail_vid[r] == rail_sleep[r]
        && rail_sleep[r] != rail_floor[r];
    assign rail_back[r] = rail_rise[r] && rail_at_sleep_r[r] && i_rail_vid[r] != rail_sleep[r];
  end

  assign all_off = ~|i_dom_seg_en;
  assign wake_pins = |i_core_irq || |i_dev_wake || i_ext_wake;
  assign pkg_entry = !pkg_open_r && all_off && (|(pll_en_q & ~i_pll_en) || |rail_to_sleep);
  assign pkg_refused = pkg_open_r && i_clk_req && i_rst_n
      && (|(~pll_en_q & i_pll_en) || !all_off || |rail_back);
  assign pkg_trip = pkg_en_r && all_off && i_clk_req && !thermal_trip_q && i_thermal_trip;
  assign sleep_src = sleep_src_r | {
    !i_ref_rst_n, !i_rst_n, i_psel, i_ext_wake, |i_dev_wake, |i_core_irq
  };
  assign sleep_wake = asleep_r && !clk_req_q && i_clk_req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pkg_en_r <= 1'b0;
    else if (apb_wr && apb_addr == A_PKG_CTRL && i_pstrb[0]) pkg_en_r <= i_pwdata[0];
    pll_en_q       <= i_pll_en;
    rail_req_q     <= i_rail_req;
    clk_req_q      <= i_clk_req;
    thermal_trip_q <= i_thermal_trip;
    if (!i_por_n || !i_rst_n || !i_clk_req || pkg_refused) begin
      pkg_open_r <= 1'b0;
    end else if (pkg_entry) begin
      pkg_open_r      <= 1'b1;
      pkg_wake_seen_r <= wake_pins;
      pkg_psel_seen_r <= i_psel;
      pkg_aon_seen_r  <= !i_ref_rst_n;
    end else if (pkg_open_r) begin
      pkg_wake_seen_r <= pkg_wake_seen_r || wake_pins;
      pkg_psel_seen_r <= pkg_psel_seen_r || i_psel;
      pkg_aon_seen_r  <= pkg_aon_seen_r || !i_ref_rst_n;
    end

    // Rails known to sit at their sleep VID in the open entry
    for (int r = 0; r < N_RAIL; r++) begin
      if (!i_por_n || !i_rst_n || !i_clk_req || pkg_refused) rail_at_sleep_r[r] <= 1'b0;
      else if (pkg_entry) rail_at_sleep_r[r] <= i_rail_vid[r] == rail_sleep[r];
      else if (pkg_open_r && rail_rise[r]) rail_at_sleep_r[r] <= i_rail_vid[r] == rail_sleep[r];
    end

    if (!i_por_n) begin
      asleep_r <= 1'b0;
    end else if (clk_req_q && !i_clk_req) begin
      asleep_r    <= 1'b1;
      sleep_src_r <= '0;
    end else if (asleep_r) begin
      asleep_r    <= !sleep_wake;
      sleep_src_r <= sleep_src;
    end
  end

  // PLLs left off after a package wake. The age counts cycles from the
  // first lock of the uncore PLL after the wake and saturates at 256.
  logic             pkg_woke_r;
  logic             unc_locked_r;
  logic [      8:0] unc_lock_age_r;
  logic [N_PLL-1:0] pll_lock_q;

  always_ff @(posedge i_clk) begin
    pll_lock_q <= i_pll_lock;
    if (!i_por_n || !i_rst_n || (clk_req_q && !i_clk_req)) begin
      pkg_woke_r     <= 1'b0;
      unc_locked_r   <= 1'b0;
      unc_lock_age_r <= '0;
    end else begin
      if (sleep_wake) pkg_woke_r <= 1'b1;
      if (pkg_woke_r && !pll_lock_q[PLL_UNCORE] && i_pll_lock[PLL_UNCORE]) unc_locked_r <= 1'b1;
      if (unc_locked_r && unc_lock_age_r != 9'd256) unc_lock_age_r <= unc_lock_age_r + 1'b1;
    end
  end

  // An L2 that has saved and still waits unisolated with its clock stopped.
  // Before the wait was parked, the clock stayed on until isolation rose.
  logic [N_CLUSTER-1:0] l2_saved_r;
  logic [N_CLUSTER-1:0] l2_save_q;
  logic                 l2_parked;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < N_CLUSTER; l++) begin
      l2_save_q[l] <= i_dom_save_req[DOM_L2_0+l];
      if (!i_por_n || !i_rst_n || i_dom_iso[DOM_L2_0+l] || i_dom_restore_req[DOM_L2_0+l])
        l2_saved_r[l] <= 1'b0;
      else if (l2_save_q[l] && !i_dom_save_req[DOM_L2_0+l] && i_dom_save_ack[DOM_L2_0+l])
        l2_saved_r[l] <= 1'b1;
    end
  end

  always_comb begin
    l2_parked = 1'b0;
    for (int l = 0; l < N_CLUSTER; l++)
      if (l2_saved_r[l] && !i_dom_clk_en[DOM_L2_0+l] && !i_dom_iso[DOM_L2_0+l]) l2_parked = 1'b1;
  end

  // ===========================================================================
  // Cluster events over four cores that are off
  // ===========================================================================
  // A cluster event runs while the L2's DOM_ON bit is clear, no interrupt of
  // the cluster is high and each core is idle at its pin or dark. It begins
  // at a core idle and on, or at the L2 running over four dark cores.
  localparam logic [APB_ADDR_W-1:0] A_DOM_ON = 12'h180;
  localparam logic [APB_ADDR_W-1:0] A_DOM_OFF = 12'h184;

  logic [N_CLUSTER-1:0] l2_on_r;
  logic [N_CLUSTER-1:0] l2_on_write;
  logic [N_CLUSTER-1:0] l2_off_write;
  logic [N_CLUSTER-1:0] l2_alone;
  logic [N_CLUSTER-1:0] l2_alone_q;
  logic [N_CLUSTER-1:0] cluster_event;
  logic [N_CLUSTER-1:0] cluster_event_r;

  for (genvar c = 0; c < N_CLUSTER; c++) begin : g_l2_alone
    localparam int D = DOM_L2_0 + c;
    logic [CORES_PER_CLUSTER-1:0] dark;
    logic [CORES_PER_CLUSTER-1:0] waiting;

    assign dark = segs_off[CORES_PER_CLUSTER*c+:CORES_PER_CLUSTER];
    assign waiting = i_core_idle[CORES_PER_CLUSTER*c+:CORES_PER_CLUSTER] & ~dark;
    assign l2_on_write[c] = apb_wr && apb_addr == A_DOM_ON && apb_mask[D] && i_pwdata[D];
    assign l2_off_write[c] = apb_wr && apb_addr == A_DOM_OFF && apb_mask[D] && i_pwdata[D];
    assign l2_alone[c] = !l2_on_r[c] && run_pins[D] && &dark;
    assign cluster_event[c] = !l2_on_r[c] && !wake_pin[D] && &(dark | waiting)
        && (cluster_event_r[c] || |waiting || l2_alone[c]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        l2_on_r[c]         <= 1'b0;
        l2_alone_q[c]      <= 1'b0;
        cluster_event_r[c] <= 1'b0;
      end else begin
        if (l2_on_write[c]) l2_on_r[c] <= 1'b1;
        else if (l2_off_write[c]) l2_on_r[c] <= 1'b0;
        l2_alone_q[c]      <= l2_alone[c];
        cluster_event_r[c] <= cluster_event[c] && !l2_on_write[c];
      end
    end
  end

  // ===========================================================================
  // Resets
  // ===========================================================================
  logic ctl_rst_q;
  logic ctl_rst_qq;
  logic aon_rst_q;
  logic aon_rst_qq;
  logic ctl_fall;
  logic aon_fall;
  logic seq_busy;
  logic dvfs_busy;

  assign ctl_fall = ctl_rst_q && !i_rst_n;
  assign aon_fall = aon_rst_q && !i_ref_rst_n;
  assign seq_busy = |(i_core_quiesce_req ^ i_core_quiesce_ack) || |(i_dom_save_req ^ i_dom_save_ack)
      || |(i_dom_restore_req ^ i_dom_restore_ack) || |(i_l2_flush_req ^ i_l2_flush_done)
      || (i_dom_seg_en != i_dom_seg_ack);
  assign dvfs_busy = |i_rail_req || |i_pll_update;

  always_ff @(posedge i_clk) begin
    ctl_rst_q  <= i_rst_n;
    ctl_rst_qq <= ctl_rst_q;
    aon_rst_q  <= i_ref_rst_n;
    aon_rst_qq <= aon_rst_q;
  end

  // ===========================================================================
  // PLL lock timeouts
  // ===========================================================================
  // An enable waits for its lock from the cycle it rises. A wait of more than
  // 16 x TIMEOUT3.PLL cycles has passed the EN_LOCK timeout, and an update
  // that falls with the lock low has timed out.
  logic [           15:0]       to_pll_r;
  logic [APB_DATA_W-1:0]       wr_timeout3;
  logic [      N_PLL-1:0]       pll_enable_q;
  logic [      N_PLL-1:0]       pll_update_q;
  logic [      N_PLL-1:0]       lock_wait_r;
  logic [      N_PLL-1:0][20:0] lock_wait_cycles_r;
  logic [      N_PLL-1:0]       enable_timed_out;
  logic [      N_PLL-1:0]       update_timed_out;

  assign wr_timeout3 = ({to_pll_r, 16'h0} & ~apb_mask) | (i_pwdata & apb_mask);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      to_pll_r <= 16'h0800;
    end else if (apb_wr && apb_addr == A_TIMEOUT3) begin
      to_pll_r <= wr_timeout3[31:16];
    end
  end

  for (genvar p = 0; p < N_PLL; p++) begin : g_lock_wait
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_pll_en[p] || i_pll_lock[p]) begin
        lock_wait_r[p]        <= 1'b0;
        lock_wait_cycles_r[p] <= '0;
      end else if (!pll_enable_q[p]) begin
        lock_wait_r[p]        <= 1'b1;
        lock_wait_cycles_r[p] <= 21'd1;
      end else if (lock_wait_r[p] && lock_wait_cycles_r[p] != '1) begin
        lock_wait_cycles_r[p] <= lock_wait_cycles_r[p] + 1'b1;
      end
    end
    assign enable_timed_out[p] = lock_wait_r[p] && to_pll_r != '0
        && lock_wait_cycles_r[p] > {1'b0, to_pll_r, 4'b0};
  end

  assign update_timed_out = pll_update_q & ~i_pll_update & ~i_pll_lock;

  always_ff @(posedge i_clk) begin
    pll_enable_q <= i_pll_en;
    pll_update_q <= i_pll_update;
  end

  // ===========================================================================
  // All cores woken at once
  // ===========================================================================
  logic [N_CORE-1:0] irq_q;
  logic [N_CORE-1:0] core_seg_rise;
  logic              wake16_start;
  logic              wake16_r;
  logic [       7:0] wake16_cycles_r;
  logic              wake16_done;

  assign wake16_start = ~|i_dom_seg_en[N_CORE-1:0] && irq_q == '0 && &i_core_irq;
  for (genvar d = 0; d < N_CORE; d++) begin : g_rise
    assign core_seg_rise[d] = segs_off_q[d] && !segs_off[d];
  end
  assign wake16_done = wake16_r && &run_pins[N_CORE-1:0];

  always_ff @(posedge i_clk) begin
    irq_q <= i_core_irq;
    if (!i_por_n || !i_rst_n || wake16_done) begin
      wake16_r <= 1'b0;
    end else if (wake16_start) begin
      wake16_r        <= 1'b1;
      wake16_cycles_r <= '0;
    end else if (wake16_r && |core_seg_rise && wake16_cycles_r != '1) begin
      wake16_cycles_r <= wake16_cycles_r + 8'd1;
    end
  end

  // ===========================================================================
  // Lost rails
  // ===========================================================================
  // LOST and the stepped ceilings are taken from the APB reads of
  // THERM_STATUS and THERM_PSTATE, the sensor map and the loop enable from
  // the writes. A rail is stepped when a read shows it below P-state 7 while
  // the last THERM_STATUS read showed it not lost.
  localparam logic [APB_ADDR_W-1:0] A_THERM_CTRL = 12'h724;
  localparam logic [APB_ADDR_W-1:0] A_SENSOR_MAP0 = 12'h728;
  localparam logic [APB_ADDR_W-1:0] A_SENSOR_MAP1 = 12'h72C;
  localparam logic [APB_ADDR_W-1:0] A_THERM_STATUS = 12'h730;
  localparam logic [APB_ADDR_W-1:0] A_THERM_PSTATE = 12'h754;
  localparam logic [APB_ADDR_W-1:0] A_CAP_CTRL = 12'h700;

  logic [ N_RAIL-1:0]   lost_r;
  logic [ N_RAIL-1:0]   stepped_r;
  logic [ N_RAIL-1:0]   mapped;
  logic [         63:0] map_r;
  logic                 cap_en_r;
  logic                 lost_read;
  logic                 lost_cleared;
  logic                 failsafe_write;

  assign lost_read = apb_rd && apb_addr == A_THERM_STATUS && i_prdata[13:8] != '0;
  assign lost_cleared = apb_rd && apb_addr == A_THERM_STATUS && (lost_r & ~i_prdata[13:8]) != '0;
  assign failsafe_write = apb_wr && apb_addr == A_THERM_CTRL && i_pstrb[1] && i_pwdata[14:12] != '0;

  always_comb begin
    mapped = '0;
    for (int s = 0; s < 16; s++) if (int'(map_r[4*s+:3]) < N_RAIL) mapped[map_r[4*s+:3]] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_r    <= '0;
      stepped_r <= '0;
      map_r     <= 64'h5544_3332_2211_1000;
      cap_en_r  <= 1'b0;
    end else begin
      if (apb_rd && apb_addr == A_THERM_STATUS) lost_r <= i_prdata[13:8];
      if (apb_rd && apb_addr == A_THERM_PSTATE)
        for (int r = 0; r < N_RAIL; r++)
        stepped_r[r] <= !lost_r[r] && i_prdata[4*r+:3] != 3'd7 || (lost_r[r] && stepped_r[r]);
      if (apb_wr && apb_addr == A_SENSOR_MAP0)
        map_r[31:0] <= (map_r[31:0] & ~apb_mask) | (i_pwdata & apb_mask);
      if (apb_wr && apb_addr == A_SENSOR_MAP1)
        map_r[63:32] <= (map_r[63:32] & ~apb_mask) | (i_pwdata & apb_mask);
      if (apb_wr && apb_addr == A_CAP_CTRL && i_pstrb[0]) cap_en_r <= i_pwdata[0];
    end
  end

  // ===========================================================================
  // Retention
  // ===========================================================================
  // Each core and L2 retention is followed from its request rise to the
  // request fall, with the deepest pin step seen: acknowledge, isolation,
  // reset, a segment switched off, every segment off (RET). The request
  // falling ends it: over a low acknowledge that never rose it is a
  // withdrawal; with every segment still on it is an abort in the deepest
  // step; past the switch-off it is the restore of an R exit or promotion.
  // The acknowledge falling with the request high is a lost retention, in
  // the step of the pins at that time. A promotion is a restore followed by
  // a save request (core) or flush request (L2) before the domain runs, and
  // it ends at a switch-off or, woken, in a run before or after that save
  // or flush. DOM_STATE reads show the R states themselves.
  localparam logic [2:0] RD_REQ = 3'd0;
  localparam logic [2:0] RD_ACK = 3'd1;
  localparam logic [2:0] RD_ISO = 3'd2;
  localparam logic [2:0] RD_RST = 3'd3;
  localparam logic [2:0] RD_SWOFF = 3'd4;
  localparam logic [2:0] RD_RET = 3'd5;
  localparam logic [APB_ADDR_W-1:0] A_DOM_STATE0 = 12'h1A0;
  localparam logic [APB_ADDR_W-1:0] A_DOM_STATE6 = 12'h1B8;

  logic [N_RET-1:0] r_withdraw;
  logic [N_RET-1:0] r_late_ack;
  logic [N_RET-1:0] r_abort_ack;
  logic [N_RET-1:0] r_abort_iso;
  logic [N_RET-1:0] r_abort_commit;
  logic [N_RET-1:0] r_abort_swoff;
  logic [N_RET-1:0] r_restore;
  logic [N_RET-1:0] r_lost_ret;
  logic [N_RET-1:0] r_lost_iso;
  logic [N_RET-1:0] r_lost_xseg;
  logic [N_RET-1:0] r_in_ret;
  logic [N_RET-1:0] r_promo_start;
  logic [N_RET-1:0] r_promo_off;
  logic [N_RET-1:0] r_promo_wake_up;
  logic [N_RET-1:0] r_promo_wake_off;
  logic [N_RET-1:0] r_seq_flush;
  logic [N_RET-1:0] r_seq_stop;

  for (genvar d = 0; d < N_RET; d++) begin : g_ret
    localparam bit IS_CORE = d < DOM_L2_0;
    localparam int CLUSTER = dom_cluster(d);
    logic       open_r;
    logic [2:0] depth_r;
    logic       acked_r;
    logic       wake_r;
    logic       req_q;
    logic       ack_q;
    logic       promo_r;
    logic       promo_step_r;
    logic       after_r;
    logic       step_rise;
    logic       req_fall;

    assign req_fall = req_q && !i_dom_ret_req[d];
    assign step_rise = IS_CORE ? (!save_q[d] && i_dom_save_req[d])
                               : (!freq_q[CLUSTER] && i_l2_flush_req[CLUSTER]);
    assign r_withdraw[d] = open_r && req_fall && !acked_r && !i_dom_ret_ack[d];
    assign r_late_ack[d] = !ack_q && i_dom_ret_ack[d] && !i_dom_ret_req[d];
    assign r_abort_ack[d] = open_r && req_fall && i_dom_ret_ack[d] && depth_r == RD_ACK;
    assign r_abort_iso[d] = open_r && req_fall && i_dom_ret_ack[d] && depth_r == RD_ISO;
    assign r_abort_commit[d] = open_r && req_fall && i_dom_ret_ack[d] && depth_r == RD_RST;
    assign r_restore[d] = open_r && req_fall && i_dom_ret_ack[d] && depth_r == RD_RET
        && i_dom_clk_en[d] && !i_dom_rst_n[d];
    assign r_abort_swoff[d] = r_restore[d] && wake_r;
    assign r_lost_ret[d] = open_r && ack_q && !i_dom_ret_ack[d] && i_dom_ret_req[d]
        && segs_off[d];
    assign r_lost_iso[d] = open_r && ack_q && !i_dom_ret_ack[d] && i_dom_ret_req[d]
        && segs_on[d] && i_dom_iso[d] && depth_r <= RD_RST;
    assign r_lost_xseg[d] = open_r && ack_q && !i_dom_ret_ack[d] && i_dom_ret_req[d]
        && !segs_off[d] && depth_r == RD_RET;
    assign r_in_ret[d] = open_r && depth_r != RD_RET && segs_off[d] && i_dom_ret_ack[d];
    assign r_promo_start[d] = after_r && !promo_r && step_rise;
    assign r_promo_off[d] = promo_r && !segs_off_q[d] && segs_off[d];
    assign r_promo_wake_up[d] = after_r && !promo_r && run_pins[d];
    assign r_promo_wake_off[d] = promo_r && promo_step_r && run_pins[d];
    // L2 of a cluster sequence: flush after its own restore, or clock
    // stopped again after the restore with no flush (a core failed)
    assign r_seq_flush[d] = !IS_CORE && r_promo_start[d];
    assign r_seq_stop[d] = !IS_CORE && after_r && !promo_r && clk_q[d] && !i_dom_clk_en[d]
        && i_dom_rst_n[d];

    always_ff @(posedge i_clk) begin
      req_q <= i_dom_ret_req[d];
      ack_q <= i_dom_ret_ack[d];
      if (!i_rst_n) begin
        open_r       <= 1'b0;
        depth_r      <= RD_REQ;
        acked_r      <= 1'b0;
        wake_r       <= 1'b0;
        promo_r      <= 1'b0;
        promo_step_r <= 1'b0;
        after_r      <= 1'b0;
      end else begin
        if (!req_q && i_dom_ret_req[d]) begin
          open_r  <= 1'b1;
          depth_r <= RD_REQ;
          acked_r <= i_dom_ret_ack[d];
          wake_r  <= 1'b0;
        end else if (open_r) begin
          if (i_dom_ret_ack[d]) acked_r <= 1'b1;
          if (i_dom_ret_ack[d] && depth_r < RD_ACK) depth_r <= RD_ACK;
          if (!iso_q[d] && i_dom_iso[d] && depth_r < RD_ISO) depth_r <= RD_ISO;
          if (rst_q[d] && !i_dom_rst_n[d] && depth_r < RD_RST) depth_r <= RD_RST;
          if (!segs_on[d] && depth_r < RD_SWOFF) depth_r <= RD_SWOFF;
          if (segs_off[d] && depth_r == RD_SWOFF) depth_r <= RD_RET;
          if (wake_pin[d] && depth_r == RD_SWOFF) wake_r <= 1'b1;
          if (req_fall || (ack_q && !i_dom_ret_ack[d])) open_r <= 1'b0;
        end

        // Promotion after a restore
        if (r_restore[d]) begin
          after_r <= 1'b1;
          promo_r <= 1'b0;
        end else if (after_r && !promo_r && step_rise) begin
          promo_r      <= 1'b1;
          promo_step_r <= 1'b1;
        end else if (run_pins[d] || segs_off[d] || (!IS_CORE && r_seq_stop[d])) begin
          after_r      <= 1'b0;
          promo_r      <= 1'b0;
          promo_step_r <= 1'b0;
        end
      end
    end
  end

  // R states in a DOM_STATE read
  logic [4:0] state_seen;

  always_comb begin
    state_seen = '0;
    if (apb_rd && apb_addr >= A_DOM_STATE0 && apb_addr <= A_DOM_STATE6)
      for (int b = 0; b < 4; b++) begin
        if (i_prdata[8*b+:5] == 5'(SEQ_N_RETAIN)) state_seen[0] = 1'b1;
        if (i_prdata[8*b+:5] == 5'(SEQ_RET)) state_seen[1] = 1'b1;
        if (i_prdata[8*b+:5] == 5'(SEQ_X_RRESTORE)) state_seen[2] = 1'b1;
        if (i_prdata[8*b+:5] == 5'(SEQ_R_FAULT)) state_seen[3] = 1'b1;
        if (i_prdata[8*b+:5] == 5'(SEQ_R_LOST)) state_seen[4] = 1'b1;
      end
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================
  // Each point below is one row of the test plan. make coverage reports the
  // hit count of every label from the coverage data.
`ifdef VERILATOR
  logic [N_STEP-1:0] core_step;
  logic [N_STEP-1:0] l2_step;
  always_comb begin
    core_step = '0;
    l2_step   = '0;
    for (int d = 0; d < N_CORE; d++) core_step |= wake_step[d];
    for (int d = DOM_L2_0; d < DOM_LLC; d++) l2_step |= wake_step[d];
  end

  // Wake in every entry step
  cp_core_wake_quiesce :
  cover property (@(posedge i_clk) core_step[STEP_QUIESCE]);
  cp_core_wake_clkgate :
  cover property (@(posedge i_clk) core_step[STEP_CLKGATE]);
  cp_core_wake_wait :
  cover property (@(posedge i_clk) core_step[STEP_WAIT]);
  cp_core_wake_save :
  cover property (@(posedge i_clk) core_step[STEP_SAVE]);
  cp_core_wake_iso :
  cover property (@(posedge i_clk) core_step[STEP_ISO]);
  cp_core_wake_commit :
  cover property (@(posedge i_clk) core_step[STEP_COMMIT]);
  cp_core_wake_swoff :
  cover property (@(posedge i_clk) core_step[STEP_SWOFF]);
  cp_l2_wake_hold :
  cover property (@(posedge i_clk) |l2_hold_wake);
  cp_l2_wake_clkgate :
  cover property (@(posedge i_clk) l2_step[STEP_CLKGATE]);
  cp_l2_wake_wait :
  cover property (@(posedge i_clk) l2_step[STEP_WAIT]);
  cp_l2_wake_flush :
  cover property (@(posedge i_clk) l2_step[STEP_FLUSH]);
  cp_l2_wake_flush_late :
  cover property (@(posedge i_clk) l2_step[STEP_FLUSH_LATE]);
  cp_l2_wake_save :
  cover property (@(posedge i_clk) l2_step[STEP_SAVE]);
  cp_l2_wake_iso :
  cover property (@(posedge i_clk) l2_step[STEP_ISO]);
  cp_l2_wake_commit :
  cover property (@(posedge i_clk) l2_step[STEP_COMMIT]);
  cp_l2_wake_swoff :
  cover property (@(posedge i_clk) l2_step[STEP_SWOFF]);

  // All 16 cores woken in one cycle, staged by the rush budget
  cp_wake16_start :
  cover property (@(posedge i_clk) wake16_start);
  cp_wake16_staged_done :
  cover property (@(posedge i_clk) wake16_done && wake16_cycles_r > 8'd1);

  // P-state request in the middle of a flush
  cp_pstate_own_cluster_flush :
  cover property (@(posedge i_clk) |pstate_change);
  cp_pstate_uncore_flush :
  cover property (@(posedge i_clk) pll_change[PLL_UNCORE] && |i_l2_flush_req);

  // Thermal trip during package entry
  cp_trip_pkg_entry :
  cover property (@(posedge i_clk) pkg_trip);

  // Policy change during an idle event
  cp_policy_mode_idle :
  cover property (@(posedge i_clk) |(mode_change & cluster_idle));
  cp_policy_param_idle :
  cover property (@(posedge i_clk) apb_wr && apb_addr > A_POLICY_MODE && apb_addr <= A_POLICY_LAST
                  && |cluster_idle);

  // Predictor modes
  cp_mode0_idle_end :
  cover property (@(posedge i_clk) mode_idle_end[0]);
  cp_mode1_idle_end :
  cover property (@(posedge i_clk) mode_idle_end[1]);
  cp_mode2_idle_end :
  cover property (@(posedge i_clk) mode_idle_end[2]);
  cp_mode3_idle_end :
  cover property (@(posedge i_clk) mode_idle_end[3]);
  cp_mode4_idle_end :
  cover property (@(posedge i_clk) mode_idle_end[4]);
  cp_mode5_idle_end :
  cover property (@(posedge i_clk) mode_idle_end[5]);
  cp_mode1_core_gated :
  cover property (@(posedge i_clk) mode_gated[1]);
  cp_mode2_core_gated :
  cover property (@(posedge i_clk) mode_gated[2]);
  cp_mode3_core_gated :
  cover property (@(posedge i_clk) mode_gated[3]);
  cp_mode4_core_gated :
  cover property (@(posedge i_clk) mode_gated[4]);
  cp_mode5_core_gated :
  cover property (@(posedge i_clk) mode_gated[5]);

  // PLL enable and update that time out without a lock
  cp_pll_enable_timeout :
  cover property (@(posedge i_clk) |enable_timed_out);
  cp_pll_update_timeout :
  cover property (@(posedge i_clk) |update_timed_out);

  // Event codes read from the log, timeouts among them. Generate loops are
  // not used here, because Verilator merges the points of every iteration.
  cp_log_gated :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(1));
  cp_log_running :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(2));
  cp_log_abort :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(3));
  cp_log_to_quiesce :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(4));
  cp_log_to_flush :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(5));
  cp_log_to_flush_done_held :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(5)
                  && (i_l2_flush_done & ~i_l2_flush_req) != '0);
  cp_log_to_save :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(6));
  cp_log_to_switch :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(7));
  cp_log_to_restore :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(8));
  cp_log_to_ready :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(9));
  cp_log_to_rail :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(10));
  cp_log_to_pll :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(11));
  cp_log_therm_trip :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(12));
  cp_log_aon_reset :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(13));
  cp_log_pkg_sleep :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(14));
  cp_log_pkg_wake :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(15));
  cp_log_therm_limit :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(16));
  cp_log_cap_sat :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(17));
  cp_log_sensor_stale :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(18));
  cp_log_pkg_refused :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(19));
  cp_log_flush_err :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(20));
  cp_log_sensor_lost :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(21));

  // Flush done already high at the request
  cp_flush_err_done_held :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(20)
                  && (i_l2_flush_done & ~i_l2_flush_req) != '0);

  // Rails that lost every sensor
  cp_sensor_lost_stepped :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(21) && log_arg < N_RAIL
                  && stepped_r[log_arg]);
  cp_sensor_lost_unmapped :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(21) && log_arg < N_RAIL
                  && !mapped[log_arg]);
  cp_sensor_lost_cap_on :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(21) && cap_en_r);
  cp_therm_lost_read :
  cover property (@(posedge i_clk) lost_read);
  cp_therm_lost_cleared :
  cover property (@(posedge i_clk) lost_cleared);
  cp_therm_failsafe_written :
  cover property (@(posedge i_clk) failsafe_write);

  // Package wake sources
  cp_pkg_wake_irq :
  cover property (@(posedge i_clk) sleep_wake && sleep_src[0]);
  cp_pkg_wake_dev :
  cover property (@(posedge i_clk) sleep_wake && sleep_src[1]);
  cp_pkg_wake_ext :
  cover property (@(posedge i_clk) sleep_wake && sleep_src[2]);
  cp_pkg_wake_apb :
  cover property (@(posedge i_clk) sleep_wake && sleep_src[3]);
  cp_pkg_wake_ctl_reset :
  cover property (@(posedge i_clk) sleep_wake && sleep_src[4]);
  cp_pkg_wake_aon_reset :
  cover property (@(posedge i_clk) sleep_wake && sleep_src[5]);
  cp_pkg_wake_deadline :
  cover property (@(posedge i_clk) sleep_wake && sleep_src == '0);

  // PLLs after a package wake: the NPU PLL still off 256 cycles after the
  // uncore PLL locked, and a PLL enabled later than that
  cp_pkg_wake_npu_pll_off :
  cover property (@(posedge i_clk) unc_lock_age_r == 9'd255 && !i_pll_en[PLL_NPU]);
  cp_pkg_wake_pll_late_en :
  cover property (@(posedge i_clk) unc_lock_age_r == 9'd256 && |(~pll_en_q & i_pll_en));

  // L2 waiting in N_ISO for its cores with its clock stopped
  cp_l2_iso_wait_clock_off :
  cover property (@(posedge i_clk) l2_parked);

  // Cluster event of a released L2 over four cores that are off, and a
  // cluster event ended by DOM_ON of its L2
  cp_cluster_l2_alone_start :
  cover property (@(posedge i_clk) |(l2_alone & ~l2_alone_q & ~cluster_event_r));
  cp_cluster_l2_on_end :
  cover property (@(posedge i_clk) |(l2_on_write & cluster_event_r));

  // Timeout events naming a rail or PLL other than 0, and the last of each
  cp_log_to_rail_arg_nonzero :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(10) && log_arg != '0);
  cp_log_to_rail_arg_last :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(10)
                  && log_arg == EVT_ARG_W'(N_RAIL - 1));
  cp_log_to_pll_arg_nonzero :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(11) && log_arg != '0);
  cp_log_to_pll_arg_last :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(11)
                  && log_arg == EVT_ARG_W'(N_PLL - 1));

  // Entry with every PLL already disabled
  cp_pkg_entry_rails_only :
  cover property (@(posedge i_clk) pkg_entry && pll_en_q == '0 && i_pll_en == '0);

  // Package refusals
  cp_pkg_refuse_wake :
  cover property (@(posedge i_clk) pkg_refused && pkg_wake_seen_r);
  cp_pkg_refuse_apb :
  cover property (@(posedge i_clk) pkg_refused && !pkg_wake_seen_r && pkg_psel_seen_r);
  cp_pkg_refuse_aon_reset :
  cover property (@(posedge i_clk) pkg_refused && pkg_aon_seen_r);
  cp_pkg_refuse_no_pin :
  cover property (@(posedge i_clk) pkg_refused && !pkg_wake_seen_r && !pkg_psel_seen_r
                  && !pkg_aon_seen_r);

  // Resets alone, in mid-traffic, and an access in the first cycles after
  cp_rst_ctl_alone :
  cover property (@(posedge i_clk) ctl_fall && i_ref_rst_n);
  cp_rst_aon_alone :
  cover property (@(posedge i_clk) aon_fall && i_rst_n);
  cp_rst_both :
  cover property (@(posedge i_clk) (ctl_fall || aon_fall) && !i_rst_n && !i_ref_rst_n);
  cp_rst_ctl_apb :
  cover property (@(posedge i_clk) ctl_fall && i_ref_rst_n && i_psel);
  cp_rst_ctl_seq_handshake :
  cover property (@(posedge i_clk) ctl_fall && i_ref_rst_n && seq_busy);
  cp_rst_ctl_dvfs_handshake :
  cover property (@(posedge i_clk) ctl_fall && i_ref_rst_n && dvfs_busy);
  cp_rst_ctl_pkg_sleep :
  cover property (@(posedge i_clk) ctl_fall && i_ref_rst_n && !i_clk_req);
  cp_rst_aon_pkg_sleep :
  cover property (@(posedge i_clk) aon_fall && i_rst_n && !i_clk_req);
  cp_rst_aon_pkg_entry :
  cover property (@(posedge i_clk) aon_fall && i_rst_n && pkg_open_r);
  cp_rst_aon_traffic :
  cover property (@(posedge i_clk) aon_fall && i_rst_n && (i_psel || seq_busy || dvfs_busy));
  cp_rst_ctl_first_access :
  cover property (@(posedge i_clk) i_psel && i_rst_n && (!ctl_rst_q || !ctl_rst_qq));
  cp_rst_aon_first_access :
  cover property (@(posedge i_clk) i_psel && i_ref_rst_n && i_rst_n
                  && (!aon_rst_q || !aon_rst_qq));

  // Retention steps, aborts, promotion, faults and cluster sequence ends.
  // Cores and L2s are separate points; the DOM_STATE points count any
  // domain.
  cp_state_n_retain :
  cover property (@(posedge i_clk) state_seen[0]);
  cp_state_ret :
  cover property (@(posedge i_clk) state_seen[1]);
  cp_state_x_rrestore :
  cover property (@(posedge i_clk) state_seen[2]);
  cp_state_r_fault :
  cover property (@(posedge i_clk) state_seen[3]);
  cp_state_r_lost :
  cover property (@(posedge i_clk) state_seen[4]);
  cp_core_ret_reached :
  cover property (@(posedge i_clk) |r_in_ret[N_CORE-1:0]);
  cp_l2_ret_reached :
  cover property (@(posedge i_clk) |r_in_ret[N_RET-1:N_CORE]);
  cp_core_ret_restore :
  cover property (@(posedge i_clk) |r_restore[N_CORE-1:0]);
  cp_l2_ret_restore :
  cover property (@(posedge i_clk) |r_restore[N_RET-1:N_CORE]);
  cp_core_ret_wake_retain :
  cover property (@(posedge i_clk) |r_withdraw[N_CORE-1:0]);
  cp_l2_ret_wake_retain :
  cover property (@(posedge i_clk) |r_withdraw[N_RET-1:N_CORE]);
  cp_core_ret_wake_retain_ack :
  cover property (@(posedge i_clk) |r_abort_ack[N_CORE-1:0]);
  cp_l2_ret_wake_retain_ack :
  cover property (@(posedge i_clk) |r_abort_ack[N_RET-1:N_CORE]);
  cp_core_ret_wake_iso :
  cover property (@(posedge i_clk) |r_abort_iso[N_CORE-1:0]);
  cp_l2_ret_wake_iso :
  cover property (@(posedge i_clk) |r_abort_iso[N_RET-1:N_CORE]);
  cp_core_ret_wake_commit :
  cover property (@(posedge i_clk) |r_abort_commit[N_CORE-1:0]);
  cp_l2_ret_wake_commit :
  cover property (@(posedge i_clk) |r_abort_commit[N_RET-1:N_CORE]);
  cp_core_ret_wake_swoff :
  cover property (@(posedge i_clk) |r_abort_swoff[N_CORE-1:0]);
  cp_l2_ret_wake_swoff :
  cover property (@(posedge i_clk) |r_abort_swoff[N_RET-1:N_CORE]);
  cp_core_promo_start :
  cover property (@(posedge i_clk) |r_promo_start[N_CORE-1:0]);
  cp_core_promo_off :
  cover property (@(posedge i_clk) |r_promo_off[N_CORE-1:0]);
  cp_core_promo_wake_power_up :
  cover property (@(posedge i_clk) |r_promo_wake_up[N_CORE-1:0]);
  cp_core_promo_wake_off_part :
  cover property (@(posedge i_clk) |r_promo_wake_off[N_CORE-1:0]);
  cp_l2_promo_off :
  cover property (@(posedge i_clk) |r_promo_off[N_RET-1:N_CORE]);
  cp_ret_late_ack :
  cover property (@(posedge i_clk) |r_late_ack);
  cp_ret_lost_in_ret :
  cover property (@(posedge i_clk) |r_lost_ret);
  cp_ret_lost_in_iso :
  cover property (@(posedge i_clk) |r_lost_iso);
  cp_ret_lost_in_xseg :
  cover property (@(posedge i_clk) |r_lost_xseg);
  cp_log_to_retain :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(22));
  cp_log_to_rrestore :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(23));
  cp_log_ret_lost :
  cover property (@(posedge i_clk) log_valid && log_code == EVT_CODE_W'(24));
  cp_cluster_seq_flush :
  cover property (@(posedge i_clk) |r_seq_flush[N_RET-1:N_CORE]);
  cp_cluster_seq_off :
  cover property (@(posedge i_clk) |r_promo_off[N_RET-1:N_CORE]);
  cp_cluster_seq_wake :
  cover property (@(posedge i_clk) |r_promo_wake_up[N_RET-1:N_CORE]
                  || |r_promo_wake_off[N_RET-1:N_CORE]);
  cp_cluster_seq_stop :
  cover property (@(posedge i_clk) |r_seq_stop[N_RET-1:N_CORE]);
`endif

endmodule
