// =============================================================================
// pnc_checkers.sv : top-level invariant and handshake checkers
// =============================================================================

module pnc_checkers
  import pnc_pkg::*;
(
    input logic i_clk,
    input logic i_ref_clk,
    input logic i_bus_clk,
    input logic i_por_n,
    input logic i_chk_en,
    input logic i_aon_chk_en,

    // Domain port group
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

    // Cores and L2s
    input logic [   N_CORE-1:0]              i_core_quiesce_req,
    input logic [   N_CORE-1:0]              i_core_quiesce_ack,
    input logic [N_CLUSTER-1:0]              i_l2_flush_req,
    input logic [N_CLUSTER-1:0]              i_l2_flush_abort,
    input logic [N_CLUSTER-1:0]              i_l2_flush_done,
    input logic [N_CLUSTER-1:0][DIRTY_W-1:0] i_l2_dirty,
    input logic [N_CLUSTER-1:0]              i_l2_done_fault,

    // Retention: models' held state and errors, firmware enables and VIDs
    input logic [    N_DOM-1:0]             i_ret_held,
    input logic [    N_DOM-1:0][      15:0] i_err_ret_order,
    input logic [    N_DOM-1:0][      15:0] i_err_token,
    input logic [N_BE_KIND-1:0]             i_ret_en,
    input logic [   N_RAIL-1:0][VID_W-1:0]  i_ret_vid,
    input logic                             i_promo_chk_off,

    // Rails, PLLs and clock request
    input logic [N_RAIL-1:0][ VID_W-1:0] i_rail_vid,
    input logic [N_RAIL-1:0]             i_rail_req,
    input logic [N_RAIL-1:0]             i_rail_ack,
    input logic [N_RAIL-1:0]             i_rail_withheld,
    input logic [      15:0]             i_rail_timeout,
    input logic [ N_PLL-1:0][FREQ_W-1:0] i_pll_freq,
    input logic [ N_PLL-1:0]             i_pll_update,
    input logic [ N_PLL-1:0]             i_pll_lock,
    input logic [ N_PLL-1:0]             i_pll_withheld,
    input logic [      15:0]             i_pll_timeout,
    input logic                          i_clk_req,
    input logic                          i_clk_ready,
    input logic                          i_clk_run,

    // Other outputs, checked for unknown values
    input logic                  i_psel,
    input logic [APB_DATA_W-1:0] i_prdata,
    input logic                  i_pready,
    input logic                  i_pslverr,
    input logic                  i_irq,
    input logic [     N_PLL-1:0] i_pll_en,
    input logic                  i_thermal_trip,
    input logic [ N_CLUSTER-1:0] i_cluster_throttle,

    // Wake sources and bounds
    input logic [N_CORE-1:0] i_core_irq,
    input logic [ N_DEV-1:0] i_dev_wake,
    input logic              i_ext_wake,
    input int                i_wake_bound   [N_DOM],
    input logic [ N_DOM-1:0] i_wake_chk_mask,

    // Domain model status
    input logic [N_DOM-1:0][15:0] i_err_lost,
    input logic [N_DOM-1:0][15:0] i_err_exposed,

    // Regulator output, PLL output word and the firmware P-state table
    input logic [               N_RAIL-1:0][ VID_W-1:0] i_rail_vout,
    input logic [                N_PLL-1:0][FREQ_W-1:0] i_pll_freq_out,
    input logic [N_PLL*N_PSTATE*FREQ_W-1:0]             i_tbl_word,
    input logic [ N_PLL*N_PSTATE*VID_W-1:0]             i_tbl_vid,
    input logic [                VID_W-1:0]             i_io_vid,

    // Sensor strobes, tick count and thermal settings from the APB writes
    input logic [N_SENSOR-1:0]      i_sensor_valid,
    input int                       i_ticks,
    input logic [          15:0]    i_stale_ticks,
    input logic [N_SENSOR-1:0][2:0] i_sensor_map,
    input logic [           2:0]    i_failsafe
);

  // ===========================================================================
  // Check kinds
  // ===========================================================================
  localparam int C_ISO_PWR = 0;
  localparam int C_RST_PWR = 1;
  localparam int C_DIRTY_OFF = 2;
  localparam int C_STATE_LOST = 3;
  localparam int C_EXPOSED = 4;
  localparam int C_PARENT_PWR = 5;
  localparam int C_PARENT_CLK = 6;
  localparam int C_PARENT_ISO = 7;
  localparam int C_WAKE_BOUND = 8;
  localparam int C_REQ_RISE = 9;
  localparam int C_REQ_FALL = 10;
  localparam int C_ACK_SIDE = 11;
  localparam int C_SEG_RISE = 12;
  localparam int C_FLUSH_ABORT = 13;
  localparam int C_RAIL_VID = 14;
  localparam int C_PLL_SEQ = 15;
  localparam int C_CLK_REQ = 16;
  localparam int C_X_OUT = 17;
  localparam int C_RAIL_NEED = 18;
  localparam int C_RAIL_TIMEOUT = 19;
  localparam int C_PLL_TIMEOUT = 20;
  localparam int C_APB_SEL_HELD = 21;
  localparam int C_FAILSAFE = 22;
  localparam int C_RET_ORDER = 23;
  localparam int C_RET_TOKEN = 24;
  localparam int C_ISO_RET = 25;
  localparam int C_RET_REQ = 26;
  localparam int C_RET_VID = 27;
  localparam int C_PROMO_PARENT = 28;
  localparam int C_CLK_CAUSE = 29;
  localparam int C_RET_VID_HELD = 30;
  localparam int C_RET_ISO_CLK = 31;
  localparam int C_ISO_CHILD = 32;
  localparam int N_CHECK = 33;

  int n_err;
  int n_kind    [N_CHECK];
  int n_eval;
  int max_print;
  int n_printed;

  function automatic string kind_name(input int k);
    case (k)
      C_ISO_PWR:      return "iso_before_switch_off";
      C_RST_PWR:      return "reset_before_switch_off";
      C_DIRTY_OFF:    return "no_power_loss_with_dirty_lines";
      C_STATE_LOST:   return "no_power_loss_with_unsaved_state";
      C_EXPOSED:      return "iso_held_until_restore";
      C_PARENT_PWR:   return "parent_powered_while_child_on";
      C_PARENT_CLK:   return "child_clock_not_before_parent";
      C_PARENT_ISO:   return "child_iso_release_not_before_parent";
      C_WAKE_BOUND:   return "wake_reaches_running_in_bound";
      C_REQ_RISE:     return "request_rises_with_ack_low";
      C_REQ_FALL:     return "request_falls_with_ack_high";
      C_ACK_SIDE:     return "ack_follows_request";
      C_SEG_RISE:     return "segment_enable_rises_with_ack_low";
      C_FLUSH_ABORT:  return "flush_abort_rules";
      C_RAIL_VID:     return "rail_vid_stable_in_request";
      C_PLL_SEQ:      return "pll_update_sequence";
      C_CLK_REQ:      return "clock_request_handshake";
      C_X_OUT:        return "outputs_known";
      C_RAIL_NEED:    return "rail_at_or_above_clocked_need";
      C_RAIL_TIMEOUT: return "rail_timeout_as_specified";
      C_PLL_TIMEOUT:  return "pll_timeout_as_specified";
      C_APB_SEL_HELD: return "apb_select_held_while_clock_stopped";
      C_FAILSAFE:     return "pll_at_failsafe_when_sensors_lost";
      C_RET_ORDER:    return "retention_pin_order";
      C_RET_TOKEN:    return "retained_state_token_returns";
      C_ISO_RET:      return "iso_held_until_retention_restore";
      C_RET_REQ:      return "retention_request_held_until_power_good";
      C_RET_VID:      return "rail_at_or_above_retention_vid";
      C_PROMO_PARENT: return "core_power_up_after_l2_clock";
      C_CLK_CAUSE:    return "clock_enable_rises_for_a_cause";
      C_RET_VID_HELD: return "retained_state_off_at_or_above_retention_vid";
      C_RET_ISO_CLK:  return "retention_iso_rises_with_clock_off";
      C_ISO_CHILD:    return "parent_iso_rises_over_dark_children";
      default:        return "unknown";
    endcase
  endfunction

  initial begin
    n_err     = 0;
    n_eval    = 0;
    max_print = 40;
    n_printed = 0;
    for (int k = 0; k < N_CHECK; k++) n_kind[k] = 0;
  end

  function automatic void fail(input int kind, input string msg);
    n_err++;
    n_kind[kind]++;
    if (n_printed < max_print) begin
      $display("%0t CHECK FAIL %s: %s", $time, kind_name(kind), msg);
      n_printed++;
    end
  endfunction

  task automatic report();
    $display("CHECKERS: %0d cycles checked, %0d violations", n_eval, n_err);
    for (int k = 0; k < N_CHECK; k++) begin
      if (n_kind[k] != 0) $display("CHECKERS:   %s %0d", kind_name(k), n_kind[k]);
    end
  endtask

  // ===========================================================================
  // Previous-cycle samples
  // ===========================================================================
  logic [    N_DOM-1:0]             clk_en_q;
  logic [    N_DOM-1:0][ N_SEG-1:0] seg_en_q;
  logic [    N_DOM-1:0][ N_SEG-1:0] seg_ack_q;
  logic [    N_DOM-1:0]             save_req_q;
  logic [    N_DOM-1:0]             save_ack_q;
  logic [    N_DOM-1:0]             restore_req_q;
  logic [    N_DOM-1:0]             restore_ack_q;
  logic [   N_CORE-1:0]             qreq_q;
  logic [   N_CORE-1:0]             qack_q;
  logic [N_CLUSTER-1:0]             freq_q;
  logic [N_CLUSTER-1:0]             fabort_q;
  logic [N_CLUSTER-1:0]             fdone_q;
  logic [N_CLUSTER-1:0]             fdone_q2;
  logic [N_CLUSTER-1:0]             fdone_q3;
  logic [   N_RAIL-1:0][ VID_W-1:0] vid_q;
  logic [   N_RAIL-1:0]             rreq_q;
  logic [   N_RAIL-1:0]             rack_q;
  logic [    N_PLL-1:0][FREQ_W-1:0] pfreq_q;
  logic [    N_PLL-1:0]             pupd_q;
  logic [    N_PLL-1:0]             plock_q;
  logic [    N_PLL-1:0][       1:0] pll_phase;
  logic                             creq_q;
  logic                             cready_q;
  logic [    N_DOM-1:0][      15:0] lost_q;
  logic [    N_DOM-1:0][      15:0] exposed_q;
  int                               wake_wait     [N_DOM];
  logic [    N_DOM-1:0]             wake_flagged;
  logic                             primed;
  logic [    N_PLL-1:0][FREQ_W-1:0] pll_prev_word;
  logic [    N_PLL-1:0][FREQ_W-1:0] pll_out_q;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic logic [N_SEG-1:0] used_mask(input int d);
    return N_SEG'((1 << dom_segs(d)) - 1);
  endfunction

  function automatic logic dom_pg(input int d);
    logic [N_SEG-1:0] m;
    m = used_mask(d);
    return ((i_dom_seg_en[d] & m) == m) && ((i_dom_seg_ack[d] & m) == m);
  endfunction

  function automatic logic dom_any_on(input int d);
    logic [N_SEG-1:0] m;
    m = used_mask(d);
    return ((i_dom_seg_en[d] | i_dom_seg_ack[d]) & m) != '0;
  endfunction

  function automatic logic dom_running(input int d);
    logic r;
    r = i_dom_clk_en[d] && i_dom_rst_n[d] && !i_dom_iso[d] && dom_pg(d);
    if (d < N_CORE) r = r && !i_core_quiesce_req[d];
    return r;
  endfunction

  // VID of the first table entry whose word is at least w, else entry 7.
  // The table arrives flat, entry e of PLL p at index p x 8 + e, because
  // Icarus cannot index a packed array of three dimensions by a variable.
  function automatic int need_of(input int p, input logic [FREQ_W-1:0] w);
    for (int e = 0; e < N_PSTATE; e++)
    if (i_tbl_word[(p*N_PSTATE+e)*FREQ_W+:FREQ_W] >= w)
      return int'(i_tbl_vid[(p*N_PSTATE+e)*VID_W+:VID_W]);
    return int'(i_tbl_vid[(p*N_PSTATE+N_PSTATE-1)*VID_W+:VID_W]);
  endfunction

  function automatic logic dom_wake_src(input int d);
    if (d < N_CORE) return i_core_irq[d] || (d == DOM_CORE0 && i_ext_wake);
    if (d >= DEV_BASE && d < DEV_BASE + N_DEV) return i_dev_wake[d-DEV_BASE];
    return 1'b0;
  endfunction

  // Wake bound: counts the cycles in which a domain with a wake source is not
  // running, and flags each wake once when its count passes the bound
  task automatic wake_bound_step(input int d);
    if (i_chk_en && !i_wake_chk_mask[d] && dom_wake_src(d) && !dom_running(d)) begin
      wake_wait[d] = wake_wait[d] + 1;
      if (wake_wait[d] > i_wake_bound[d] && !wake_flagged[d]) begin
        wake_flagged[d] = 1'b1;
        fail(C_WAKE_BOUND, $sformatf(
             "dom %0d not running %0d cycles after its wake", d, wake_wait[d]));
      end
    end else begin
      wake_wait[d]    = 0;
      wake_flagged[d] = 1'b0;
    end
  endtask

  // Request/acknowledge pair: returns the violation kind or -1. With
  // may_withdraw set, a request may fall before its acknowledge, as the
  // sequencer does on an abort or a timeout of quiesce, save and restore.
  // The responder may then still raise the acknowledge in the first cycle
  // with the request low, because it took the request at that edge.
  function automatic int hs_rule(input logic req_q, input logic req, input logic ack_q,
                                 input logic ack, input logic chk, input logic may_withdraw);
    if (!req_q && req && ack) return C_REQ_RISE;
    if (chk && !may_withdraw && req_q && !req && !ack) return C_REQ_FALL;
    if (chk && !ack_q && ack && !req && !(may_withdraw && req_q)) return C_ACK_SIDE;
    if (chk && ack_q && !ack && req) return C_ACK_SIDE;
    return -1;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================
  // Every rule below depends only on the inputs of this and the previous
  // cycle, so a cycle whose inputs equal the previous cycle's cannot break
  // one that held before; such cycles skip the rules to keep Icarus fast.
  // The wake bound counts every cycle while a wake source is high. The
  // P-state table has a copy of its own, because it does not fit the
  // snapshot, and a table write that raises the need of a clocked domain's
  // word must be judged in its own cycle.
  logic [2047:0] snap;
  logic [2047:0] snap_q;
  logic [N_PLL*N_PSTATE*(FREQ_W+VID_W)-1:0] tbl_q;

  always_comb begin
    snap = 2048'({
      i_chk_en,
      i_aon_chk_en,
      i_dom_clk_en,
      i_dom_iso,
      i_dom_rst_n,
      i_dom_save_req,
      i_dom_save_ack,
      i_dom_restore_req,
      i_dom_restore_ack,
      i_dom_seg_en,
      i_dom_seg_ack,
      i_core_quiesce_req,
      i_core_quiesce_ack,
      i_l2_flush_req,
      i_l2_flush_abort,
      i_l2_flush_done,
      i_l2_dirty,
      i_rail_vid,
      i_rail_req,
      i_rail_ack,
      i_pll_freq,
      i_pll_update,
      i_pll_lock,
      i_clk_req,
      i_clk_ready,
      i_prdata,
      i_pready,
      i_pslverr,
      i_irq,
      i_pll_en,
      i_thermal_trip,
      i_cluster_throttle,
      i_err_lost,
      i_err_exposed,
      i_rail_vout,
      i_pll_freq_out,
      i_io_vid
    });
  end

  always @(posedge i_clk) begin
    int   k;
    int   p;
    logic full;
    full = (snap !== snap_q) || ({i_tbl_word, i_tbl_vid} !== tbl_q);
    snap_q <= snap;
    tbl_q  <= {i_tbl_word, i_tbl_vid};
    if (!i_por_n) begin
      primed <= 1'b0;
    end else if (!primed) begin
      primed <= i_chk_en;
      for (int d = 0; d < N_DOM; d++) begin
        wake_wait[d]    = 0;
        wake_flagged[d] = 1'b0;
      end
      for (int l = 0; l < N_PLL; l++) pll_phase[l] = 2'd0;
    end else if (!full) begin
      n_eval++;
      for (int d = 0; d < N_DOM; d++) wake_bound_step(d);
    end else begin
      n_eval++;

      // Unknown outputs; a reduction XOR is X when any bit is X or Z, and is
      // used because $isunknown of a concatenation misreports in Icarus.
      if ((^{i_dom_clk_en, i_dom_iso, i_dom_rst_n, i_dom_save_req, i_dom_restore_req,
             i_dom_seg_en, i_core_quiesce_req, i_l2_flush_req, i_l2_flush_abort, i_rail_vid,
             i_rail_req, i_pll_freq, i_pll_update, i_pll_en, i_clk_req, i_pready, i_irq,
             i_thermal_trip, i_cluster_throttle}) === 1'bx
          || (i_pready && (^{i_prdata, i_pslverr}) === 1'bx)) begin
        fail(C_X_OUT, "an output to the SoC is X or Z");
      end

      for (int d = 0; d < N_DOM; d++) begin
        logic [N_SEG-1:0] m;
        m = used_mask(d);

        // Isolation and reset before switch-off, until power good
        if (!dom_pg(d) && !i_dom_iso[d])
          fail(C_ISO_PWR, $sformatf(
               "dom %0d isolation low while not powered (en %b ack %b)",
               d,
               i_dom_seg_en[d] & m,
               i_dom_seg_ack[d] & m
               ));
        if (!dom_pg(d) && i_dom_rst_n[d])
          fail(C_RST_PWR, $sformatf(
               "dom %0d out of reset while not powered (en %b ack %b)",
               d,
               i_dom_seg_en[d] & m,
               i_dom_seg_ack[d] & m
               ));

        // Segment enable rises only once its acknowledge has fallen
        if ((m & ~seg_en_q[d] & i_dom_seg_en[d] & i_dom_seg_ack[d]) != '0)
          fail(C_SEG_RISE, $sformatf(
               "dom %0d segment enable rose with ack high (en %b ack %b)",
               d,
               i_dom_seg_en[d],
               i_dom_seg_ack[d]
               ));

        // Domain model: unsaved state lost or exposed before restore
        if (i_err_lost[d] != lost_q[d])
          fail(C_STATE_LOST, $sformatf("dom %0d lost unsaved state", d));
        if (i_err_exposed[d] != exposed_q[d])
          fail(C_EXPOSED, $sformatf("dom %0d left isolation before its restore", d));

        // Tree rules
        p = dom_parent(d);
        if (i_chk_en && p != DOM_NONE) begin
          if (dom_any_on(d) && !dom_pg(p))
            fail(C_PARENT_PWR, $sformatf(
                 "dom %0d has a segment on while parent %0d is not powered", d, p));
          if (!clk_en_q[d] && i_dom_clk_en[d] && !i_dom_rst_n[d] && !i_dom_clk_en[p])
            fail(C_PARENT_CLK, $sformatf("dom %0d exit clock on while parent %0d clock off", d, p));
          if (!i_dom_iso[d] && i_dom_iso[p])
            fail(C_PARENT_ISO, $sformatf(
                 "dom %0d isolation released while parent %0d isolated", d, p));
        end

        // Save and restore handshakes
        k = hs_rule(save_req_q[d], i_dom_save_req[d], save_ack_q[d], i_dom_save_ack[d], i_chk_en,
                    1'b1);
        if (k >= 0) fail(k, $sformatf("dom %0d save handshake", d));
        k = hs_rule(
          restore_req_q[d],
          i_dom_restore_req[d],
          restore_ack_q[d],
          i_dom_restore_ack[d],
          i_chk_en,
          1'b1
        );
        if (k >= 0) fail(k, $sformatf("dom %0d restore handshake", d));

        wake_bound_step(d);
      end

      // L2 switch-off with dirty lines
      for (int l = 0; l < N_CLUSTER; l++) begin
        if (i_chk_en && ((seg_en_q[DOM_L2_0+l] & ~i_dom_seg_en[DOM_L2_0+l]) != '0)
            && i_l2_dirty[l] != 0 && !i_ret_held[DOM_L2_0+l])
          fail(C_DIRTY_OFF, $sformatf("L2 %0d switched off with %0d dirty lines", l, i_l2_dirty[l]
               ));

        // Flush handshake and abort
        k = hs_rule(freq_q[l], i_l2_flush_req[l], fdone_q[l], i_l2_flush_done[l], i_chk_en, 1'b0);
        // An L2 model told to hold done breaks its own side on purpose; the
        // rules on the request still apply. A done that such a model raises
        // before any request is judged as the flush interface sees it, two
        // synchronizer edges late, so the request may rise over a done that
        // was still low at the pin three cycles earlier.
        if (k == C_REQ_RISE && i_l2_done_fault[l] && !fdone_q3[l]) k = -1;
        if (k >= 0 && !(k == C_ACK_SIDE && i_l2_done_fault[l]))
          fail(k, $sformatf("L2 %0d flush handshake", l));
        if (i_l2_flush_abort[l] && !i_l2_flush_req[l])
          fail(C_FLUSH_ABORT, $sformatf("L2 %0d abort high without request", l));
        if (i_chk_en && fabort_q[l] && !i_l2_flush_abort[l] && i_l2_flush_req[l])
          fail(C_FLUSH_ABORT, $sformatf("L2 %0d abort dropped before request", l));
      end

      // Quiesce handshakes
      for (int c = 0; c < N_CORE; c++) begin
        k = hs_rule(qreq_q[c], i_core_quiesce_req[c], qack_q[c], i_core_quiesce_ack[c], i_chk_en,
                    1'b1);
        if (k >= 0) fail(k, $sformatf("core %0d quiesce handshake", c));
      end

      // Regulators
      for (int r = 0; r < N_RAIL; r++) begin
        k = hs_rule(rreq_q[r], i_rail_req[r], rack_q[r], i_rail_ack[r], i_chk_en, 1'b0);
        if (k == C_REQ_FALL && i_rail_withheld[r]) k = -1;
        if (k >= 0) fail(k, $sformatf("rail %0d handshake", r));
        if (rreq_q[r] && i_rail_req[r] && vid_q[r] != i_rail_vid[r])
          fail(C_RAIL_VID, $sformatf("rail %0d VID changed during its request", r));
      end

      // PLL updates: lock falls, lock rises, then update drops
      for (int l = 0; l < N_PLL; l++) begin
        if (pupd_q[l] && i_pll_update[l] && pfreq_q[l] != i_pll_freq[l])
          fail(C_PLL_SEQ, $sformatf("PLL %0d word changed during its update", l));
        if (!pupd_q[l] && i_pll_update[l]) pll_phase[l] = 2'd1;
        else if (pll_phase[l] == 2'd1 && plock_q[l] && !i_pll_lock[l]) pll_phase[l] = 2'd2;
        else if (pll_phase[l] == 2'd2 && !plock_q[l] && i_pll_lock[l]) pll_phase[l] = 2'd3;
        if (pupd_q[l] && !i_pll_update[l]) begin
          if (i_chk_en && pll_phase[l] != 2'd3 && !i_pll_withheld[l])
            fail(C_PLL_SEQ, $sformatf("PLL %0d update dropped before relock", l));
          pll_phase[l] = 2'd0;
        end
      end

      // Rail at or above the need of every clocked domain's PLL word; while
      // a PLL relocks its clock may be at either word
      for (int d = 0; d < N_DOM; d++) begin
        int                r;
        int                need;
        logic [FREQ_W-1:0] w;
        r = dom_rail(d);
        p = dom_pll(d);
        if (i_chk_en && i_dom_clk_en[d]) begin
          if (p == PLL_NONE) begin
            need = int'(i_io_vid);
          end else if (i_pll_en[p]) begin
            w    = (i_pll_freq_out[p] != pll_out_q[p]) ? pll_out_q[p] : pll_prev_word[p];
            need = need_of(p, i_pll_freq_out[p]);
            if (!i_pll_lock[p] && need_of(p, w) > need) need = need_of(p, w);
          end else begin
            need = 0;
          end
          if (int'(i_rail_vout[r]) < need)
            fail(C_RAIL_NEED, $sformatf(
                 "dom %0d clocked with rail %0d at VID 0x%02h below its need 0x%02h",
                 d,
                 r,
                 i_rail_vout[r],
                 need
                 ));
        end
      end

    end

    clk_en_q      <= i_dom_clk_en;
    seg_en_q      <= i_dom_seg_en;
    seg_ack_q     <= i_dom_seg_ack;
    save_req_q    <= i_dom_save_req;
    save_ack_q    <= i_dom_save_ack;
    restore_req_q <= i_dom_restore_req;
    restore_ack_q <= i_dom_restore_ack;
    qreq_q        <= i_core_quiesce_req;
    qack_q        <= i_core_quiesce_ack;
    freq_q        <= i_l2_flush_req;
    fabort_q      <= i_l2_flush_abort;
    fdone_q       <= i_l2_flush_done;
    fdone_q2      <= fdone_q;
    fdone_q3      <= fdone_q2;
    vid_q         <= i_rail_vid;
    rreq_q        <= i_rail_req;
    rack_q        <= i_rail_ack;
    pfreq_q       <= i_pll_freq;
    pupd_q        <= i_pll_update;
    plock_q       <= i_pll_lock;
    lost_q        <= i_err_lost;
    exposed_q     <= i_err_exposed;
    pll_out_q     <= i_pll_freq_out;
    for (int l = 0; l < N_PLL; l++) begin
      if (!i_por_n) pll_prev_word[l] <= '0;
      else if (i_pll_freq_out[l] != pll_out_q[l]) pll_prev_word[l] <= pll_out_q[l];
    end
  end

  // ===========================================================================
  // Regulator timeouts
  // ===========================================================================
  // A request whose acknowledge the regulator model withholds must fall
  // exactly when the regulator timeout expires, after 16 x TIMEOUT3.RAIL + 1
  // cycles high, and the next request of that rail must not rise before
  // four cycles low, the quiet wait for a late acknowledge. Every cycle is
  // counted here, so this block does not take the shortcut above.
  int                rail_high    [N_RAIL];
  int                rail_low     [N_RAIL];
  int                rail_timeouts[N_RAIL];
  logic [N_RAIL-1:0] rail_to_open;
  logic [N_RAIL-1:0] rail_req_q;

  initial for (int r = 0; r < N_RAIL; r++) rail_timeouts[r] = 0;

  always @(posedge i_clk) begin
    for (int r = 0; r < N_RAIL; r++) begin
      if (!i_por_n) begin
        rail_high[r]    = 0;
        rail_low[r]     = 0;
        rail_to_open[r] = 1'b0;
      end else begin
        if (rail_req_q[r] && !i_rail_req[r] && !i_rail_ack[r] && i_rail_withheld[r]) begin
          if (i_chk_en) begin
            rail_timeouts[r]++;
            if (i_rail_timeout == 0 || rail_high[r] != 16 * int'(i_rail_timeout) + 1)
              fail(C_RAIL_TIMEOUT, $sformatf(
                   "rail %0d withheld request high %0d cycles, TIMEOUT3.RAIL %0d gives %0d",
                   r,
                   rail_high[r],
                   i_rail_timeout,
                   16 * int'(i_rail_timeout) + 1
                   ));
          end
          rail_to_open[r] = 1'b1;
        end
        if (!rail_req_q[r] && i_rail_req[r]) begin
          if (i_chk_en && rail_to_open[r] && rail_low[r] < 4)
            fail(C_RAIL_TIMEOUT, $sformatf(
                 "rail %0d request raised %0d cycles after its timeout, inside the quiet wait",
                 r,
                 rail_low[r]
                 ));
          rail_to_open[r] = 1'b0;
        end
        rail_high[r] = i_rail_req[r] ? rail_high[r] + 1 : 0;
        rail_low[r]  = i_rail_req[r] ? 0 : rail_low[r] + 1;
      end
    end
    rail_req_q <= i_rail_req;
  end

  // ===========================================================================
  // PLL timeouts
  // ===========================================================================
  // An update whose lock the PLL model withholds must fall exactly when the
  // PLL timeout expires. The unit sees the lock low two cycles after it
  // falls at the pin, enters PLL_LOCK one cycle later and drops the update
  // after 16 x TIMEOUT3.PLL + 1 cycles there, so the update stays high for
  // 16 x TIMEOUT3.PLL + 4 cycles with the lock low. The next update of that
  // PLL must not rise before the lock is high again. Every cycle is counted
  // here, as for the regulators.
  int               pll_low      [N_PLL];
  int               pll_timeouts [N_PLL];
  logic [N_PLL-1:0] pll_to_open;
  logic [N_PLL-1:0] pll_late;
  logic [N_PLL-1:0] pll_upd_seen;
  int               pll_expect;

  initial for (int l = 0; l < N_PLL; l++) pll_timeouts[l] = 0;

  always @(posedge i_clk) begin
    pll_expect = 16 * int'(i_pll_timeout) + 4;
    for (int l = 0; l < N_PLL; l++) begin
      if (!i_por_n) begin
        pll_low[l]     = 0;
        pll_to_open[l] = 1'b0;
        pll_late[l]    = 1'b0;
      end else begin
        if (pll_upd_seen[l] && !i_pll_update[l] && i_pll_withheld[l]) begin
          if (i_chk_en) begin
            pll_timeouts[l]++;
            if (i_pll_timeout == 0 || pll_low[l] != pll_expect)
              fail(C_PLL_TIMEOUT, $sformatf(
                   "PLL %0d withheld update high %0d cycles with the lock low, TIMEOUT3.PLL %0d gives %0d",
                   l,
                   pll_low[l],
                   i_pll_timeout,
                   pll_expect
                   ));
          end
          pll_to_open[l] = 1'b1;
        end
        if (i_chk_en && i_pll_update[l] && !i_pll_lock[l] && i_pll_withheld[l] && !pll_late[l]
            && i_pll_timeout != 0 && pll_low[l] >= pll_expect) begin
          pll_late[l] = 1'b1;
          fail(
              C_PLL_TIMEOUT, $sformatf(
              "PLL %0d withheld update still high after %0d cycles with the lock low", l, pll_expect
              ));
        end
        if (!pll_upd_seen[l] && i_pll_update[l]) begin
          if (i_chk_en && pll_to_open[l] && !i_pll_lock[l])
            fail(C_PLL_TIMEOUT, $sformatf(
                 "PLL %0d update raised with the lock low after its timeout", l));
          pll_to_open[l] = 1'b0;
          pll_late[l]    = 1'b0;
        end
        pll_low[l] = (i_pll_update[l] && !i_pll_lock[l]) ? pll_low[l] + 1 :
                     (i_pll_update[l] ? pll_low[l] : 0);
      end
    end
    pll_upd_seen <= i_pll_update;
  end

  // Control clock request, sampled on the reference clock: the control
  // clock stops in package sleep, so i_clk never sees ready low before the
  // request rises again. The request falls only with ready high and may
  // rise again before ready falls. Ready then either stays high or falls
  // before the 8th reference edge after that rise, and every ready fall
  // lasts at least 3 reference cycles.
  localparam int CLK_LATE_FALL_EDGES = 8;
  localparam int CLK_READY_LOW_MIN = 3;

  int creq_age;
  int cready_low;

  always @(posedge i_ref_clk) begin
    int k;
    if (i_por_n === 1'b1) begin
      k = hs_rule(creq_q, i_clk_req, cready_q, i_clk_ready, i_aon_chk_en, 1'b0);
      if (k == C_REQ_FALL) fail(C_CLK_REQ, "clock request fell with ready low");
      if (k == C_ACK_SIDE && !cready_q)
        fail(C_CLK_REQ, "clock ready rose with the request low");
      if (i_aon_chk_en && cready_q && !i_clk_ready && i_clk_req
          && creq_age >= CLK_LATE_FALL_EDGES)
        fail(C_CLK_REQ, $sformatf("clock ready fell %0d reference edges after the request rose",
                                  creq_age));
      if (i_aon_chk_en && !cready_q && i_clk_ready && cready_low < CLK_READY_LOW_MIN)
        fail(C_CLK_REQ, $sformatf("clock ready low for %0d reference cycles", cready_low));
    end
    creq_age   <= (!creq_q && i_clk_req) ? 1 : (i_clk_req ? creq_age + 1 : 0);
    cready_low <= i_clk_ready ? 0 : cready_low + 1;
    creq_q     <= i_clk_req;
    cready_q   <= i_clk_ready;
  end

  // ===========================================================================
  // Rails without a usable sensor
  // ===========================================================================
  // Sensor ages count the ticks seen on the control clock, one per clock
  // restart as in the design, which sees each tick a few cycles after the
  // reference edge. A sensor is surely stale once its age passes the stale
  // limit by one. A rail whose mapped sensors are all surely stale, or that
  // has none, must then keep every enabled PLL at or below the word of the
  // fail-safe P-state once its rail engine has had LOST_SETTLE quiet
  // cycles. A change of the settings restarts the wait.
  localparam int LOST_SCAN = 64;
  localparam int LOST_SETTLE = 512;

  int                                         sensor_age   [N_SENSOR];
  int                                         ticks_q;
  int                                         lost_cycles  [  N_RAIL];
  int                                         quiet_cycles [   N_PLL];
  logic [       N_PLL-1:0]                    lost_flagged;
  logic [N_SENSOR*3+16+3-1:0]                 lost_cfg_q;
  logic [N_PLL*N_PSTATE*FREQ_W-1:0]           lost_tbl_q;

  initial ticks_q = 0;

  function automatic int rail_of_pll(input int p);
    if (p < N_CLUSTER) return p;
    if (p == PLL_GPU) return RAIL_GFX;
    return RAIL_SOC;
  endfunction

  always @(posedge i_clk) begin
    logic             tick;
    logic             lost;
    logic             changed;
    logic [N_RAIL-1:0] busy;
    int               word;
    int               r;
    tick    = (i_ticks != ticks_q);
    ticks_q = i_ticks;
    changed = ({i_sensor_map, i_stale_ticks, i_failsafe} !== lost_cfg_q)
            || (i_tbl_word !== lost_tbl_q);
    lost_cfg_q <= {i_sensor_map, i_stale_ticks, i_failsafe};
    lost_tbl_q <= i_tbl_word;
    for (int s = 0; s < N_SENSOR; s++) begin
      if (!i_chk_en || i_sensor_valid[s] === 1'b1) sensor_age[s] = 0;
      else if (tick && sensor_age[s] < 65535) sensor_age[s]++;
    end
    busy = i_rail_req;
    for (int p = 0; p < N_PLL; p++) if (i_pll_update[p]) busy[rail_of_pll(p)] = 1'b1;
    for (int q = 0; q < N_RAIL; q++) begin
      lost = (i_stale_ticks != 0);
      for (int s = 0; s < N_SENSOR; s++)
      if (int'(i_sensor_map[s]) == q && sensor_age[s] < int'(i_stale_ticks) + 1) lost = 1'b0;
      lost_cycles[q] = (lost && i_chk_en && !changed) ? lost_cycles[q] + 1 : 0;
    end
    for (int p = 0; p < N_PLL; p++) begin
      r = rail_of_pll(p);
      quiet_cycles[p] = (i_pll_en[p] && i_pll_lock[p] && !busy[r]) ? quiet_cycles[p] + 1 : 0;
      word = int'(i_tbl_word[(p*N_PSTATE+int'(i_failsafe))*FREQ_W+:FREQ_W]);
      if (i_failsafe != 3'(N_PSTATE - 1) && lost_cycles[r] >= LOST_SCAN + LOST_SETTLE
          && quiet_cycles[p] >= LOST_SETTLE && int'(i_pll_freq[p]) > word) begin
        if (!lost_flagged[p])
          fail(C_FAILSAFE, $sformatf(
               "PLL %0d at 0x%03h, above 0x%03h of FAILSAFE %0d, with rail %0d lost for %0d cycles",
               p, i_pll_freq[p], word, i_failsafe, r, lost_cycles[r]));
        lost_flagged[p] = 1'b1;
      end else begin
        lost_flagged[p] = 1'b0;
      end
    end
  end

  // ===========================================================================
  // APB select while the control clock is stopped
  // ===========================================================================
  // A select seen at a reference edge while the control clock is stopped must
  // stay high until the clock runs, because the package wake proof assumes
  // it. The bus pins change on the falling bus clock edge, so the select is
  // checked at every rising bus edge and, for a clock that restarts between
  // two bus edges, at every reference edge before its own sample.
  logic psel_ref_q;

  always @(posedge i_ref_clk) begin
    if (i_por_n !== 1'b1) begin
      psel_ref_q <= 1'b0;
    end else begin
      if (psel_ref_q && i_clk_run === 1'b0 && i_psel !== 1'b1)
        fail(C_APB_SEL_HELD, "APB select fell while the control clock was stopped");
      psel_ref_q <= i_psel;
    end
  end

  always @(posedge i_bus_clk) begin
    if (i_por_n === 1'b1 && psel_ref_q && i_clk_run === 1'b0 && i_psel !== 1'b1)
      fail(C_APB_SEL_HELD, "APB select fell while the control clock was stopped");
  end

  // ===========================================================================
  // Retention
  // ===========================================================================
  // Checked in every cycle. The order and token rules are judged by the
  // domain models and counted here. Isolation never falls while a retention
  // request or acknowledge is high, a request never rises over isolation
  // and never falls over a high acknowledge before power good. A rail with
  // a retained domain (acknowledge high) is never requested below its
  // RET_VID and sits at or above it except while a regulator request is in
  // flight or for RET_VID_LAG cycles with none. With R enabled for a kind,
  // a core's switch-on starts with its L2 clock off only for a wake, and the
  // clock of a core or L2 rises out of reset only for a wake of the domain
  // or a descendant since its clock last fell, one of its save or flush
  // requests within CAUSE_LAG cycles, or, for an L2, a core of its cluster
  // with its retention request high (the hold at the start of the flush).
  localparam int RET_VID_LAG = 32;
  localparam int CAUSE_LAG = 4;

  logic [N_RET-1:0]            r_req_q;
  logic [N_RET-1:0]            r_iso_q;
  logic [N_RET-1:0]            r_clk_q;
  logic [N_RET-1:0]            r_core_on_q;
  logic [N_RET-1:0]            r_save_q;
  logic [N_CLUSTER-1:0]        r_flush_q;
  logic [N_RAIL-1:0]           r_rreq_q;
  logic [N_DOM-1:0][15:0]      r_order_q;
  logic [N_DOM-1:0][15:0]      r_token_q;
  logic [N_RET-1:0]            r_wake_seen;
  int                          r_cause_wait [N_RET];
  int                          r_low_cnt    [N_RAIL];
  logic [N_RAIL-1:0]           r_low_flagged;

  function automatic logic r_wake_pin(input int d);
    logic w;
    if (d < N_CORE) return dom_wake_src(d);
    w = (d == DOM_L2_0) && i_ext_wake;
    for (int c = 0; c < CORES_PER_CLUSTER; c++)
      if (i_core_irq[CORES_PER_CLUSTER*(d-DOM_L2_0)+c]) w = 1'b1;
    return w;
  endfunction

  always @(posedge i_clk) begin
    logic [N_RAIL-1:0] retained;
    logic              any_on;
    logic              cause;
    int                l;
    if (i_por_n !== 1'b1) begin
      r_wake_seen <= '0;
      for (int d = 0; d < N_RET; d++) r_cause_wait[d] = 0;
      for (int r = 0; r < N_RAIL; r++) begin
        r_low_cnt[r]     = 0;
        r_low_flagged[r] = 1'b0;
      end
    end else begin
      retained = '0;
      for (int d = 0; d < N_RET; d++) begin
        if (i_dom_ret_ack[d]) retained[dom_rail(d)] = 1'b1;
        any_on = (i_dom_seg_en[d] & used_mask(d)) != '0;

        if (i_chk_en) begin
          if (r_iso_q[d] && !i_dom_iso[d] && (i_dom_ret_req[d] || i_dom_ret_ack[d]))
            fail(C_ISO_RET, $sformatf("dom %0d isolation released with retention req %b ack %b", d,
                                      i_dom_ret_req[d], i_dom_ret_ack[d]));
          if (!r_req_q[d] && i_dom_ret_req[d] && i_dom_iso[d])
            fail(C_RET_REQ, $sformatf("dom %0d retention request rose while isolated", d));
          if (r_req_q[d] && !i_dom_ret_req[d] && i_dom_ret_ack[d] && !dom_pg(d))
            fail(C_RET_REQ, $sformatf("dom %0d retention request fell before power good", d));
        end

        // Core switch-on under an L2 whose clock is off
        if (d < N_CORE && i_chk_en && i_ret_en != '0 && !i_promo_chk_off && !r_core_on_q[d]
            && any_on && !i_dom_clk_en[dom_parent(d)] && !r_wake_seen[d] && !r_wake_pin(d))
          fail(C_PROMO_PARENT, $sformatf("core %0d switch-on started with L2 %0d clock off", d,
                                         dom_parent(d) - DOM_L2_0));

        // Cause of a clock enable rise out of reset
        cause = r_wake_seen[d] || r_wake_pin(d);
        if (d >= DOM_L2_0) begin
          for (int c = 0; c < CORES_PER_CLUSTER; c++)
            if (i_dom_ret_req[CORES_PER_CLUSTER*(d-DOM_L2_0)+c]) cause = 1'b1;
        end
        if (r_cause_wait[d] > 0) begin
          l = (d >= DOM_L2_0) ? d - DOM_L2_0 : 0;
          if ((!r_save_q[d] && i_dom_save_req[d])
              || (d >= DOM_L2_0 && !r_flush_q[l] && i_l2_flush_req[l]) || cause)
            r_cause_wait[d] = 0;
          else if (r_cause_wait[d] == 1) begin
            r_cause_wait[d] = 0;
            if (i_chk_en)
              fail(C_CLK_CAUSE, $sformatf(
                   "dom %0d clock enabled out of reset with no wake, save, flush or hold", d));
          end else r_cause_wait[d]--;
        end
        if (i_ret_en != '0 && !i_promo_chk_off && !r_clk_q[d] && i_dom_clk_en[d]
            && i_dom_rst_n[d] && !cause)
          r_cause_wait[d] = CAUSE_LAG;

        if (r_clk_q[d] && !i_dom_clk_en[d]) r_wake_seen[d] <= r_wake_pin(d);
        else if (r_wake_pin(d)) r_wake_seen[d] <= 1'b1;
      end

      for (int d = 0; d < N_DOM; d++) begin
        if (i_err_ret_order[d] != r_order_q[d])
          fail(C_RET_ORDER, $sformatf("dom %0d broke the retention pin order", d));
        if (i_err_token[d] != r_token_q[d])
          fail(C_RET_TOKEN, $sformatf("dom %0d ran with a lost or stale state token", d));
      end

      // Rails under retained domains
      for (int r = 0; r < N_RAIL; r++) begin
        if (i_chk_en && retained[r] && !r_rreq_q[r] && i_rail_req[r]
            && i_rail_vid[r] < i_ret_vid[r])
          fail(C_RET_VID, $sformatf("rail %0d requested at VID 0x%02h below RET_VID 0x%02h", r,
                                    i_rail_vid[r], i_ret_vid[r]));
        if (i_chk_en && retained[r] && !i_rail_req[r] && i_rail_vout[r] < i_ret_vid[r])
          r_low_cnt[r]++;
        else r_low_cnt[r] = 0;
        if (r_low_cnt[r] > RET_VID_LAG && !r_low_flagged[r]) begin
          r_low_flagged[r] = 1'b1;
          fail(C_RET_VID, $sformatf("rail %0d at VID 0x%02h below RET_VID 0x%02h, domain retained",
                                    r, i_rail_vout[r], i_ret_vid[r]));
        end else if (r_low_cnt[r] == 0) r_low_flagged[r] = 1'b0;
      end
    end
    r_req_q   <= i_dom_ret_req;
    r_iso_q   <= i_dom_iso[N_RET-1:0];
    r_clk_q   <= i_dom_clk_en[N_RET-1:0];
    r_save_q  <= i_dom_save_req[N_RET-1:0];
    r_flush_q <= i_l2_flush_req;
    r_rreq_q  <= i_rail_req;
    r_order_q <= i_err_ret_order;
    r_token_q <= i_err_token;
    for (int d = 0; d < N_RET; d++) r_core_on_q[d] <= (i_dom_seg_en[d] & used_mask(d)) != '0;
  end

  // ===========================================================================
  // Retention order
  // ===========================================================================
  // A retained state (model acknowledge high) with any used segment enable
  // low must sit on a rail whose settled VID is at or above RET_VID. The
  // settled VID is the lower of the VID last acknowledged and the regulator
  // output, because the design only learns of a new level from the
  // acknowledge. A RET_VID write while a domain is retained cannot take
  // effect at once, so the rail is excused until a regulator request of
  // that rail has been acknowledged, or for RET_VID_LAG cycles with none in
  // flight.
  //
  // From a retention request until the reset is released with the request,
  // acknowledge and isolation low, isolation rises only with the clock off.
  // A parent raises isolation only when every child had no used segment
  // enable or acknowledge high in that cycle and the one before.
  logic [N_RAIL-1:0][VID_W-1:0] ro_settled;
  logic [N_RAIL-1:0][VID_W-1:0] ro_ret_vid_q;
  logic [N_RAIL-1:0]            ro_excused;
  int                           ro_quiet       [N_RAIL];
  logic [N_RAIL-1:0]            ro_rack_q;
  logic [N_RAIL-1:0]            ro_vid_flagged;
  logic [ N_RET-1:0]            ro_path;
  logic [ N_RET-1:0]            ro_req_q;
  logic [ N_DOM-1:0]            ro_iso_q;
  logic [ N_DOM-1:0]            ro_lit_q;

  function automatic logic ro_lit(input int d);
    return ((i_dom_seg_en[d] | i_dom_seg_ack[d]) & used_mask(d)) != '0;
  endfunction

  always @(posedge i_clk) begin
    logic [N_RAIL-1:0]            held_off;
    logic [N_RAIL-1:0][DOM_W-1:0] held_dom;
    logic [ VID_W-1:0]            level;
    int                           p;
    if (i_por_n !== 1'b1) begin
      for (int r = 0; r < N_RAIL; r++) begin
        ro_settled[r] = i_rail_vout[r];
        ro_quiet[r]   = 0;
      end
      ro_excused     = '0;
      ro_vid_flagged = '0;
      ro_path        = '0;
    end else begin

      // Retained and switched off, per rail
      held_off = '0;
      held_dom = '0;
      for (int d = 0; d < N_RET; d++) begin
        if (i_ret_held[d] && (i_dom_seg_en[d] & used_mask(d)) != used_mask(d)) begin
          held_off[dom_rail(d)] = 1'b1;
          held_dom[dom_rail(d)] = DOM_W'(d);
        end
      end

      // Settled level against RET_VID
      for (int r = 0; r < N_RAIL; r++) begin
        if (!ro_rack_q[r] && i_rail_ack[r]) ro_settled[r] = i_rail_vid[r];
        if (i_ret_vid[r] != ro_ret_vid_q[r]) begin
          ro_excused[r] = 1'b1;
          ro_quiet[r]   = 0;
        end else if (ro_excused[r]) begin
          if (!i_rail_req[r]) ro_quiet[r]++;
          if ((!ro_rack_q[r] && i_rail_ack[r]) || ro_quiet[r] > RET_VID_LAG) ro_excused[r] = 1'b0;
        end
        level = (i_rail_vout[r] < ro_settled[r]) ? i_rail_vout[r] : ro_settled[r];
        if (i_chk_en && held_off[r] && !ro_excused[r] && level < i_ret_vid[r]) begin
          if (!ro_vid_flagged[r])
            fail(C_RET_VID_HELD, $sformatf(
                 "dom %0d retained with its segments off on rail %0d at VID 0x%02h, RET_VID 0x%02h",
                 held_dom[r], r, level, i_ret_vid[r]));
          ro_vid_flagged[r] = 1'b1;
        end else begin
          ro_vid_flagged[r] = 1'b0;
        end
      end

      // Isolation in the R path
      for (int d = 0; d < N_RET; d++) begin
        if (!i_chk_en) ro_path[d] = 1'b0;
        else if (!ro_req_q[d] && i_dom_ret_req[d]) ro_path[d] = 1'b1;
        if (i_chk_en && ro_path[d] && !ro_iso_q[d] && i_dom_iso[d] && i_dom_clk_en[d])
          fail(C_RET_ISO_CLK, $sformatf(
               "dom %0d isolation rose with its clock running (retention req %b ack %b)", d,
               i_dom_ret_req[d], i_dom_ret_ack[d]));
        if (!i_dom_ret_req[d] && !i_dom_ret_ack[d] && !i_dom_iso[d] && i_dom_rst_n[d])
          ro_path[d] = 1'b0;
      end

      // Parent isolation over its children
      for (int d = 0; d < N_DOM; d++) begin
        p = dom_parent(d);
        if (i_chk_en && p != DOM_NONE && !ro_iso_q[p] && i_dom_iso[p]
            && (ro_lit_q[d] || ro_lit(d)))
          fail(C_ISO_CHILD, $sformatf(
               "dom %0d isolation rose while child %0d had a segment on (en %b ack %b)", p, d,
               i_dom_seg_en[d] & used_mask(d), i_dom_seg_ack[d] & used_mask(d)));
      end
    end
    ro_ret_vid_q <= i_ret_vid;
    ro_rack_q    <= i_rail_ack;
    ro_req_q     <= i_dom_ret_req;
    ro_iso_q     <= i_dom_iso;
    for (int d = 0; d < N_DOM; d++) ro_lit_q[d] <= ro_lit(d);
  end

endmodule
