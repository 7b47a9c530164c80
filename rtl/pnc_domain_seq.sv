// =============================================================================
// pnc_domain_seq.sv : per-domain power entry, abort and exit sequencer
// =============================================================================

module pnc_domain_seq
  import pnc_pkg::*;
#(
    parameter int DOM = DOM_CORE0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rst_sw_n,
    input logic i_tick,

    // Firmware control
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

    // Decision and promotion
    input logic             i_dec_valid,
    input logic [DUR_W-1:0] i_dec_wait,
    input logic             i_dec_deep,
    input logic [DUR_W-1:0] i_dec_promo,
    input logic             i_promote,

    // Domain tree
    input  logic i_wake,
    input  logic i_entry_ok,
    input  logic i_iso_ok,
    input  logic i_parent_pg,
    input  logic i_parent_clk,
    input  logic i_parent_iso_off,
    output logic o_seg_req,
    input  logic i_seg_grant,
    input  logic i_ready,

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

    // Synchronized domain inputs
    input logic             i_idle,
    input logic             i_quiesce_ack,
    input logic             i_save_ack,
    input logic             i_restore_ack,
    input logic [N_SEG-1:0] i_seg_ack,
    input logic             i_ret_ack,

    // L2 flush interface
    output logic o_flush_go,
    input  logic i_flush_busy,
    input  logic i_flush_done,
    input  logic i_flush_error,
    input  logic i_dirty_zero,

    // Domain outputs
    output logic             o_quiesce_req,
    output logic             o_iso,
    output logic             o_save_req,
    output logic             o_restore_req,
    output logic [N_SEG-1:0] o_seg_en,
    output logic             o_ret_req,
    output logic             o_clk_en_nxt,
    output logic             o_rst_n_nxt,

    // Status
    output seq_state_e o_state,
    output logic       o_off,
    output logic       o_gated,
    output logic       o_pwr_good,
    output logic       o_clk_on,
    output logic       o_awake,
    output logic       o_faulted,
    output logic       o_promote,

    // Retention status
    output logic o_down,
    output logic o_ret,
    output logic o_ret_busy,
    output logic o_committed,
    output logic o_ret_fail,
    output logic o_deep,
    output logic o_deep_hold,
    output logic o_flush_hold,
    output logic o_run,
    output logic o_lost,
    output logic o_ret_entry,
    output logic o_promo_start,

    // Event log
    output logic                  o_evt_valid,
    output logic [EVT_CODE_W-1:0] o_evt_code,
    input  logic                  i_evt_ack
);

  // ===========================================================================
  // Domain constants
  // ===========================================================================
  localparam kind_e KIND = dom_kind(DOM);
  localparam int SEGS = dom_segs(DOM);
  localparam bit IS_CORE = KIND == KIND_CORE;
  localparam bit IS_L2 = KIND == KIND_L2;
  localparam bit IS_UNCORE = KIND == KIND_UNCORE;
  localparam bit IS_BOOT = BOOT_MASK[DOM];
  localparam bit HAS_RET = IS_CORE || IS_L2;
  localparam logic [N_SEG-1:0] SEG_USED = N_SEG'((1 << SEGS) - 1);

  // Steps that follow the pre-flush wait and the isolation release
  localparam seq_state_e AFTER_WAIT = IS_L2 ? SEQ_N_FLUSH : SEQ_N_SAVE;
  localparam seq_state_e AFTER_ISO = IS_CORE ? SEQ_X_QUIESCE : SEQ_RUN;

  // ===========================================================================
  // State decodes
  // ===========================================================================
  function automatic logic clk_of(input seq_state_e s);
    case (s)
      // An arm that returns never reads as hit in Verilator 5.052
      // verilator coverage_off
      SEQ_RUN, SEQ_N_HOLD, SEQ_N_QUIESCE, SEQ_N_FLUSH, SEQ_N_SAVE, SEQ_N_ISO, SEQ_N_RST,
      SEQ_A_UNWIND, SEQ_X_RST, SEQ_X_RESTORE, SEQ_X_ISO, SEQ_X_QUIESCE, SEQ_X_RRESTORE:
      return 1'b1;
      default: return 1'b0;
      // verilator coverage_on
    endcase
  endfunction

  function automatic logic rst_of(input seq_state_e s);
    case (s)
      // An arm that returns never reads as hit in Verilator 5.052
      // verilator coverage_off
      SEQ_N_RST, SEQ_N_SWOFF, SEQ_OFF, SEQ_FAULT, SEQ_X_SEG, SEQ_X_CLK, SEQ_X_RST, SEQ_X_HOLD,
      SEQ_RET, SEQ_X_RRESTORE:
      return 1'b1;
      default: return 1'b0;
      // verilator coverage_on
    endcase
  endfunction

  function automatic logic gated_of(input seq_state_e s);
    case (s)
      // An arm that returns never reads as hit in Verilator 5.052
      // verilator coverage_off
      SEQ_N_CLKGATE, SEQ_N_WAIT, SEQ_N_FLUSH, SEQ_N_SAVE, SEQ_N_ISO, SEQ_N_RST, SEQ_N_SWOFF,
      SEQ_OFF, SEQ_FAULT, SEQ_N_RETAIN, SEQ_RET, SEQ_R_FAULT:
      return 1'b1;
      default: return 1'b0;
      // verilator coverage_on
    endcase
  endfunction

  function automatic logic down_of(input seq_state_e s);
    case (s)
      // An arm that returns never reads as hit in Verilator 5.052
      // verilator coverage_off
      SEQ_OFF, SEQ_FAULT, SEQ_RET, SEQ_R_LOST: return 1'b1;
      default: return 1'b0;
      // verilator coverage_on
    endcase
  endfunction

  function automatic logic faulted_of(input seq_state_e s);
    case (s)
      // An arm that returns never reads as hit in Verilator 5.052
      // verilator coverage_off
      SEQ_FAULT, SEQ_X_HOLD, SEQ_R_FAULT, SEQ_R_LOST: return 1'b1;
      default: return 1'b0;
      // verilator coverage_on
    endcase
  endfunction

  // The R path keeps the clock off in isolation and in the commit cycle
  function automatic logic clock_of(input seq_state_e s, input logic park, input logic ret);
    return clk_of(s) && !park && !(ret && (s == SEQ_N_ISO || s == SEQ_N_RST));
  endfunction

  // A lost domain asserts its reset only once it is isolated
  function automatic logic reset_of(input seq_state_e s, input logic iso);
    return (s == SEQ_R_LOST) ? iso : rst_of(s);
  endfunction

  // Exit steps before the clock has run with the reset released
  function automatic logic early_exit_of(input seq_state_e s);
    case (s)
      SEQ_X_SEG, SEQ_X_CLK, SEQ_X_HOLD, SEQ_X_RST, SEQ_X_RRESTORE: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================
  seq_state_e                  state_r;
  seq_state_e                  state_nxt;
  logic                        iso_r;
  logic                        iso_nxt;
  logic                        quiesce_r;
  logic                        quiesce_nxt;
  logic                        save_r;
  logic                        save_nxt;
  logic                        restore_r;
  logic                        restore_nxt;
  logic                        go_r;
  logic                        go_nxt;
  logic       [     N_SEG-1:0] seg_en_r;
  logic       [     N_SEG-1:0] seg_en_nxt;
  logic       [     DUR_W-1:0] wait_r;
  logic       [     DUR_W-1:0] wait_nxt;
  logic                        saved_r;
  logic                        saved_nxt;
  logic                        park_r;
  logic                        park_nxt;
  logic                        wake_pend_r;
  logic                        wake_pend_nxt;
  logic                        deep_r;
  logic                        deep_nxt;
  logic                        promo_r;
  logic                        promo_nxt;
  logic                        ret_req_r;
  logic                        ret_req_nxt;
  logic                        ret_r;
  logic                        ret_nxt;
  logic       [EVT_CODE_W-1:0] evt_new;

  // ===========================================================================
  // Segments
  // ===========================================================================
  logic       [     N_SEG-1:0] seg_free;
  logic       [     N_SEG-1:0] seg_next;
  logic                        seg_has_next;
  logic                        seg_next_ack;
  logic                        seg_all_on;
  logic                        seg_all_off;
  logic                        seg_waiting;
  logic                        seg_take;
  logic                        seg_parent_ok;

  // Lowest used segment whose enable is low, one-hot
  assign seg_free      = ~seg_en_r & SEG_USED;
  assign seg_next      = seg_free & (~seg_free + N_SEG'(1));
  assign seg_has_next  = |seg_free;
  assign seg_next_ack  = |(seg_next & i_seg_ack);
  assign seg_all_on    = (seg_en_r & i_seg_ack & SEG_USED) == SEG_USED;
  assign seg_all_off   = (i_seg_ack & SEG_USED) == '0;

  // Awaiting an acknowledge to rise, or a stale one to fall
  assign seg_waiting   = (|(seg_en_r & ~i_seg_ack & SEG_USED)) || (seg_has_next && seg_next_ack);

  // No switch closes under a lost parent
  assign seg_parent_ok = i_parent_pg && !i_parent_lost;
  assign o_seg_req     = (state_r == SEQ_X_SEG) && seg_parent_ok && seg_has_next && !seg_next_ack;
  assign seg_take      = o_seg_req && i_seg_grant;

  // ===========================================================================
  // Timeout
  // ===========================================================================
  logic to_expired;
  logic to_restart;

  // X_SEG measures from the last grant or the last cycle it awaited nothing.
  // The retain timeout stands still while the acknowledge is held and the
  // step waits for the rail, so that a slow regulator never reads as a
  // missing acknowledge.
  assign to_restart = (state_nxt != state_r)
                    || ((state_r == SEQ_X_SEG) && (seg_take || !seg_waiting))
                    || ((state_r == SEQ_N_RETAIN) && ret_r);

  pnc_seq_timer u_timer (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_to_quiesce (i_to_quiesce),
      .i_to_save    (i_to_save),
      .i_to_restore (i_to_restore),
      .i_to_switch  (i_to_switch),
      .i_to_ready   (i_to_ready),
      .i_to_retain  (i_to_retain),
      .i_to_rrestore(i_to_rrestore),
      .i_state      (state_r),
      .i_restart    (to_restart),
      .o_expired    (to_expired)
  );

  // ===========================================================================
  // Entry trigger
  // ===========================================================================
  logic entry_trigger;
  logic entry_start;
  logic promo_load;

  assign entry_trigger = (IS_CORE || IS_L2) ? i_dec_valid : i_entry_ok;
  assign entry_start   = entry_trigger && !i_wake && !i_sw_on && i_idle;
  assign promo_load    = (state_r == SEQ_RUN) && entry_start;

  // ===========================================================================
  // Retention handshake
  // ===========================================================================
  logic ret_lost;
  logic ret_quiet;
  logic promo_due;
  logic ret_busy;
  logic ret_fail;
  logic ret_entry;
  logic promo_start;

  pnc_seq_ret #(
      .EN(HAS_RET)
  ) u_ret (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tick       (i_tick),
      .i_state      (state_r),
      .i_state_nxt  (state_nxt),
      .i_req_nxt    (ret_req_nxt),
      .i_ret_nxt    (ret_nxt),
      .i_promo_nxt  (promo_nxt),
      .i_evt        (evt_new),
      .i_promo_load (promo_load),
      .i_promo_wait (i_dec_promo),
      .i_ret_ack    (i_ret_ack),
      .o_req        (ret_req_r),
      .o_ret        (ret_r),
      .o_lost       (ret_lost),
      .o_quiet      (ret_quiet),
      .o_promo_due  (promo_due),
      .o_busy       (ret_busy),
      .o_fail       (ret_fail),
      .o_entry      (ret_entry),
      .o_promo_start(promo_start)
  );

  // ===========================================================================
  // Lost parent
  // ===========================================================================
  logic take_down;
  logic lose;

  // A core whose L2 lost its retained state switches itself off again before
  // its clock runs with the reset released. A retained state whose put-back
  // was already asked for does not survive that, and is lost with it.
  assign take_down = IS_CORE && i_parent_lost && early_exit_of(state_r);
  assign lose      = ret_lost || (take_down && ret_r && !ret_req_r);

  // ===========================================================================
  // Step rules
  // ===========================================================================
  seq_state_e restore_step;
  seq_state_e off_step;
  seq_state_e wait_step;
  logic       deep_now;
  logic       wait_done;
  logic       promo_go;

  // Steps that depend on the depth held
  always_comb begin
    if (ret_r) begin
      restore_step = SEQ_X_RRESTORE;
      off_step     = SEQ_RET;
    end else begin
      restore_step = SEQ_X_RST;
      off_step     = SEQ_OFF;
    end
    if (deep_now) begin
      wait_step = AFTER_WAIT;
    end else begin
      wait_step = SEQ_N_RETAIN;
    end
  end

  // Depth at the wait end, raised by the L2's depth hold and promotion
  assign deep_now  = deep_r || (IS_CORE && (i_depth_off || (i_promote && i_promote_deep)));
  assign wait_done = deep_now || !IS_L2 || i_ret_ok;

  // A core promotes once its own wait has ended and its L2 runs, or when its
  // L2 holds at the start of its flush. The LLC of an L2 in R always runs.
  assign promo_go  = IS_CORE ? (promo_due && i_parent_run) || i_promote_now : promo_due;

  always_comb begin
    state_nxt     = state_r;
    iso_nxt       = iso_r;
    quiesce_nxt   = quiesce_r;
    save_nxt      = save_r;
    restore_nxt   = restore_r;
    go_nxt        = go_r;
    seg_en_nxt    = seg_en_r;
    wait_nxt      = wait_r;
    saved_nxt     = saved_r;
    park_nxt      = park_r;
    wake_pend_nxt = wake_pend_r;
    deep_nxt      = deep_r;
    promo_nxt     = promo_r;
    ret_req_nxt   = ret_req_r;
    ret_nxt       = ret_r;
    evt_new       = EVT_NONE;

    case (state_r)
      // Running
      SEQ_RUN: begin
        if (entry_start) begin
          if (IS_CORE) begin
            state_nxt = SEQ_N_QUIESCE;
            wait_nxt  = i_dec_wait;
            deep_nxt  = i_dec_deep;
          end else if (IS_L2) begin
            state_nxt = SEQ_N_HOLD;
            wait_nxt  = i_dec_wait;
            deep_nxt  = i_dec_deep;
          end else begin
            state_nxt = SEQ_N_CLKGATE;
            wait_nxt  = IS_UNCORE ? i_uncore_delay : '0;
          end
        end
      end

      // L2 holds until its cores are gated
      SEQ_N_HOLD: begin
        if (i_wake) begin
          state_nxt = SEQ_RUN;
          evt_new   = EVT_ABORT;
        end else if (i_entry_ok) begin
          state_nxt = SEQ_N_CLKGATE;
        end
      end

      // Quiesce
      SEQ_N_QUIESCE: begin
        if (i_wake) begin
          state_nxt = SEQ_A_UNWIND;
          evt_new   = EVT_ABORT;
        end else if (quiesce_r && i_quiesce_ack) begin
          state_nxt = SEQ_N_CLKGATE;
        end else if (to_expired) begin
          state_nxt = SEQ_A_UNWIND;
          evt_new   = EVT_TO_QUIESCE;
        end else if (!quiesce_r && !i_quiesce_ack) begin
          quiesce_nxt = 1'b1;
        end
      end

      // Clock gate and pre-flush wait. The step after the wait takes the
      // depth of this cycle, and an L2 retains only once its cores committed.
      SEQ_N_CLKGATE: begin
        deep_nxt = deep_now;
        if (i_wake) begin
          state_nxt = SEQ_A_UNWIND;
          evt_new   = EVT_ABORT;
        end else if ((wait_r == '0 || i_promote) && wait_done) begin
          state_nxt = wait_step;
        end else begin
          state_nxt = SEQ_N_WAIT;
        end
      end

      SEQ_N_WAIT: begin
        deep_nxt = deep_now;
        if (i_wake) begin
          state_nxt = SEQ_A_UNWIND;
          evt_new   = EVT_ABORT;
        end else if (wait_r == '0) begin
          if (wait_done) begin
            state_nxt = wait_step;
          end
        end else if (i_promote) begin
          wait_nxt = '0;
        end else if (i_tick && wait_r != WAIT_INF) begin
          wait_nxt = wait_r - DUR_W'(1);
        end
      end

      // Flush, repeated until the count reads zero at done
      SEQ_N_FLUSH: begin
        if (i_wake) begin
          go_nxt    = 1'b0;
          state_nxt = SEQ_A_UNWIND;
          evt_new   = EVT_ABORT;
        end else if (go_r && i_flush_done && i_dirty_zero) begin
          go_nxt    = 1'b0;
          state_nxt = SEQ_N_SAVE;
        end else if (go_r && i_flush_done) begin
          go_nxt = 1'b0;
        end else if (!go_r && !i_flush_busy && !i_child_ret_busy) begin
          go_nxt = 1'b1;
        end else if (IS_L2 && i_flush_error) begin
          go_nxt    = 1'b0;
          wait_nxt  = WAIT_INF;
          state_nxt = SEQ_N_WAIT;
          evt_new   = (go_r && !i_flush_busy) ? EVT_FLUSH_ERR : EVT_TO_FLUSH;
        end else if (!go_r && i_child_ret_fail) begin
          wait_nxt  = WAIT_INF;
          state_nxt = SEQ_N_WAIT;
        end
      end

      // Retention save
      SEQ_N_SAVE: begin
        if (i_wake) begin
          save_nxt  = 1'b0;
          state_nxt = SEQ_A_UNWIND;
          evt_new   = EVT_ABORT;
        end else if (save_r && i_save_ack) begin
          save_nxt  = 1'b0;
          saved_nxt = 1'b1;
          state_nxt = SEQ_N_ISO;
        end else if (to_expired) begin
          save_nxt  = 1'b0;
          wait_nxt  = WAIT_INF;
          state_nxt = SEQ_N_WAIT;
          evt_new   = EVT_TO_SAVE;
        end else if (!save_r && !i_save_ack && i_dirty_zero) begin
          save_nxt = 1'b1;
        end
      end

      // Retain. A wake withdraws the request, and the withdrawal (wake_pend
      // set) ends only once the acknowledge has stayed low, because the domain
      // may still take a request seen as it fell. The step completes only on
      // a rail at or above its retention VID.
      SEQ_N_RETAIN: begin
        if (wake_pend_r) begin
          if (ret_quiet) begin
            state_nxt     = SEQ_A_UNWIND;
            wake_pend_nxt = 1'b0;
          end else if (to_expired) begin
            state_nxt = SEQ_R_FAULT;
            evt_new   = EVT_TO_RETAIN;
          end
        end else if (i_wake) begin
          ret_req_nxt   = 1'b0;
          ret_nxt       = 1'b0;
          wake_pend_nxt = 1'b1;
          evt_new       = EVT_ABORT;
        end else if (ret_req_r && i_ret_ack && i_ret_vid_ok) begin
          ret_nxt   = 1'b1;
          state_nxt = SEQ_N_ISO;
        end else if (ret_req_r && i_ret_ack) begin
          ret_nxt = 1'b1;
        end else if (to_expired) begin
          state_nxt = SEQ_R_FAULT;
          evt_new   = EVT_TO_RETAIN;
        end else if (!ret_req_r && !i_ret_ack) begin
          ret_req_nxt = 1'b1;
        end
      end

      // Retain timeout. The domain may have changed mode, so it returns to
      // service only after the acknowledge has settled low or a retry.
      SEQ_R_FAULT: begin
        if (i_wake) begin
          wake_pend_nxt = 1'b1;
        end
        if (ret_req_r && (i_ret_ack || i_retry)) begin
          ret_req_nxt = 1'b0;
        end else if (ret_quiet && (i_wake || wake_pend_r)) begin
          state_nxt     = SEQ_A_UNWIND;
          wake_pend_nxt = 1'b0;
        end else if (ret_quiet) begin
          wait_nxt  = WAIT_INF;
          state_nxt = SEQ_N_WAIT;
        end
      end

      // Isolation, held one full cycle before the domain reset. An L2 whose
      // cores are not yet off parks with its clock stopped, and raises
      // isolation before the clock runs again so that its save stays valid.
      // The R path has its clock off already and never parks, and a wake
      // there before isolation withdraws the request as in N_RETAIN.
      SEQ_N_ISO: begin
        if (i_wake && ret_r && iso_r) begin
          state_nxt = SEQ_X_RRESTORE;
          evt_new   = EVT_ABORT;
        end else if (i_wake && ret_r) begin
          ret_req_nxt   = 1'b0;
          ret_nxt       = 1'b0;
          wake_pend_nxt = 1'b1;
          state_nxt     = SEQ_N_RETAIN;
          evt_new       = EVT_ABORT;
        end else if (i_wake) begin
          park_nxt  = 1'b0;
          state_nxt = SEQ_A_UNWIND;
          evt_new   = EVT_ABORT;
        end else if (iso_r) begin
          park_nxt  = 1'b0;
          state_nxt = SEQ_N_RST;
        end else if (i_iso_ok) begin
          iso_nxt = 1'b1;
        end else if (IS_L2 && !ret_r) begin
          park_nxt = 1'b1;
        end
      end

      // Commit cycle: the domain reset is already asserted, so an abort
      // here must restore state through the exit tail.
      SEQ_N_RST: begin
        if (i_wake) begin
          state_nxt = restore_step;
          evt_new   = EVT_ABORT;
        end else begin
          seg_en_nxt = '0;
          state_nxt  = SEQ_N_SWOFF;
        end
      end

      // Switch-off, a wake is kept until power-down ends
      SEQ_N_SWOFF: begin
        if (seg_all_off) begin
          if ((i_wake || wake_pend_r) && !i_parent_lost) begin
            state_nxt = SEQ_X_SEG;
          end else begin
            state_nxt = off_step;
          end
          wake_pend_nxt = 1'b0;
          evt_new       = EVT_GATED;
        end else if (to_expired) begin
          state_nxt     = SEQ_FAULT;
          wake_pend_nxt = wake_pend_r || i_wake;
          evt_new       = EVT_TO_SWITCH;
        end else if (i_wake) begin
          wake_pend_nxt = 1'b1;
        end
      end

      // Unpowered
      SEQ_OFF, SEQ_FAULT: begin
        if ((i_wake || wake_pend_r) && !i_parent_lost) begin
          state_nxt     = SEQ_X_SEG;
          wake_pend_nxt = 1'b0;
        end
      end

      // Retained. A promotion never starts under a parent that is not running.
      SEQ_RET: begin
        if (i_wake) begin
          state_nxt = SEQ_X_SEG;
        end else if (promo_go) begin
          promo_nxt = 1'b1;
          deep_nxt  = 1'b1;
          state_nxt = SEQ_X_SEG;
        end
      end

      // State lost: isolated and then switched off once every child is dark,
      // out of service until a retry
      SEQ_R_LOST: begin
        if (!iso_r) begin
          iso_nxt = i_iso_ok;
        end else if (seg_en_r != '0) begin
          if (i_iso_ok) begin
            seg_en_nxt = '0;
          end
        end else if (i_retry && seg_all_off) begin
          saved_nxt = 1'b0;
          state_nxt = SEQ_OFF;
        end
      end

      // Switch-on through the rush arbiter
      SEQ_X_SEG: begin
        if (seg_take) begin
          seg_en_nxt = seg_en_r | seg_next;
        end
        if (seg_all_on && i_ready && i_parent_clk) begin
          state_nxt = restore_step;
        end else if (seg_all_on) begin
          state_nxt = SEQ_X_CLK;
        end else if (to_expired && !seg_take) begin
          seg_en_nxt = seg_en_r & i_seg_ack;
          state_nxt  = SEQ_X_HOLD;
          evt_new    = EVT_TO_SWITCH;
        end
      end

      // Clock on with reset held
      SEQ_X_CLK: begin
        if (i_ready && i_parent_clk) begin
          state_nxt = restore_step;
        end else if (to_expired) begin
          state_nxt = SEQ_X_HOLD;
          evt_new   = EVT_TO_READY;
        end
      end

      // Retention restore with the clock on and the reset held, always entered
      // isolated
      SEQ_X_RRESTORE: begin
        if (ret_req_r) begin
          ret_req_nxt = 1'b0;
        end else if (!i_ret_ack) begin
          ret_nxt   = 1'b0;
          state_nxt = SEQ_X_ISO;
        end else if (to_expired) begin
          state_nxt = SEQ_X_HOLD;
          evt_new   = EVT_TO_RRESTORE;
        end
      end

      SEQ_X_RST: begin
        if (saved_r) begin
          state_nxt = SEQ_X_RESTORE;
        end else begin
          state_nxt = SEQ_X_ISO;
        end
      end

      // Retention restore, isolation released at once when the parent allows
      SEQ_X_RESTORE: begin
        if (restore_r && i_restore_ack) begin
          restore_nxt = 1'b0;
          if (i_parent_iso_off) begin
            iso_nxt   = 1'b0;
            state_nxt = AFTER_ISO;
            evt_new   = IS_CORE ? EVT_NONE : EVT_RUNNING;
          end else begin
            state_nxt = SEQ_X_ISO;
          end
        end else if (to_expired) begin
          restore_nxt = 1'b0;
          state_nxt   = SEQ_X_HOLD;
          evt_new     = EVT_TO_RESTORE;
        end else if (!restore_r && !i_restore_ack) begin
          restore_nxt = 1'b1;
        end
      end

      // A promotion goes on with the OFF entry once isolation is released
      SEQ_X_ISO: begin
        if (i_parent_iso_off && promo_r && !i_wake) begin
          iso_nxt   = 1'b0;
          state_nxt = AFTER_WAIT;
        end else if (i_parent_iso_off) begin
          iso_nxt   = 1'b0;
          state_nxt = AFTER_ISO;
          evt_new   = IS_CORE ? EVT_NONE : EVT_RUNNING;
        end
      end

      // Quiesce release, shared by the exit and the unwind
      SEQ_X_QUIESCE, SEQ_A_UNWIND: begin
        if (iso_r && state_r == SEQ_A_UNWIND) begin
          iso_nxt = 1'b0;
        end else if (quiesce_r) begin
          quiesce_nxt = 1'b0;
        end else if (!i_quiesce_ack) begin
          state_nxt = SEQ_RUN;
          evt_new   = (state_r == SEQ_X_QUIESCE) ? EVT_RUNNING : EVT_NONE;
        end else if (to_expired) begin
          state_nxt = SEQ_RUN;
          evt_new   = EVT_TO_QUIESCE;
        end
      end

      SEQ_X_HOLD: begin
        if (i_retry && seg_all_on) begin
          state_nxt = SEQ_X_CLK;
        end else if (i_retry) begin
          state_nxt = SEQ_X_SEG;
        end
      end

      default: begin
        state_nxt = SEQ_OFF;
      end
    endcase

    // Every abort before the domain reset undoes the entry outputs together.
    // A parked L2 already isolated keeps isolation one cycle longer, because
    // its clock restarts at this edge.
    if (state_nxt == SEQ_A_UNWIND && state_r != SEQ_A_UNWIND) begin
      iso_nxt  = iso_r && park_r;
      save_nxt = 1'b0;
      go_nxt   = 1'b0;
    end

    // A wake ends a promotion, whose exit or abort then ends in RUN
    if (i_wake) begin
      promo_nxt = 1'b0;
    end
    if (state_nxt == SEQ_RUN || state_nxt == SEQ_OFF) begin
      promo_nxt = 1'b0;
    end

    // Under a lost L2 no wake is kept, and a core that is switching on is
    // switched off before it runs
    if (i_parent_lost) begin
      wake_pend_nxt = 1'b0;
    end
    if (take_down && !lose) begin
      seg_en_nxt  = '0;
      ret_req_nxt = ret_req_r;
      promo_nxt   = 1'b0;
      state_nxt   = SEQ_N_SWOFF;
      evt_new     = EVT_NONE;
    end

    // Retained state lost, in whatever state it happens
    if (lose) begin
      state_nxt     = SEQ_R_LOST;
      iso_nxt       = iso_r;
      seg_en_nxt    = seg_en_r;
      park_nxt      = 1'b0;
      wake_pend_nxt = 1'b0;
      promo_nxt     = 1'b0;
      ret_req_nxt   = 1'b0;
      ret_nxt       = 1'b0;
      evt_new       = EVT_RET_LOST;
    end
  end

  // ===========================================================================
  // State and output flops
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= SEQ_OFF;
      iso_r       <= 1'b1;
      quiesce_r   <= IS_CORE;
      save_r      <= 1'b0;
      restore_r   <= 1'b0;
      go_r        <= 1'b0;
      wait_r      <= '0;
      saved_r     <= 1'b0;
      park_r      <= 1'b0;
      wake_pend_r <= IS_BOOT;
      deep_r      <= 1'b1;
      promo_r     <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      iso_r       <= iso_nxt;
      quiesce_r   <= IS_CORE && quiesce_nxt;
      save_r      <= save_nxt;
      restore_r   <= restore_nxt;
      go_r        <= IS_L2 && go_nxt;
      wait_r      <= wait_nxt;
      saved_r     <= saved_nxt;
      park_r      <= IS_L2 && park_nxt;
      wake_pend_r <= wake_pend_nxt;
      deep_r      <= !HAS_RET || deep_nxt;
      promo_r     <= HAS_RET && promo_nxt;
    end
  end

  // Enables hold through the first reset cycles so that isolation leads
  always_ff @(posedge i_clk) begin
    if (!i_rst_sw_n) begin
      seg_en_r <= '0;
    end else if (i_rst_n) begin
      seg_en_r <= seg_en_nxt & SEG_USED;
    end
  end

  // ===========================================================================
  // Event register
  // ===========================================================================
  pnc_seq_event u_event (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_code (evt_new),
      .o_valid(o_evt_valid),
      .o_code (o_evt_code),
      .i_ack  (i_evt_ack)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================
  logic leave_wait;
  logic past_wait;
  logic past_commit;

  // Steps of an L2 with its depth held, and the committed steps
  assign leave_wait    = (state_r == SEQ_N_CLKGATE || state_r == SEQ_N_WAIT) && (wait_r == '0);
  assign past_wait     = (state_r >= SEQ_N_FLUSH) && (state_r <= SEQ_N_SWOFF);
  assign past_commit   = (state_r == SEQ_N_SWOFF) || down_of(state_r);

  // Handshake flops
  assign o_quiesce_req = quiesce_r;
  assign o_iso         = iso_r;
  assign o_save_req    = save_r;
  assign o_restore_req = restore_r;
  assign o_seg_en      = seg_en_r;
  assign o_ret_req     = ret_req_r;
  assign o_flush_go    = go_r;

  assign o_clk_en_nxt  = clock_of(state_nxt, IS_L2 && park_nxt, ret_nxt);
  assign o_rst_n_nxt   = !reset_of(state_nxt, iso_r);

  assign o_state       = state_r;
  assign o_off         = down_of(state_r) && (state_r != SEQ_RET) && !ret_r;
  assign o_gated       = gated_of(state_r);
  assign o_pwr_good    = seg_all_on;
  assign o_clk_on      = clock_of(state_r, park_r, ret_r);
  assign o_awake       = (state_r == SEQ_RUN) || (state_r == SEQ_N_QUIESCE);
  assign o_faulted     = faulted_of(state_r);
  assign o_promote     = IS_L2 && (state_r == SEQ_N_CLKGATE) && (wait_r == '0);

  assign o_down        = down_of(state_r);
  assign o_ret         = ret_r;
  assign o_ret_busy    = ret_busy;
  assign o_committed   = HAS_RET && past_commit;
  assign o_ret_fail    = ret_fail;
  assign o_deep        = deep_r;
  assign o_deep_hold   = IS_L2 && deep_r && (leave_wait || past_wait);
  assign o_flush_hold  = IS_L2 && (state_r == SEQ_N_FLUSH) && !go_r;
  assign o_run         = HAS_RET && (state_r == SEQ_RUN);
  assign o_lost        = HAS_RET && (state_r == SEQ_R_LOST);
  assign o_ret_entry   = ret_entry;
  assign o_promo_start = promo_start;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  // Save completed in the current entry
  logic sva_saved_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_saved_r <= 1'b0;
    end else if (state_r == SEQ_RUN) begin
      sva_saved_r <= 1'b0;
    end else if (state_r == SEQ_N_SAVE && save_r && i_save_ack) begin
      sva_saved_r <= 1'b1;
    end
  end

  // Restore of the current exit: OFF's since the last X_RST, or a
  // retention restore since the last RUN or OFF
  logic sva_flushed_r;
  logic sva_restored_r;
  logic sva_rrestored_r;
  logic sva_rst_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == SEQ_RUN) begin
      sva_flushed_r <= 1'b0;
    end else if (state_r == SEQ_N_FLUSH && go_r && i_flush_done && i_dirty_zero) begin
      sva_flushed_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == SEQ_X_RST) begin
      sva_restored_r <= 1'b0;
    end else if (state_r == SEQ_X_RESTORE && restore_r && i_restore_ack) begin
      sva_restored_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r inside {SEQ_RUN, SEQ_OFF, SEQ_X_RST}) begin
      sva_rrestored_r <= 1'b0;
    end else if (state_r == SEQ_X_RRESTORE && state_nxt == SEQ_X_ISO) begin
      sva_rrestored_r <= 1'b1;
    end
  end

  // Domain reset at the pin, as the flop of pnc_rst_clk holds it
  always_ff @(posedge i_clk) begin
    sva_rst_now <= !i_rst_n || !o_rst_n_nxt;
  end

  function automatic logic legal_of(input seq_state_e s);
    case (s)
      // An arm that returns never reads as hit in Verilator 5.052
      // verilator coverage_off
      SEQ_OFF, SEQ_X_SEG, SEQ_X_CLK, SEQ_X_RST, SEQ_X_RESTORE, SEQ_X_ISO, SEQ_RUN,
      SEQ_N_CLKGATE, SEQ_N_WAIT, SEQ_N_SAVE, SEQ_N_ISO, SEQ_N_RST, SEQ_N_SWOFF,
      SEQ_A_UNWIND, SEQ_FAULT, SEQ_X_HOLD:
      return 1'b1;
      SEQ_N_QUIESCE, SEQ_X_QUIESCE: return IS_CORE;
      SEQ_N_HOLD, SEQ_N_FLUSH: return IS_L2;
      SEQ_N_RETAIN, SEQ_RET, SEQ_X_RRESTORE, SEQ_R_FAULT, SEQ_R_LOST: return HAS_RET;
      default: return 1'b0;
      // verilator coverage_on
    endcase
  endfunction

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) legal_of(state_r));

  a_iso_unpowered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !seg_all_on |-> iso_r);

  a_iso_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r inside {SEQ_N_RST, SEQ_N_SWOFF, SEQ_OFF, SEQ_FAULT, SEQ_X_SEG, SEQ_X_CLK,
                     SEQ_X_RST, SEQ_X_RESTORE, SEQ_X_HOLD, SEQ_RET, SEQ_X_RRESTORE}) |-> iso_r);

  // Switch-off only at the commit edge with a save or a retention
  // acknowledge held, at an exit timeout, under a lost parent, or once the
  // retained state is lost with every child dark
  a_seg_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|($past(
      seg_en_r
  ) & ~seg_en_r)) |-> ($past(
      state_r
  ) == SEQ_X_SEG) || $past(
      take_down
  ) || ($past(
      state_r
  ) == SEQ_R_LOST && $past(
      iso_r && i_iso_ok
  )) || ($past(
      state_r
  ) == SEQ_N_RST && $past(
      iso_r
  ) && (($past(
      i_dirty_zero
  ) && $past(
      sva_saved_r
  )) || $past(
      ret_r && ret_req_r && i_ret_ack
  ))));

  a_seg_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|(seg_en_r & ~$past(
      seg_en_r
  ))) |-> $past(
      seg_take
  ) && $onehot(
      seg_en_r & ~$past(seg_en_r)
  ) && ((seg_en_r & ~$past(
      seg_en_r
  ) & $past(
      i_seg_ack
  )) == '0));

  a_quiesce_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      quiesce_r
  ) |-> !$past(
      i_quiesce_ack
  ));

  a_save_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      save_r
  ) |-> !$past(
      i_save_ack
  ) && $past(
      i_dirty_zero
  ));

  a_restore_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      restore_r
  ) |-> !$past(
      i_restore_ack
  ));

  a_go_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      go_r
  ) |-> !$past(
      i_flush_busy
  ) && !$past(
      i_child_ret_busy
  ));

  a_flush_error_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == SEQ_N_FLUSH && i_flush_error && !i_wake && !(go_r && i_flush_done)
      && (go_r || i_flush_busy) |=> state_r == SEQ_N_WAIT && !go_r && wait_r == WAIT_INF
      && o_evt_valid && ((o_evt_code == ($past(
      go_r && !i_flush_busy
  ) ? EVT_FLUSH_ERR : EVT_TO_FLUSH)) || $past(
      o_evt_valid && o_evt_code == EVT_RET_LOST && !i_evt_ack
  )));

  a_clock_for_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (save_r || restore_r || go_r) |-> o_clk_on);

  a_clock_iso_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !($changed(
      iso_r
  ) && $changed(
      o_clk_on
  )));

  // Park only in N_ISO of an L2, entered from a cycle whose children were not all off
  a_park_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park_r |-> IS_L2 && state_r == SEQ_N_ISO);

  a_park_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      park_r
  ) |-> $past(
      state_r == SEQ_N_ISO && !iso_r && !i_iso_ok && !i_wake && !ret_r
  ));

  a_park_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    park_r |-> !o_clk_on && (o_clk_en_nxt == (state_nxt != SEQ_N_ISO)));

  // Isolation rises only with every child dark, and the clock runs in the
  // reset cycle of an OFF entry
  a_iso_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      iso_r
  ) |-> $past(
      state_r == SEQ_N_ISO && i_iso_ok && !i_wake
  ) || $past(
      state_r == SEQ_R_LOST && i_iso_ok
  ));

  a_clock_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SEQ_N_RST && !ret_r) || state_r == SEQ_A_UNWIND |-> o_clk_on);

  a_commit_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == SEQ_N_RST && !i_wake && !ret_lost |-> iso_r && $past(
      iso_r
  ) && ((sva_saved_r && i_dirty_zero && (!IS_L2 || sva_flushed_r)) ||
        (ret_r && ret_req_r && i_ret_ack)));

  a_commit_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == SEQ_N_RST && !i_wake && !ret_lost |=> state_r == SEQ_N_SWOFF && seg_en_r == '0);

  a_commit_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == SEQ_N_RST && i_wake && !ret_lost |=> state_r == ($past(
      ret_r
  ) ? SEQ_X_RRESTORE : SEQ_X_RST));

  // Nothing aborts after the commit point
  a_no_abort_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {SEQ_N_SWOFF, SEQ_RET} |=> state_r inside {SEQ_N_SWOFF, SEQ_OFF, SEQ_FAULT,
                                                             SEQ_X_SEG, SEQ_RET, SEQ_R_LOST});

  a_swoff_ends_unpowered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == SEQ_N_SWOFF && state_nxt inside {SEQ_OFF, SEQ_X_SEG, SEQ_RET} |-> seg_all_off);

  a_swoff_wake_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {SEQ_N_SWOFF, SEQ_FAULT} && i_wake && !i_parent_lost |-> wake_pend_nxt
      || state_nxt == SEQ_X_SEG || state_nxt == SEQ_R_LOST);

  a_off_without_wake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == SEQ_N_SWOFF && state_nxt inside {SEQ_OFF, SEQ_RET} |-> (!i_wake && !wake_pend_r)
      || i_parent_lost);

  // A core under a lost L2 never reaches a step that runs it
  a_take_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_down |=> (state_r == SEQ_N_SWOFF && seg_en_r == '0) || state_r == SEQ_R_LOST);

  a_iso_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      iso_r
  ) |-> ($past(
      state_r
  ) inside {SEQ_X_RESTORE, SEQ_X_ISO} && $past(
      seg_all_on
  ) && $past(
      i_parent_iso_off
  ) && !$past(
      ret_r
  ) && ($past(
      sva_rrestored_r
  ) || !$past(
      saved_r
  ) || $past(
      sva_restored_r
  ) || $past(
      restore_r && i_restore_ack
  ))) || ($past(
      state_r == SEQ_N_ISO && i_wake && !ret_r
  )) || ($past(
      state_r
  ) == SEQ_A_UNWIND && IS_L2));

  // ===========================================================================
  // Retention
  // ===========================================================================
  // The request is high from before isolation until after power good
  a_ret_req_unpowered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ret_r && !seg_all_on |-> ret_req_r);

  a_ret_req_before_iso :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      iso_r
  ) && state_r != SEQ_R_LOST |-> !ret_r || $past(
      ret_req_r && ret_r
  ));

  a_ret_req_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      ret_req_r
  ) |-> $past(
      state_r
  ) inside {SEQ_N_RETAIN, SEQ_N_ISO, SEQ_R_FAULT} || state_r == SEQ_R_LOST || ($past(
      state_r
  ) == SEQ_X_RRESTORE && $past(
      seg_all_on
  )));

  // Isolated in every cycle of the retention restore, and the reset released
  // only after it completed
  a_iso_rrestore :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == SEQ_X_RRESTORE |-> iso_r);

  a_rst_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      sva_rst_now
  ) |-> !$past(
      ret_r
  ) || $past(
      state_r == SEQ_X_RRESTORE && !ret_req_r && !i_ret_ack
  ));

  // The retain step completes only on a rail at its retention VID
  a_ret_vid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == SEQ_N_RETAIN && state_nxt == SEQ_N_ISO |-> i_ret_vid_ok);

  // Clock off through the R path
  a_ret_clock_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {SEQ_N_RETAIN, SEQ_RET, SEQ_R_FAULT, SEQ_R_LOST}
      || (ret_r && state_r inside {SEQ_N_ISO, SEQ_N_RST, SEQ_N_SWOFF}) |-> !o_clk_on);

  // No switch-off from the retain step, and a withdrawal ends only once the
  // acknowledge has stayed low
  a_retain_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == SEQ_N_RETAIN && state_nxt == SEQ_A_UNWIND |-> ret_quiet && !ret_req_r);

  a_ret_kinds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !HAS_RET |-> !ret_req_r && !ret_r && deep_r && !promo_r && o_down == o_off);
`endif
`endif

endmodule
