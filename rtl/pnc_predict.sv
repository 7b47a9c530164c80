// =============================================================================
// pnc_predict.sv : policy modes, timer override and decision registers
// =============================================================================

module pnc_predict
  import pnc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Policy
    input logic [N_CLUSTER-1:0][MODE_W-1:0] i_mode,
    input logic [   CONF_W-1:0]             i_conf_thresh,
    input logic [    DUR_W-1:0]             i_fixed_delay,
    input logic [    N_BIN-2:0][ DUR_W-1:0] i_bin_edge,

    // Retention policy of each kind
    input logic [N_BE_KIND-1:0]            i_ret_en,
    input logic [N_BE_KIND-1:0]            i_ret_deep,
    input logic [N_BE_KIND-1:0][      3:0] i_ret_promo_shift,
    input logic [N_BE_KIND-1:0]            i_ret_promo_dis,
    input logic [N_BE_KIND-1:0][DUR_W-1:0] i_ret_promo,

    // Wake timers and time base
    input logic [N_CORE-1:0][TICK_W-1:0] i_timer_deadline,
    input logic [N_CORE-1:0]             i_timer_arm,
    input logic [TICK_W-1:0]             i_now,

    // Idle monitor
    input logic     [ N_CTX-1:0] i_ctx_idle,
    input evt_tag_t [ N_CTX-1:0] i_ctx_tag,
    input logic                  i_evt_valid,
    input logic     [ CTX_W-1:0] i_evt_ctx,
    input logic                  i_evt_entry,
    input evt_tag_t              i_evt_tag,
    input logic     [ DUR_W-1:0] i_evt_dur,
    input logic     [ BIN_W-1:0] i_evt_bin,
    input logic     [HIST_W-1:0] i_evt_hist,
    input logic     [ DUR_W-1:0] i_evt_ma,
    input logic                  i_evt_ma_valid,
    input logic                  i_evt_demoted,

    // Break-even
    output logic             o_be_req,
    output logic [CTX_W-1:0] o_be_ctx,
    output logic             o_be_ret,
    input  logic             i_be_valid,
    input  logic [CTX_W-1:0] i_be_ctx,
    input  logic [DUR_W-1:0] i_be_tbe,
    input  logic [DUR_W-1:0] i_be_fallback,
    input  logic [DUR_W-1:0] i_be_tx,
    input  logic [DUR_W-1:0] i_be_tbe_ret,
    input  logic [DUR_W-1:0] i_core_tx,

    // Decisions
    output logic             o_dec_valid,
    output logic [CTX_W-1:0] o_dec_ctx,
    output logic [DUR_W-1:0] o_dec_wait,
    output logic             o_dec_deep,
    output logic [DUR_W-1:0] o_dec_promo,

    output logic o_init_done
);

  // ===========================================================================
  // Types and helpers
  // ===========================================================================
  typedef enum logic [1:0] {
    DEC_EMPTY = 2'd0,
    DEC_WAIT  = 2'd1,
    DEC_READY = 2'd2
  } dec_state_e;

  // Source of the issued wait
  typedef enum logic [1:0] {
    SRC_VALUE = 2'd0,
    SRC_ZERO  = 2'd1,
    SRC_FIXED = 2'd2,
    SRC_NONE  = 2'd3
  } wait_src_e;

  // Break-even status of a table-mode event, with its gate bit once held
  typedef enum logic [1:0] {
    TBE_NONE      = 2'd0,
    TBE_AWAIT     = 2'd1,
    TBE_HELD      = 2'd2,
    TBE_HELD_GATE = 2'd3
  } tbe_state_e;

  // Chooser score in ticks, two's complement, and the saving added to it
  localparam int SCORE_W = 12;
  localparam int GAIN_W = DUR_W + 1;
  localparam int SUM_W = GAIN_W + 1;
  localparam logic [SCORE_W-1:0] SCORE_MAX = {1'b0, {(SCORE_W - 1) {1'b1}}};
  localparam logic [SCORE_W-1:0] SCORE_MIN = {1'b1, {(SCORE_W - 1) {1'b0}}};

  function automatic logic [1:0] cluster_of(input logic [CTX_W-1:0] ctx);
    return ctx[CTX_W-1] ? ctx[1:0] : ctx[3:2];
  endfunction

  // Round-robin pick: first request at or after the pointer, wrapping
  function automatic logic [CTX_W-1:0] rr_pick(input logic [N_CTX-1:0] req,
                                               input logic [CTX_W-1:0] ptr);
    logic [N_CTX-1:0] upper;
    logic [CTX_W-1:0] first_any;
    logic [CTX_W-1:0] first_upper;
    for (int i = 0; i < N_CTX; i++) begin
      upper[i] = req[i] && (CTX_W'(i) >= ptr);
    end
    first_any   = '0;
    first_upper = '0;
    for (int i = N_CTX - 1; i >= 0; i--) begin
      if (req[i]) first_any = CTX_W'(i);
      if (upper[i]) first_upper = CTX_W'(i);
    end
    return (|upper) ? first_upper : first_any;
  endfunction

  function automatic logic [CTX_W-1:0] rr_next(input logic [CTX_W-1:0] pick);
    return (pick == CTX_W'(N_CTX - 1)) ? '0 : pick + 1'b1;
  endfunction

  // Remaining timer ticks, clipped to 0 and 65535
  function automatic logic [DUR_W-1:0] remaining(input logic [TICK_W-1:0] deadline,
                                                 input logic [TICK_W-1:0] now);
    logic [TICK_W-1:0] diff;
    diff = deadline - now;
    // An arm that returns never reads as hit in Verilator 5.052
    // verilator coverage_off
    if (diff[TICK_W-1]) return '0;
    if (|diff[TICK_W-2:DUR_W]) return WAIT_INF;
    // verilator coverage_on
    return diff[DUR_W-1:0];
  endfunction

  function automatic logic [DUR_W-1:0] min16(input logic [DUR_W-1:0] a, input logic [DUR_W-1:0] b);
    return (b < a) ? b : a;
  endfunction

  // ===========================================================================
  // Pattern tables
  // ===========================================================================
  logic [ BIN_W-1:0] table_bin;
  logic [CONF_W-1:0] table_conf;

  pnc_pattern_table u_table (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_evt_valid(i_evt_valid),
      .i_evt_ctx  (i_evt_ctx),
      .i_evt_entry(i_evt_entry),
      .i_evt_bin  (i_evt_bin),
      .i_evt_hist (i_evt_hist),
      .o_bin      (table_bin),
      .o_conf     (table_conf),
      .o_init_done(o_init_done)
  );

  // ===========================================================================
  // Stage E: entry capture and timer remaining times
  // ===========================================================================
  logic                         evt_entry;
  logic [                  1:0] evt_cluster;
  logic [CORES_PER_CLUSTER-1:0] timer_mask;

  assign evt_entry   = i_evt_valid && i_evt_entry;
  assign evt_cluster = cluster_of(i_evt_ctx);

  // A core watches its own timer, a cluster all four of its cores
  always_comb begin
    for (int j = 0; j < CORES_PER_CLUSTER; j++) begin
      timer_mask[j] = i_evt_ctx[CTX_W-1] || (i_evt_ctx[1:0] == 2'(j));
    end
  end

  logic                                        f_valid_r;
  logic     [            CTX_W-1:0]            f_ctx_r;
  evt_tag_t                                    f_tag_r;
  logic     [            DUR_W-1:0]            f_ma_r;
  logic                                        f_ma_valid_r;
  logic                                        f_demoted_r;
  logic     [CORES_PER_CLUSTER-1:0][DUR_W-1:0] f_rem_r;
  logic     [CORES_PER_CLUSTER-1:0]            f_armed_r;
  logic     [CORES_PER_CLUSTER-1:0]            f_mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f_valid_r    <= 1'b0;
      f_ctx_r      <= '0;
      f_tag_r      <= '0;
      f_ma_r       <= '0;
      f_ma_valid_r <= 1'b0;
      f_demoted_r  <= 1'b0;
      f_rem_r      <= '0;
      f_armed_r    <= '0;
      f_mask_r     <= '0;
    end else begin
      f_valid_r <= evt_entry;
      if (evt_entry) begin
        f_ctx_r      <= i_evt_ctx;
        f_tag_r      <= i_evt_tag;
        f_ma_r       <= i_evt_ma;
        f_ma_valid_r <= i_evt_ma_valid;
        f_demoted_r  <= i_evt_demoted;
        f_mask_r     <= timer_mask;
        for (int j = 0; j < CORES_PER_CLUSTER; j++) begin
          f_rem_r[j]   <= remaining(i_timer_deadline[evt_cluster*CORES_PER_CLUSTER+j], i_now);
          f_armed_r[j] <= i_timer_arm[evt_cluster*CORES_PER_CLUSTER+j] && timer_mask[j];
        end
      end
    end
  end

  // ===========================================================================
  // Stage F: mode, base prediction and earliest timer
  // ===========================================================================
  mode_e             f_mode;
  logic              f_use_be;
  logic              f_use_table;
  logic  [DUR_W-1:0] f_lower_edge;
  logic  [DUR_W-1:0] f_direct;
  logic  [DUR_W-1:0] f_timer_min;
  logic  [DUR_W-1:0] f_rem_armed  [CORES_PER_CLUSTER];

  assign f_mode       = mode_e'(i_mode[cluster_of(f_ctx_r)]);
  assign f_use_be     = f_mode == MODE_MAVG || f_mode == MODE_TABLE;
  assign f_use_table  = f_mode == MODE_TABLE && table_conf >= i_conf_thresh;
  assign f_lower_edge = (table_bin == '0) ? '0 : i_bin_edge[table_bin-1'b1];

  always_comb begin
    unique case (f_mode)
      MODE_ALWAYS: f_direct = '0;
      MODE_FIXED:  f_direct = i_fixed_delay;
      MODE_STORM:  f_direct = f_demoted_r ? WAIT_INF : '0;
      default:     f_direct = WAIT_INF;
    endcase
  end

  // Unarmed timers take the neutral value of the minimum
  always_comb begin
    for (int j = 0; j < CORES_PER_CLUSTER; j++) begin
      f_rem_armed[j] = f_armed_r[j] ? f_rem_r[j] : WAIT_INF;
    end
    f_timer_min =
        min16(min16(f_rem_armed[0], f_rem_armed[1]), min16(f_rem_armed[2], f_rem_armed[3]));
  end

  logic                 g_valid_r;
  logic     [CTX_W-1:0] g_ctx_r;
  evt_tag_t             g_tag_r;
  logic                 g_use_be_r;
  logic                 g_table_r;
  logic     [DUR_W-1:0] g_value_r;
  logic                 g_value_ok_r;
  logic                 g_value_zero_r;
  logic     [DUR_W-1:0] g_timer_min_r;
  logic                 g_timer_min_zero_r;
  logic                 g_timer_any_r;
  logic                 g_timer_all_r;
  logic     [DUR_W-1:0] f_value;

  always_comb begin
    if (!f_use_be) begin
      f_value = f_direct;
    end else if (f_use_table) begin
      f_value = f_lower_edge;
    end else begin
      f_value = f_ma_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g_valid_r          <= 1'b0;
      g_ctx_r            <= '0;
      g_tag_r            <= '0;
      g_use_be_r         <= 1'b0;
      g_table_r          <= 1'b0;
      g_value_r          <= '0;
      g_value_ok_r       <= 1'b0;
      g_value_zero_r     <= 1'b0;
      g_timer_min_r      <= '0;
      g_timer_min_zero_r <= 1'b0;
      g_timer_any_r      <= 1'b0;
      g_timer_all_r      <= 1'b0;
    end else begin
      g_valid_r <= f_valid_r;
      if (f_valid_r) begin
        g_ctx_r            <= f_ctx_r;
        g_tag_r            <= f_tag_r;
        g_use_be_r         <= f_use_be;
        g_table_r          <= f_mode == MODE_TABLE;
        g_value_ok_r       <= f_use_table || f_ma_valid_r;
        g_value_r          <= f_value;
        g_value_zero_r     <= f_value == '0;
        g_timer_min_r      <= f_timer_min;
        g_timer_min_zero_r <= f_timer_min == '0;
        g_timer_any_r      <= |f_armed_r;
        g_timer_all_r      <= f_armed_r == f_mask_r;
      end
    end
  end

  // ===========================================================================
  // Stage G: timer override and liveness
  // ===========================================================================
  logic             g_live;
  logic             g_write;
  logic [DUR_W-1:0] g_pred;
  logic             g_pred_ok;
  logic             g_pred_zero;

  assign g_live  = i_ctx_idle[g_ctx_r] && (i_ctx_tag[g_ctx_r] == g_tag_r);
  assign g_write = g_valid_r && g_live;

  always_comb begin
    if (g_timer_all_r) begin
      g_pred      = g_timer_min_r;
      g_pred_ok   = 1'b1;
      g_pred_zero = g_timer_min_zero_r;
    end else if (g_timer_any_r) begin
      g_pred      = min16(g_value_r, g_timer_min_r);
      g_pred_ok   = g_value_ok_r;
      g_pred_zero = g_value_zero_r || g_timer_min_zero_r;
    end else begin
      g_pred      = g_value_r;
      g_pred_ok   = g_value_ok_r;
      g_pred_zero = g_value_zero_r;
    end
  end

  // ===========================================================================
  // Table-mode cases
  // ===========================================================================
  logic       [  N_CTX-1:0][SCORE_W-1:0] score_r;
  logic       [  N_CTX-1:0]              short_r;
  tbe_state_e [  N_CTX-1:0]              tbe_state_r;
  logic       [SCORE_W-1:0]              g_score;
  logic                                  g_trusted;
  logic                                  g_settled;
  logic                                  g_untrusted;
  logic                                  g_wait_be;
  logic                                  g_request;

  // Decided at once: no prediction or a passed deadline (B, E), no trust (D)
  assign g_score     = score_r[g_ctx_r];
  assign g_trusted   = !g_score[SCORE_W-1] && |g_score && !short_r[g_ctx_r];
  assign g_settled   = g_table_r && (!g_pred_ok || g_pred_zero);
  assign g_untrusted = g_table_r && !g_timer_all_r && !g_settled && !g_trusted;
  assign g_wait_be   = g_use_be_r && !g_settled && !g_untrusted;
  assign g_request   = g_use_be_r && !g_settled;

  logic g_ret;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_be_req <= 1'b0;
      o_be_ctx <= '0;
      o_be_ret <= 1'b0;
    end else begin
      o_be_req <= g_write && g_request;
      o_be_ctx <= g_ctx_r;
      o_be_ret <= g_ret;
    end
  end

  // ===========================================================================
  // Decision registers
  // ===========================================================================
  dec_state_e [N_CTX-1:0]            dec_state_r;
  logic       [N_CTX-1:0][DUR_W-1:0] dec_value_r;
  wait_src_e  [N_CTX-1:0]            dec_src_r;
  logic       [N_CTX-1:0]            dec_pred_ok_r;
  logic       [N_CTX-1:0]            dec_table_r;
  logic       [N_CTX-1:0]            dec_exact_r;
  evt_tag_t   [N_CTX-1:0]            dec_tag_r;
  logic       [N_CTX-1:0]            dec_live;
  logic       [N_CTX-1:0]            dec_eligible;
  logic       [CTX_W-1:0]            issue_ptr_r;
  logic       [CTX_W-1:0]            issue_pick;
  logic                              issue_any;

  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      dec_live[c]     = i_ctx_idle[c] && (i_ctx_tag[c] == dec_tag_r[c]);
      dec_eligible[c] = dec_state_r[c] == DEC_READY && dec_live[c];
    end
  end

  assign issue_any  = |dec_eligible;
  assign issue_pick = rr_pick(dec_eligible, issue_ptr_r);

  // ===========================================================================
  // Break-even result and chooser
  // ===========================================================================
  logic                  result_gate;
  logic                  result_exact;
  logic                  result_ret;
  logic                  result_now;
  logic                  result_zero;
  logic      [DUR_W-1:0] result_value;
  wait_src_e             result_src;

  assign result_gate  = dec_pred_ok_r[i_be_ctx] && dec_value_r[i_be_ctx] >= i_be_tbe;
  assign result_exact = dec_exact_r[i_be_ctx];

  // With retention the wait is 0 for OFF at once and for R at once
  assign result_zero  = result_ret ? result_now : result_gate;

  // Table mode keeps T_be in the value register for the score at exit. Only
  // trusted events wait here, and trust cannot change before their exit.
  always_comb begin
    if (!dec_table_r[i_be_ctx]) begin
      result_value = result_zero ? '0 : i_be_fallback;
      result_src   = SRC_VALUE;
    end else begin
      result_value = i_be_tbe;
      if (result_zero) begin
        result_src = SRC_ZERO;
      end else if (result_exact) begin
        result_src = SRC_NONE;
      end else begin
        result_src = SRC_FIXED;
      end
    end
  end

  // Score at exit: gating at once against waiting the fixed delay
  logic                    evt_exit;
  tbe_state_e              exit_tbe;
  logic                    exit_held;
  logic                    score;
  logic       [ DUR_W-1:0] score_tbe;
  logic                    score_short;
  logic                    score_beyond;
  logic       [GAIN_W-1:0] score_gain;
  logic       [GAIN_W-1:0] score_kept;

  assign evt_exit = i_evt_valid && !i_evt_entry;
  assign exit_tbe = tbe_state_e'(tbe_state_r[i_evt_ctx]);
  assign exit_held = evt_exit && (exit_tbe == TBE_HELD || exit_tbe == TBE_HELD_GATE);
  assign score = exit_held && exit_tbe == TBE_HELD_GATE && !dec_exact_r[i_evt_ctx];
  assign score_tbe = dec_value_r[i_evt_ctx];
  assign score_short = i_evt_dur < score_tbe;
  assign score_beyond = i_evt_dur > i_fixed_delay;
  assign score_gain = score_beyond ? {1'b0, i_fixed_delay} : {1'b0, i_evt_dur} - {1'b0, score_tbe};

  // An event vetoed by the short bit only ever lowers the score
  assign score_kept = (short_r[i_evt_ctx] && !score_gain[GAIN_W-1]) ? '0 : score_gain;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      short_r <= '0;
    end else if (exit_held) begin
      short_r[i_evt_ctx] <= score_short;
    end
  end

  // The saturating add runs a cycle after the exit to keep the mux, the
  // subtract and the add out of one cycle. The next entry of the context is
  // written three cycles after its exit at the earliest.
  logic               upd_valid_r;
  logic [  CTX_W-1:0] upd_ctx_r;
  logic [ GAIN_W-1:0] upd_gain_r;
  logic [  SUM_W-1:0] score_sum;
  logic [SCORE_W-1:0] score_next;
  logic [SCORE_W-1:0] score_old;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r <= 1'b0;
      upd_ctx_r   <= '0;
      upd_gain_r  <= '0;
    end else begin
      upd_valid_r <= score;
      if (score) begin
        upd_ctx_r  <= i_evt_ctx;
        upd_gain_r <= score_kept;
      end
    end
  end

  assign score_old = score_r[upd_ctx_r];
  assign score_sum = {{(SUM_W - SCORE_W) {score_old[SCORE_W-1]}}, score_old} +
      {upd_gain_r[GAIN_W-1], upd_gain_r};

  // Saturate when the bits above the score's sign disagree with it
  always_comb begin
    if (&score_sum[SUM_W-1:SCORE_W-1] || ~|score_sum[SUM_W-1:SCORE_W-1]) begin
      score_next = score_sum[SCORE_W-1:0];
    end else if (score_sum[SUM_W-1]) begin
      score_next = SCORE_MIN;
    end else begin
      score_next = SCORE_MAX;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      score_r <= '0;
    end else if (upd_valid_r) begin
      score_r[upd_ctx_r] <= score_next;
    end
  end

  // ===========================================================================
  // Decision register updates
  // ===========================================================================
  logic      [N_CTX-1:0] result_taken;
  logic      [N_CTX-1:0] result_await;
  wait_src_e             entry_src;

  // Table-mode waits decided at once come from the fixed delay or WAIT_INF
  always_comb begin
    if (!g_table_r || g_wait_be) begin
      entry_src = SRC_VALUE;
    end else if (g_timer_all_r) begin
      entry_src = SRC_NONE;
    end else begin
      entry_src = SRC_FIXED;
    end
  end

  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      result_taken[c] = i_be_valid && i_be_ctx == CTX_W'(c) && dec_state_r[c] == DEC_WAIT &&
          dec_live[c];
      result_await[c] = i_be_valid && i_be_ctx == CTX_W'(c) && tbe_state_r[c] == TBE_AWAIT;
    end
  end

  // A new entry overrides everything else that happens to its register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_state_r   <= {N_CTX{DEC_EMPTY}};
      dec_value_r   <= '0;
      dec_src_r     <= {N_CTX{SRC_VALUE}};
      dec_pred_ok_r <= '0;
      dec_table_r   <= '0;
      dec_exact_r   <= '0;
      dec_tag_r     <= '0;
      tbe_state_r   <= {N_CTX{TBE_NONE}};
    end else begin
      for (int c = 0; c < N_CTX; c++) begin
        if (g_write && g_ctx_r == CTX_W'(c)) begin
          dec_state_r[c]   <= g_wait_be ? DEC_WAIT : DEC_READY;
          dec_value_r[c]   <= g_use_be_r ? g_pred : g_value_r;
          dec_src_r[c]     <= entry_src;
          dec_pred_ok_r[c] <= g_pred_ok;
          dec_table_r[c]   <= g_table_r;
          dec_exact_r[c]   <= g_timer_all_r;
          dec_tag_r[c]     <= g_tag_r;
          tbe_state_r[c]   <= g_untrusted ? TBE_AWAIT : TBE_NONE;
        end else begin
          if (dec_state_r[c] != DEC_EMPTY && !dec_live[c]) begin
            dec_state_r[c] <= DEC_EMPTY;
          end else if (result_taken[c]) begin
            dec_state_r[c] <= DEC_READY;
            dec_src_r[c]   <= result_src;
          end else if (issue_any && issue_pick == CTX_W'(c)) begin
            dec_state_r[c] <= DEC_EMPTY;
          end

          // A case D result fills in T_be for the exit, as a table-mode result does
          if (result_taken[c] || result_await[c]) begin
            dec_value_r[c] <= result_value;
          end

          // Break-even status for the exit
          if (evt_exit && i_evt_ctx == CTX_W'(c)) begin
            tbe_state_r[c] <= TBE_NONE;
          end else if ((result_taken[c] && dec_table_r[c]) || result_await[c]) begin
            tbe_state_r[c] <= result_gate ? TBE_HELD_GATE : TBE_HELD;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Retention depth and promotion wait
  // ===========================================================================
  logic             f_table;
  logic             result_take;
  logic             result_table;
  logic             result_pred_ok;
  logic [DUR_W-1:0] result_pred;

  assign f_table        = f_mode == MODE_TABLE;
  assign result_take    = |result_taken;
  assign result_table   = dec_table_r[i_be_ctx];
  assign result_pred_ok = dec_pred_ok_r[i_be_ctx];
  assign result_pred    = dec_value_r[i_be_ctx];

  pnc_predict_depth u_depth (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ret_en         (i_ret_en),
      .i_ret_deep       (i_ret_deep),
      .i_ret_promo_shift(i_ret_promo_shift),
      .i_ret_promo_dis  (i_ret_promo_dis),
      .i_ret_promo      (i_ret_promo),
      .i_core_tx        (i_core_tx),
      .i_entry_valid    (f_valid_r),
      .i_entry_ctx      (f_ctx_r),
      .i_entry_table    (f_table),
      .i_write          (g_write),
      .i_write_ctx      (g_ctx_r),
      .o_write_ret      (g_ret),
      .i_res_take       (result_take),
      .i_res_ctx        (i_be_ctx),
      .i_res_table      (result_table),
      .i_res_pred_ok    (result_pred_ok),
      .i_res_pred       (result_pred),
      .i_be_tbe         (i_be_tbe),
      .i_be_tx          (i_be_tx),
      .i_be_tbe_ret     (i_be_tbe_ret),
      .o_res_ret        (result_ret),
      .o_res_now        (result_now),
      .i_issue          (issue_any),
      .i_issue_ctx      (issue_pick),
      .o_dec_deep       (o_dec_deep),
      .o_dec_promo      (o_dec_promo)
  );

  // ===========================================================================
  // Decision issue
  // ===========================================================================
  logic                 out_valid_r;
  evt_tag_t             out_tag_r;
  logic     [DUR_W-1:0] issue_wait;

  always_comb begin
    unique case (dec_src_r[issue_pick])
      SRC_ZERO:  issue_wait = '0;
      SRC_FIXED: issue_wait = i_fixed_delay;
      SRC_NONE:  issue_wait = WAIT_INF;
      default:   issue_wait = dec_value_r[issue_pick];
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_ptr_r <= '0;
      out_valid_r <= 1'b0;
      out_tag_r   <= '0;
      o_dec_ctx   <= '0;
      o_dec_wait  <= '0;
    end else begin
      out_valid_r <= issue_any;
      if (issue_any) begin
        issue_ptr_r <= rr_next(issue_pick);
        out_tag_r   <= dec_tag_r[issue_pick];
        o_dec_ctx   <= issue_pick;
        o_dec_wait  <= issue_wait;
      end
    end
  end

  // A wake in the cycle after the pick still cancels the decision
  assign o_dec_valid = out_valid_r && i_ctx_idle[o_dec_ctx] && (i_ctx_tag[o_dec_ctx] == out_tag_r);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  a_dec_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_dec_valid |-> i_ctx_idle[o_dec_ctx] && i_ctx_tag[o_dec_ctx] == out_tag_r);

  a_dec_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   out_valid_r |-> o_dec_ctx < CTX_W'(N_CTX));

  a_be_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_be_req |-> o_be_ctx < CTX_W'(N_CTX));

  // A request always leaves its register or its chooser waiting for the result
  a_be_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_be_req |-> dec_state_r[o_be_ctx] == DEC_WAIT ||
                   tbe_state_r[o_be_ctx] == TBE_AWAIT);

  // A register ready without a result issues the fixed delay
  a_await_fixed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_be_req && tbe_state_r[o_be_ctx] == TBE_AWAIT |->
                   dec_state_r[o_be_ctx] == DEC_READY && dec_src_r[o_be_ctx] == SRC_FIXED);

  a_evt_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_evt_valid |-> i_evt_ctx < CTX_W'(N_CTX));

  // An exit finds its register emptied, so a score never meets a result
  a_exit_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   evt_exit |-> dec_state_r[i_evt_ctx] == DEC_EMPTY);

  a_score_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exit_held |-> dec_table_r[i_evt_ctx]);

  // Only table-mode registers wait on their break-even status
  a_tbe_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_be_valid && tbe_state_r[i_be_ctx] != TBE_NONE |-> dec_table_r[i_be_ctx]);

  // The delayed score update lands before the next entry of its context
  a_score_before_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   upd_valid_r |-> !(g_write && g_ctx_r == upd_ctx_r));

  a_be_result_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_be_valid |-> i_be_ctx < CTX_W'(N_CTX));
`endif
`endif

endmodule
