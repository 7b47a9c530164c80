// =============================================================================
// formal_domain_seq.sv : domain sequencer proof harness
// =============================================================================

module pnc_formal_domain_seq
  import pnc_pkg::*;
#(
    parameter int DOM = DOM_L2_0,
    parameter bit RET = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick,

    // Firmware and decision
    input logic                 i_sw_on,
    input logic                 i_retry,
    input logic [TIMEOUT_W-1:0] i_to_quiesce,
    input logic [TIMEOUT_W-1:0] i_to_save,
    input logic [TIMEOUT_W-1:0] i_to_restore,
    input logic [TIMEOUT_W-1:0] i_to_switch,
    input logic [TIMEOUT_W-1:0] i_to_ready,
    input logic [TIMEOUT_W-1:0] i_to_retain,
    input logic [TIMEOUT_W-1:0] i_to_rrestore,
    input logic [    DUR_W-1:0] i_uncore_delay,
    input logic                 i_dec_valid,
    input logic [    DUR_W-1:0] i_dec_wait,
    input logic                 i_dec_deep,
    input logic [    DUR_W-1:0] i_dec_promo,
    input logic                 i_promote,

    // Domain tree
    input logic i_wake,
    input logic i_entry_ok,
    input logic i_iso_ok,
    input logic i_parent_pg,
    input logic i_parent_clk,
    input logic i_parent_iso_off,
    input logic i_seg_grant,
    input logic i_ready,

    // Retention tree
    input logic i_ret_ok,
    input logic i_depth_off,
    input logic i_promote_deep,
    input logic i_promote_now,
    input logic i_parent_run,
    input logic i_parent_lost,
    input logic i_child_ret_fail,
    input logic i_child_ret_busy,
    input logic i_ret_vid_ok,

    // Domain and L2
    input logic             i_idle,
    input logic             i_quiesce_ack,
    input logic             i_save_ack,
    input logic             i_restore_ack,
    input logic [N_SEG-1:0] i_seg_ack,
    input logic             i_ret_ack,
    input logic             i_flush_busy,
    input logic             i_flush_done,
    input logic             i_flush_error,
    input logic             i_dirty_zero,
    input logic             i_evt_ack
);

  localparam kind_e KIND = dom_kind(DOM);
  localparam bit IS_CORE = KIND == KIND_CORE;
  localparam bit IS_L2 = KIND == KIND_L2;
  localparam logic [N_SEG-1:0] SEG_USED = N_SEG'((1 << dom_segs(DOM)) - 1);

  // ===========================================================================
  // Reset and neighbour inputs as pnc_top connects them
  // ===========================================================================
  logic [1:0] sw_delay_r;
  logic       rst_sw_n;
  logic       promote;
  logic       idle;
  logic       quiesce_ack;
  logic       dirty_zero;
  logic       ret_ok;
  logic       depth_off;
  logic       promote_deep;
  logic       promote_now;
  logic       child_ret_fail;
  logic       child_ret_busy;
  logic       parent_lost;

  // Switch reset lags the control reset by two edges, as in pnc_rst_clk
  always_ff @(posedge i_clk) begin
    sw_delay_r <= {sw_delay_r[0], i_rst_n};
  end

  assign rst_sw_n       = i_rst_n | sw_delay_r[1];
  assign promote        = IS_CORE ? i_promote : 1'b0;
  assign idle           = IS_CORE ? i_idle : 1'b1;
  assign quiesce_ack    = IS_CORE ? i_quiesce_ack : 1'b0;
  assign dirty_zero     = IS_L2 ? i_dirty_zero : 1'b1;

  // Retention tree inputs of a core come from its L2, those of an L2 from
  // its cores
  assign ret_ok         = IS_L2 && i_ret_ok;
  assign depth_off      = IS_CORE && i_depth_off;
  assign promote_deep   = IS_CORE && i_promote_deep;
  assign promote_now    = IS_CORE && i_promote_now;
  assign child_ret_fail = IS_L2 && i_child_ret_fail;
  assign child_ret_busy = IS_L2 && i_child_ret_busy;
  assign parent_lost    = IS_CORE && i_parent_lost;

  // ===========================================================================
  // Unit
  // ===========================================================================
  logic                        seg_req;
  logic                        flush_go;
  logic                        quiesce_req;
  logic                        iso;
  logic                        save_req;
  logic                        restore_req;
  logic       [     N_SEG-1:0] seg_en;
  logic                        clk_en_nxt;
  logic                        rst_n_nxt;
  seq_state_e                  state;
  logic                        off;
  logic                        gated;
  logic                        pwr_good;
  logic                        clk_on;
  logic                        awake;
  logic                        faulted;
  logic                        promote_out;
  logic                        evt_valid;
  logic       [EVT_CODE_W-1:0] evt_code;
  logic                        ret_req;
  logic                        ret_held;
  // verilator lint_off UNUSEDSIGNAL
  logic                        ret_down;
  logic                        ret_busy;
  logic                        ret_committed;
  logic                        ret_fail;
  logic                        ret_deep_hold;
  logic                        ret_flush_hold;
  logic                        ret_run;
  logic                        ret_lost;
  logic                        ret_entry;
  logic                        ret_promo_start;
  // verilator lint_on UNUSEDSIGNAL

  pnc_domain_seq #(
      .DOM(DOM)
  ) u_seq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rst_sw_n      (rst_sw_n),
      .i_tick          (i_tick),
      .i_sw_on         (i_sw_on),
      .i_retry         (i_retry),
      .i_to_quiesce    (i_to_quiesce),
      .i_to_save       (i_to_save),
      .i_to_restore    (i_to_restore),
      .i_to_switch     (i_to_switch),
      .i_to_ready      (i_to_ready),
      .i_to_retain     (i_to_retain),
      .i_to_rrestore   (i_to_rrestore),
      .i_uncore_delay  (i_uncore_delay),
      .i_dec_valid     (i_dec_valid),
      .i_dec_wait      (i_dec_wait),
      .i_dec_deep      (i_dec_deep),
      .i_dec_promo     (i_dec_promo),
      .i_promote       (promote),
      .i_wake          (i_wake),
      .i_entry_ok      (i_entry_ok),
      .i_iso_ok        (i_iso_ok),
      .i_parent_pg     (i_parent_pg),
      .i_parent_clk    (i_parent_clk),
      .i_parent_iso_off(i_parent_iso_off),
      .o_seg_req       (seg_req),
      .i_seg_grant     (i_seg_grant),
      .i_ready         (i_ready),
      .i_ret_ok        (ret_ok),
      .i_depth_off     (depth_off),
      .i_promote_deep  (promote_deep),
      .i_promote_now   (promote_now),
      .i_parent_run    (i_parent_run),
      .i_parent_lost   (parent_lost),
      .i_child_ret_fail(child_ret_fail),
      .i_child_ret_busy(child_ret_busy),
      .i_ret_vid_ok    (i_ret_vid_ok),
      .i_idle          (idle),
      .i_quiesce_ack   (quiesce_ack),
      .i_save_ack      (i_save_ack),
      .i_restore_ack   (i_restore_ack),
      .i_seg_ack       (i_seg_ack),
      .i_ret_ack       (i_ret_ack),
      .o_flush_go      (flush_go),
      .i_flush_busy    (i_flush_busy),
      .i_flush_done    (i_flush_done),
      .i_flush_error   (i_flush_error),
      .i_dirty_zero    (dirty_zero),
      .o_quiesce_req   (quiesce_req),
      .o_iso           (iso),
      .o_save_req      (save_req),
      .o_restore_req   (restore_req),
      .o_seg_en        (seg_en),
      .o_ret_req       (ret_req),
      .o_clk_en_nxt    (clk_en_nxt),
      .o_rst_n_nxt     (rst_n_nxt),
      .o_state         (state),
      .o_off           (off),
      .o_gated         (gated),
      .o_pwr_good      (pwr_good),
      .o_clk_on        (clk_on),
      .o_awake         (awake),
      .o_faulted       (faulted),
      .o_promote       (promote_out),
      .o_down          (ret_down),
      .o_ret           (ret_held),
      .o_ret_busy      (ret_busy),
      .o_committed     (ret_committed),
      .o_ret_fail      (ret_fail),
      .o_deep_hold     (ret_deep_hold),
      .o_flush_hold    (ret_flush_hold),
      .o_run           (ret_run),
      .o_lost          (ret_lost),
      .o_ret_entry     (ret_entry),
      .o_promo_start   (ret_promo_start),
      .o_evt_valid     (evt_valid),
      .o_evt_code      (evt_code),
      .i_evt_ack       (i_evt_ack)
  );

  // ===========================================================================
  // Observers
  // ===========================================================================
  // Spec clock and reset columns of each state
  function automatic logic clock_col(input seq_state_e s);
    return s inside {SEQ_RUN, SEQ_N_HOLD, SEQ_N_QUIESCE, SEQ_N_FLUSH, SEQ_N_SAVE, SEQ_N_ISO,
                     SEQ_N_RST, SEQ_A_UNWIND, SEQ_X_RST, SEQ_X_RESTORE, SEQ_X_ISO, SEQ_X_QUIESCE,
                     SEQ_X_RRESTORE};
  endfunction

  // R_LOST asserts the reset once it is isolated
  function automatic logic reset_col(input seq_state_e s, input logic iso);
    return s inside {SEQ_N_RST, SEQ_N_SWOFF, SEQ_OFF, SEQ_FAULT, SEQ_X_SEG, SEQ_X_CLK, SEQ_X_RST,
                     SEQ_X_HOLD, SEQ_RET, SEQ_X_RRESTORE} || (s == SEQ_R_LOST && iso);
  endfunction

  // Exit steps before the clock has run with the reset released
  function automatic logic early_exit(input seq_state_e s);
    return s inside {SEQ_X_SEG, SEQ_X_CLK, SEQ_X_HOLD, SEQ_X_RST, SEQ_X_RRESTORE};
  endfunction

  logic seg_all_on;
  logic ack_all_off;
  logic save_done;
  logic flush_clean;
  logic restore_done;
  logic rrestore_done;

  assign seg_all_on   = (seg_en & i_seg_ack & SEG_USED) == SEG_USED;
  assign ack_all_off  = (i_seg_ack & SEG_USED) == '0;
  assign save_done    = (state == SEQ_N_SAVE) && save_req && i_save_ack;
  assign flush_clean  = (state == SEQ_N_FLUSH) && flush_go && i_flush_done && dirty_zero;
  assign restore_done = (state == SEQ_X_RESTORE) && restore_req && i_restore_ack;

  // Retention restore complete, and an acknowledge lost while held
  assign rrestore_done = (state == SEQ_X_RRESTORE) && !ret_req && !i_ret_ack;

  // Past values, valid once live_r is set
  logic       [      1:0] init_r = 2'd3;
  logic                   live_r = 1'b0;
  seq_state_e             state_r;
  logic                   iso_r;
  logic                   iso_rr;
  logic       [N_SEG-1:0] seg_en_r;
  logic       [N_SEG-1:0] ack_r;
  logic                   wake_r;
  logic                   rst_n_r;
  logic                   rst_sw_n_r;
  logic                   dirty_zero_r;
  logic                   seg_all_on_r;
  logic                   parent_iso_off_r;
  logic                   restore_done_r;
  logic                   flush_go_r;
  logic                   flush_busy_r;
  logic                   flush_done_r;
  logic                   flush_error_r;
  logic                   iso_ok_r;
  logic                   clk_pin;
  logic                   clk_pin_r;
  logic                   ret_req_r;
  logic                   ret_ack_r;
  logic                   ret_held_r;
  logic                   lost_r;
  logic                   lost_kept_r;
  logic                   ack_held_r;
  logic                   parent_lost_r;
  logic                   vid_ok_r;
  logic                   rst_pin;
  logic                   rst_pin_r;

  // Entry and exit history
  logic                   entry_saved_r;
  logic                   entry_flushed_r;
  logic                   ever_saved_r;
  logic                   exit_restored_r;
  logic                   exit_rrestored_r;
  logic                   wake_kept_r;
  logic                   lost_now;

  // The retained state is lost when the acknowledge falls while held
  assign lost_now = ret_req && ack_held_r && !i_ret_ack;

  always_ff @(posedge i_clk) begin
    init_r           <= (init_r != '0) ? init_r - 2'd1 : '0;
    live_r           <= init_r == '0;
    state_r          <= state;
    iso_r            <= iso;
    iso_rr           <= iso_r;
    seg_en_r         <= seg_en;
    ack_r            <= i_seg_ack;
    wake_r           <= i_wake;
    rst_n_r          <= i_rst_n;
    rst_sw_n_r       <= rst_sw_n;
    dirty_zero_r     <= dirty_zero;
    seg_all_on_r     <= seg_all_on;
    parent_iso_off_r <= i_parent_iso_off;
    restore_done_r   <= restore_done;
    flush_go_r       <= flush_go;
    flush_busy_r     <= i_flush_busy;
    flush_done_r     <= i_flush_done;
    flush_error_r    <= i_flush_error;
    iso_ok_r         <= i_iso_ok;
    clk_pin_r        <= clk_pin;
    ret_req_r        <= ret_req;
    ret_ack_r        <= i_ret_ack;
    ret_held_r       <= ret_held;
    lost_r           <= lost_now;
    lost_kept_r      <= evt_valid && (evt_code == EVT_RET_LOST) && !i_evt_ack;
    parent_lost_r    <= parent_lost;
    vid_ok_r         <= i_ret_vid_ok;
    rst_pin_r        <= rst_pin;

    // The acknowledge has been high since the request rose
    if (!i_rst_n) begin
      ack_held_r <= 1'b0;
    end else begin
      ack_held_r <= ret_req && (ack_held_r || (ret_req_r && i_ret_ack));
    end

    if (!i_rst_n || state == SEQ_RUN) begin
      entry_saved_r   <= 1'b0;
      entry_flushed_r <= 1'b0;
    end else begin
      entry_saved_r   <= entry_saved_r || save_done;
      entry_flushed_r <= entry_flushed_r || flush_clean;
    end

    if (!i_rst_n) begin
      ever_saved_r     <= 1'b0;
      exit_restored_r  <= 1'b0;
      exit_rrestored_r <= 1'b0;
      wake_kept_r      <= 1'b0;
    end else begin
      // A lost retention discards the save area with its retry
      ever_saved_r <= (state != SEQ_R_LOST) && (ever_saved_r || save_done);
      exit_restored_r <= (state != SEQ_X_RST) && (exit_restored_r || restore_done);
      exit_rrestored_r <= !(state inside {SEQ_X_RST, SEQ_RUN, SEQ_OFF})
                        && (exit_rrestored_r || rrestore_done);
      wake_kept_r     <= !parent_lost && (state != SEQ_X_SEG) && (state != SEQ_R_LOST) && (wake_kept_r
                       || (i_wake && (state == SEQ_N_SWOFF || state == SEQ_FAULT)));
    end
  end

  // Domain clock enable and reset flops of pnc_rst_clk
  always_ff @(posedge i_clk) begin
    clk_pin <= i_rst_n && clk_en_nxt;
    rst_pin <= !i_rst_n || !rst_n_nxt;
  end

  // ===========================================================================
  // Assumptions
  // ===========================================================================
  // The proof starts with three reset cycles, as the switch enables need
  // them after power-up. A cleaned L2 stays clean until a wake, because
  // its cores are clock gated or off from N_HOLD on.
  always_comb begin
    if (init_r != '0) assume (!i_rst_n);

    // A segment acknowledge rises only while its enable is high and falls
    // only while it is low, as the staged switches answer
    if (live_r) assume (((i_seg_ack & ~ack_r & ~seg_en_r) | (~i_seg_ack & ack_r & seg_en_r)) == '0);
    if (IS_L2 && entry_flushed_r && !i_wake) assume (dirty_zero);

    // Without RET every decision has depth OFF, as with R disabled
    if (!RET) assume (i_dec_deep);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic seg_fell;
  logic commit_edge;

  assign seg_fell    = |(seg_en_r & ~seg_en);
  assign commit_edge = live_r && rst_n_r && (state_r == SEQ_N_RST) && !wake_r && !lost_r;

  always_comb begin
    if (live_r && i_rst_n && rst_n_r) begin
      // Switch-off only at the commit edge, with isolation held two cycles
      // and either the state saved (and an L2 flushed clean) or the
      // retention request and acknowledge held in the commit cycle; or for
      // segments never acknowledged at an exit timeout; or, isolated, for a
      // core whose L2 is lost, or once the retained state is lost with every
      // child dark
      if (seg_fell) begin
        assert ((commit_edge && iso_r && iso_rr
                 && ((entry_saved_r && (!IS_L2 || (entry_flushed_r && dirty_zero_r)))
                     || (ret_req_r && ret_ack_r && ret_held_r)))
                || ((state_r == SEQ_X_SEG) && ((seg_en_r & ~seg_en & ack_r) == '0) && iso_r)
                || (IS_CORE && parent_lost_r && early_exit(state_r) && iso_r) ||
            (state_r == SEQ_R_LOST && iso_r && iso_ok_r));
      end

      // A core under a lost L2 is switched off before its clock runs with
      // the reset released, keeping a request it still holds
      if (IS_CORE && parent_lost_r && early_exit(state_r)) begin
        assert ((state == SEQ_N_SWOFF && seg_en == '0 && ret_req == ret_req_r)
                || state == SEQ_R_LOST);
      end

      // The retain step completes only on a rail at its retention VID
      if (state_r == SEQ_N_RETAIN && state == SEQ_N_ISO) assert (vid_ok_r && ret_held);

      // The commit edge switches every segment off, and nothing aborts after
      // it: from N_SWOFF and RET only power-down, the exit or a lost state
      if (commit_edge) assert (state == SEQ_N_SWOFF && seg_en == '0);
      if (state_r == SEQ_N_SWOFF) begin
        assert (state inside {SEQ_N_SWOFF, SEQ_OFF, SEQ_FAULT, SEQ_X_SEG, SEQ_RET, SEQ_R_LOST});
        if (state inside {SEQ_OFF, SEQ_X_SEG, SEQ_RET}) assert ((ack_r & SEG_USED) == '0);
      end
      if (state_r == SEQ_RET) assert (state inside {SEQ_RET, SEQ_X_SEG, SEQ_R_LOST});
      if (state == SEQ_N_SWOFF) begin
        assert ((state_r inside {SEQ_N_RST, SEQ_N_SWOFF} ||
                 (IS_CORE && parent_lost_r && early_exit(state_r))) && seg_en == '0);
      end
      if (state == SEQ_RET) assert (state_r inside {SEQ_N_SWOFF, SEQ_RET} && ret_held);

      // A flush error ends the flush step unless a wake, a done or a go
      // rise takes the cycle, so a stuck done cannot hold N_FLUSH
      if (state_r == SEQ_N_FLUSH && flush_error_r && !wake_r && !(flush_go_r && flush_done_r)
          && (flush_go_r || flush_busy_r)) begin
        assert (state == SEQ_N_WAIT && !flush_go && evt_valid);
        assert (evt_code == ((flush_go_r && !flush_busy_r) ? EVT_FLUSH_ERR : EVT_TO_FLUSH)
                || lost_kept_r);
      end

      // A wake in the commit cycle runs the exit tail of its depth
      if (state_r == SEQ_N_RST && wake_r && !lost_r) begin
        assert (state == (ret_held_r ? SEQ_X_RRESTORE : SEQ_X_RST));
      end

      // A wake after the commit cycle is kept and served
      if (state_r == SEQ_N_SWOFF && state inside {SEQ_OFF, SEQ_RET} && !parent_lost_r) begin
        assert (!wake_kept_r && !wake_r);
      end
      if (state_r == SEQ_FAULT && (wake_kept_r || wake_r) && !lost_r && !parent_lost_r) begin
        assert (state == SEQ_X_SEG);
      end
      if (state == SEQ_OFF) assert (!wake_kept_r);

      // Isolation released only once powered, clocked, out of reset and
      // restored when a save exists or the state was retained, or by an
      // abort before the commit cycle
      if (iso_r && !iso) begin
        assert (((state_r inside {SEQ_X_RESTORE, SEQ_X_ISO}) && seg_all_on_r && parent_iso_off_r
                 && clock_col(state_r) && !rst_pin_r && !ret_held_r &&
            (!ever_saved_r || exit_restored_r || restore_done_r || exit_rrestored_r)) ||
            (state_r == SEQ_N_ISO && wake_r && !ret_held_r) || (IS_L2 && state_r == SEQ_A_UNWIND));
      end

      // Isolated in every cycle of the retention restore, so an abort into it
      // keeps isolation as it was
      if (state == SEQ_X_RRESTORE) assert (iso);
      if (state == SEQ_X_RRESTORE && state_r != SEQ_X_RRESTORE) assert (iso_r);

      // Isolation rises only with the clock stopped and every child dark, in
      // N_ISO or in R_LOST, and a lost domain asserts its reset only once
      // isolated
      if (!iso_r && iso) begin
        assert (((state_r == SEQ_N_ISO && !wake_r) || state_r == SEQ_R_LOST) && iso_ok_r);
      end
      if (state_r == SEQ_R_LOST && !rst_pin_r && rst_pin) assert (iso_r);

      // The pin clock leaves its state column only while an L2 parks in
      // N_ISO and in the R path's N_ISO and N_RST, where it is stopped. It
      // runs in the reset and unwind cycles of an OFF entry, never changes
      // with isolation except on a lost state, and restarts after a save
      // only while isolated or on an abort.
      assert (clk_on == clk_pin);
      assert (rst_pin == reset_col(state, iso_r));
      if (clk_pin != clock_col(state)) begin
        assert (!clk_pin && ((IS_L2 && state == SEQ_N_ISO)
                             || (ret_held && state inside {SEQ_N_ISO, SEQ_N_RST})));
      end
      if (state == SEQ_A_UNWIND || (state == SEQ_N_RST && !ret_held)) assert (clk_pin);
      assert (!((iso != iso_r) && (clk_pin != clk_pin_r)));
      if (clk_pin && !clk_pin_r && entry_saved_r && state != SEQ_A_UNWIND) assert (iso);

      // Clock off through the R path
      if (state inside {SEQ_N_RETAIN, SEQ_RET, SEQ_R_FAULT, SEQ_R_LOST}) assert (!clk_pin);
    end

    // Isolation whenever the domain is not fully powered, and from the
    // commit cycle through the restore
    if (live_r && i_rst_n) begin
      if (!seg_all_on) assert (iso);
      if (state inside {SEQ_N_RST, SEQ_N_SWOFF, SEQ_OFF, SEQ_FAULT, SEQ_X_SEG, SEQ_X_CLK,
                        SEQ_X_RST, SEQ_X_RESTORE, SEQ_X_HOLD, SEQ_RET, SEQ_X_RRESTORE}) begin
        assert (iso);
      end
    end

    // A control reset isolates before the switch enables drop
    if (live_r && !rst_sw_n_r && seg_fell) assert (iso_r && iso_rr);
  end

endmodule
