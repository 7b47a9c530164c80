// =============================================================================
// tb_top.sv : top-level testbench harness and test dispatch
// =============================================================================

module tb_top;
  import pnc_pkg::*;
  import pnc_model_seq_pkg::*;
  import pnc_model_dec_pkg::*;

  // ===========================================================================
  // Clocks
  // ===========================================================================
  // The control clock is 480 MHz (2084 ps). The reference clock period is
  // 1.37 control periods instead of 20, so a tick lasts about 33 control
  // cycles instead of 480; the time base allows down to 4 control cycles
  // per 24 reference cycles. The ratio is not rational with a small
  // denominator, so the two clocks stay asynchronous and their phase drifts.
  localparam int CLK_HALF = 1042;
  localparam int REF_HALF_DEFAULT = 1429;

  // The SoC clock controller gates i_clk during package sleep; clk_free is
  // the same clock ungated, which the APB master runs on.
  int   ref_half;
  logic clk_free;
  logic clk_gate;
  logic i_clk;
  logic i_ref_clk;
  logic clk_run;
  logic clk_stop_en;

  initial begin
    clk_free = 1'b0;
    clk_gate = 1'b1;
    i_clk    = 1'b0;
    forever begin
      #(CLK_HALF);
      clk_free = ~clk_free;
      if (!clk_free) clk_gate = (clk_run !== 1'b0);
      i_clk = clk_free & clk_gate;
    end
  end

  initial begin
    i_ref_clk = 1'b0;
    if (!$value$plusargs("REF_HALF=%d", ref_half)) ref_half = REF_HALF_DEFAULT;
    #(ref_half / 3);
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
  logic [     N_RET-1:0]              o_dom_ret_req;
  logic [     N_RET-1:0]              i_dom_ret_ack;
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

  // ===========================================================================
  // Model settings
  // ===========================================================================
  // Each array below sets one knob of one model; tests change them at run
  // time and harness_defaults() restores them.
  logic [    N_CORE-1:0]              core_wfi;
  logic [          15:0]              core_qdelay           [   N_CORE];
  logic [          15:0]              core_wake_delay       [   N_CORE];
  logic [           7:0]              core_act_rate         [   N_CORE];
  logic [ N_CLUSTER-1:0]              l2_dirty_en;
  logic [          15:0]              l2_dirty_lines        [N_CLUSTER];
  logic [          15:0]              l2_dirty_cycles       [N_CLUSTER];
  logic [   DIRTY_W-1:0]              l2_dirty_max          [N_CLUSTER];
  logic [          15:0]              l2_flush_lines        [N_CLUSTER];
  logic [          15:0]              l2_flush_cycles       [N_CLUSTER];
  pnc_bfm_pkg::done_mode_e            l2_done_mode          [N_CLUSTER];
  logic [          15:0]              l2_done_after         [N_CLUSTER];
  logic [     N_SEG-1:0][       15:0] dom_on_delay          [    N_DOM];
  logic [     N_SEG-1:0][       15:0] dom_off_delay         [    N_DOM];
  logic [     N_SEG-1:0]              dom_stuck_on          [    N_DOM];
  logic [     N_SEG-1:0]              dom_stuck_off         [    N_DOM];
  logic [          15:0]              dom_save_delay        [    N_DOM];
  logic [          15:0]              dom_restore_delay     [    N_DOM];
  logic [          15:0]              dom_release_delay     [    N_DOM];
  logic [     N_DOM-1:0]              dom_save_stuck;
  logic [     N_DOM-1:0]              dom_restore_stuck;
  logic [          15:0]              dom_ret_delay         [    N_DOM];
  logic [          15:0]              dom_ret_rel_delay     [    N_DOM];
  logic [     N_DOM-1:0]              dom_ret_stuck_low;
  logic [     N_DOM-1:0]              dom_ret_stuck_high;
  logic [          15:0]              dom_ret_drop_after    [    N_DOM];
  logic [     N_DOM-1:0]              dom_ret_drop;
  logic [     N_DOM-1:0]              dom_ret_take_late;
  logic                               promo_chk_off;
  logic [     VID_W-1:0]              rail_boot_vid         [   N_RAIL];
  logic [          15:0]              rail_slew             [   N_RAIL];
  logic [          15:0]              rail_settle           [   N_RAIL];
  logic [    N_RAIL-1:0]              rail_stuck;
  logic [    N_RAIL-1:0]              rail_withhold;
  logic [          15:0]              pll_lock_cycles       [    N_PLL];
  logic [     N_PLL-1:0]              pll_stuck;
  logic [     N_PLL-1:0]              pll_withhold;
  logic [          15:0]              sensor_period         [ N_SENSOR];
  logic [    TEMP_W-1:0]              sensor_target         [ N_SENSOR];
  logic [    TEMP_W-1:0]              sensor_step           [ N_SENSOR];
  logic [     N_DOM-1:0][N_CLASS-1:0] uncore_activity;
  int                                 wake_bound            [    N_DOM];
  logic [     N_DOM-1:0]              wake_chk_mask;
  int                                 ccu_start_delay;
  int                                 ccu_stop_delay;
  logic                               seqmon_en;
  logic                               dec_chk_en;
  logic                               llc_follow_on;
  int                                 cyc;

  // ===========================================================================
  // Model status
  // ===========================================================================
  logic [    N_CORE-1:0]              core_awake;
  logic [    N_CORE-1:0]              core_executing;
  logic [    N_CORE-1:0][       31:0] core_wakes;
  logic [     N_DOM-1:0]              dom_pg;
  logic [     N_DOM-1:0]              dom_off;
  logic [     N_DOM-1:0]              dom_saved;
  logic [     N_DOM-1:0]              dom_unsaved;
  logic [     N_DOM-1:0]              dom_need_restore;
  logic [     N_DOM-1:0]              dom_state_lost;
  logic [     N_DOM-1:0][       15:0] dom_err_lost;
  logic [     N_DOM-1:0][       15:0] dom_err_exposed;
  logic [     N_DOM-1:0][       15:0] dom_saves;
  logic [     N_DOM-1:0][       15:0] dom_restores;
  logic [     N_DOM-1:0]              dom_ret_held;
  logic [     N_DOM-1:0][       15:0] dom_ret_captures;
  logic [     N_DOM-1:0][       15:0] dom_ret_puts;
  logic [     N_DOM-1:0][       15:0] dom_ret_drops;
  logic [     N_DOM-1:0][       15:0] dom_err_ret_order;
  logic [     N_DOM-1:0][       15:0] dom_err_token;
  logic [     N_DOM-1:0][       15:0] dom_token_checks;
  logic [    N_RAIL-1:0][  VID_W-1:0] rail_vout;
  logic [    N_RAIL-1:0][       15:0] rail_moves;
  logic [     N_PLL-1:0][ FREQ_W-1:0] pll_freq_out;
  logic [     N_PLL-1:0][       15:0] pll_relocks;
  logic [    N_CORE-1:0]              core_busy;
  logic [    N_CORE-1:0][       15:0] core_resp_last;
  logic [     N_DOM-1:0][  N_SEG-1:0] dom_seg_busy;
  logic [     N_DOM-1:0]              dom_save_busy;
  logic [     N_DOM-1:0]              dom_restore_busy;
  logic [     N_DOM-1:0][       15:0] dom_on_resp_last;
  logic [     N_DOM-1:0][       15:0] dom_restore_resp_last;
  logic [    N_RAIL-1:0]              rail_busy;
  logic [    N_RAIL-1:0]              rail_withheld;
  logic [    N_RAIL-1:0][       15:0] rail_resp_last;
  logic [     N_PLL-1:0]              pll_busy;
  logic [     N_PLL-1:0]              pll_withheld;
  logic [     N_PLL-1:0][       15:0] pll_resp_last;
  logic                               bfm_rand_en;
  logic [          31:0]              bfm_seed;
  logic                               chk_en;
  logic                               aon_chk_en;

  // ===========================================================================
  // Design, core, domain, regulator and PLL models
  // ===========================================================================
  pnc_harness u_harness (.*);

  // ===========================================================================
  // L2 models
  // ===========================================================================
  logic [N_CLUSTER-1:0][DIRTY_W-1:0] l2_dirty;
  logic [N_CLUSTER-1:0][       31:0] l2_flushed;
  logic [N_CLUSTER-1:0]              l2_aborted;
  logic [N_CLUSTER-1:0]              l2_busy;
  logic                              l2_pll_gate;
  logic                              l2_dirty_by_cores;
  logic [N_CLUSTER-1:0]              l2_done_fault;

  always_comb
    for (int l = 0; l < N_CLUSTER; l++)
      l2_done_fault[l] = (l2_done_mode[l] != pnc_bfm_pkg::DONE_NORMAL);

  for (genvar l = 0; l < N_CLUSTER; l++) begin : g_l2
    pnc_l2_bfm #(
        .ID(l)
    ) u_l2 (
        .i_clk         (i_clk),
        .i_cold_rst_n  (i_rst_n),
        .i_clk_en      (o_dom_clk_en[DOM_L2_0+l] && (!l2_pll_gate || i_pll_lock[PLL_CL0+l])),
        .i_rst_n       (o_dom_rst_n[DOM_L2_0+l]),
        .i_iso         (o_dom_iso[DOM_L2_0+l]),
        .i_pwr_good    (dom_pg[DOM_L2_0+l]),
        .i_ret_hold    (dom_ret_held[DOM_L2_0+l]),
        .o_dirty_gray  (i_l2_dirty_gray[l]),
        .i_flush_req   (o_l2_flush_req[l]),
        .i_flush_abort (o_l2_flush_abort[l]),
        .o_flush_done  (i_l2_flush_done[l]),
        .i_dirty_en    (l2_dirty_en[l] && (!l2_dirty_by_cores || core_executing[4*l+:4] != '0)),
        .i_dirty_lines (l2_dirty_lines[l]),
        .i_dirty_cycles(l2_dirty_cycles[l]),
        .i_dirty_max   (l2_dirty_max[l]),
        .i_flush_lines (l2_flush_lines[l]),
        .i_flush_cycles(l2_flush_cycles[l]),
        .i_rand_en     (bfm_rand_en),
        .i_seed        (bfm_seed),
        .i_done_mode   (l2_done_mode[l]),
        .i_done_after  (l2_done_after[l]),
        .o_dirty       (l2_dirty[l]),
        .o_flushed     (l2_flushed[l]),
        .o_aborted     (l2_aborted[l]),
        .o_busy        (l2_busy[l])
    );
  end

  // ===========================================================================
  // Sensors
  // ===========================================================================
  for (genvar s = 0; s < N_SENSOR; s++) begin : g_sensor
    pnc_sensor_bfm #(
        .ID(s)
    ) u_sensor (
        .i_clk   (i_clk),
        .i_por_n (por_n),
        .o_temp  (i_sensor_temp[s]),
        .o_valid (i_sensor_valid[s]),
        .i_period(sensor_period[s]),
        .i_target(sensor_target[s]),
        .i_step  (sensor_step[s])
    );
  end

  // ===========================================================================
  // APB master
  // ===========================================================================
  pnc_apb_bfm u_apb (
      .i_clk    (clk_free),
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
  // Energy meter of the decision-quality model
  // ===========================================================================
  logic qmeter_en;

  initial qmeter_en = 1'b0;

  pnc_qual_meter u_qmeter (
      .i_clk         (clk_free),
      .i_en          (qmeter_en),
      .i_seg_en      (o_dom_seg_en[N_CORE+N_CLUSTER-1:0]),
      .i_clk_en      (o_dom_clk_en[N_CORE+N_CLUSTER-1:0]),
      .i_line_flushed('0)
  );

  // ===========================================================================
  // Test plan cover points
  // ===========================================================================
  // Collected by make coverage, so built in Verilator only
`ifdef VERILATOR
  pnc_cover u_cover (
      .i_clk             (clk_free),
      .i_por_n           (por_n),
      .i_rst_n           (i_rst_n),
      .i_ref_rst_n       (i_ref_rst_n),
      .i_psel            (i_psel),
      .i_penable         (i_penable),
      .i_pwrite          (i_pwrite),
      .i_paddr           (i_paddr),
      .i_pwdata          (i_pwdata),
      .i_pstrb           (i_pstrb),
      .i_prdata          (o_prdata),
      .i_pready          (o_pready),
      .i_pslverr         (o_pslverr),
      .i_core_idle       (i_core_idle),
      .i_core_quiesce_req(o_core_quiesce_req),
      .i_core_quiesce_ack(i_core_quiesce_ack),
      .i_l2_flush_req    (o_l2_flush_req),
      .i_l2_flush_abort  (o_l2_flush_abort),
      .i_l2_flush_done   (i_l2_flush_done),
      .i_dom_clk_en      (o_dom_clk_en),
      .i_dom_iso         (o_dom_iso),
      .i_dom_rst_n       (o_dom_rst_n),
      .i_dom_save_req    (o_dom_save_req),
      .i_dom_save_ack    (i_dom_save_ack),
      .i_dom_restore_req (o_dom_restore_req),
      .i_dom_restore_ack (i_dom_restore_ack),
      .i_dom_ret_req     (o_dom_ret_req),
      .i_dom_ret_ack     (i_dom_ret_ack),
      .i_dom_seg_en      (o_dom_seg_en),
      .i_dom_seg_ack     (i_dom_seg_ack),
      .i_rail_vid        (o_rail_vid),
      .i_rail_req        (o_rail_req),
      .i_pll_update      (o_pll_update),
      .i_pll_en          (o_pll_en),
      .i_pll_lock        (i_pll_lock),
      .i_thermal_trip    (o_thermal_trip),
      .i_clk_req         (o_clk_req),
      .i_core_irq        (i_core_irq),
      .i_dev_wake        (i_dev_wake),
      .i_ext_wake        (i_ext_wake)
  );
`endif

  // ===========================================================================
  // APB trace
  // ===========================================================================
  // +APB_TRACE=n prints the APB pins in every cycle with PSEL high, n lines.
  int apb_trace_left;

  initial if (!$value$plusargs("APB_TRACE=%d", apb_trace_left)) apb_trace_left = 0;

  always @(posedge i_clk) begin
    if (apb_trace_left > 0 && (i_psel || o_pready)) begin
      apb_trace_left <= apb_trace_left - 1;
      $display("%0t APB rst %b sel %b en %b wr %b addr %03x prot %b ready %b err %b rdata %08x",
               $time, i_rst_n, i_psel, i_penable, i_pwrite, i_paddr, i_pprot, o_pready, o_pslverr,
               o_prdata);
    end
  end

  // ===========================================================================
  // Step trace
  // ===========================================================================
  // +SEQ_TRACE=d prints every pin step of domain d and of its children, and
  // every change of d's state and wake and of its cluster's flush signals.
  int         seq_trace;
  logic [9:0] seq_trace_sig;
  logic [9:0] seq_trace_sig_q;

  initial if (!$value$plusargs("SEQ_TRACE=%d", seq_trace)) seq_trace = -1;

  // The trace reads signals inside the design, which the netlist lacks.
`ifndef GLS
  always @(posedge i_clk) begin
    int cluster;
    #1;
    if (seq_trace >= 0) begin
      cluster = dom_cluster(seq_trace);
      seq_trace_sig = {
        5'(u_harness.u_dut.dom_state[seq_trace]),
        u_harness.u_dut.dom_wake[seq_trace],
        u_harness.u_dut.flush_go[cluster],
        u_harness.u_dut.flush_busy[cluster],
        u_harness.u_dut.flush_done[cluster],
        u_harness.u_dut.l2_flush_done_s[cluster]
      };
      if (seq_trace_sig !== seq_trace_sig_q)
        $display("%0t STATE [cycle %0d] dom %0d state %0d wake %b go %b busy %b done %b done_s %b",
                 $time, cyc, seq_trace, seq_trace_sig[9:5], seq_trace_sig[4], seq_trace_sig[3],
                 seq_trace_sig[2], seq_trace_sig[1], seq_trace_sig[0]);
      seq_trace_sig_q = seq_trace_sig;
    end
  end
`endif

  // ===========================================================================
  // SoC clock controller
  // ===========================================================================
  // Ready follows the request after a few reference cycles. When ready has
  // fallen the control clock stops (unless +CLK_STOP=0), and it starts again
  // before ready rises. CCU_LATE drops ready ccu_stop_delay cycles after the
  // request falls, and CCU_NEVER keeps ready high and the clock running. A
  // request that rises again before ready falls ends the stop, unless
  // ccu_commit_lag is set in CCU_LATE: the stop has then begun, and ready
  // still falls that many reference edges after the request rose.
  localparam int CCU_NORMAL = 0;
  localparam int CCU_LATE = 1;
  localparam int CCU_NEVER = 2;

  int   ccu_cnt;
  int   ccu_mode;
  int   ccu_commit_lag;
  int   ccu_commit_cnt;
  int   ccu_sleeps;
  int   ccu_rand_state;
  logic ccu_rand_en;
  logic ccu_stopping;
  logic ccu_req_q;

  // Per-sleep draw of the mode and delays. The draw has a seed of its own,
  // so the main random stream of a test does not move.
  task automatic ccu_draw();
    int r;
    r = $random(ccu_rand_state) & 32'h7FFF_FFFF;
    ccu_commit_lag = 0;
    ccu_stop_delay = 2;
    case (r % 8)
      0, 1, 2: ccu_mode = CCU_NORMAL;
      3, 4: begin
        ccu_mode       = CCU_LATE;
        ccu_stop_delay = 3 + (r / 8) % 400;
      end
      5: begin
        ccu_mode       = CCU_LATE;
        ccu_stop_delay = 3 + (r / 8) % 400;
        ccu_commit_lag = 1 + (r / 4096) % 7;
      end
      default: ccu_mode = CCU_NEVER;
    endcase
  endtask

  always @(posedge i_ref_clk) begin
    if (!por_n) begin
      clk_run        <= 1'b1;
      i_clk_ready    <= 1'b0;
      ccu_cnt        <= 0;
      ccu_commit_cnt <= 0;
      ccu_stopping   <= 1'b0;
      ccu_sleeps     <= 0;
      ccu_req_q      <= 1'b1;
    end else begin
      ccu_req_q <= (o_clk_req !== 1'b0);
      if (ccu_req_q && o_clk_req === 1'b0) begin
        ccu_sleeps <= ccu_sleeps + 1;
        if (ccu_rand_en) ccu_draw();
      end
      if (o_clk_req === 1'b1 && i_clk_ready && ccu_stopping && ccu_commit_lag > 0) begin
        if (ccu_commit_cnt + 1 >= ccu_commit_lag) begin
          i_clk_ready    <= 1'b0;
          clk_run        <= !clk_stop_en;
          ccu_stopping   <= 1'b0;
          ccu_commit_cnt <= 0;
        end else begin
          ccu_commit_cnt <= ccu_commit_cnt + 1;
        end
        ccu_cnt <= 0;
      end else if (o_clk_req === 1'b1 && !i_clk_ready) begin
        clk_run      <= 1'b1;
        ccu_stopping <= 1'b0;
        if (ccu_cnt >= ccu_start_delay) begin
          i_clk_ready <= 1'b1;
          ccu_cnt     <= 0;
        end else begin
          ccu_cnt <= ccu_cnt + 1;
        end
      end else if (o_clk_req === 1'b0 && i_clk_ready && ccu_mode != CCU_NEVER) begin
        ccu_stopping   <= (ccu_mode == CCU_LATE);
        ccu_commit_cnt <= 0;
        if (ccu_cnt >= ccu_stop_delay) begin
          i_clk_ready  <= 1'b0;
          clk_run      <= !clk_stop_en;
          ccu_stopping <= 1'b0;
          ccu_cnt      <= 0;
        end else begin
          ccu_cnt <= ccu_cnt + 1;
        end
      end else begin
        ccu_cnt      <= 0;
        ccu_stopping <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Checker enables
  // ===========================================================================
  // Invariants that the control reset suspends are checked again once the
  // reset pin has been high for 8 cycles and no switch is still opening.
  function automatic logic [N_SEG-1:0] seg_mask(input int d);
    return N_SEG'((1 << dom_segs(d)) - 1);
  endfunction

  int   settle_cnt;
  int   aon_settle_cnt;
  logic off_pending;

  always @* begin
    off_pending = 1'b0;
    for (int d = 0; d < N_DOM; d++) begin
      if ((seg_mask(d) & ~o_dom_seg_en[d] & i_dom_seg_ack[d]) != '0) off_pending = 1'b1;
    end
  end

  always @(posedge i_clk) begin
    if (!por_n || !i_rst_n) begin
      chk_en     <= 1'b0;
      settle_cnt <= 0;
    end else if (!chk_en) begin
      if (settle_cnt < 8) settle_cnt <= settle_cnt + 1;
      else if (!off_pending) chk_en <= 1'b1;
    end
  end

  always @(posedge i_ref_clk) begin
    if (!por_n || !i_ref_rst_n) begin
      aon_chk_en     <= 1'b0;
      aon_settle_cnt <= 0;
    end else if (!aon_chk_en) begin
      if (aon_settle_cnt < 8) aon_settle_cnt <= aon_settle_cnt + 1;
      else aon_chk_en <= 1'b1;
    end
  end

  // ===========================================================================
  // P-state table and policy shadow
  // ===========================================================================
  // Firmware writes to the P-state table, IO_VID, the regulator and PLL
  // timeouts and the policy registers are taken from the APB pins, so the
  // checkers know every need, limit and mode without reading the block.
  localparam int PSTATE_BASE = 12'h500;
  localparam int DVFS_CTRL_ADDR = 12'h418;
  localparam int TIMEOUT3_ADDR = 12'h1CC;
  localparam int THERM_CTRL_ADDR = 12'h724;
  localparam int SENSOR_MAP0_ADDR = 12'h728;
  localparam int SENSOR_MAP1_ADDR = 12'h72C;
  localparam int SENSOR_CTRL_ADDR = 12'h758;
  localparam int RET_CTRL_ADDR = 12'h300;
  localparam int RET_VID0_ADDR = 12'h314;
  localparam int RET_VID1_ADDR = 12'h318;
  localparam logic [63:0] SENSOR_MAP_RESET = 64'h5544_3332_2211_1000;

  logic [N_PLL*N_PSTATE*FREQ_W-1:0] tbl_word;
  logic [ N_PLL*N_PSTATE*VID_W-1:0] tbl_vid;
  logic [                VID_W-1:0] tbl_io_vid;
  logic [                     15:0] tbl_to_rail;
  logic [                     15:0] tbl_to_pll;
  logic [                     15:0] tbl_stale;
  int                               model_ticks;
  logic [        N_SENSOR-1:0][2:0] tbl_sensor_map;
  logic [                      2:0] tbl_failsafe;
  logic [                     15:0] pol_mode;
  logic [                     15:0] pol_fixed;
  int                               pol_write_cyc;
  logic [           N_BE_KIND-1:0] tbl_ret_en;
  logic [   N_RAIL-1:0][VID_W-1:0] tbl_ret_vid;
  logic [               FREQ_W-1:0] tbl_word_u    [N_PLL][N_PSTATE];
  logic [                VID_W-1:0] tbl_vid_u     [N_PLL][N_PSTATE];

  always @(posedge clk_free) begin
    int a;
    int p;
    int e;
    if (!i_rst_n) begin
      for (int k = 0; k < N_PLL; k++) begin
        for (int j = 0; j < N_PSTATE; j++) begin
          tbl_word_u[k][j] <= FREQ_W'(12'h080 * (j + 1));
          tbl_vid_u[k][j]  <= VID_W'(8'h30 + 8 * j);
        end
      end
      tbl_io_vid    <= 8'h40;
      tbl_to_rail   <= 16'h1000;
      tbl_to_pll    <= 16'h0800;
      tbl_stale     <= 16'h0100;
      tbl_failsafe  <= 3'd0;
      for (int s = 0; s < N_SENSOR; s++) tbl_sensor_map[s] <= SENSOR_MAP_RESET[4*s+:3];
      pol_mode      <= 16'h2222;
      pol_fixed     <= 16'h0040;
      pol_write_cyc <= cyc;
      tbl_ret_en    <= '0;
      for (int r = 0; r < N_RAIL; r++) tbl_ret_vid[r] <= 8'h30;
    end else if (i_psel && i_penable && o_pready && i_pwrite && !o_pslverr) begin
      a = int'(i_paddr);
      p = (a - PSTATE_BASE) / 32;
      e = (a % 32) / 4;
      if (a >= PSTATE_BASE && a < PSTATE_BASE + 32 * N_PLL) begin
        tbl_word_u[p][e] <= {
          i_pstrb[1] ? i_pwdata[11:8] : tbl_word_u[p][e][11:8],
          i_pstrb[0] ? i_pwdata[7:0] : tbl_word_u[p][e][7:0]
        };
        if (i_pstrb[2]) tbl_vid_u[p][e] <= i_pwdata[23:16];
      end
      if (a == DVFS_CTRL_ADDR && i_pstrb[0]) tbl_io_vid <= i_pwdata[7:0];
      if (a == TIMEOUT3_ADDR) begin
        if (i_pstrb[0]) tbl_to_rail[7:0] <= i_pwdata[7:0];
        if (i_pstrb[1]) tbl_to_rail[15:8] <= i_pwdata[15:8];
        if (i_pstrb[2]) tbl_to_pll[7:0] <= i_pwdata[23:16];
        if (i_pstrb[3]) tbl_to_pll[15:8] <= i_pwdata[31:24];
      end
      if (a == SENSOR_CTRL_ADDR) begin
        if (i_pstrb[0]) tbl_stale[7:0] <= i_pwdata[7:0];
        if (i_pstrb[1]) tbl_stale[15:8] <= i_pwdata[15:8];
      end
      if (a == THERM_CTRL_ADDR && i_pstrb[1]) tbl_failsafe <= i_pwdata[14:12];
      for (int s = 0; s < N_SENSOR; s++) begin
        if (a == ((s < 8) ? SENSOR_MAP0_ADDR : SENSOR_MAP1_ADDR) && i_pstrb[(s%8)/2])
          tbl_sensor_map[s] <= i_pwdata[4*(s%8)+:3];
      end
      if (a == 12'h100 || a == 12'h104 || a == 12'h108) pol_write_cyc <= cyc;
      if (a == 12'h100) pol_mode <= i_pwdata[15:0];
      if (a == RET_CTRL_ADDR && i_pstrb[0]) tbl_ret_en <= i_pwdata[1:0];
      for (int r = 0; r < N_RAIL; r++) begin
        if (a == ((r < 4) ? RET_VID0_ADDR : RET_VID1_ADDR) && i_pstrb[r%4])
          tbl_ret_vid[r] <= i_pwdata[8*(r%4)+:8];
      end
      if (a == 12'h108) pol_fixed <= i_pwdata[15:0];
    end
  end

  for (genvar k = 0; k < N_PLL; k++) begin : g_tbl
    for (genvar j = 0; j < N_PSTATE; j++) begin : g_entry
      assign tbl_word[(k*N_PSTATE+j)*FREQ_W+:FREQ_W] = tbl_word_u[k][j];
      assign tbl_vid[(k*N_PSTATE+j)*VID_W+:VID_W]    = tbl_vid_u[k][j];
    end
  end

  // ===========================================================================
  // Invariant checkers
  // ===========================================================================
  pnc_checkers u_chk (
      .i_clk             (i_clk),
      .i_ref_clk         (i_ref_clk),
      .i_bus_clk         (clk_free),
      .i_por_n           (por_n),
      .i_chk_en          (chk_en),
      .i_aon_chk_en      (aon_chk_en),
      .i_dom_clk_en      (o_dom_clk_en),
      .i_dom_iso         (o_dom_iso),
      .i_dom_rst_n       (o_dom_rst_n),
      .i_dom_save_req    (o_dom_save_req),
      .i_dom_save_ack    (i_dom_save_ack),
      .i_dom_restore_req (o_dom_restore_req),
      .i_dom_restore_ack (i_dom_restore_ack),
      .i_dom_ret_req     (o_dom_ret_req),
      .i_dom_ret_ack     (i_dom_ret_ack),
      .i_dom_seg_en      (o_dom_seg_en),
      .i_dom_seg_ack     (i_dom_seg_ack),
      .i_core_quiesce_req(o_core_quiesce_req),
      .i_core_quiesce_ack(i_core_quiesce_ack),
      .i_l2_flush_req    (o_l2_flush_req),
      .i_l2_flush_abort  (o_l2_flush_abort),
      .i_l2_flush_done   (i_l2_flush_done),
      .i_l2_dirty        (l2_dirty),
      .i_ret_held        (dom_ret_held),
      .i_err_ret_order   (dom_err_ret_order),
      .i_err_token       (dom_err_token),
      .i_ret_en          (tbl_ret_en),
      .i_ret_vid         (tbl_ret_vid),
      .i_promo_chk_off   (promo_chk_off),
      .i_l2_done_fault   (l2_done_fault),
      .i_rail_vid        (o_rail_vid),
      .i_rail_req        (o_rail_req),
      .i_rail_ack        (i_rail_ack),
      .i_rail_withheld   (rail_withheld),
      .i_rail_timeout    (tbl_to_rail),
      .i_pll_freq        (o_pll_freq),
      .i_pll_update      (o_pll_update),
      .i_pll_lock        (i_pll_lock),
      .i_pll_withheld    (pll_withheld),
      .i_pll_timeout     (tbl_to_pll),
      .i_clk_req         (o_clk_req),
      .i_clk_ready       (i_clk_ready),
      .i_clk_run         (clk_run),
      .i_psel            (i_psel),
      .i_prdata          (o_prdata),
      .i_pready          (o_pready),
      .i_pslverr         (o_pslverr),
      .i_irq             (o_irq),
      .i_pll_en          (o_pll_en),
      .i_thermal_trip    (o_thermal_trip),
      .i_cluster_throttle(o_cluster_throttle),
      .i_core_irq        (i_core_irq),
      .i_dev_wake        (i_dev_wake),
      .i_ext_wake        (i_ext_wake),
      .i_wake_bound      (wake_bound),
      .i_wake_chk_mask   (wake_chk_mask),
      .i_err_lost        (dom_err_lost),
      .i_err_exposed     (dom_err_exposed),
      .i_rail_vout       (rail_vout),
      .i_pll_freq_out    (pll_freq_out),
      .i_tbl_word        (tbl_word),
      .i_tbl_vid         (tbl_vid),
      .i_io_vid          (tbl_io_vid),
      .i_sensor_valid    (i_sensor_valid),
      .i_ticks           (model_ticks),
      .i_stale_ticks     (tbl_stale),
      .i_sensor_map      (tbl_sensor_map),
      .i_failsafe        (tbl_failsafe)
  );

  // ===========================================================================
  // Reference time base
  // ===========================================================================
  // The harness keeps its own copy of the tick count from the reference clock:
  // after the always-on reset pin rises, ticks land at reference edges
  // 2 + 24k (k >= 1). It is used to count ticks inside a window of cycles.
  // tick_cyc keeps the control cycle of every tick, so that a window of
  // cycles can be turned into the NOW values the control domain shows in it.
  localparam int TICK_HIST = 65536;

  int ref_edges;
  int tick_cyc  [TICK_HIST];

  always @(posedge i_ref_clk) begin
    if (!por_n) begin
      ref_edges   <= 0;
      model_ticks <= 0;
    end else if (!i_ref_rst_n) begin
      ref_edges <= 0;
    end else begin
      ref_edges <= ref_edges + 1;
      if (ref_edges + 1 > 2 && ((ref_edges + 1 - 2) % 24) == 0) begin
        model_ticks                         <= model_ticks + 1;
        tick_cyc[(model_ticks+1)%TICK_HIST] <= cyc;
      end
    end
  end

  // Ticks counted by cycle c when a tick shows lag cycles after its
  // reference edge. NOW takes a new count at the 3rd or 4th control edge
  // after the reference edge, so lags 2 and 5 bracket it with a cycle spare.
  function automatic int ticks_by(input int c, input int lag);
    int n;
    n = model_ticks;
    while (n > 0 && model_ticks - n < TICK_HIST - 1 && tick_cyc[n%TICK_HIST] + lag > c) n--;
    return n;
  endfunction

  // ===========================================================================
  // Cycle counter and step recorder
  // ===========================================================================
  // Every change of a domain's step-carrying outputs and acknowledges is
  // logged with its cycle, for comparison against the sequence model.
  localparam int REC_N = 256;

  int                   rec_step          [N_DOM] [REC_N];
  int                   rec_cyc           [N_DOM] [REC_N];
  int                   rec_tick          [N_DOM] [REC_N];
  int                   rec_n             [N_DOM];
  logic [    N_DOM-1:0] rec_clk_q;
  logic [    N_DOM-1:0] rec_iso_q;
  logic [    N_DOM-1:0] rec_rst_q;
  logic [    N_DOM-1:0] rec_save_q;
  logic [    N_DOM-1:0] rec_save_ack_q;
  logic [    N_DOM-1:0] rec_restore_q;
  logic [    N_DOM-1:0] rec_restore_ack_q;
  logic [    N_RET-1:0] rec_ret_q;
  logic [    N_RET-1:0] rec_ret_ack_q;
  logic [    N_DOM-1:0] rec_all_en_q;
  logic [    N_DOM-1:0] rec_any_en_q;
  logic [    N_DOM-1:0] rec_pg_q;
  logic [    N_DOM-1:0] rec_off_q;
  logic [   N_CORE-1:0] rec_qreq_q;
  logic [   N_CORE-1:0] rec_qack_q;
  logic [N_CLUSTER-1:0] rec_freq_q;
  logic [N_CLUSTER-1:0] rec_fabort_q;
  logic [N_CLUSTER-1:0] rec_fdone_q;

  initial cyc = 0;
  always @(posedge i_clk) cyc <= cyc + 1;

  task automatic rec_push(input int d, input int step);
    if (seq_trace >= 0 && (d == seq_trace || dom_parent(d) == seq_trace))
      $display("%0t STEP [cycle %0d] dom %0d %s", $time, cyc, d, step_name(step));
    if (seqmon_en && is_order_step(step)) seg_push(d, step);
    if (rec_n[d] < REC_N) begin
      rec_step[d][rec_n[d]] = step;
      rec_cyc[d][rec_n[d]]  = cyc;
      rec_tick[d][rec_n[d]] = model_ticks;
      rec_n[d]              = rec_n[d] + 1;
    end
  endtask

  task automatic rec_clear_all();
    for (int d = 0; d < N_DOM; d++) rec_n[d] = 0;
  endtask

  logic [1023:0] rec_snap;
  logic [1023:0] rec_snap_q;

  always @(posedge i_clk) begin
    logic all_en;
    logic any_en;
    logic pg;
    logic off;
    #1;
    rec_snap = 1024'({
      o_dom_clk_en,
      o_dom_iso,
      o_dom_rst_n,
      o_dom_save_req,
      i_dom_save_ack,
      o_dom_restore_req,
      i_dom_restore_ack,
      o_dom_ret_req,
      i_dom_ret_ack,
      o_dom_seg_en,
      dom_pg,
      dom_off,
      o_core_quiesce_req,
      i_core_quiesce_ack,
      o_l2_flush_req,
      o_l2_flush_abort,
      i_l2_flush_done
    });
    // Nothing to record unless a step-carrying pin changed
    if (rec_snap !== rec_snap_q)
      for (int d = 0; d < N_DOM; d++) begin
        all_en = (o_dom_seg_en[d] & seg_mask(d)) == seg_mask(d);
        any_en = (o_dom_seg_en[d] & seg_mask(d)) != '0;
        pg     = dom_pg[d];
        off    = dom_off[d] && !any_en;
        if (d < N_CORE) begin
          if (!rec_qreq_q[d] && o_core_quiesce_req[d]) rec_push(d, ST_QREQ_1);
          if (!rec_qack_q[d] && i_core_quiesce_ack[d]) rec_push(d, ST_QACK_1);
          if (rec_qreq_q[d] && !o_core_quiesce_req[d]) rec_push(d, ST_QREQ_0);
          if (rec_qack_q[d] && !i_core_quiesce_ack[d]) rec_push(d, ST_QACK_0);
        end
        if (d >= DOM_L2_0 && d < DOM_LLC) begin
          if (!rec_freq_q[d-DOM_L2_0] && o_l2_flush_req[d-DOM_L2_0]) rec_push(d, ST_FLUSH_1);
          if (!rec_fabort_q[d-DOM_L2_0] && o_l2_flush_abort[d-DOM_L2_0]) rec_push(d, ST_ABORT_1);
          if (!rec_fdone_q[d-DOM_L2_0] && i_l2_flush_done[d-DOM_L2_0]) rec_push(d, ST_FDONE_1);
          if (rec_freq_q[d-DOM_L2_0] && !o_l2_flush_req[d-DOM_L2_0]) rec_push(d, ST_FLUSH_0);
        end
        if (rec_clk_q[d] && !o_dom_clk_en[d]) rec_push(d, ST_CLK_0);
        if (!rec_clk_q[d] && o_dom_clk_en[d]) rec_push(d, ST_CLK_1);
        if (!rec_save_q[d] && o_dom_save_req[d]) rec_push(d, ST_SAVE_1);
        if (!rec_save_ack_q[d] && i_dom_save_ack[d]) rec_push(d, ST_SAVE_ACK_1);
        if (rec_save_q[d] && !o_dom_save_req[d]) rec_push(d, ST_SAVE_0);
        if (d < N_RET) begin
          if (!rec_ret_q[d] && o_dom_ret_req[d]) rec_push(d, ST_RET_1);
          if (!rec_ret_ack_q[d] && i_dom_ret_ack[d]) rec_push(d, ST_RET_ACK_1);
        end
        if (!rec_iso_q[d] && o_dom_iso[d]) rec_push(d, ST_ISO_1);
        if (rec_rst_q[d] && !o_dom_rst_n[d]) rec_push(d, ST_RST_0);
        if (rec_all_en_q[d] && !all_en) rec_push(d, ST_SEG_OFF);
        if (!rec_off_q[d] && off) rec_push(d, ST_OFF);
        if (!rec_any_en_q[d] && any_en) rec_push(d, ST_SEG_ON);
        if (!rec_pg_q[d] && pg) rec_push(d, ST_PG);
        if (!rec_rst_q[d] && o_dom_rst_n[d]) rec_push(d, ST_RST_1);
        if (!rec_restore_q[d] && o_dom_restore_req[d]) rec_push(d, ST_RESTORE_1);
        if (!rec_restore_ack_q[d] && i_dom_restore_ack[d]) rec_push(d, ST_RESTORE_ACK_1);
        if (rec_restore_q[d] && !o_dom_restore_req[d]) rec_push(d, ST_RESTORE_0);
        if (d < N_RET) begin
          if (rec_ret_q[d] && !o_dom_ret_req[d]) rec_push(d, ST_RET_0);
          if (rec_ret_ack_q[d] && !i_dom_ret_ack[d]) rec_push(d, ST_RET_ACK_0);
        end
        if (rec_iso_q[d] && !o_dom_iso[d]) rec_push(d, ST_ISO_0);
        rec_all_en_q[d] = all_en;
        rec_any_en_q[d] = any_en;
        rec_pg_q[d]     = pg;
        rec_off_q[d]    = off;
      end
    rec_snap_q        = rec_snap;
    rec_clk_q         = o_dom_clk_en;
    rec_iso_q         = o_dom_iso;
    rec_rst_q         = o_dom_rst_n;
    rec_save_q        = o_dom_save_req;
    rec_save_ack_q    = i_dom_save_ack;
    rec_restore_q     = o_dom_restore_req;
    rec_restore_ack_q = i_dom_restore_ack;
    rec_ret_q         = o_dom_ret_req;
    rec_ret_ack_q     = i_dom_ret_ack;
    rec_qreq_q        = o_core_quiesce_req;
    rec_qack_q        = i_core_quiesce_ack;
    rec_freq_q        = o_l2_flush_req;
    rec_fabort_q      = o_l2_flush_abort;
    rec_fdone_q       = i_l2_flush_done;
  end

  // ===========================================================================
  // Online sequence monitor
  // ===========================================================================
  // With seqmon_en set, the order steps of each domain are cut into segments
  // at stable points (running with no handshake open, or off, for SEG_QUIET
  // cycles). Each segment must be a chain of the sequence model's scenarios
  // leading from the state at its start to the state at its end, and the
  // chain's event codes are queued for comparison with the event log.
  // The event queues hold every log entry of a run; the 40 rounds of
  // rand_predN log up to about 800 per domain
  localparam int SEG_N = 96;
  localparam int SEG_QUIET = 16;
  localparam int EVQ_N = 1024;
  localparam int CHAIN_N = 12;

  int               seg_step     [      N_DOM] [SEG_N];
  int               seg_cyc      [      N_DOM] [SEG_N];
  int               seg_tick     [      N_DOM] [SEG_N];
  int               seg_n        [      N_DOM];
  logic [N_DOM-1:0] seg_from_off;
  int               seg_quiet    [      N_DOM];
  int               exp_evt      [      N_DOM] [EVQ_N];
  int               exp_clo      [      N_DOM] [EVQ_N];
  int               exp_chi      [      N_DOM] [EVQ_N];
  int               exp_evt_n    [      N_DOM];
  int               obs_evt      [      N_DOM] [EVQ_N];
  int               obs_time     [      N_DOM] [EVQ_N];
  int               obs_evt_n    [      N_DOM];
  int               seq_segments;
  int               seq_bad;
  int               chain_scen   [    CHAIN_N];
  int               chain_abort  [    CHAIN_N];
  int               chain_pos    [CHAIN_N + 1];
  int               chain_len;

  initial seqmon_en = 1'b0;

  task automatic seg_push(input int d, input int step);
    if (seg_n[d] < SEG_N) begin
      seg_step[d][seg_n[d]] = step;
      seg_cyc[d][seg_n[d]]  = cyc;
      seg_tick[d][seg_n[d]] = model_ticks;
    end
    seg_n[d] = seg_n[d] + 1;
  endtask

  localparam int PARK_OPTS = 6;

  // Option o from a state: scenario, abort step and end state (1 = off);
  // returns 0 past the last option
  task automatic seq_option(input int d, input logic from_off, input int o, output logic valid,
                            output int scen, output int abort_at, output logic saved,
                            output logic to_off);
    int abort_index;
    saved       = 1'b1;
    valid       = 1'b1;
    abort_at    = 0;
    to_off      = 1'b0;
    abort_index = (dom_kind(d) == KIND_L2) ? o - 2 - PARK_OPTS : o - 2;
    if (from_off) begin
      scen  = SC_EXIT;
      saved = (o == 0);
      valid = (o < 2);
    end else if (o == 0) begin
      scen   = SC_ENTRY;
      to_off = 1'b1;
    end else if (o == 1) begin
      scen = SC_ENTRY_EXIT;
    end else if (abort_index < 0) begin
      // Parked L2 chains come before the aborts, so that a wake in the park
      // reads as one abort and not as an abort in N_SAVE followed by one in
      // N_CLKGATE
      abort_at = SEQ_N_ISO;
      case (o - 2)
        0: begin
          scen   = SC_PARK_ENTRY;
          to_off = 1'b1;
        end
        1: scen = SC_PARK_ENTRY_EXIT;
        2: scen = SC_PARK_WAKE;
        3: scen = SC_PARK_ABORT;
        4: begin
          scen     = SC_PARK_ABORT;
          abort_at = SEQ_N_RST;
        end
        default: begin
          scen     = SC_PARK_ABORT;
          abort_at = SEQ_N_SWOFF;
        end
      endcase
    end else begin
      scen     = SC_ABORT;
      abort_at = entry_state(dom_kind(d), abort_index);
      valid    = (abort_at >= 0);
      // Past the last entry step, an L2 abort after its flush ended
      if (!valid && dom_kind(d) == KIND_L2 && entry_state(dom_kind(d), abort_index - 1) >= 0) begin
        scen     = SC_ABORT_FLUSHED;
        abort_at = SEQ_N_FLUSH;
        valid    = 1'b1;
      end
    end
  endtask

  // Length of the scenario if the segment matches it from pos, else -1
  function automatic int seq_fit(input int d, input int pos, input int scen, input int abort_at,
                                 input logic saved);
    int n;
    n = exp_count(dom_kind(d), scen, abort_at, saved);
    if (pos + n > seg_n[d] || n == 0) return -1;
    for (int i = 0; i < n; i++)
    if (seg_step[d][pos+i] != exp_step(dom_kind(d), scen, abort_at, saved, i)) return -1;
    return n;
  endfunction

  // Depth-first search over chains of scenarios, without recursion
  task automatic seq_chain(input int d, input logic from_off, input logic to_off,
                           output logic found);
    int   opt      [CHAIN_N + 1];
    logic valid;
    logic st_off   [CHAIN_N + 1];
    int   lvl;
    int   scen;
    int   abort_at;
    logic saved;
    logic next_off;
    int   n;
    lvl          = 0;
    chain_pos[0] = 0;
    st_off[0]    = from_off;
    opt[0]       = 0;
    while (lvl >= 0) begin
      if (opt[lvl] == 0 && chain_pos[lvl] == seg_n[d] && st_off[lvl] == to_off) begin
        chain_len = lvl;
        found     = 1'b1;
        return;
      end
      valid = 1'b0;
      if (lvl < CHAIN_N)
        seq_option(d, st_off[lvl], opt[lvl], valid, scen, abort_at, saved, next_off);
      if (!valid) begin
        lvl--;
        if (lvl >= 0) opt[lvl]++;
      end else begin
        n = seq_fit(d, chain_pos[lvl], scen, abort_at, saved);
        if (n > 0) begin
          chain_scen[lvl]  = scen;
          chain_abort[lvl] = abort_at;
          chain_pos[lvl+1] = chain_pos[lvl] + n;
          st_off[lvl+1]    = next_off;
          opt[lvl+1]       = 0;
          lvl++;
        end else begin
          opt[lvl]++;
        end
      end
    end
    found = 1'b0;
  endtask

  // Cycles between which the log can take event code of chain k. The
  // transition that raises it lies between the pin steps named below, the
  // acknowledge it waits for is seen two synchronizer cycles late, and the
  // log takes one of 29 sources per cycle.
  localparam int LOG_ARB = 31;

  task automatic evt_window(input int d, input int k, input int code, output int c_lo,
                            output int c_hi);
    int p0;
    int p1;
    int n_entry;
    int off_max;
    p0   = chain_pos[k];
    p1   = chain_pos[k+1];
    c_lo = seg_cyc[d][p0];
    c_hi = seg_cyc[d][p1-1] + LOG_ARB;
    case (code)
      EVT_GATED: begin
        off_max = 0;
        for (int s = 0; s < dom_segs(d); s++)
        if (int'(dom_off_delay[d][s]) > off_max) off_max = int'(dom_off_delay[d][s]);
        for (int i = p0; i < p1; i++) begin
          if (seg_step[d][i] == ST_SEG_OFF) begin
            c_lo = seg_cyc[d][i];
            c_hi = ((i + 1 < p1) ? seg_cyc[d][i+1] : seg_cyc[d][i] + off_max + 3) + LOG_ARB;
          end
        end
      end
      EVT_RUNNING: begin
        c_lo = seg_cyc[d][p1-1] - 1;
        c_hi = seg_cyc[d][p1-1] + LOG_ARB + ((d < N_CORE) ? int'(core_qdelay[d]) + 4 : 1);
      end
      EVT_ABORT: begin
        n_entry = abort_prefix(dom_kind(d), chain_scen[k], chain_abort[k]);
        if (n_entry > 0 && p0 + n_entry < p1) begin
          c_lo = seg_cyc[d][p0+n_entry-1] - 1;
          c_hi = seg_cyc[d][p0+n_entry] + 1 + LOG_ARB;
        end
        // A domain with children that has saved waits in N_ISO, with its
        // pins as in RUN, until every child is off, and a wake there logs
        // ABORT with no step at its pins. Its steps then read as an abort in
        // N_SAVE, so the ABORT may come at any time before the next step.
        // An L2 shows this only for a wake in its first N_ISO cycle, because
        // it parks with its clock stopped from the second.
        if (chain_abort[k] == SEQ_N_SAVE && dom_kind(d) != KIND_CORE) c_hi = -1;
      end
      default: ;
    endcase
  endtask

  task automatic seg_close(input int d, input logic to_off);
    string s;
    logic  found;
    int    c_lo;
    int    c_hi;
    found = 1'b0;
    if (seg_n[d] <= SEG_N) seq_chain(d, seg_from_off[d], to_off, found);
    seq_segments++;
    if (!found) begin
      seq_bad++;
      s = "";
      for (int i = 0; i < seg_n[d] && i < SEG_N; i++) s = {s, " ", step_name(seg_step[d][i])};
      $display(
          "%0t FAIL [cycle %0d] dom %0d: steps from %s to %s match no chain of model scenarios:%s",
          $time, cyc, d, seg_from_off[d] ? "off" : "running", to_off ? "off" : "running", s);
    end else begin
      for (int k = 0; k < chain_len; k++) begin
        for (int i = 0; i < 3 && exp_event(chain_scen[k], chain_abort[k], i) != EVT_NONE; i++) begin
          if (exp_evt_n[d] < EVQ_N) begin
            exp_evt[d][exp_evt_n[d]] = exp_event(chain_scen[k], chain_abort[k], i);
            evt_window(d, k, exp_evt[d][exp_evt_n[d]], c_lo, c_hi);
            exp_clo[d][exp_evt_n[d]] = c_lo;
            exp_chi[d][exp_evt_n[d]] = c_hi;
          end
          exp_evt_n[d]++;
        end
        seg_hook(d, k);
      end
    end
    seg_n[d]        = 0;
    seg_from_off[d] = to_off;
  endtask

  always @(posedge i_clk) begin
    logic run_q;
    logic off_q;
    #2;
    if (seqmon_en) begin
      for (int d = 0; d < N_DOM; d++) begin
        run_q = dom_running(d) && !o_dom_save_req[d] && !o_dom_restore_req[d] &&
            !(d >= DOM_L2_0 && d < DOM_LLC && o_l2_flush_req[d-DOM_L2_0]);
        off_q = dom_is_off(d);
        if (run_q || off_q) seg_quiet[d]++;
        else seg_quiet[d] = 0;
        if (seg_quiet[d] >= SEG_QUIET && seg_n[d] > 0) seg_close(d, off_q);
      end
    end
  end

  // ===========================================================================
  // Test bookkeeping
  // ===========================================================================
  string test_name;
  int    n_pass;
  int    n_fail;
  int    wd_limit;
  int    wd_count;
  logic  finished;
  int    clk_stop_arg;
  int    assert_from_zero;
  int    apb_idle_arg;
  int    seed;

  // Watchdog on the reference clock, which never stops
  always @(posedge i_ref_clk) begin
    if (!finished) begin
      wd_count <= wd_count + 1;
      if (wd_count > wd_limit) begin
        $display("%0t FAIL watchdog: test %s still running after %0d reference cycles (cycle %0d)",
                 $time, test_name, wd_limit, cyc);
        n_fail = n_fail + 1;
        finish_test();
      end
    end
  end

  `include "tb_util.svh"
  `include "tests_core.svh"
  `include "tests_pkg.svh"
  `include "tests_apb.svh"
  `include "tests_reset.svh"
  `include "tests_cluster.svh"
  `include "tests_latency.svh"
  // These test files read signals inside the design, so the netlist run
  // leaves them and their tests out.
`ifndef GLS
  `include "tests_modes.svh"
  `include "tests_cap.svh"
  `include "tests_est.svh"
`endif
  `include "tests_dvfs.svh"
  `include "tests_flush.svh"
  `include "tests_grant.svh"
`ifndef GLS
  `include "tests_retdec.svh"
`endif
  `include "tests_random.svh"
  `include "tests_pllwake.svh"
  `include "tests_evtarg.svh"
  `include "tests_l2wait.svh"
  `include "tests_l2hold.svh"
`ifndef GLS
  `include "tests_cov.svh"
  `include "tests_cov2.svh"
  `include "tests_pll.svh"
  `include "tests_sleep.svh"
  `include "tests_aonwake.svh"
  `include "tests_soak.svh"
  `include "tests_sensorloss.svh"
  `include "tests_flusherr.svh"
  `include "tests_ret.svh"
  `include "tests_faults_dec.svh"
  `include "tests_l2alone.svh"
  `include "tests_ret_order.svh"
  `include "tests_commit_lat.svh"
`endif

  // ===========================================================================
  // Test dispatch
  // ===========================================================================
  // Each test runs from an initial block of its own, so that Verilator
  // builds every test as a function of its own instead of one function
  // holding the whole suite, which the C++ compiler takes very long to build.
  logic test_go;
  logic test_done;
  int   test_hits;

`define PNC_TEST(NAME, CALL) \
  initial begin \
    wait (test_go === 1'b1); \
    if (test_name == NAME) begin \
      test_hits = test_hits + 1; \
      CALL; \
      test_done = 1'b1; \
    end \
  end

  `PNC_TEST("apb_regs", t_apb_regs())
  `PNC_TEST("por_assert", t_por_assert())
  `PNC_TEST("reset_ctl_flush", t_reset_ctl_flush())
  `PNC_TEST("reset_ctl_handshake", t_reset_ctl_handshake())
  `PNC_TEST("reset_aon", t_reset_aon())
  `PNC_TEST("pkg_sleep_reset", t_pkg_sleep_reset())
  `PNC_TEST("pkg_sleep_apb", t_pkg_sleep_apb())
  `PNC_TEST("pkg_wake_irq", t_pkg_wake(WS_IRQ))
  `PNC_TEST("pkg_wake_dev", t_pkg_wake(WS_DEV))
  `PNC_TEST("pkg_wake_ext", t_pkg_wake(WS_EXT))
  `PNC_TEST("pkg_wake_timer", t_pkg_wake(WS_TIMER))
  `PNC_TEST("pkg_wake_apb", t_pkg_wake(WS_APB))
  `PNC_TEST("pkg_wake_reset", t_pkg_wake(WS_RESET))
  `PNC_TEST("pkg_wake_race", t_pkg_wake_race())
  `PNC_TEST("pkg_refuse", t_pkg_refuse())
  `PNC_TEST("pkg_apb_stop", t_pkg_apb_stop())
  `PNC_TEST("pkg_reset_apb_first", t_pkg_reset_apb_first())
  `PNC_TEST("pkg_timer_wrap", t_pkg_timer_wrap())
  `PNC_TEST("pkg_trip_entry", t_pkg_trip_entry())
  `PNC_TEST("core_e2e", t_core_e2e())
  `PNC_TEST("cluster_gate", t_cluster_gate())
  `PNC_TEST("cluster_abort_core", t_cluster_abort_core())
  `PNC_TEST("cluster_abort_l2", t_cluster_abort_l2(1'b0))
  `PNC_TEST("cluster_abort_l2_late", t_cluster_abort_l2(1'b1))
  `PNC_TEST("cluster_abort_l2_done", t_cluster_abort_l2_done())
  `PNC_TEST("cluster_stuck", t_cluster_stuck())
  `PNC_TEST("cluster_slow_quiesce", t_cluster_slow_quiesce())
  `PNC_TEST("cluster_rush16", t_cluster_rush16())
  `PNC_TEST("cluster_stale_decision", t_cluster_stale_decision())
  `PNC_TEST("l2_iso_wait", t_l2_iso_wait())
  `PNC_TEST("lat_clkgate", t_lat_clkgate())
  `PNC_TEST("lat_exit", t_lat_exit())
  `PNC_TEST("lat_decision", t_lat_decision())
`ifndef GLS
  `PNC_TEST("modes_all", t_modes_all())
  `PNC_TEST("table_choice", t_table_choice())
  `PNC_TEST("policy_change", t_policy_change())
  `PNC_TEST("commit_burst", t_commit_burst())
  `PNC_TEST("tag_three_events", t_tag_three_events())
  `PNC_TEST("est_energy", t_est_energy())
  `PNC_TEST("cap_step", t_cap_step(1'b0))
  `PNC_TEST("cap_step_reset_limit", t_cap_step(1'b1))
  `PNC_TEST("cap_relock_traffic", t_cap_relock_traffic())
  `PNC_TEST("therm_hyst", t_therm_hyst())
  `PNC_TEST("throttle_lat", t_throttle_lat())
  `PNC_TEST("lat_decision_est", t_lat_decision_est())
`endif
  `PNC_TEST("dvfs_flush_cl_up", t_dvfs_flush(1'b0, 1'b1))
  `PNC_TEST("dvfs_flush_cl_down", t_dvfs_flush(1'b0, 1'b0))
  `PNC_TEST("dvfs_flush_unc_up", t_dvfs_flush(1'b1, 1'b1))
  `PNC_TEST("dvfs_flush_unc_down", t_dvfs_flush(1'b1, 1'b0))
  `PNC_TEST("dvfs_llc_follow", t_dvfs_llc_follow())
  `PNC_TEST("dvfs_dr1", t_dvfs_dr1())
  `PNC_TEST("dvfs_interleave", t_dvfs_interleave())
  `PNC_TEST("lat_exit_floor", t_lat_exit_floor())
  `PNC_TEST("lat_dvfs_hs", t_lat_dvfs_hs())
  `PNC_TEST("fault_child_parent", t_fault_child_parent())
  `PNC_TEST("flush_done_held", t_flush_done_held())
  `PNC_TEST("flush_done_stuck", t_flush_done_stuck())
  `PNC_TEST("flush_hold_wake", t_flush_hold_wake())
  `PNC_TEST("dvfs_follow_low", t_dvfs_follow_low())
  `PNC_TEST("rush_multi_kind", t_rush_multi_kind())
`ifndef GLS
  `PNC_TEST("cov_storm_saturate", t_cov_storm_saturate())
  `PNC_TEST("cov_regs_status", t_cov_regs_status())
  `PNC_TEST("cov_pll_timeout", t_cov_pll_timeout())
  `PNC_TEST("cov_reset_in_ack", t_cov_reset_in_ack())
  `PNC_TEST("cov_flush_timeout", t_cov_flush_timeout())
  `PNC_TEST("cov_restore_timeout", t_cov_restore_timeout())
  `PNC_TEST("cov_unwind_quiesce_timeout", t_cov_unwind_quiesce_timeout())
  `PNC_TEST("cov_rail_timeout", t_cov_rail_timeout())
  `PNC_TEST("cov_reset_ctl_dvfs", t_cov_reset_ctl_dvfs())
  `PNC_TEST("cov_aon_pkg_sleep", t_cov_aon_pkg_sleep())
  `PNC_TEST("cov_aon_pkg_entry", t_cov_aon_pkg_entry())
  `PNC_TEST("cov_pkg_refuse_apb", t_cov_pkg_refuse_apb())
  `PNC_TEST("cov_pkg_refuse_timer", t_cov_pkg_refuse_timer())
  `PNC_TEST("cov_sensor_stale", t_cov_sensor_stale())
  `PNC_TEST("cov_cap_sat", t_cov_cap_sat())
  `PNC_TEST("pll_update_timeout", t_pll_update_timeout())
  `PNC_TEST("pll_enable_timeout", t_pll_enable_timeout())
  `PNC_TEST("pll_ready_timeout", t_pll_ready_timeout())
  `PNC_TEST("pkg_sleep_long_idle", t_pkg_sleep_long_idle())
  `PNC_TEST("pkg_sleep_short_idle", t_pkg_sleep_short_idle())
  `PNC_TEST("pkg_sleep_wrap_idle", t_pkg_sleep_wrap_idle())
  `PNC_TEST("pkg_ccu_normal", t_pkg_ccu_normal())
  `PNC_TEST("pkg_ccu_kept", t_pkg_ccu_kept())
  `PNC_TEST("pkg_ccu_late", t_pkg_ccu_late())
  `PNC_TEST("pkg_ccu_late_race", t_pkg_ccu_late_race())
  `PNC_TEST("sensor_lost_traffic", t_sensor_lost_traffic(41))
  `PNC_TEST("sensor_lost_traffic2", t_sensor_lost_traffic(42))
  `PNC_TEST("sensor_lost_hot", t_sensor_lost_hot())
  `PNC_TEST("sensor_lost_stepped", t_sensor_lost_stepped())
  `PNC_TEST("sensor_lost_unmapped", t_sensor_lost_unmapped())
  `PNC_TEST("sensor_lost_boot", t_sensor_lost_boot())
  `PNC_TEST("sensor_lost_sleep", t_sensor_lost_sleep())
  `PNC_TEST("flush_err_done_high", t_flush_err_done_high())
  `PNC_TEST("flush_err_wake", t_flush_err_wake())
  `PNC_TEST("flush_err_offsets", t_flush_err_offsets())
  `PNC_TEST("ret_core_entry", t_ret_core_entry())
  `PNC_TEST("ret_core_abort", t_ret_core_abort())
  `PNC_TEST("ret_l2_abort", t_ret_l2_abort())
  `PNC_TEST("ret_promo_wake", t_ret_promo_wake())
  `PNC_TEST("ret_wake16", t_ret_wake16())
  `PNC_TEST("ret_cluster_pkg", t_ret_cluster_pkg())
  `PNC_TEST("ret_dr20_a", t_ret_dr20(0))
  `PNC_TEST("ret_dr20_b", t_ret_dr20(1))
  `PNC_TEST("ret_dr20_c", t_ret_dr20(2))
  `PNC_TEST("ret_dr16", t_ret_dr16())
  `PNC_TEST("ret_dr18", t_ret_dr18())
  `PNC_TEST("ret_dr19", t_ret_dr19())
  `PNC_TEST("ret_dr21_wake", t_ret_dr21_wake())
  `PNC_TEST("ret_dr21_save_to", t_ret_dr21_save_to())
  `PNC_TEST("ret_pstate_flush", t_ret_pstate_flush())
  `PNC_TEST("ret_trip", t_ret_disturb(0))
  `PNC_TEST("ret_ctl_reset", t_ret_disturb(1))
  `PNC_TEST("ret_aon_reset", t_ret_disturb(2))
  `PNC_TEST("ret_dr13", t_ret_dr13())
  `PNC_TEST("ret_lost_ret", t_ret_lost(0))
  `PNC_TEST("ret_lost_iso", t_ret_lost(1))
  `PNC_TEST("ret_lost_xseg", t_ret_lost(2))
  `PNC_TEST("ret_dr14_late", t_ret_dr14(0))
  `PNC_TEST("ret_dr14_stuck", t_ret_dr14(1))
  `PNC_TEST("ret_dr14_l2", t_ret_dr14(2))
  `PNC_TEST("ret_rrestore_stuck", t_ret_rrestore_stuck())
  `PNC_TEST("ret_lat_exit", t_ret_lat_exit())
  `PNC_TEST("ret_dec_modes", t_ret_dec_modes())
  `PNC_TEST("ret_tx_sweep", t_ret_tx_sweep())
  `PNC_TEST("ret_fallback", t_ret_fallback())
  `PNC_TEST("ret_disabled_same", t_ret_disabled_same())
  `PNC_TEST("ret_enable_mid", t_ret_enable_mid())
  `PNC_TEST("lat_decision_ret", t_lat_decision_ret())
  `PNC_TEST("rand_ret", t_random_ret(seed))
  `PNC_TEST("rand_ret1", t_random_ret(501))
  `PNC_TEST("rand_ret2", t_random_ret(502))
  `PNC_TEST("rand_ret3", t_random_ret(503))
  `PNC_TEST("cluster_unstarted", t_cluster_unstarted())
  `PNC_TEST("cluster_unstarted_pkg", t_cluster_unstarted_pkg())
  `PNC_TEST("cluster_half_started", t_cluster_half_started())
  `PNC_TEST("l2_alone_unstarted", t_l2_alone_unstarted())
  `PNC_TEST("l2_alone_after_run", t_l2_alone_after_run())
  `PNC_TEST("l2_alone_early_release", t_l2_alone_early_release())
  `PNC_TEST("l2_alone_core_wake", t_l2_alone_core_wake())
  `PNC_TEST("dvfs_table_wake", t_dvfs_table_wake())
  `PNC_TEST("est_be_storm", t_est_be_storm())
  `PNC_TEST("ret_vid_commit", t_ret_vid_commit())
  `PNC_TEST("ret_abort_iso_core", t_ret_abort_iso_core())
  `PNC_TEST("ret_abort_iso_l2", t_ret_abort_iso_l2())
  `PNC_TEST("ret_lost_l2_exit", t_ret_lost_l2_exit())
  `PNC_TEST("ret_lost_l2_entry", t_ret_lost_l2_entry())
  `PNC_TEST("lat_decision_commit", t_lat_decision_commit())
`endif
  `PNC_TEST("pllwake_fabric", t_pllwake(PW_FABRIC, 0, WS_DEV, DOM_NPU - DEV_BASE, 1'b0, "pllwake_fabric"))
  `PNC_TEST("pllwake_dev", t_pllwake(WS_DEV, 0, WS_IRQ, 9, 1'b1, "pllwake_dev"))
  `PNC_TEST("pllwake_core", t_pllwake(WS_IRQ, 6, WS_DEV, DOM_NPU - DEV_BASE, 1'b1, "pllwake_core"))
  `PNC_TEST("pllwake_rand1", t_pllwake_rand(401, 4, 1'b0))
  `PNC_TEST("pllwake_rand2", t_pllwake_rand(402, 4, 1'b1))
  `PNC_TEST("evt_arg_rail", t_evt_arg_rail())
  `PNC_TEST("evt_arg_pll", t_evt_arg_pll())
  `PNC_TEST("l2wait_clock", t_l2wait_clock())
  `PNC_TEST("l2_hold_release", t_l2_hold_release())
  `PNC_TEST("l2_unwind_reidle", t_l2_unwind_reidle())
  `PNC_TEST("l2_core_fault", t_l2_core_fault())
  `PNC_TEST("rand", t_random(seed))
  `PNC_TEST("rand_s1", t_random(1))
  `PNC_TEST("rand_s2", t_random(2))
  `PNC_TEST("rand_s3", t_random(3))
  `PNC_TEST("rand_s4", t_random(4))
  `PNC_TEST("rand_s5", t_random(5))
  `PNC_TEST("rand_s6", t_random(6))
  `PNC_TEST("rand_soak112", t_random(112))
  `PNC_TEST("rand_soak115", t_random(115))
  `PNC_TEST("rand_pred", t_random_pred(seed))
  `PNC_TEST("rand_pred1", t_random_pred(201))
  `PNC_TEST("rand_pred2", t_random_pred(202))
`ifndef GLS
  `PNC_TEST("rand_mix", t_rand_mix(seed))
  `PNC_TEST("rand_mix1", t_rand_mix(301))
  `PNC_TEST("rand_mix2", t_rand_mix(302))
  `PNC_TEST("rand_mix3", t_rand_mix(303))
  `PNC_TEST("rand_mix4", t_rand_mix_ccu(304))
`endif

`undef PNC_TEST

  task automatic run_test(input string name);
    test_go = 1'b1;
    @(posedge clk_free);
    if (test_hits == 0) begin
      $display("FAIL unknown test %s", name);
      n_fail = n_fail + 1;
    end else begin
      wait (test_done === 1'b1);
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    test_go   = 1'b0;
    test_done = 1'b0;
    test_hits = 0;
    finished  = 1'b0;
    n_pass   = 0;
    n_fail   = 0;
    wd_count = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "apb_regs";
    if (test_name == "por_assert") assert_from_zero = 1;
    if (!$value$plusargs("WATCHDOG=%d", wd_limit)) wd_limit = 40000;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    // Failing seeds of make soak keep their model seed as named tests
    if (test_name == "rand_soak112") seed = 112;
    if (test_name == "rand_soak115") seed = 115;
    bfm_seed = 32'(seed);
    void'($urandom(seed));
    if (!$value$plusargs("CLK_STOP=%d", clk_stop_arg)) clk_stop_arg = 1;
    clk_stop_en = (clk_stop_arg != 0);
    harness_defaults();
    rec_clear_all();
    if ($value$plusargs("APB_IDLE=%d", apb_idle_arg)) u_apb.idle_between = (apb_idle_arg != 0);
    if (test_name != "por_assert" && !$value$plusargs("ASSERT_FROM_ZERO=%d", assert_from_zero))
      assert_from_zero = 0;
    // Design assertions are enabled once both power-on reset pins have
    // been released, unless +ASSERT_FROM_ZERO=1 keeps them on from time 0.
`ifdef VERILATOR
    if (assert_from_zero == 0) $assertoff;
`endif
    power_on();
`ifdef VERILATOR
    $asserton;
`endif
    run_test(test_name);
    dump_regs();
    finish_test();
  end

endmodule
