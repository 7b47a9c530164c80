// =============================================================================
// tb_predict.sv : predictor testbench with idle source and break-even responder
// =============================================================================

`timescale 1ns / 100ps

module tb_predict;
  import pnc_pkg::*;
  import pnc_model_dec_pkg::*;

  localparam int WATCHDOG_CYCLES = 600000;
  localparam int MAX_REPORTS = 40;
  localparam int CLEAR_CYCLES = 512;
  localparam int QUEUE_DEPTH = 64;
  localparam int NEVER = 32'h7FFF_FFFF;

  // Decision budget of 71 cycles from the pins, less the two synchronizer cycles
  localparam int ALL_IDLE_BOUND = 69;

  // The same with retention enabled for both kinds: 74 cycles from the pins
  localparam int ALL_IDLE_RET_BOUND = 72;

  // Break-even latency of a cluster request with retention
  localparam int CLUSTER_RET_LATENCY = 31;

  localparam int D_EMPTY = 0;
  localparam int D_WAIT = 1;
  localparam int D_READY = 2;

  // Responder latency modes
  localparam int RESP_FIXED = 0;
  localparam int RESP_RANDOM = 1;
  localparam int RESP_HOLD = 2;

  // ===========================================================================
  // Clock, reset and device under test
  // ===========================================================================
  logic                                   clk;
  logic                                   rst_n;
  logic     [N_CLUSTER-1:0][  MODE_W-1:0] mode;
  logic     [   CONF_W-1:0]               conf_thresh;
  logic     [    DUR_W-1:0]               fixed_delay;
  logic     [    N_BIN-2:0][   DUR_W-1:0] bin_edge;
  logic     [   N_CORE-1:0][  TICK_W-1:0] timer_deadline;
  logic     [   N_CORE-1:0]               timer_arm;
  logic     [   TICK_W-1:0]               now;
  logic     [    N_CTX-1:0]               ctx_idle;
  evt_tag_t [    N_CTX-1:0]               ctx_tag;
  logic                                   evt_valid;
  logic     [    CTX_W-1:0]               evt_ctx;
  logic                                   evt_entry;
  evt_tag_t                               evt_tag;
  logic     [    DUR_W-1:0]               evt_dur;
  logic     [    BIN_W-1:0]               evt_bin;
  logic     [   HIST_W-1:0]               evt_hist;
  logic     [    DUR_W-1:0]               evt_ma;
  logic                                   evt_ma_valid;
  logic                                   evt_demoted;
  logic                                   be_req;
  logic     [    CTX_W-1:0]               be_ctx;
  logic                                   be_valid;
  logic     [    CTX_W-1:0]               be_res_ctx;
  logic     [    DUR_W-1:0]               be_tbe;
  logic     [    DUR_W-1:0]               be_fallback;
  logic                                   dec_valid;
  logic     [    CTX_W-1:0]               dec_ctx;
  logic     [    DUR_W-1:0]               dec_wait;
  logic                                   init_done;

  // Retention policy and results
  logic     [N_BE_KIND-1:0]               ret_en;
  logic     [N_BE_KIND-1:0]               ret_deep;
  logic     [N_BE_KIND-1:0][         3:0] ret_promo_shift;
  logic     [N_BE_KIND-1:0]               ret_promo_dis;
  logic     [N_BE_KIND-1:0][   DUR_W-1:0] ret_promo;
  logic                                   be_ret;
  logic     [    DUR_W-1:0]               be_tx;
  logic     [    DUR_W-1:0]               be_tbe_ret;
  logic     [    DUR_W-1:0]               core_tx;
  logic                                   dec_deep;
  logic     [    DUR_W-1:0]               dec_promo;
  logic     [    DUR_W-1:0]               resp_tx_out;
  logic     [    DUR_W-1:0]               resp_tbe_ret_out;
  logic     [    DUR_W-1:0]               resp_core_tx;
  logic     [    DUR_W-1:0]               real_tx;
  logic     [    DUR_W-1:0]               real_tbe_ret;
  logic     [    DUR_W-1:0]               real_core_tx;

  // Behavioural responder and the real break-even unit, one of them selected
  logic                                   use_real_be;
  logic                                   resp_valid;
  logic     [    CTX_W-1:0]               resp_ctx;
  logic     [    DUR_W-1:0]               resp_tbe_out;
  logic     [    DUR_W-1:0]               resp_fb_out;
  logic                                   real_valid;
  logic     [    CTX_W-1:0]               real_ctx;
  logic     [    DUR_W-1:0]               real_tbe;
  logic     [    DUR_W-1:0]               real_fb;
  be_coef_t [N_BE_KIND-1:0]               real_shadow;
  logic     [N_CLUSTER-1:0][ DIRTY_W-1:0] real_dirty;
  logic     [N_BE_KIND-1:0][FACTOR_W-1:0] real_factor;

  assign be_valid    = use_real_be ? real_valid : resp_valid;
  assign be_res_ctx  = use_real_be ? real_ctx : resp_ctx;
  assign be_tbe      = use_real_be ? real_tbe : resp_tbe_out;
  assign be_fallback = use_real_be ? real_fb : resp_fb_out;
  assign be_tx       = use_real_be ? real_tx : resp_tx_out;
  assign be_tbe_ret  = use_real_be ? real_tbe_ret : resp_tbe_ret_out;
  assign core_tx     = use_real_be ? real_core_tx : resp_core_tx;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  pnc_predict u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_mode          (mode),
      .i_conf_thresh   (conf_thresh),
      .i_fixed_delay   (fixed_delay),
      .i_bin_edge      (bin_edge),
      .i_ret_en        (ret_en),
      .i_ret_deep      (ret_deep),
      .i_ret_promo_shift(ret_promo_shift),
      .i_ret_promo_dis (ret_promo_dis),
      .i_ret_promo     (ret_promo),
      .i_timer_deadline(timer_deadline),
      .i_timer_arm     (timer_arm),
      .i_now           (now),
      .i_ctx_idle      (ctx_idle),
      .i_ctx_tag       (ctx_tag),
      .i_evt_valid     (evt_valid),
      .i_evt_ctx       (evt_ctx),
      .i_evt_entry     (evt_entry),
      .i_evt_tag       (evt_tag),
      .i_evt_dur       (evt_dur),
      .i_evt_bin       (evt_bin),
      .i_evt_hist      (evt_hist),
      .i_evt_ma        (evt_ma),
      .i_evt_ma_valid  (evt_ma_valid),
      .i_evt_demoted   (evt_demoted),
      .o_be_req        (be_req),
      .o_be_ctx        (be_ctx),
      .o_be_ret        (be_ret),
      .i_be_valid      (be_valid),
      .i_be_ctx        (be_res_ctx),
      .i_be_tbe        (be_tbe),
      .i_be_fallback   (be_fallback),
      .i_be_tx         (be_tx),
      .i_be_tbe_ret    (be_tbe_ret),
      .i_core_tx       (core_tx),
      .o_dec_valid     (dec_valid),
      .o_dec_ctx       (dec_ctx),
      .o_dec_wait      (dec_wait),
      .o_dec_deep      (dec_deep),
      .o_dec_promo     (dec_promo),
      .o_init_done     (init_done)
  );

  pnc_breakeven u_breakeven (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_be_shadow      (real_shadow),
      .i_be_commit      (1'b0),
      .o_be_committed   (),
      .i_fallback_factor(real_factor),
      .i_l2_dirty       (real_dirty),
      .i_req            (be_req && use_real_be),
      .i_req_ctx        (be_ctx),
      .i_req_ret        (be_ret),
      .o_res_valid      (real_valid),
      .o_res_ctx        (real_ctx),
      .o_res_tbe        (real_tbe),
      .o_res_fallback   (real_fb),
      .o_res_tx         (real_tx),
      .o_res_tbe_ret    (real_tbe_ret),
      .o_core_tx        (real_core_tx),
      .i_dp_req         ('0),
      .i_dp_op          ('0),
      .o_dp_gnt         (),
      .o_dp_res_valid   (),
      .o_dp_res         ()
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================
  int                cyc;
  int                n_pass;
  int                n_fail;
  int                n_reports;
  string             test_name;
  logic  [     31:0] rng_state;

  // Observations, by context
  int                entry_cycle        [N_CTX];
  int                exit_cycle         [N_CTX];
  int                req_cycle          [N_CTX];
  int                req_count          [N_CTX];
  int                dec_count          [N_CTX];
  int                dec_cycle          [N_CTX];
  logic  [DUR_W-1:0] dec_wait_of        [N_CTX];
  logic              dec_deep_of        [N_CTX];
  logic  [DUR_W-1:0] dec_promo_of       [N_CTX];
  logic              req_ret_of         [N_CTX];
  int                entry_count;

  // Coverage of the mirror
  int                cov_dec_mode       [    8];
  int                cov_lost_select;
  int                cov_emptied_wait;
  int                cov_ignored_result;
  int                cov_table_used;
  int                cov_timer_core;
  int                cov_timer_all;
  int                cov_timer_some;
  int                cov_no_prediction;
  int                cov_clear_entry;
  int                cov_train;
  int                cov_score_win;
  int                cov_score_loss;
  int                cov_veto;
  int                cov_short_veto;
  int                cov_exact_inf;
  int                cov_case           [    5];
  int                cov_ret_case       [    5];
  int                cov_ret_mavg       [    3];
  int                cov_ret_deep;
  int                cov_ret_pw_sat;

  function automatic logic [31:0] rand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int rand_below(input int n);
    return int'(rand32() % 32'(n));
  endfunction

  task automatic pass_check();
    n_pass = n_pass + 1;
  endtask

  task automatic fail_check(input string what);
    n_fail = n_fail + 1;
    if (n_reports < MAX_REPORTS) $display("FAIL [%s] cycle %0d: %s", test_name, cyc, what);
    n_reports = n_reports + 1;
  endtask

  task automatic check(input logic ok, input string what);
    if (ok) pass_check();
    else fail_check(what);
  endtask

  task automatic check_eq(input string what, input longint unsigned expected,
                          input longint unsigned seen);
    if (expected == seen) pass_check();
    else fail_check($sformatf("%s: expected %0d, seen %0d", what, expected, seen));
  endtask

  // ===========================================================================
  // Idle source: core levels in, context flags, tags and events out, with the
  // service order and latency of the idle monitor
  // ===========================================================================
  logic     [N_CORE-1:0] want_idle;
  logic                  src_keep;
  logic                  now_run;
  int                    now_div;
  int                    now_count;

  // Overrides of the event fields, per context
  logic                  ovr_on         [N_CTX];
  logic     [HIST_W-1:0] ovr_hist       [N_CTX];
  logic     [ DUR_W-1:0] ovr_ma         [N_CTX];
  logic                  ovr_ma_valid   [N_CTX];
  logic                  ovr_demoted    [N_CTX];
  logic                  ovr_bin_on     [N_CTX];
  logic     [ BIN_W-1:0] ovr_bin        [N_CTX];

  // Source state
  logic                  pend_entry     [N_CTX];
  logic                  pend_exit      [N_CTX];
  evt_tag_t              exit_tag       [N_CTX];
  logic     [TICK_W-1:0] entry_time     [N_CTX];
  logic     [HIST_W-1:0] entry_hist     [N_CTX];
  int                    src_ptr;
  logic     [       1:0] ma_len;
  logic     [ DUR_W-1:0] storm_interval;
  logic     [       7:0] storm_thresh;

  // Event pipeline between service and issue
  logic                  sp_valid       [    2];
  logic     [ CTX_W-1:0] sp_ctx         [    2];
  logic                  sp_entry       [    2];
  evt_tag_t              sp_tag         [    2];
  logic     [ DUR_W-1:0] sp_dur         [    2];
  logic     [ BIN_W-1:0] sp_bin         [    2];
  logic     [HIST_W-1:0] sp_hist        [    2];
  logic     [ DUR_W-1:0] sp_ma          [    2];
  logic                  sp_ma_valid    [    2];
  logic                  sp_demoted     [    2];

  task automatic source_step();
    logic     [ N_CTX-1:0] flag_nxt;
    logic     [ N_CTX-1:0] rise;
    logic     [ N_CTX-1:0] fall;
    int                    served;
    logic                  s_valid;
    logic                  s_entry;
    evt_tag_t              s_tag;
    logic     [ DUR_W-1:0] s_dur;
    logic     [ BIN_W-1:0] s_bin;
    logic     [HIST_W-1:0] s_hist;
    logic     [ DUR_W-1:0] s_ma;
    logic                  s_ma_valid;
    logic                  s_demoted;

    flag_nxt = '0;
    for (int i = 0; i < N_CORE; i++) flag_nxt[i] = want_idle[i];
    for (int k = 0; k < N_CLUSTER; k++)
      flag_nxt[N_CORE+k] = &want_idle[k*CORES_PER_CLUSTER+:CORES_PER_CLUSTER];
    rise   = flag_nxt & ~ctx_idle;
    fall   = ~flag_nxt & ctx_idle;

    // Service of one pending bit, exit first
    served = -1;
    for (int i = 0; i < N_CTX && served < 0; i++) begin
      int x;
      x = (src_ptr + i) % N_CTX;
      if (pend_entry[x] || pend_exit[x]) served = x;
    end
    s_valid = 1'b0;
    s_entry = 1'b0;
    s_tag = '0;
    s_dur = '0;
    s_bin = '0;
    s_hist = '0;
    s_ma = '0;
    s_ma_valid = 1'b0;
    s_demoted = 1'b0;
    if (served >= 0) begin
      src_ptr = (served + 1) % N_CTX;
      s_valid = 1'b1;
      if (pend_exit[served]) begin
        pend_exit[served] = 1'b0;
        s_tag = exit_tag[served];
        s_dur = im_duration(entry_time[served], now);
        s_hist = ovr_on[served] ? ovr_hist[served] : im_hist[served];
        s_bin = im_exit(served, s_dur, bin_edge);
        if (ovr_bin_on[served]) s_bin = ovr_bin[served];
        if (ovr_on[served]) s_hist = entry_hist[served];
      end else begin
        pend_entry[served] = 1'b0;
        s_entry = 1'b1;
        s_tag = ctx_tag[served];
        entry_time[served] = now;
        s_hist = ovr_on[served] ? ovr_hist[served] : im_hist[served];
        entry_hist[served] = s_hist;
        s_ma = ovr_on[served] ? ovr_ma[served] : im_ma(served);
        s_ma_valid = ovr_on[served] ? ovr_ma_valid[served] : im_full[served];
        s_demoted = ovr_on[served] ? ovr_demoted[served] : im_demoted[served];
        im_entry(served);
      end
    end

    // Pending bits from the flag edges of this cycle
    for (int x = 0; x < N_CTX; x++) begin
      if (rise[x]) pend_entry[x] = 1'b1;
      if (fall[x]) begin
        if (pend_entry[x]) pend_entry[x] = 1'b0;
        else begin
          pend_exit[x] = 1'b1;
          exit_tag[x]  = ctx_tag[x];
        end
      end
    end

    // Issue three cycles after service
    // Payload is noise while valid is low, so the unit must qualify it
    evt_valid    <= sp_valid[1];
    evt_ctx      <= sp_valid[1] ? sp_ctx[1] : CTX_W'($urandom_range(N_CTX - 1));
    evt_entry    <= sp_valid[1] ? sp_entry[1] : 1'($urandom);
    evt_tag      <= sp_valid[1] ? sp_tag[1] : EVT_TAG_W'($urandom);
    evt_dur      <= sp_dur[1];
    evt_bin      <= sp_bin[1];
    evt_hist     <= sp_hist[1];
    evt_ma       <= sp_ma[1];
    evt_ma_valid <= sp_ma_valid[1];
    evt_demoted  <= sp_demoted[1];
    sp_valid[1]    = sp_valid[0];
    sp_ctx[1]      = sp_ctx[0];
    sp_entry[1]    = sp_entry[0];
    sp_tag[1]      = sp_tag[0];
    sp_dur[1]      = sp_dur[0];
    sp_bin[1]      = sp_bin[0];
    sp_hist[1]     = sp_hist[0];
    sp_ma[1]       = sp_ma[0];
    sp_ma_valid[1] = sp_ma_valid[0];
    sp_demoted[1]  = sp_demoted[0];
    sp_valid[0]    = s_valid;
    sp_ctx[0]      = CTX_W'(served < 0 ? 0 : served);
    sp_entry[0]    = s_entry;
    sp_tag[0]      = s_tag;
    sp_dur[0]      = s_dur;
    sp_bin[0]      = s_bin;
    sp_hist[0]     = s_hist;
    sp_ma[0]       = s_ma;
    sp_ma_valid[0] = s_ma_valid;
    sp_demoted[0]  = s_demoted;

    ctx_idle <= flag_nxt;
    for (int x = 0; x < N_CTX; x++) if (rise[x]) ctx_tag[x] <= ctx_tag[x] + 1'b1;
  endtask

  task automatic source_reset();
    for (int x = 0; x < N_CTX; x++) begin
      pend_entry[x] = 1'b0;
      pend_exit[x]  = 1'b0;
      exit_tag[x]   = '0;
    end
    for (int i = 0; i < 2; i++) sp_valid[i] = 1'b0;
    src_ptr = 0;
    im_reset(ma_len);
    ctx_idle  <= '0;
    ctx_tag   <= '0;
    evt_valid <= 1'b0;
  endtask

  // ===========================================================================
  // Break-even responder
  // ===========================================================================
  logic             q_valid     [QUEUE_DEPTH];
  int               q_ctx       [QUEUE_DEPTH];
  int               q_due       [QUEUE_DEPTH];
  int               resp_mode;
  int               resp_min;
  int               resp_max;
  logic             spurious_on;
  logic [DUR_W-1:0] resp_tbe    [      N_CTX];
  logic [DUR_W-1:0] resp_fb     [      N_CTX];
  logic             q_ret       [QUEUE_DEPTH];

  // Retention values of the responder: T_x of each L2, T_be_ret of each kind,
  // and the fallback factor behind each context's values
  logic [   DUR_W-1:0] resp_tx      [N_CTX];
  logic [   DUR_W-1:0] resp_tbe_ret [N_BE_KIND];
  logic [FACTOR_W-1:0] resp_factor  [N_CTX];

  // Result values of a request, as the break-even chapter defines them
  function automatic logic [DUR_W-1:0] resp_fb_of(input int x, input logic ret);
    return ret ? mdl_be_fallback(resp_tbe_ret[x>=N_CORE], resp_factor[x]) : resp_fb[x];
  endfunction

  function automatic logic [DUR_W-1:0] resp_tx_of(input int x, input logic ret);
    if (x < N_CORE) return resp_core_tx;
    return ret ? resp_tx[x] : WAIT_INF;
  endfunction

  task automatic responder_step();
    int pick;
    if (be_req) begin
      int slot;
      slot = -1;
      for (int i = 0; i < QUEUE_DEPTH && slot < 0; i++) if (!q_valid[i]) slot = i;
      if (slot < 0) fail_check("responder queue full");
      else begin
        q_valid[slot] = 1'b1;
        q_ctx[slot]   = int'(be_ctx);
        q_ret[slot]   = be_ret;
        case (resp_mode)
          RESP_FIXED:
          q_due[slot] = cyc + ((be_ctx < N_CORE) ? 11 : be_ret ? CLUSTER_RET_LATENCY : 26);
          RESP_RANDOM: q_due[slot] = cyc + resp_min + rand_below(resp_max - resp_min + 1);
          default: q_due[slot] = NEVER;
        endcase
      end
    end

    // One result per cycle, the earliest due first
    pick = -1;
    for (int i = 0; i < QUEUE_DEPTH; i++)
      if (q_valid[i] && q_due[i] <= cyc + 1 && (pick < 0 || q_due[i] < q_due[pick])) pick = i;
    if (pick >= 0) begin
      q_valid[pick] = 1'b0;
      resp_valid   <= 1'b1;
      resp_ctx     <= CTX_W'(q_ctx[pick]);
      resp_tbe_out <= resp_tbe[q_ctx[pick]];
      resp_fb_out  <= resp_fb_of(q_ctx[pick], q_ret[pick]);
      resp_tx_out  <= resp_tx_of(q_ctx[pick], q_ret[pick]);
      resp_tbe_ret_out <= resp_tbe_ret[q_ctx[pick]>=N_CORE];
    end else if (spurious_on && rand_below(150) == 0) begin
      int x;
      logic r;
      x = rand_below(N_CTX);
      r = logic'(rand_below(2));
      resp_valid   <= 1'b1;
      resp_ctx     <= CTX_W'(x);
      resp_tbe_out <= resp_tbe[x];
      resp_fb_out  <= resp_fb_of(x, r);
      resp_tx_out  <= resp_tx_of(x, r);
      resp_tbe_ret_out <= resp_tbe_ret[x>=N_CORE];
    end else begin
      resp_valid   <= 1'b0;
      resp_ctx     <= '0;
      resp_tbe_out <= '0;
      resp_fb_out  <= '0;
      resp_tx_out  <= '0;
      resp_tbe_ret_out <= '0;
    end
  endtask

  task automatic release_held();
    for (int i = 0; i < QUEUE_DEPTH; i++) if (q_valid[i] && q_due[i] == NEVER) q_due[i] = cyc;
  endtask

  // Break-even values of every context from coefficient sets, dirty counts and factor
  task automatic set_be(input be_coef_t core_set, input be_coef_t l2_set,
                        input logic [N_CLUSTER-1:0][DIRTY_W-1:0] dirty,
                        input logic [FACTOR_W-1:0] factor);
    for (int x = 0; x < N_CTX; x++) begin
      resp_tbe[x]    = mdl_be_tbe((x >= N_CORE) ? l2_set : core_set, mdl_ctx_dirty(x, dirty));
      resp_fb[x]     = mdl_be_fallback(resp_tbe[x], factor);
      resp_factor[x] = factor;
    end
  endtask

  // Break-even values from a time and a factor, through the restore field
  task automatic set_tbe(input int ctx, input logic [DUR_W-1:0] tbe,
                         input logic [FACTOR_W-1:0] factor);
    be_coef_t c;
    c = '0;
    c.t_restore = tbe;
    resp_tbe[ctx] = mdl_be_tbe(c, '0);
    resp_fb[ctx] = mdl_be_fallback(resp_tbe[ctx], factor);
    resp_factor[ctx] = factor;
  endtask

  task automatic set_tbe_all(input logic [DUR_W-1:0] tbe, input logic [FACTOR_W-1:0] factor);
    for (int x = 0; x < N_CTX; x++) set_tbe(x, tbe, factor);
  endtask

  // ===========================================================================
  // Mirror of the predictor, cycle by cycle
  // ===========================================================================
  int                                   m_since_reset;
  logic                                 m_rec_valid   [N_CTX];
  logic        [       4:0]             m_rec         [N_CTX];

  // Entry one cycle old
  logic                                 m1_valid;
  int                                   m1_ctx;
  evt_tag_t                             m1_tag;
  logic        [       4:0]             m1_rec;
  logic        [ DUR_W-1:0]             m1_ma;
  logic                                 m1_ma_valid;
  logic                                 m1_demoted;
  logic        [N_CORE-1:0]             m1_arm;
  logic        [N_CORE-1:0][TICK_W-1:0] m1_deadline;
  logic        [TICK_W-1:0]             m1_now;

  // Entry two cycles old
  logic                                 m2_valid;
  int                                   m2_ctx;
  evt_tag_t                             m2_tag;
  logic                                 m2_req;
  logic        [MODE_W-1:0]             m2_mode;
  logic        [   DUR_W:0]             m2_value;
  logic                                 m2_exact;
  logic                                 m2_ret;
  logic                                 m2_deep;
  logic        [ DUR_W-1:0]             m2_promo;

  // Decision registers
  int                                   m_state       [N_CTX];
  logic        [   DUR_W:0]             m_value       [N_CTX];
  evt_tag_t                             m_tag         [N_CTX];
  logic        [MODE_W-1:0]             m_mode        [N_CTX];
  logic                                 m_exact       [N_CTX];
  wait_src_e                            m_src         [N_CTX];
  table_case_e                          m_case        [N_CTX];
  logic                                 m_ret         [N_CTX];
  logic                                 m_deep        [N_CTX];
  logic        [ DUR_W-1:0]             m_promo       [N_CTX];
  int                                   m_ptr;

  // Chooser state
  chooser_t                             m_ch          [N_CTX];

  // Registered outputs
  logic                                 m_be_req;
  int                                   m_be_ctx;
  logic                                 m_be_ret;
  logic                                 m_out_deep;
  logic        [ DUR_W-1:0]             m_out_promo;
  logic                                 m_out_valid;
  int                                   m_out_ctx;
  logic        [ DUR_W-1:0]             m_out_wait;
  evt_tag_t                             m_out_tag;
  logic        [MODE_W-1:0]             m_out_mode;

  function automatic logic live(input int x, input evt_tag_t tag);
    return mdl_live(ctx_idle[x], ctx_tag[x], tag);
  endfunction

  // A core's own timer, or all four timers of a cluster
  function automatic logic exact_of(input int x, input logic [N_CORE-1:0] arm);
    if (x < N_CORE) return arm[x];
    return &arm[(x-N_CORE)*CORES_PER_CLUSTER+:CORES_PER_CLUSTER];
  endfunction

  // Expected table-mode wait of context x for a prediction, now
  function automatic logic [DUR_W-1:0] table_wait(input int x, input logic [DUR_W:0] prediction,
                                                  input logic exact, input logic [DUR_W-1:0] tbe);
    table_case_e c;
    c = mdl_chooser_case(prediction, exact, m_ch[x]);
    return mdl_src_wait(mdl_table_src(c, prediction, tbe), fixed_delay);
  endfunction

  // Expected table-mode wait of a prediction above 0 from the gate outcome alone
  function automatic logic [DUR_W-1:0] tw(input int x, input logic gate, input logic exact);
    return table_wait(x, {1'b1, DUR_W'(1)}, exact, gate ? DUR_W'(1) : DUR_W'(2));
  endfunction

  // Retention rules of the decision: PW and PC of a kind, read now
  function automatic logic [DUR_W-1:0] exp_pw(input logic [DUR_W-1:0] tx, input int kind);
    longint unsigned v;
    if (ret_promo_dis[kind]) return WAIT_INF;
    v = longint'(tx) << ret_promo_shift[kind];
    return (v > 64'd65535) ? WAIT_INF : DUR_W'(v);
  endfunction

  function automatic logic [DUR_W-1:0] exp_pc(input int kind);
    return ret_promo_dis[kind] ? WAIT_INF : ret_promo[kind];
  endfunction

  task automatic mirror_reset();
    m_since_reset = 0;
    pt_clear();
    for (int x = 0; x < N_CTX; x++) begin
      m_rec_valid[x] = 1'b0;
      m_rec[x] = '0;
      m_state[x] = D_EMPTY;
      m_value[x] = '0;
      m_tag[x] = '0;
      m_mode[x] = '0;
      m_exact[x] = 1'b0;
      m_src[x] = SRC_FIXED;
      m_case[x] = CASE_B;
      m_ch[x] = mdl_chooser_reset();
      m_ret[x] = 1'b0;
      m_deep[x] = 1'b1;
      m_promo[x] = WAIT_INF;
    end
    m1_valid = 1'b0;
    m2_valid = 1'b0;
    m_ptr = 0;
    m_be_req = 1'b0;
    m_be_ctx = 0;
    m_be_ret = 1'b0;
    m_out_valid = 1'b0;
    m_out_deep = 1'b1;
    m_out_promo = WAIT_INF;
  endtask

  task automatic mirror_step();
    logic              exp_dec_valid;
    int                sel;
    logic [   DUR_W:0] prediction;
    logic [MODE_W-1:0] mode_now;
    int                cl;

    // Outputs of this cycle
    exp_dec_valid = m_out_valid && live(m_out_ctx, m_out_tag);
    if (m_be_req || be_req) begin
      if (m_be_req !== be_req || (m_be_req && (m_be_ctx != int'(be_ctx) || m_be_ret !== be_ret)))
        fail_check($sformatf(
                   "break-even request: expected req=%0b ctx=%0d R=%0b, seen req=%0b ctx=%0d R=%0b",
                   m_be_req,
                   m_be_ctx,
                   m_be_ret,
                   be_req,
                   be_ctx,
                   be_ret
                   ));
      else pass_check();
    end
    if (exp_dec_valid || dec_valid) begin
      if (exp_dec_valid !== dec_valid || (exp_dec_valid && (m_out_ctx != int'(dec_ctx)
                                                             || m_out_wait !== dec_wait
                                                             || m_out_deep !== dec_deep
                                                             || m_out_promo !== dec_promo)))
        fail_check($sformatf(
                   {
                     "decision: expected valid=%0b ctx=%0d wait=%0d deep=%0b promo=%0d (mode %0d), ",
                     "seen valid=%0b ctx=%0d wait=%0d deep=%0b promo=%0d"
                   },
                   exp_dec_valid,
                   m_out_ctx,
                   m_out_wait,
                   m_out_deep,
                   m_out_promo,
                   m_out_mode,
                   dec_valid,
                   dec_ctx,
                   dec_wait,
                   dec_deep,
                   dec_promo
                   ));
      else pass_check();
    end
    if (exp_dec_valid) cov_dec_mode[m_out_mode] = cov_dec_mode[m_out_mode] + 1;
    if (m_out_valid && !exp_dec_valid) cov_lost_select = cov_lost_select + 1;
    if ((m_since_reset >= CLEAR_CYCLES) !== init_done) begin
      fail_check($sformatf(
                 "init done: expected %0b, seen %0b, %0d cycles after reset",
                 m_since_reset >= CLEAR_CYCLES,
                 init_done,
                 m_since_reset
                 ));
    end else if (m_since_reset == CLEAR_CYCLES) pass_check();

    // Issue selection from the registers of this cycle
    sel = -1;
    for (int i = 0; i < N_CTX && sel < 0; i++) begin
      int x;
      x = (m_ptr + i) % N_CTX;
      if (m_state[x] == D_READY && live(x, m_tag[x])) sel = x;
    end
    m_out_valid = sel >= 0;
    if (sel >= 0) begin
      m_out_ctx = sel;
      m_out_wait = (m_mode[sel] == MODE_TABLE) ? mdl_src_wait(m_src[sel], fixed_delay) :
          m_value[sel][DUR_W-1:0];
      m_out_tag = m_tag[sel];
      m_out_mode = m_mode[sel];
      m_out_deep = m_deep[sel];
      m_out_promo = m_promo[sel];
      if (m_ret[sel] && !m_deep[sel]) cov_ret_deep = cov_ret_deep + 1;
      m_ptr = (sel + 1) % N_CTX;
    end

    if (be_valid && m_state[be_res_ctx] != D_WAIT) cov_ignored_result = cov_ignored_result + 1;

    // Decision register and chooser updates, first matching rule
    m2_req = 1'b0;
    for (int x = 0; x < N_CTX; x++) begin
      logic     res;
      logic     exit_now;
      chooser_t ch;
      res = be_valid && int'(be_res_ctx) == x;
      exit_now = evt_valid && !evt_entry && int'(evt_ctx) == x;
      ch = m_ch[x];
      if (m2_valid && m2_ctx == x && live(x, m2_tag)) begin
        table_case_e c;
        c = CASE_B;
        if (m2_mode == MODE_TABLE) begin
          c = mdl_chooser_case(m2_value, m2_exact, ch);
          cov_case[c] = cov_case[c] + 1;
          if (c == CASE_D && int'(ch.s) >= SCORE_TRUST) cov_short_veto = cov_short_veto + 1;
        end
        m2_req = m2_mode == MODE_MAVG || (m2_mode == MODE_TABLE && mdl_case_requests(c));
        m_state[x] = (m2_mode == MODE_MAVG || (m2_mode == MODE_TABLE && mdl_case_waits(c))) ?
            D_WAIT : D_READY;
        m_value[x] = m2_value;
        m_tag[x] = m2_tag;
        m_mode[x] = m2_mode;
        m_exact[x] = m2_exact;
        // Cases B, D and E take their wait source at once
        m_src[x] = mdl_table_src(c, m2_value, '0);
        m_case[x] = c;
        m_ch[x] = mdl_chooser_entry(m_ch[x], m2_mode == MODE_TABLE, c);
        m_ret[x] = m2_ret;
        m_deep[x] = m2_deep;
        m_promo[x] = m2_promo;
        if (m2_ret && m2_mode == MODE_TABLE) cov_ret_case[c] = cov_ret_case[c] + 1;
        continue;
      end

      // A result in the cycle of the context's exit leaves the chooser alone
      if (res && !exit_now && m_state[x] == D_WAIT && m_mode[x] == MODE_TABLE && live(
              x, m_tag[x]
          )) begin
        m_ch[x] = mdl_chooser_result(m_ch[x], m_value[x], be_tbe);
      end else if (res && !exit_now && ch.b == BE_AWAITED) begin
        ch = mdl_chooser_result(ch, m_value[x], be_tbe);
        m_ch[x] = ch;
        m_value[x] = {m_value[x][DUR_W], be_tbe};
        if (ch.g) cov_veto = cov_veto + 1;
      end

      if (m_state[x] != D_EMPTY && !live(x, m_tag[x])) begin
        if (m_state[x] == D_WAIT) cov_emptied_wait = cov_emptied_wait + 1;
        m_state[x] = D_EMPTY;
      end else if (m_state[x] == D_WAIT && res && m_ret[x]) begin
        logic             present;
        logic [DUR_W-1:0] p;
        logic             off;
        logic             at_once;
        logic [DUR_W-1:0] pw;
        m_state[x] = D_READY;
        present = m_value[x][DUR_W];
        p = m_value[x][DUR_W-1:0];
        off = present && p >= be_tbe && p >= be_tx;
        at_once = off || (present && p >= be_tbe_ret);
        pw = exp_pw(be_tx, (x >= N_CORE) ? 1 : 0);
        if (pw == WAIT_INF && !ret_promo_dis[x>=N_CORE]) cov_ret_pw_sat = cov_ret_pw_sat + 1;
        m_deep[x] = off;
        if (m_mode[x] == MODE_TABLE) begin
          m_src[x] = at_once ? SRC_ZERO : (m_case[x] == CASE_A) ? SRC_INF : SRC_FIXED;
          m_value[x] = {m_value[x][DUR_W], be_tbe};
          m_promo[x] = pw;
        end else begin
          cov_ret_mavg[off ? 0 : at_once ? 1 : 2] = cov_ret_mavg[off ? 0 : at_once ? 1 : 2] + 1;
          m_value[x] = {1'b0, at_once ? DUR_W'(0) : be_fallback};
          m_promo[x] = off ? WAIT_INF : pw;
        end
      end else if (m_state[x] == D_WAIT && res) begin
        m_state[x] = D_READY;
        if (m_mode[x] == MODE_TABLE) begin
          m_src[x]   = mdl_table_src(m_case[x], m_value[x], be_tbe);
          m_value[x] = {m_value[x][DUR_W], be_tbe};
          if (m_src[x] == SRC_INF) cov_exact_inf = cov_exact_inf + 1;
        end else begin
          m_value[x] = {1'b0, mdl_decide(m_value[x], be_tbe, be_fallback)};
        end
      end else if (m_state[x] == D_READY && sel == x) begin
        m_state[x] = D_EMPTY;
      end
    end

    // Break-even request of the entry checked in this cycle
    m_be_req = m2_valid && live(m2_ctx, m2_tag) && m2_req;
    m_be_ctx = m2_ctx;
    m_be_ret = m2_ret;

    // Entry one cycle old: mode and policy sampled now
    m2_valid = m1_valid;
    if (m1_valid) begin
      cl = mdl_ctx_cluster(m1_ctx);
      mode_now = mode[cl];
      m2_ctx = m1_ctx;
      m2_tag = m1_tag;
      m2_mode = mode_now;
      m2_exact = exact_of(m1_ctx, m1_arm);

      // R enable, default depth and promotion constant of the kind, in e + 1
      m2_ret = ret_en[m1_ctx>=N_CORE];
      if (!m2_ret) begin
        m2_deep  = 1'b1;
        m2_promo = WAIT_INF;
      end else if (mode_now == MODE_TABLE) begin
        m2_deep  = 1'b0;
        m2_promo = (m1_ctx < N_CORE) ? exp_pw(core_tx, 0) : exp_pc(1);
      end else begin
        m2_deep  = ret_deep[m1_ctx>=N_CORE];
        m2_promo = exp_pc((m1_ctx >= N_CORE) ? 1 : 0);
      end
      if (mdl_uses_be(mode_now)) begin
        prediction = mdl_predict(
            mode_now,
            m1_ctx,
            m1_ma,
            m1_ma_valid,
            m1_rec,
            conf_thresh,
            bin_edge,
            m1_arm,
            m1_deadline,
            m1_now
        );
        m2_value = prediction;
        note_prediction(mode_now, m1_ctx, m1_rec, m1_ma_valid, m1_arm, prediction);
      end else begin
        m2_value = {1'b0, mdl_mode_wait(mode_now, fixed_delay, m1_demoted)};
      end
    end

    // Event of this cycle: table read or training
    m1_valid = 1'b0;
    if (evt_valid && evt_entry) begin
      m1_valid    = 1'b1;
      m1_ctx      = int'(evt_ctx);
      m1_tag      = evt_tag;
      m1_ma       = evt_ma;
      m1_ma_valid = evt_ma_valid;
      m1_demoted  = evt_demoted;
      m1_arm      = timer_arm;
      m1_deadline = timer_deadline;
      m1_now      = now;
      if (m_since_reset < CLEAR_CYCLES) begin
        m1_rec = '0;
        m_rec_valid[evt_ctx] = 1'b0;
        cov_clear_entry = cov_clear_entry + 1;
      end else begin
        m1_rec = pt_read(int'(evt_ctx), evt_hist);
        m_rec_valid[evt_ctx] = 1'b1;
      end
      m_rec[evt_ctx] = m1_rec;
    end else if (evt_valid) begin
      if (mdl_chooser_scored(m_ch[evt_ctx], m_exact[evt_ctx])) begin
        chooser_t ch;
        int       d;
        ch = m_ch[evt_ctx];
        d  = mdl_saving(evt_dur, m_value[evt_ctx][DUR_W-1:0], fixed_delay, ch.h);
        if (d > 0) cov_score_win = cov_score_win + 1;
        if (d < 0) cov_score_loss = cov_score_loss + 1;
      end
      m_ch[evt_ctx] = mdl_chooser_exit(m_ch[evt_ctx], m_value[evt_ctx][DUR_W-1:0], m_exact[evt_ctx],
                                       evt_dur, fixed_delay);
      if (m_rec_valid[evt_ctx]) begin
        pt_train(int'(evt_ctx), evt_hist, m_rec[evt_ctx], evt_bin);
        m_rec_valid[evt_ctx] = 1'b0;
        cov_train = cov_train + 1;
      end
    end
    m_since_reset = m_since_reset + 1;
  endtask

  task automatic note_prediction(input logic [MODE_W-1:0] mode_now, input int x,
                                 input logic [4:0] rec, input logic ma_valid,
                                 input logic [N_CORE-1:0] arm, input logic [DUR_W:0] prediction);
    int armed;
    if (mode_now == MODE_TABLE && rec[1:0] >= conf_thresh) cov_table_used = cov_table_used + 1;
    if (x < N_CORE) begin
      if (arm[x]) cov_timer_core = cov_timer_core + 1;
    end else begin
      armed = 0;
      for (int i = 0; i < CORES_PER_CLUSTER; i++)
      if (arm[(x-N_CORE)*CORES_PER_CLUSTER+i]) armed = armed + 1;
      if (armed == CORES_PER_CLUSTER) cov_timer_all = cov_timer_all + 1;
      else if (armed > 0) cov_timer_some = cov_timer_some + 1;
    end
    if (!prediction[DUR_W]) cov_no_prediction = cov_no_prediction + 1;
  endtask

  // ===========================================================================
  // Clocked processes: watchdog, mirror, observations, source and responder
  // ===========================================================================
  always @(posedge clk) begin
    if (cyc > WATCHDOG_CYCLES) begin
      n_fail = n_fail + 1;
      $display("FAIL watchdog expired in test %s", test_name);
      $display("RESULT predict: %0d passed, %0d failed", n_pass, n_fail);
      $finish;
    end
    if (!rst_n) begin
      mirror_reset();
      // A reset of the predictor alone leaves the idle source running
      if (src_keep) source_step();
      else source_reset();
      for (int i = 0; i < QUEUE_DEPTH; i++) q_valid[i] = 1'b0;
      resp_valid <= 1'b0;
    end else begin
      mirror_step();
      observe();
      source_step();
      responder_step();
    end
    cyc = cyc + 1;
  end

  // Decisions only for idle contexts, whatever the mirror says
  task automatic observe();
    if (dec_valid) begin
      check(ctx_idle[dec_ctx] === 1'b1, $sformatf(
            "decision for context %0d, which is not idle", dec_ctx));
      dec_count[dec_ctx]   = dec_count[dec_ctx] + 1;
      dec_cycle[dec_ctx]   = cyc;
      dec_wait_of[dec_ctx] = dec_wait;
      dec_deep_of[dec_ctx] = dec_deep;
      dec_promo_of[dec_ctx] = dec_promo;
    end
    if (use_real_be && real_valid) begin
      logic [  DUR_W-1:0] tbe;
      logic [DIRTY_W-1:0] d;
      be_coef_t           c;
      logic               r;
      c = real_shadow[real_ctx>=N_CORE];
      d = mdl_ctx_dirty(int'(real_ctx), real_dirty);
      r = req_ret_of[real_ctx];
      tbe = mdl_be_tbe(c, d);
      check_eq($sformatf("break-even unit T_be of context %0d", real_ctx), tbe, real_tbe);
      check_eq($sformatf("break-even unit fallback of context %0d", real_ctx), mdl_be_fallback(
               r ? c.t_be_ret : tbe, real_factor[real_ctx>=N_CORE]), real_fb);
      if (r)
        check_eq($sformatf("break-even unit T_x of context %0d", real_ctx),
                 (real_ctx < N_CORE) ? c.x_fixed :
                 mdl_sat16(((longint'(d) * longint'(c.x_line)) >> 16) + longint'(c.x_fixed)),
                 real_tx);
    end
    if (be_req) begin
      req_count[be_ctx] = req_count[be_ctx] + 1;
      req_cycle[be_ctx] = cyc;
      req_ret_of[be_ctx] = be_ret;
    end
    if (evt_valid && evt_entry) begin
      entry_cycle[evt_ctx] = cyc;
      entry_count = entry_count + 1;
    end
    if (evt_valid && !evt_entry) exit_cycle[evt_ctx] = cyc;
  endtask

  // Time base and storm interval
  always @(negedge clk) begin
    if (now_run) begin
      now_count = now_count + 1;
      if (now_count >= now_div) begin
        now_count = 0;
        now = now + 1;
        if (rst_n || src_keep) void'(im_tick(storm_interval, storm_thresh));
      end
    end
  end

  // ===========================================================================
  // Stimulus helpers; inputs change at the falling edge
  // ===========================================================================
  task automatic tick();
    @(negedge clk);
  endtask

  task automatic ticks(input int n);
    repeat (n) tick();
  endtask

  task automatic clear_observations();
    for (int x = 0; x < N_CTX; x++) begin
      entry_cycle[x] = -1;
      exit_cycle[x]  = -1;
      req_cycle[x]   = -1;
      req_count[x]   = 0;
      dec_count[x]   = 0;
      dec_cycle[x]   = -1;
      dec_wait_of[x] = '0;
      dec_deep_of[x] = 1'b1;
      dec_promo_of[x] = WAIT_INF;
    end
    entry_count = 0;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    want_idle = '0;
    ticks(3);
    rst_n = 1'b1;
    ticks(CLEAR_CYCLES + 2);
  endtask

  // All contexts leave idle and every pending item drains
  task automatic settle();
    want_idle = '0;
    release_held();
    ticks(90);
  endtask

  task automatic set_mode_all(input logic [MODE_W-1:0] m);
    for (int k = 0; k < N_CLUSTER; k++) mode[k] = m;
  endtask

  task automatic override(input int x, input logic [HIST_W-1:0] hist, input logic [DUR_W-1:0] ma,
                          input logic ma_valid, input logic demoted);
    ovr_on[x] = 1'b1;
    ovr_hist[x] = hist;
    ovr_ma[x] = ma;
    ovr_ma_valid[x] = ma_valid;
    ovr_demoted[x] = demoted;
  endtask

  task automatic override_off();
    for (int x = 0; x < N_CTX; x++) begin
      ovr_on[x] = 1'b0;
      ovr_bin_on[x] = 1'b0;
    end
  endtask

  // Idle event of one core: waits for its entry and its decision
  task automatic idle_core(input int core, input int hold);
    want_idle[core] = 1'b1;
    ticks(hold);
    want_idle[core] = 1'b0;
    ticks(6);
  endtask

  // Waits until a decision for x has been seen or the limit has passed
  task automatic wait_decision(input int x, input int limit);
    int start_count;
    start_count = dec_count[x];
    for (int i = 0; i < limit && dec_count[x] == start_count; i++) tick();
  endtask

  task automatic expect_decision(input int x, input logic [DUR_W-1:0] wait_value,
                                 input string label);
    wait_decision(x, 80);
    if (dec_count[x] == 0)
      fail_check($sformatf(
                 "%s: no decision for context %0d, expected wait %0d", label, x, wait_value));
    else check_eq($sformatf("%s: wait of context %0d", label, x), wait_value, dec_wait_of[x]);
  endtask

  task automatic expect_no_decision(input int x, input int limit, input string label);
    ticks(limit);
    check_eq($sformatf("%s: decisions for context %0d", label, x), 0, dec_count[x]);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_reset_clear();
    test_name = "reset_clear";
    rst_n = 1'b0;
    ticks(3);
    rst_n = 1'b1;
    clear_observations();
    set_mode_all(MODE_TABLE);
    conf_thresh = 2'd0;
    set_tbe_all(16'd0, 8'h20);

    // Entries while the tables clear take {0, 0} and train nothing at exit
    override(1, 9'o123, 16'd0, 1'b0, 1'b0);
    ovr_bin_on[1] = 1'b1;
    ovr_bin[1] = 3'd6;
    for (int i = 0; i < 4; i++) idle_core(1, 30);
    check(entry_count == 4, "four entries issued while the tables clear");
    check(cov_clear_entry >= 4, "entries counted inside the clearing window");
    ticks(CLEAR_CYCLES);
    check(init_done === 1'b1, "init done after clearing");

    // The entry at 0o123 is still {0, 0}, so the prediction is 0 (case B): the
    // fixed delay at once and no break-even request. A trained {6, 0} would
    // predict 512 and request.
    clear_observations();
    set_tbe(1, 16'd0, 8'h20);
    want_idle[1] = 1'b1;
    expect_decision(1, fixed_delay, "table entry cleared and not trained during clearing");
    check_eq("prediction 0 sends no break-even request", 0, req_count[1]);
    settle();
    clear_observations();
    override(1, 9'o124, 16'd0, 1'b0, 1'b0);
    set_tbe(1, 16'd1, 8'h20);
    want_idle[1] = 1'b1;
    expect_decision(1, tw(1, 1'b0, 1'b0), "confidence 0 entry predicts bin 0 edge");
    settle();
    override_off();
  endtask

  task automatic test_modes();
    logic [DUR_W-1:0] expected;
    logic [  DUR_W:0] pred_core;
    logic [  DUR_W:0] pred_cluster;
    test_name   = "modes";
    fixed_delay = 16'd77;
    set_tbe_all(16'd100, 8'h30);
    for (int m = 0; m < 8; m++) begin
      for (int d = 0; d < 2; d++) begin
        clear_observations();
        set_mode_all(MODE_W'(m));
        override(2, 9'd0, 16'd500, 1'b1, logic'(d));
        override(N_CORE + 3, 9'd0, 16'd50, 1'b1, logic'(d));
        pred_core = mdl_predict(MODE_TABLE, 2, 16'd500, 1'b1, pt_read(2, 9'd0), conf_thresh,
                                bin_edge, '0, '0, now);
        pred_cluster = mdl_predict(
            MODE_TABLE,
            N_CORE + 3,
            16'd50,
            1'b1,
            pt_read(
                N_CORE + 3, 9'd0
            ),
            conf_thresh,
            bin_edge,
            '0,
            '0,
            now
        );
        want_idle[2] = 1'b1;
        want_idle[12+:4] = 4'hF;
        case (m)
          MODE_MAVG: expected = 16'd0;
          MODE_TABLE: expected = table_wait(2, pred_core, 1'b0, 16'd100);
          default: expected = mdl_mode_wait(MODE_W'(m), fixed_delay, logic'(d));
        endcase
        expect_decision(2, expected, $sformatf("mode %0d demoted %0d core", m, d));
        case (m)
          MODE_MAVG: expected = mdl_be_fallback(16'd100, 8'h30);
          MODE_TABLE: expected = table_wait(N_CORE + 3, pred_cluster, 1'b0, 16'd100);
          default: expected = mdl_mode_wait(MODE_W'(m), fixed_delay, logic'(d));
        endcase
        expect_decision(N_CORE + 3, expected, $sformatf("mode %0d demoted %0d cluster", m, d));
        if (m == MODE_MAVG) check_eq($sformatf("mode %0d: requests", m), 1, req_count[2]);
        else if (m == MODE_TABLE)
          check_eq($sformatf("mode %0d: requests", m),
                   pred_core[DUR_W] && pred_core[DUR_W-1:0] != '0, req_count[2]);
        else check_eq($sformatf("mode %0d: no request", m), 0, req_count[2] + req_count[19]);
        settle();
      end
    end
    override_off();
  endtask

  // Warm-up of the ring and a change of N, through the moving average of the source
  task automatic test_mavg_warmup();
    logic [DUR_W-1:0] fallback;
    test_name = "mavg_warmup";
    set_mode_all(MODE_MAVG);
    set_tbe_all(16'd20, 8'h18);
    fallback = mdl_be_fallback(16'd20, 8'h18);
    ma_len   = 2'd0;
    im_set_len(ma_len);
    now_div = 2;
    for (int n = 0; n < 2; n++) begin
      for (int e = 0; e < 20; e++) begin
        int limit;
        clear_observations();
        limit = (n == 0) ? 8 : 16;
        want_idle[5] = 1'b1;
        expect_decision(5, (e < limit) ? fallback : 16'd0, $sformatf(
                        "N %0d event %0d ring %0s", limit, e, (e < limit) ? "filling" : "full"));
        ticks(40 + rand_below(20));
        want_idle[5] = 1'b0;
        ticks(8);
      end
      // N from 8 to 16: every ring restarts
      ma_len = 2'd1;
      im_set_len(ma_len);
    end

    // A write that keeps N (2 to 3) does not restart
    ma_len = 2'd2;
    im_set_len(ma_len);
    for (int e = 0; e < 33; e++) idle_core(6, 40);
    ma_len = 2'd3;
    im_set_len(ma_len);
    clear_observations();
    want_idle[6] = 1'b1;
    expect_decision(6, 16'd0, "N kept at 32, ring still full");
    settle();
    ma_len = 2'd0;
    im_set_len(ma_len);
    now_div = 4;
  endtask

  // Table training, confidence threshold and sharing within a cluster
  task automatic test_table();
    logic [HIST_W-1:0] h;
    logic [       4:0] entry;
    logic [ DUR_W-1:0] fallback;
    test_name = "table";
    set_mode_all(MODE_TABLE);
    h = 9'o257;
    bin_edge = {16'd4000, 16'd2000, 16'd1000, 16'd500, 16'd200, 16'd100, 16'd50};
    // A non-gating wait reads the fixed delay of 1 tick; a gating prediction
    // gates at once only where the chooser trusts it
    fixed_delay = 16'd1;
    fallback = fixed_delay;
    set_tbe_all(16'd400, 8'h20);
    for (int th = 1; th < 4; th++) begin
      conf_thresh = CONF_W'(th);
      h = h + 9'd1;
      entry = pt_read(4, h);
      // Train bin 5 at h from cores 4 to 7 in turn; edge[4] = 1000 >= 400
      for (int e = 0; e < 6; e++) begin
        int core;
        logic [DUR_W-1:0] expected;
        core = 4 + e % 4;
        clear_observations();
        override(core, h, 16'd10, 1'b1, 1'b0);
        ovr_bin_on[core] = 1'b1;
        ovr_bin[core] = 3'd5;
        entry = pt_read(core, h);
        expected = (entry[1:0] >= CONF_W'(th) && entry[4:2] == 3'd5) ? tw(core, 1'b1, 1'b0) :
            fallback;
        want_idle[core] = 1'b1;
        expect_decision(core, expected, $sformatf(
                        "threshold %0d training step %0d (entry bin %0d conf %0d)",
                        th,
                        e,
                        entry[4:2],
                        entry[1:0]
                        ));
        want_idle[core] = 1'b0;
        ticks(8);
        check_eq($sformatf("threshold %0d step %0d: trained entry", th, e), pt_trained(entry, 3'd5),
                 pt_read(core, h));
      end
      // Mispredictions lower the confidence, then replace the bin
      for (int e = 0; e < 5; e++) begin
        clear_observations();
        override(4, h, 16'd10, 1'b1, 1'b0);
        ovr_bin_on[4] = 1'b1;
        ovr_bin[4] = 3'd1;
        entry = pt_read(4, h);
        want_idle[4] = 1'b1;
        expect_decision(
            4, (entry[1:0] >= CONF_W'(th) && entry[4:2] == 3'd5) ? tw(4, 1'b1, 1'b0
            ) : (entry[1:0] >= CONF_W'(th) && entry[4:2] == 3'd1) ? ((bin_edge[0] >= 16'd400) ? tw(
            4, 1'b1, 1'b0) : fallback) : fallback, $sformatf(
            "threshold %0d misprediction %0d", th, e));
        want_idle[4] = 1'b0;
        ticks(8);
      end
    end
    override_off();

    // The cluster context shares the table of its cores
    clear_observations();
    conf_thresh = 2'd1;
    h = 9'o701;
    for (int e = 0; e < 3; e++) begin
      override(5, h, 16'd0, 1'b0, 1'b0);
      ovr_bin_on[5] = 1'b1;
      ovr_bin[5] = 3'd7;
      idle_core(5, 30);
    end
    override(N_CORE + 1, h, 16'd0, 1'b0, 1'b0);
    set_tbe(N_CORE + 1, 16'd3999, 8'h20);
    want_idle[4+:4] = 4'hF;
    expect_decision(N_CORE + 1, tw(N_CORE + 1, 1'b1, 1'b0),
                    "cluster reads the entry trained by its core");
    settle();
    override_off();

    // Training happens in every mode
    set_mode_all(MODE_NEVER);
    h = 9'o033;
    for (int e = 0; e < 3; e++) begin
      override(9, h, 16'd0, 1'b0, 1'b0);
      ovr_bin_on[9] = 1'b1;
      ovr_bin[9] = 3'd6;
      idle_core(9, 30);
    end
    set_mode_all(MODE_TABLE);
    conf_thresh = 2'd2;
    clear_observations();
    override(10, h, 16'd0, 1'b0, 1'b0);
    set_tbe(10, 16'd2000, 8'h20);
    want_idle[10] = 1'b1;
    expect_decision(10, tw(10, 1'b1, 1'b0), "table trained in never mode used in table mode");
    settle();
    override_off();
    bin_edge = {16'd1024, 16'd512, 16'd256, 16'd128, 16'd64, 16'd32, 16'd16};
  endtask

  // Timer override of a core and the cluster rule
  task automatic test_timers();
    test_name = "timers";
    set_mode_all(MODE_MAVG);
    set_tbe_all(16'd300, 8'h20);
    now_run = 1'b0;

    // Core: the remaining time replaces the moving average
    for (int v = 0; v < 7; v++) begin
      logic [TICK_W-1:0] base;
      logic [TICK_W-1:0] deadline;
      logic [ DUR_W-1:0] remaining;
      base = (v == 6) ? 32'hFFFF_FF00 : 32'd100000;
      case (v)
        0: deadline = base + 32'd301;
        1: deadline = base + 32'd299;
        2: deadline = base + 32'd300;
        3: deadline = base - 32'd5;
        4: deadline = base + 32'd70000;
        5: deadline = base + 32'h8000_0000;
        default: deadline = base + 32'd400;
      endcase
      now = base;
      remaining = mdl_remaining(deadline, base);
      clear_observations();
      timer_arm = '0;
      timer_arm[3] = 1'b1;
      timer_deadline[3] = deadline;
      override(3, 9'd0, 16'd10, 1'b1, 1'b0);
      want_idle[3] = 1'b1;
      expect_decision(3, (remaining >= 16'd300) ? 16'd0 : mdl_be_fallback(16'd300, 8'h20),
                      $sformatf("core timer case %0d, remaining %0d", v, remaining));
      settle();
    end

    // Cluster 2 with all four armed: least remaining time, moving average absent
    for (int v = 0; v < 2; v++) begin
      clear_observations();
      now = 32'd5000;
      timer_arm = '0;
      for (int i = 8; i < 12; i++) begin
        timer_arm[i] = 1'b1;
        timer_deadline[i] = now + 32'd1000 + 32'(i * 10);
      end
      timer_deadline[10] = now + ((v == 0) ? 32'd350 : 32'd250);
      for (int i = 8; i < 12; i++) override(i, 9'd0, 16'd0, 1'b0, 1'b0);
      override(N_CORE + 2, 9'd0, 16'd0, 1'b0, 1'b0);
      want_idle[8+:4] = 4'hF;
      expect_decision(N_CORE + 2, (v == 0) ? 16'd0 : mdl_be_fallback(16'd300, 8'h20), $sformatf(
                      "cluster all armed, least %0d", (v == 0) ? 350 : 250));
      settle();
    end

    // Cluster 2 with some armed: the timers only cap a present average
    for (int v = 0; v < 4; v++) begin
      logic [DUR_W-1:0] expected;
      clear_observations();
      now = 32'd9000;
      timer_arm = '0;
      timer_arm[9] = 1'b1;
      timer_deadline[9] = now + ((v % 2 == 0) ? 32'd5000 : 32'd200);
      if (v >= 2) begin
        timer_arm[11] = 1'b1;
        timer_deadline[11] = now + 32'd4000;
      end
      for (int i = 8; i < 12; i++) override(i, 9'd0, 16'd0, 1'b0, 1'b0);
      override(N_CORE + 2, 9'd0, 16'd2000, 1'b1, 1'b0);
      want_idle[8+:4] = 4'hF;
      expected = (v % 2 == 0) ? 16'd0 : mdl_be_fallback(16'd300, 8'h20);
      expect_decision(N_CORE + 2, expected, $sformatf(
                      "cluster %0d armed, least remaining %0d, average 2000",
                      (v >= 2) ? 2 : 1,
                      (v % 2 == 0) ? 4000 : 200
                      ));
      settle();
    end
    for (int v = 0; v < 2; v++) begin
      clear_observations();
      timer_arm = '0;
      timer_arm[8] = 1'b1;
      timer_deadline[8] = now + 32'd60000;
      override(N_CORE + 2, 9'd0, 16'd2000, logic'(v), 1'b0);
      want_idle[8+:4] = 4'hF;
      expect_decision(N_CORE + 2, (v == 1) ? 16'd0 : mdl_be_fallback(16'd300, 8'h20), $sformatf(
                      "cluster one armed far ahead, average %0s", (v == 1) ? "present" : "absent"));
      settle();
    end

    // Presence alone decides when T_be is 0 and the fallback is infinite
    now = 32'd20000;
    for (int v = 0; v < 4; v++) begin
      logic [DUR_W-1:0] expected;
      clear_observations();
      set_tbe_all(16'd0, 8'h00);
      timer_arm = '0;
      for (int i = 8; i < 12; i++) begin
        timer_arm[i] = (v == 3) || (v == 2 && i == 9);
        timer_deadline[i] = now + 32'd50000;
      end
      timer_arm[3] = (v == 0);
      timer_deadline[3] = now - 32'd5;
      override(3, 9'd0, 16'd0, 1'b0, 1'b0);
      override(N_CORE + 2, 9'd0, 16'd0, 1'b0, 1'b0);
      if (v < 2) want_idle[3] = 1'b1;
      else want_idle[8+:4] = 4'hF;
      expected = (v == 0 || v == 3) ? 16'd0 : WAIT_INF;
      expect_decision((v < 2) ? 3 : N_CORE + 2, expected, $sformatf(
                      "T_be 0, infinite fallback, %0s",
                      (v == 0) ? "core timer expired" :
                                (v == 1) ? "core unarmed, average absent" :
                                (v == 2) ? "cluster one armed, average absent" :
                                "cluster all armed, average absent"
                      ));
      settle();
    end

    // Remaining time at 0 and 1 against T_be 1
    for (int v = 0; v < 3; v++) begin
      clear_observations();
      set_tbe_all(16'd1, 8'h20);
      timer_arm = '0;
      timer_arm[3] = 1'b1;
      timer_deadline[3] = (v == 0) ? now : (v == 1) ? now + 32'd1 : now - 32'd5;
      override(3, 9'd0, 16'd100, 1'b1, 1'b0);
      want_idle[3] = 1'b1;
      expect_decision(
          3, (v == 1) ? 16'd0 : mdl_be_fallback(16'd1, 8'h20), $sformatf(
          "T_be 1, deadline %0s now", (v == 0) ? "at" : (v == 1) ? "one after" : "five before"));
      settle();
    end

    // A deadline beyond 65535 ticks clamps to 65535, which reaches a saturated T_be
    for (int v = 0; v < 2; v++) begin
      clear_observations();
      set_tbe_all(16'd65535, 8'h20);
      timer_arm = '0;
      timer_arm[3] = 1'b1;
      timer_deadline[3] = now + ((v == 0) ? 32'd100000 : 32'd65534);
      override(3, 9'd0, 16'd100, 1'b1, 1'b0);
      want_idle[3] = 1'b1;
      expect_decision(3, (v == 0) ? 16'd0 : WAIT_INF, $sformatf(
                      "T_be 65535, deadline %0s", (v == 0) ? "100000 ahead" : "65534 ahead"));
      settle();
    end
    timer_arm = '0;
    override_off();
    now_run = 1'b1;
  endtask

  // Storm demotion from the source's storm counters
  task automatic test_storm();
    test_name = "storm";
    set_mode_all(MODE_STORM);
    storm_thresh = 8'd6;
    storm_interval = 16'd150;
    now_div = 2;
    ticks(2 * 160);

    // Eight short events in one interval demote core 13 for the next
    for (int e = 0; e < 8; e++) idle_core(13, 12);
    while (im_interval_ticks != 0) tick();
    tick();
    clear_observations();
    want_idle[13] = 1'b1;
    want_idle[14] = 1'b1;
    expect_decision(13, WAIT_INF, "core 13 demoted after a storm");
    expect_decision(14, 16'd0, "core 14 not demoted");
    settle();
    storm_interval = 16'd2;
    ticks(40);
    clear_observations();
    want_idle[13] = 1'b1;
    expect_decision(13, 16'd0, "core 13 released after a quiet interval");
    settle();
    storm_interval = 16'd1024;
    storm_thresh = 8'd16;
    now_div = 4;
  endtask

  // Policy writes during an event take effect at the next entry only
  task automatic test_policy_change();
    int e;
    test_name = "policy_change";
    set_tbe_all(16'd100, 8'h20);
    resp_mode = RESP_HOLD;

    // Moving-average event waiting for break-even while the mode becomes always
    set_mode_all(MODE_MAVG);
    clear_observations();
    override(0, 9'd0, 16'd10, 1'b1, 1'b0);
    want_idle[0] = 1'b1;
    while (req_count[0] == 0) tick();
    set_mode_all(MODE_ALWAYS);
    ticks(5);
    release_held();
    expect_decision(0, mdl_be_fallback(16'd100, 8'h20), "mode write while waiting");
    settle();
    clear_observations();
    want_idle[0] = 1'b1;
    expect_decision(0, 16'd0, "next event uses the new mode");
    settle();

    // Write seen in e + 1 applies, seen in e + 2 does not
    resp_mode = RESP_FIXED;
    for (int k = 1; k <= 2; k++) begin
      set_mode_all(MODE_FIXED);
      fixed_delay = 16'd40;
      clear_observations();
      want_idle[1] = 1'b1;
      while (entry_cycle[1] < 0) tick();
      e = entry_cycle[1];
      while (cyc < e + k) tick();
      fixed_delay = 16'd41;
      mode[0] = MODE_NEVER;
      expect_decision(1, (k == 1) ? WAIT_INF : 16'd40, $sformatf(
                      "mode and delay written to be seen in cycle e + %0d", k));
      settle();
    end
    set_mode_all(MODE_FIXED);
    fixed_delay = 16'd64;
    override_off();
  endtask

  // Results for ended events are discarded
  task automatic test_stale_results();
    test_name = "stale_results";
    set_mode_all(MODE_MAVG);
    set_tbe_all(16'd100, 8'h20);

    // Core event ends while break-even is outstanding
    resp_mode = RESP_HOLD;
    clear_observations();
    override(6, 9'd0, 16'd10, 1'b1, 1'b0);
    want_idle[6] = 1'b1;
    while (req_count[6] == 0) tick();
    want_idle[6] = 1'b0;
    ticks(4);
    release_held();
    expect_no_decision(6, 40, "result after the core event ended");

    // Cluster event ends when core 3 wakes inside the decision latency
    resp_mode = RESP_FIXED;
    clear_observations();
    want_idle[0+:4] = 4'hF;
    while (req_count[N_CORE] == 0) tick();
    ticks(10);
    want_idle[3] = 1'b0;
    expect_no_decision(N_CORE, 60, "cluster 0 after core 3 woke inside its latency");
    check_eq("core 0 still decided", 1, dec_count[0]);
    settle();

    // Selected for issue in the cycle choose_old the event ends: the decision is lost
    for (int k = 0; k < 4; k++) begin
      int x_result;
      clear_observations();
      resp_mode = RESP_HOLD;
      want_idle[7] = 1'b1;
      while (req_count[7] == 0) tick();
      ticks(3);
      release_held();
      // Result in the next cycle x; the decision would be valid in x + 2
      tick();
      x_result = cyc;
      while (cyc < x_result + k) tick();
      want_idle[7] = 1'b0;
      ticks(30);
      check_eq($sformatf("result in cycle x, event ends in cycle x + %0d", k + 1), (k >= 2) ? 1 : 0,
               dec_count[7]);
      settle();
    end
    resp_mode = RESP_FIXED;
    override_off();
  endtask

  // Trains the entry at hist of the core's cluster with one bin, n times
  task automatic train(input int core, input logic [HIST_W-1:0] hist, input logic [BIN_W-1:0] bin,
                       input int n);
    for (int i = 0; i < n; i++) begin
      override(core, hist, 16'd0, 1'b0, 1'b0);
      ovr_bin_on[core] = 1'b1;
      ovr_bin[core] = bin;
      idle_core(core, 20);
    end
    override_off();
    ticks(4);
  endtask

  // One-cycle idle events: the exit follows its entry in the next cycle and
  // trains from the record that entry read
  task automatic test_short_events();
    logic [HIST_W-1:0] h;
    int                back_to_back;
    logic [       4:0] expected;
    test_name = "short_events";
    set_mode_all(MODE_TABLE);
    conf_thresh = 2'd3;
    h = 9'o612;
    back_to_back = 0;
    expected = pt_read(13, h);
    for (int i = 0; i < 5; i++) expected = pt_trained(expected, 3'd6);
    for (int i = 0; i < 5; i++) begin
      clear_observations();
      override(13, h, 16'd0, 1'b0, 1'b0);
      ovr_bin_on[13] = 1'b1;
      ovr_bin[13] = 3'd6;
      want_idle[13] = 1'b1;
      tick();
      want_idle[13] = 1'b0;
      ticks(12);
      if (exit_cycle[13] == entry_cycle[13] + 1) back_to_back = back_to_back + 1;
    end
    check_eq("exits in the cycle after their entry", 5, back_to_back);
    check_eq("entry after five one-cycle events", 5'b110_11, expected);
    check_eq("model entry after five one-cycle events", expected, pt_read(13, h));
    clear_observations();
    set_tbe(13, 16'd512, 8'h20);
    want_idle[13] = 1'b1;
    expect_decision(13, tw(13, 1'b1, 1'b0),
                    "entry trained by one-cycle events reaches confidence 3");
    settle();

    // Two cores train one entry from the same record: the later exit wins
    conf_thresh = 2'd0;
    h = 9'o613;
    expected = pt_read(4, h);
    check_eq("entry 0o613 untouched choose_old the test", 0, expected);
    override(4, h, 16'd0, 1'b0, 1'b0);
    override(5, h, 16'd0, 1'b0, 1'b0);
    ovr_bin_on[4] = 1'b1;
    ovr_bin[4] = 3'd3;
    ovr_bin_on[5] = 1'b1;
    ovr_bin[5] = 3'd5;
    want_idle[4] = 1'b1;
    want_idle[5] = 1'b1;
    ticks(20);
    want_idle[4] = 1'b0;
    ticks(3);
    want_idle[5] = 1'b0;
    ticks(12);
    check_eq("entry after two exits from one record", pt_trained(expected, 3'd5), pt_read(4, h));
    clear_observations();
    set_tbe(6, 16'd100, 8'h20);
    override(6, h, 16'd0, 1'b0, 1'b0);
    want_idle[6] = 1'b1;
    expect_decision(6, tw(6, 1'b1, 1'b0),
                    "entry written by the later exit: bin 5, lower edge 256, T_be 100");
    settle();
    override_off();
    conf_thresh = 2'd2;
  endtask

  // Policy and timer writes around the sampling cycles: timers in e, policy in e + 1
  task automatic test_sampling();
    int t;
    test_name = "sampling";
    set_mode_all(MODE_TABLE);
    set_tbe_all(16'd100, 8'h20);
    bin_edge = {16'd1024, 16'd512, 16'd256, 16'd50, 16'd40, 16'd30, 16'd20};
    for (int k = -1; k <= 3; k++) begin
      for (int what = 0; what < 3; what++) begin
        logic [HIST_W-1:0] h;
        h = HIST_W'(9'o300 + 3 * (k + 1) + what);
        conf_thresh = 2'd3;
        bin_edge[3] = 16'd150;
        if (what == 1) begin
          train(12, h, 3'd4, 2);
          check_eq($sformatf("entry %0o trained to bin 4, confidence 1", h), 5'b100_01, pt_read(
                   12, h));
        end
        if (what == 2) begin
          train(12, h, 3'd4, 5);
          check_eq($sformatf("entry %0o trained to bin 4, confidence 3", h), 5'b100_11, pt_read(
                   12, h));
        end
        clear_observations();
        now_run = 1'b0;
        conf_thresh = 2'd2;
        timer_arm = '0;
        case (what)
          0: begin
            timer_arm[12] = 1'b1;
            timer_deadline[12] = now + 32'd50;
            override(12, 9'o000, 16'd0, 1'b0, 1'b0);
          end
          1: override(12, h, 16'd0, 1'b0, 1'b0);
          default: begin
            bin_edge[3] = 16'd50;
            override(12, h, 16'd0, 1'b0, 1'b0);
          end
        endcase
        t = cyc;
        want_idle[12] = 1'b1;
        while (cyc < t + 4 + k) tick();
        case (what)
          0: timer_deadline[12] = now + 32'd500;
          1: conf_thresh = 2'd1;
          default: bin_edge[3] = 16'd150;
        endcase
        expect_decision(12, (what == 0) ? ((k <= 0) ? 16'd0 : WAIT_INF) : tw(12, k <= 1, 1'b0),
                        $sformatf(
                        "%0s written to be seen from cycle e %0s %0d",
                        (what == 0) ? "timer deadline" : (what == 1) ?
                                  "confidence threshold" : "bin edge",
                        (k < 0) ? "-" : "+",
                        (k < 0) ? -k : k
                        ));
        check_eq("entry arrived four cycles after the idle input", t + 4, entry_cycle[12]);
        settle();
        now_run = 1'b1;
      end
    end
    timer_arm   = '0;
    conf_thresh = 2'd2;
    override_off();
    bin_edge = {16'd1024, 16'd512, 16'd256, 16'd128, 16'd64, 16'd32, 16'd16};
  endtask

  // Chooser: losses and gains of the score, the short bit, and exact timer
  // events that are neither vetoed nor scored. Event lengths are in
  // ticks of 16 cycles; a decision lands about 25 cycles after the idle input.
  task automatic chooser_event(input int x, input logic [DUR_W-1:0] wait_value, input int hold,
                               input string label);
    clear_observations();
    if (x < N_CORE) want_idle[x] = 1'b1;
    else want_idle[(x-N_CORE)*CORES_PER_CLUSTER+:CORES_PER_CLUSTER] = '1;
    expect_decision(x, wait_value, label);
    ticks(hold);
    want_idle = '0;
    ticks(12);
  endtask

  task automatic test_chooser();
    int x;
    test_name = "chooser";
    set_mode_all(MODE_TABLE);
    resp_mode = RESP_FIXED;
    now_div = 16;
    conf_thresh = 2'd3;
    for (int k = 0; k < 2; k++) begin
      logic [HIST_W-1:0] h;
      x = (k == 0) ? 7 : N_CORE + 3;
      // An untouched entry trained only with bin 7 predicts at least T_be
      h = '0;
      for (int i = 511; i >= 0; i--) if (pt_read(x, HIST_W'(i)) == '0) h = HIST_W'(i);
      override(x, h, 16'd5000, 1'b1, 1'b0);
      ovr_bin_on[x] = 1'b1;
      ovr_bin[x] = 3'd7;
      set_tbe(x, 16'd30, 8'h20);

      // Short events (about 2 ticks) lose about 28 ticks of score each and
      // set the short bit. Events of about 13 ticks gain D while the short
      // bit is clear, and events of 32 and 50 ticks clear it. The waits
      // follow the model's chooser, which starts from whatever the earlier
      // tests left.
      fixed_delay = 16'd5;
      chooser_event(x, tw(x, 1'b1, 1'b0), 20, "chooser: first event, any state");
      chooser_event(x, tw(x, 1'b1, 1'b0), 20, "chooser: after a loss, short bit set");
      chooser_event(x, tw(x, 1'b1, 1'b0), 200, "chooser: after two losses");
      chooser_event(x, tw(x, 1'b1, 1'b0), 200, "chooser: T beyond D with the short bit");
      chooser_event(x, tw(x, 1'b1, 1'b0), 200, "chooser: T beyond D again");
      fixed_delay = 16'd40;
      chooser_event(x, tw(x, 1'b1, 1'b0), 500, "chooser: T between T_be and D");
      chooser_event(x, tw(x, 1'b1, 1'b0), 800, "chooser: T beyond D");
      chooser_event(x, tw(x, 1'b1, 1'b0), 800, "chooser: T beyond D again");
      chooser_event(x, tw(x, 1'b1, 1'b0), 20, "chooser: short event");
      chooser_event(x, tw(x, 1'b1, 1'b0), 20, "chooser: after a short event");
      fixed_delay = 16'd0;
      chooser_event(x, tw(x, 1'b1, 1'b0), 200, "chooser: zero fixed delay, saving 0");
      fixed_delay = 16'd40;
      chooser_event(x, tw(x, 1'b1, 1'b0), 800, "chooser: fixed delay back to 40");
      override_off();
    end

    // Exact events on core 7: never vetoed and never scored, but their short
    // durations set the short bit
    timer_arm = '0;
    timer_arm[7] = 1'b1;
    for (int v = 0; v < 3; v++) begin
      timer_deadline[7] = now + ((v == 1) ? 32'd10 : 32'd2000);
      override(7, 9'd0, 16'd0, 1'b0, 1'b0);
      chooser_event(7, (v == 1) ? WAIT_INF : 16'd0, 20, $sformatf(
                    "chooser: exact event %0d, deadline %0s T_be", v, (v == 1) ? "below" : "above"
                    ));
    end
    timer_arm = '0;
    override(7, 9'd0, 16'd5000, 1'b1, 1'b0);
    for (int i = 511; i >= 0; i--) if (pt_read(7, HIST_W'(i)) == '0) ovr_hist[7] = HIST_W'(i);
    ovr_bin_on[7] = 1'b1;
    ovr_bin[7] = 3'd7;
    chooser_event(7, tw(7, 1'b1, 1'b0), 800, "chooser: score kept by exact events, short bit set");
    chooser_event(7, tw(7, 1'b1, 1'b0), 20, "chooser: after a long event");
    override_off();
    now_div = 4;
    fixed_delay = 16'd64;
    settle();
  endtask

  // Runs of four long events and one short one on core 5, after a reset. With
  // T_be 30 and a fixed delay of 5, a long event (about 50 ticks) saves 5 and
  // a short one (about 3 ticks) loses about 27, so the score goes 5, 10, 15,
  // 20, -7 in the first run. The first long event of each later run follows a
  // short one and earns nothing, and the third run leaves the score too low
  // for the short event to be gated. Expected waits worked out by hand.
  task automatic test_chooser_cost();
    logic [DUR_W-1:0] expected;
    test_name = "chooser_cost";
    do_reset();
    set_mode_all(MODE_TABLE);
    resp_mode = RESP_FIXED;
    now_div = 16;
    conf_thresh = 2'd3;
    fixed_delay = 16'd5;
    set_tbe(5, 16'd30, 8'h20);
    override(5, 9'd0, 16'd5000, 1'b1, 1'b0);
    ovr_bin_on[5] = 1'b1;
    ovr_bin[5] = 3'd7;
    for (int run = 0; run < 4; run++) begin
      for (int ev = 0; ev < 5; ev++) begin
        // Gated at once: events 1 to 4 of the first run, 3 and 4 of the second
        if (run == 0) expected = (ev == 0) ? 16'd5 : 16'd0;
        else if (run == 1) expected = (ev < 3) ? 16'd5 : 16'd0;
        else expected = 16'd5;
        chooser_event(5, expected, (ev < 4) ? 800 : 20, $sformatf(
                      "chooser cost: run %0d event %0d", run, ev));
      end
    end
    override_off();
    now_div = 4;
    fixed_delay = 16'd64;
    settle();
  endtask

  // Three events of core 9 within the five cycles between the idle monitor's
  // tag and the liveness check: the first entry must not be taken for the
  // third event, which has a prediction of its own.
  task automatic test_tag_window();
    logic [DUR_W-1:0] fallback;
    test_name = "tag_window";
    set_mode_all(MODE_MAVG);
    set_tbe_all(16'd100, 8'h20);
    fallback = mdl_be_fallback(16'd100, 8'h20);
    for (int gap = 1; gap <= 3; gap++) begin
      clear_observations();
      override(9, 9'd0, 16'd5000, 1'b1, 1'b0);
      for (int ev = 0; ev < 3; ev++) begin
        want_idle[9] = 1'b1;
        if (ev == 2) break;
        tick();
        want_idle[9] = 1'b0;
        if (ev == 1) ovr_ma[9] = 16'd10;
        ticks(gap);
      end
      ticks(80);
      check_eq($sformatf("tag window, gap %0d: decisions for core 9", gap), 1, dec_count[9]);
      check_eq($sformatf("tag window, gap %0d: wait from the third event's average", gap), fallback,
               dec_wait_of[9]);
      settle();
    end
    override_off();
  endtask

  // A result still on its way reaches the next event of the same context
  task automatic test_result_to_newer_event();
    test_name = "result_to_newer_event";
    set_mode_all(MODE_MAVG);
    set_tbe_all(16'd100, 8'h20);
    resp_mode = RESP_HOLD;
    clear_observations();
    override(0, 9'd0, 16'd500, 1'b1, 1'b0);
    want_idle[0] = 1'b1;
    while (req_count[0] == 0) tick();
    want_idle[0] = 1'b0;
    ticks(8);
    want_idle[0] = 1'b1;
    while (req_count[0] < 2) tick();
    ticks(2);
    release_held();
    ticks(30);
    check_eq("two requests, one per event", 2, req_count[0]);
    check_eq("the first result decides the second event, the second is ignored", 1, dec_count[0]);
    check_eq("wait from the older result", 0, dec_wait_of[0]);
    resp_mode = RESP_FIXED;
    settle();
    override_off();
  endtask

  // Reset with events, requests and decisions in flight, then traffic at once
  // Random idle traffic for n cycles, with random mode changes if asked
  task automatic random_idle(input int n, input logic with_modes);
    for (int i = 0; i < n; i++) begin
      if (rand_below(6) == 0) want_idle[rand_below(N_CORE)] = logic'(rand_below(2));
      if (with_modes && rand_below(200) == 0) mode[rand_below(N_CLUSTER)] = MODE_W'(rand_below(6));
      tick();
    end
  endtask

  task automatic test_reset_traffic();
    test_name = "reset_in_traffic";
    resp_mode = RESP_RANDOM;
    resp_min  = 2;
    resp_max  = 40;
    random_idle(3000, 1'b1);
    rst_n = 1'b0;
    ticks(3);
    rst_n = 1'b1;

    // A second reset while the tables clear restarts the clearing
    ticks(100);
    rst_n = 1'b0;
    ticks(2);
    rst_n = 1'b1;
    clear_observations();
    random_idle(2000, 1'b0);
    check(entry_count > 20, $sformatf("entries after reset in traffic: %0d", entry_count));
    resp_mode = RESP_FIXED;
    settle();
  endtask

  // All 16 cores idle in one cycle: every context decided, in order and in budget
  task automatic test_all_idle();
    int t0;
    int last;
    test_name = "all_idle";
    set_mode_all(MODE_MAVG);
    use_real_be = 1'b1;
    for (int r = 0; r < 4; r++) begin
      clear_observations();
      for (int x = 0; x < N_CTX; x++) override(x, 9'd0, 16'(rand_below(3000)), 1'b1, 1'b0);
      t0 = cyc;
      want_idle = '1;
      ticks(90);
      last = 0;
      for (int x = 0; x < N_CTX; x++) begin
        check_eq($sformatf("all idle %0d: decisions of context %0d", r, x), 1, dec_count[x]);
        if (dec_cycle[x] - t0 > last) last = dec_cycle[x] - t0;
      end
      check(last <= ALL_IDLE_BOUND, $sformatf(
            "all idle %0d: last decision %0d cycles after the idle flags changed, bound %0d",
            r,
            last,
            ALL_IDLE_BOUND
            ));
      $display(
          "MEASURE predict all idle with pnc_breakeven: last decision %0d cycles from the pins",
          last + 2);
      settle();
    end
    use_real_be = 1'b0;
    override_off();
  endtask

  // Random traffic on every mode, with random responder latency and policy writes
  task automatic test_random(input int cycles);
    test_name = "random";
    resp_mode = RESP_RANDOM;
    resp_min = 2;
    resp_max = 70;
    spurious_on = 1'b1;
    for (int i = 0; i < cycles; i++) begin
      if (rand_below(8) == 0) want_idle[rand_below(N_CORE)] = logic'(rand_below(2));
      if (rand_below(300) == 0) mode[rand_below(N_CLUSTER)] = MODE_W'(rand32());
      if (rand_below(400) == 0) conf_thresh = CONF_W'(rand32());
      if (rand_below(400) == 0) fixed_delay = DUR_W'(rand32());
      if (rand_below(200) == 0) begin
        int core;
        core = rand_below(N_CORE);
        timer_arm[core] = logic'(rand_below(2));
        timer_deadline[core] = now + 32'(rand_below(2000)) - 32'd100;
      end
      if (rand_below(600) == 0) begin
        int cl;
        cl = rand_below(N_CLUSTER);
        for (int j = 0; j < CORES_PER_CLUSTER; j++) begin
          timer_arm[cl*CORES_PER_CLUSTER+j] = 1'b1;
          timer_deadline[cl*CORES_PER_CLUSTER+j] = now + 32'(rand_below(3000)) - 32'd50;
        end
      end
      if (rand_below(500) == 0) begin
        for (int b = 0; b < N_BIN - 1; b++) bin_edge[b] = DUR_W'(rand_below(400));
      end
      if (rand_below(100) == 0)
        set_tbe(rand_below(N_CTX), DUR_W'(rand_below(300)), FACTOR_W'(rand32()));
      if (rand_below(2000) == 0) begin
        ma_len = 2'(rand32());
        im_set_len(ma_len);
      end
      tick();
    end
    spurious_on = 1'b0;
    resp_mode   = RESP_FIXED;
    settle();
  endtask

  // Reset of the predictor alone, with the idle flags, tags and events of the
  // source running through it. Core 0 stays idle across the reset in its fourth
  // event, whose tag equals the reset value, and must get no decision until
  // its next entry. Cores 1 to 6 rise one per reset cycle, so their entries
  // reach the predictor during the reset and in the cycles after it.
  task automatic test_reset_alone();
    int   release_cyc;
    logic first_cycle_entry;
    test_name = "reset_alone";
    do_reset();
    set_mode_all(MODE_FIXED);
    resp_mode = RESP_FIXED;
    for (int i = 0; i < 3; i++) idle_core(0, 30);
    clear_observations();
    want_idle[0] = 1'b1;
    expect_decision(0, fixed_delay, "fourth event of core 0 before the reset");
    check_eq("tag of the fourth event of core 0", 0, ctx_tag[0]);

    src_keep = 1'b1;
    rst_n = 1'b0;
    for (int j = 0; j < 6; j++) begin
      want_idle[1+j] = 1'b1;
      tick();
    end
    rst_n = 1'b1;
    release_cyc = cyc;
    clear_observations();
    ticks(60);
    check(ctx_idle[0] === 1'b1 && ctx_tag[0] == 2'd0, "core 0 idle with tag 0 after the reset");
    check_eq("decisions of core 0 with no entry since the reset", 0, dec_count[0]);
    first_cycle_entry = 1'b0;
    for (int x = 1; x <= 6; x++) if (entry_cycle[x] == release_cyc) first_cycle_entry = 1'b1;
    check(first_cycle_entry, "an entry in the first cycle after the reset");
    for (int x = 1; x <= 6; x++)
      if (entry_cycle[x] >= release_cyc)
        check_eq($sformatf("decisions of core %0d entered after the reset", x), 1, dec_count[x]);

    // The next event of core 0 is decided again
    want_idle[0] = 1'b0;
    ticks(6);
    clear_observations();
    want_idle[0] = 1'b1;
    expect_decision(0, fixed_delay, "first entry of core 0 after the reset");
    settle();

    // Resets of the predictor alone in random traffic
    resp_mode = RESP_RANDOM;
    resp_min  = 2;
    resp_max  = 40;
    set_mode_all(MODE_MAVG);
    for (int r = 0; r < 4; r++) begin
      random_idle(700, 1'b1);
      rst_n = 1'b0;
      for (int j = 0; j < 1 + r; j++) begin
        if (rand_below(2) == 0) want_idle[rand_below(N_CORE)] = logic'(rand_below(2));
        tick();
      end
      rst_n = 1'b1;
    end
    clear_observations();
    random_idle(1500, 1'b0);
    check(entry_count > 20, $sformatf(
          "entries after resets of the predictor alone: %0d", entry_count));
    resp_mode = RESP_FIXED;
    settle();
    src_keep = 1'b0;
  endtask

  // ===========================================================================
  // Retention decisions
  // ===========================================================================
  // Expected values below are worked from the tables of the Decision section
  // of the retention chapter; the mirror checks every other decision.
  task automatic expect_ret(input int x, input logic [DUR_W-1:0] wait_value, input logic deep,
                            input logic [DUR_W-1:0] promo, input string label);
    expect_decision(x, wait_value, label);
    if (dec_count[x] != 0) begin
      check_eq($sformatf("%s: depth of context %0d", label, x), deep, dec_deep_of[x]);
      check_eq($sformatf("%s: promotion wait of context %0d", label, x), promo, dec_promo_of[x]);
    end
  endtask

  task automatic idle_cluster(input int k);
    want_idle[k*CORES_PER_CLUSTER+:CORES_PER_CLUSTER] = '1;
  endtask

  // Modes 0 to 3 and the reserved codes: the wait of release 1.0, the default
  // depth and PC
  task automatic test_ret_modes();
    test_name   = "ret_modes";
    timer_arm = '0;
    fixed_delay = 16'd77;
    set_tbe_all(16'd100, 8'h30);
    ret_promo   = {16'h0345, 16'h0123};
    for (int m = 0; m < 8; m++) begin
      if (m == MODE_MAVG || m == MODE_TABLE) continue;
      for (int v = 0; v < 5; v++) begin
        logic [DUR_W-1:0] wait_value;
        // v: 0 R off, 1 R with depth R, 2 R with depth OFF, 3 promotion disabled,
        // 4 R for the other kind only
        ret_en        = (v == 0) ? 2'b00 : (v == 4) ? 2'b01 : 2'b11;
        ret_deep      = (v == 2) ? 2'b11 : 2'b00;
        ret_promo_dis = (v == 3) ? 2'b11 : 2'b00;
        clear_observations();
        set_mode_all(MODE_W'(m));
        override(2, 9'd0, 16'd500, 1'b1, 1'b1);
        override(N_CORE + 3, 9'd0, 16'd50, 1'b1, 1'b1);
        wait_value = mdl_mode_wait(MODE_W'(m), fixed_delay, 1'b1);
        want_idle[2] = 1'b1;
        idle_cluster(3);
        expect_ret(2, wait_value, (v == 0) ? 1'b1 : (v == 2), (v == 0) ? WAIT_INF :
                   (v == 3) ? WAIT_INF : 16'h0123, $sformatf("mode %0d case %0d core", m, v));
        expect_ret(N_CORE + 3, wait_value, (v == 0 || v == 4) ? 1'b1 : (v == 2),
                   (v == 0 || v == 4 || v == 3) ? WAIT_INF : 16'h0345, $sformatf(
                   "mode %0d case %0d cluster", m, v));
        check_eq($sformatf("mode %0d case %0d: no request", m, v), 0, req_count[2] + req_count[19]
                 );
        settle();
      end
    end
    ret_en        = '0;
    ret_deep      = '1;
    ret_promo_dis = '0;
    ret_promo     = {16'h0400, 16'h0200};
    override_off();
  endtask

  // Moving average: the three rows, PW with its shift, saturation and disable
  task automatic test_ret_mavg();
    logic [DUR_W-1:0] preds  [10];
    logic             present[10];
    test_name = "ret_mavg";
    timer_arm = '0;
    set_mode_all(MODE_MAVG);
    ret_en = 2'b11;
    resp_core_tx = 16'd300;
    resp_tbe_ret[0] = 16'd20;
    resp_tbe_ret[1] = 16'd40;
    resp_tx[N_CORE+1] = 16'd700;
    set_tbe_all(16'd100, 8'h30);
    // Predictions: above T_be and T_x, above T_be but below T_x, between
    // T_be_ret and T_be, below T_be_ret, absent, and each threshold exactly
    // (T_x 300 and 700, T_be_ret 20 and 40, T_be 100)
    preds = '{16'd800, 16'd150, 16'd50, 16'd10, 16'd999, 16'd300, 16'd700, 16'd20, 16'd40, 16'd100};
    present = '{1'b1, 1'b1, 1'b1, 1'b1, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1};
    for (int sh = 0; sh < 4; sh++) begin
      logic [3:0] shift;
      shift = (sh == 0) ? 4'd0 : (sh == 1) ? 4'd2 : (sh == 2) ? 4'd8 : 4'd15;
      ret_promo_shift = {shift, shift};
      ret_promo_dis   = (sh == 3) ? 2'b01 : 2'b00;
      for (int r = 0; r < 10; r++) begin
        logic             off_core;
        logic             now_core;
        logic             off_l2;
        logic             now_l2;
        logic [DUR_W-1:0] pw_core;
        logic [DUR_W-1:0] pw_l2;
        longint unsigned  v;
        clear_observations();
        override(2, 9'd0, preds[r], present[r], 1'b0);
        override(N_CORE + 1, 9'd0, preds[r], present[r], 1'b0);
        off_core = present[r] && preds[r] >= 16'd100 && preds[r] >= 16'd300;
        now_core = present[r] && preds[r] >= 16'd20;
        off_l2   = present[r] && preds[r] >= 16'd100 && preds[r] >= 16'd700;
        now_l2   = present[r] && preds[r] >= 16'd40;
        v        = 64'd300 << shift;
        pw_core  = (sh == 3) ? WAIT_INF : (v > 65535) ? WAIT_INF : DUR_W'(v);
        v        = 64'd700 << shift;
        pw_l2    = (v > 65535) ? WAIT_INF : DUR_W'(v);
        want_idle[2] = 1'b1;
        idle_cluster(1);
        expect_ret(2, (off_core || now_core) ? 16'd0 : mdl_be_fallback(16'd20, 8'h30), off_core,
                   off_core ? WAIT_INF : pw_core, $sformatf(
                   "moving average, shift %0d, prediction %0d of %0b, core", shift, preds[r],
                   present[r]));
        expect_ret(N_CORE + 1, (off_l2 || now_l2) ? 16'd0 : mdl_be_fallback(16'd40, 8'h30),
                   off_l2, off_l2 ? WAIT_INF : pw_l2, $sformatf(
                   "moving average, shift %0d, prediction %0d of %0b, cluster", shift, preds[r],
                   present[r]));
        check_eq("request of the core carries R", 1, req_ret_of[2]);
        check_eq("request of the cluster carries R", 1, req_ret_of[N_CORE+1]);
        settle();
      end
    end

    // R disabled for the L2s alone: the release 1.0 decision with depth OFF
    ret_en = 2'b01;
    ret_promo_shift = {4'd2, 4'd2};
    ret_promo_dis = '0;
    clear_observations();
    override(N_CORE + 1, 9'd0, 16'd50, 1'b1, 1'b0);
    idle_cluster(1);
    expect_ret(N_CORE + 1, mdl_be_fallback(16'd100, 8'h30), 1'b1, WAIT_INF,
               "moving average, R for cores only, cluster");
    check_eq("request of the cluster without R", 0, req_ret_of[N_CORE+1]);
    settle();
    ret_en = '0;
    resp_core_tx = 16'd64;
    resp_tbe_ret[0] = 16'd4;
    resp_tbe_ret[1] = 16'd16;
    resp_tx[N_CORE+1] = 16'd256;
    override_off();
  endtask

  // Table mode with R: cases A to E
  task automatic test_ret_table();
    test_name = "ret_table";
    timer_arm = '0;
    set_mode_all(MODE_TABLE);
    ret_en = 2'b11;
    ret_promo = {16'h0345, 16'h0123};
    // Shift 3 for the cores and 1 for the L2s
    ret_promo_shift = {4'd1, 4'd3};
    resp_core_tx = 16'd300;
    resp_tbe_ret[0] = 16'd20;
    resp_tbe_ret[1] = 16'd40;
    set_tbe_all(16'd100, 8'h30);
    fixed_delay = 16'd33;
    now_run = 1'b0;

    // Case A on core 9 with its timer: OFF, R at once and clock gated
    for (int r = 0; r < 3; r++) begin
      logic [DUR_W-1:0] remain;
      remain = (r == 0) ? 16'd500 : (r == 1) ? 16'd60 : 16'd10;
      clear_observations();
      timer_arm = '0;
      timer_arm[9] = 1'b1;
      timer_deadline[9] = now + 32'(remain);
      override(9, 9'd0, 16'd0, 1'b0, 1'b0);
      want_idle[9] = 1'b1;
      expect_ret(9, (r < 2) ? 16'd0 : WAIT_INF, r == 0, 16'd2400, $sformatf(
                 "case A, deadline %0d", remain));
      settle();
    end

    // Case E: a deadline already passed
    clear_observations();
    timer_deadline[9] = now - 32'd5;
    want_idle[9] = 1'b1;
    expect_ret(9, WAIT_INF, 1'b0, 16'd2400, "case E, core");
    settle();

    // Cluster 2 with every timer armed: case A goes OFF above T_be and T_x
    // (256) with PW, case E takes PC
    for (int r = 0; r < 2; r++) begin
      clear_observations();
      for (int j = 0; j < CORES_PER_CLUSTER; j++) begin
        timer_arm[8+j] = 1'b1;
        timer_deadline[8+j] = now + ((r == 0) ? 32'd900 : -32'sd3);
      end
      override(N_CORE + 2, 9'd0, 16'd0, 1'b0, 1'b0);
      idle_cluster(2);
      expect_ret(N_CORE + 2, (r == 0) ? 16'd0 : WAIT_INF, r == 0, (r == 0) ? 16'd512 : 16'h0345,
                 $sformatf("case %0s, cluster", (r == 0) ? "A" : "E"));
      settle();
    end
    timer_arm = '0;

    // Case B: no prediction; case D: a prediction that the chooser does not trust
    for (int r = 0; r < 2; r++) begin
      clear_observations();
      override(5, 9'd0, 16'd500, r == 1, 1'b0);
      override(N_CORE + 1, 9'd0, 16'd500, r == 1, 1'b0);
      want_idle[5] = 1'b1;
      idle_cluster(1);
      expect_ret(5, fixed_delay, 1'b0, 16'd2400, $sformatf("case %0s, core", r ? "D" : "B"));
      expect_ret(N_CORE + 1, fixed_delay, 1'b0, 16'h0345, $sformatf("case %0s, cluster", r ? "D" :
                 "B"));
      settle();
    end
    now_run = 1'b1;
    override_off();

    // Case C needs a trusted chooser: trained events, checked by the mirror
    conf_thresh = 2'd3;
    now_div = 16;
    for (int k = 0; k < 2; k++) begin
      int x;
      logic [HIST_W-1:0] h;
      x = (k == 0) ? 6 : N_CORE + 2;
      h = '0;
      for (int i = 511; i >= 0; i--) if (pt_read(x, HIST_W'(i)) == '0) h = HIST_W'(i);
      override(x, h, 16'd5000, 1'b1, 1'b0);
      ovr_bin_on[x] = 1'b1;
      ovr_bin[x] = 3'd7;
      set_tbe(x, 16'd30, 8'h20);
      fixed_delay = 16'd40;
      for (int e = 0; e < 6; e++) begin
        clear_observations();
        if (x < N_CORE) want_idle[x] = 1'b1;
        else idle_cluster(2);
        wait_decision(x, 80);
        check_eq($sformatf("trained events of context %0d: decisions", x), 1, dec_count[x]);
        ticks(800);
        want_idle = '0;
        ticks(12);
      end
      override_off();
    end
    check(cov_ret_case[CASE_C] > 0, "case C reached with R");
    now_div = 4;
    conf_thresh = 2'd2;
    fixed_delay = 16'd64;
    ret_en = '0;
    ret_promo = {16'h0400, 16'h0200};
    ret_promo_shift = {4'd2, 4'd2};
    resp_core_tx = 16'd64;
    resp_tbe_ret[0] = 16'd4;
    resp_tbe_ret[1] = 16'd16;
    settle();
  endtask

  // The R enable, the default depth and PC are those of cycle e + 1
  task automatic test_ret_sampling();
    int t;
    test_name = "ret_sampling";
    timer_arm = '0;
    set_mode_all(MODE_FIXED);
    fixed_delay = 16'd21;
    ret_promo = {16'h0400, 16'h0200};
    for (int what = 0; what < 3; what++) begin
      for (int k = -1; k <= 3; k++) begin
        logic seen_new;
        clear_observations();
        ret_en   = (what == 0) ? 2'b00 : 2'b11;
        ret_deep = (what == 1) ? 2'b11 : 2'b00;
        ret_promo[0] = 16'h0200;
        t = cyc;
        want_idle[11] = 1'b1;
        while (cyc < t + 4 + k) tick();
        case (what)
          0: ret_en = 2'b01;
          1: ret_deep = 2'b00;
          default: ret_promo[0] = 16'h0111;
        endcase
        seen_new = k <= 1;
        expect_ret(11, 16'd21, (what == 0) ? !seen_new : (what == 1) ? !seen_new : 1'b0,
                   (what == 0) ? (seen_new ? 16'h0200 : WAIT_INF) :
                   (what == 1) ? 16'h0200 : (seen_new ? 16'h0111 : 16'h0200), $sformatf(
                   "%0s written to be seen from cycle e %0s %0d",
                   (what == 0) ? "R enable" : (what == 1) ? "default depth" : "promotion constant",
                   (k < 0) ? "-" : "+",
                   (k < 0) ? -k : k
                   ));
        check_eq("entry arrived four cycles after the idle input", t + 4, entry_cycle[11]);
        settle();
      end
    end

    // The same in the moving-average mode, where the request carries the bit
    set_mode_all(MODE_MAVG);
    for (int k = -1; k <= 3; k++) begin
      clear_observations();
      ret_en = 2'b00;
      override(11, 9'd0, 16'd5, 1'b1, 1'b0);
      t = cyc;
      want_idle[11] = 1'b1;
      while (cyc < t + 4 + k) tick();
      ret_en = 2'b01;
      wait_decision(11, 80);
      check_eq($sformatf("R enable written at e %0d: request R bit", k), k <= 1, req_ret_of[11]);
      check_eq($sformatf("R enable written at e %0d: depth", k), k > 1, dec_deep_of[11]);
      settle();
    end
    ret_en = '0;
    ret_deep = '1;
    override_off();
  endtask

  // Writes while a decision waits for break-even: the enable, default depth
  // and PC of the entry stay, PROMO_SHIFT and PROMO_DIS of the result cycle
  // apply
  task automatic test_ret_mid_event();
    test_name = "ret_mid_event";
    timer_arm = '0;
    set_mode_all(MODE_MAVG);
    resp_mode = RESP_HOLD;
    resp_core_tx = 16'd300;
    resp_tbe_ret[0] = 16'd20;
    set_tbe_all(16'd100, 8'h30);
    for (int v = 0; v < 4; v++) begin
      clear_observations();
      ret_en = 2'b11;
      ret_deep = 2'b11;
      ret_promo_shift = {4'd2, 4'd2};
      ret_promo_dis = '0;
      override(3, 9'd0, 16'd50, 1'b1, 1'b0);
      want_idle[3] = 1'b1;
      ticks(12);
      check_eq($sformatf("write %0d: request sent", v), 1, req_count[3]);
      case (v)
        0: ret_en = 2'b00;
        1: ret_promo_shift = {4'd2, 4'd5};
        2: ret_promo_dis = 2'b01;
        default: begin
          ret_deep = 2'b00;
          set_mode_all(MODE_NEVER);
        end
      endcase
      ticks(5);
      release_held();
      expect_ret(3, 16'd0, 1'b0, (v == 1) ? 16'd9600 : (v == 2) ? WAIT_INF : 16'd1200, $sformatf(
                 "write %0d while waiting for break-even", v));
      set_mode_all(MODE_MAVG);
      settle();
    end
    resp_mode = RESP_FIXED;
    ret_en = '0;
    ret_deep = '1;
    ret_promo_shift = {4'd2, 4'd2};
    ret_promo_dis = '0;
    resp_core_tx = 16'd64;
    resp_tbe_ret[0] = 16'd4;
    override_off();
  endtask

  // Every context idle at once with R for both kinds and the real break-even unit
  task automatic test_ret_all_idle();
    int t0;
    int last;
    test_name = "ret_all_idle";
    timer_arm = '0;
    set_mode_all(MODE_MAVG);
    use_real_be = 1'b1;
    ret_en = 2'b11;
    for (int r = 0; r < 4; r++) begin
      clear_observations();
      for (int x = 0; x < N_CTX; x++) override(x, 9'd0, 16'(rand_below(3000)), 1'b1, 1'b0);
      t0 = cyc;
      want_idle = '1;
      ticks(95);
      last = 0;
      for (int x = 0; x < N_CTX; x++) begin
        check_eq($sformatf("all idle with R %0d: decisions of context %0d", r, x), 1, dec_count[x]);
        if (dec_cycle[x] - t0 > last) last = dec_cycle[x] - t0;
      end
      check(last <= ALL_IDLE_RET_BOUND, $sformatf(
            "all idle with R %0d: last decision %0d cycles after the idle flags changed, bound %0d",
            r,
            last,
            ALL_IDLE_RET_BOUND
            ));
      $display(
          "MEASURE predict all idle with R and pnc_breakeven: last decision %0d cycles from the pins",
          last + 2);
      settle();
    end
    use_real_be = 1'b0;
    ret_en = '0;
    override_off();
  endtask

  // Random traffic with random retention policy writes and results
  task automatic test_ret_random(input int cycles);
    test_name = "ret_random";
    resp_mode = RESP_RANDOM;
    resp_min = 2;
    resp_max = 70;
    spurious_on = 1'b1;
    for (int i = 0; i < cycles; i++) begin
      if (rand_below(8) == 0) want_idle[rand_below(N_CORE)] = logic'(rand_below(2));
      if (rand_below(300) == 0) mode[rand_below(N_CLUSTER)] = MODE_W'(rand32());
      if (rand_below(200) == 0) ret_en = 2'(rand32());
      if (rand_below(200) == 0) ret_deep = 2'(rand32());
      if (rand_below(200) == 0) ret_promo_shift[rand_below(2)] = 4'(rand32());
      if (rand_below(300) == 0) ret_promo_dis = 2'(rand32() & rand32());
      if (rand_below(200) == 0) ret_promo[rand_below(2)] = DUR_W'(rand32() >> rand_below(16));
      if (rand_below(150) == 0) resp_core_tx = DUR_W'(rand32() >> rand_below(16));
      if (rand_below(150) == 0) resp_tbe_ret[rand_below(2)] = DUR_W'(rand32() >> rand_below(8));
      if (rand_below(100) == 0) resp_tx[N_CORE+rand_below(N_CLUSTER)] = DUR_W'(rand32() >> rand_below(16));
      if (rand_below(400) == 0) fixed_delay = DUR_W'(rand32());
      if (rand_below(200) == 0) begin
        int core;
        core = rand_below(N_CORE);
        timer_arm[core] = logic'(rand_below(2));
        timer_deadline[core] = now + 32'(rand_below(2000)) - 32'd100;
      end
      if (rand_below(100) == 0)
        set_tbe(rand_below(N_CTX), DUR_W'(rand_below(300)), FACTOR_W'(rand32()));
      tick();
    end
    spurious_on = 1'b0;
    resp_mode   = RESP_FIXED;
    settle();
    check(cov_ret_deep > 0, "random: decisions with depth R");
    ret_en = '0;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    cyc = 0;
    n_pass = 0;
    n_fail = 0;
    n_reports = 0;
    rng_state = 32'h5EED_0042;
    rst_n = 1'b0;
    for (int k = 0; k < N_CLUSTER; k++) mode[k] = MODE_FIXED;
    conf_thresh = 2'd2;
    fixed_delay = 16'd64;
    bin_edge = {16'd1024, 16'd512, 16'd256, 16'd128, 16'd64, 16'd32, 16'd16};
    timer_deadline = '0;
    timer_arm = '0;
    now = 32'd1000;
    now_run = 1'b1;
    now_div = 4;
    now_count = 0;
    want_idle = '0;
    src_keep = 1'b0;
    ma_len = 2'd0;
    storm_interval = 16'd1024;
    storm_thresh = 8'd16;
    resp_mode = RESP_FIXED;
    resp_min = 2;
    resp_max = 60;
    spurious_on = 1'b0;
    ctx_idle = '0;
    ctx_tag = '0;
    evt_valid = 1'b0;
    evt_ctx = '0;
    evt_entry = 1'b0;
    evt_tag = '0;
    evt_dur = '0;
    evt_bin = '0;
    evt_hist = '0;
    evt_ma = '0;
    evt_ma_valid = 1'b0;
    evt_demoted = 1'b0;
    resp_valid = 1'b0;
    resp_ctx = '0;
    resp_tbe_out = '0;
    resp_fb_out = '0;
    use_real_be = 1'b0;
    real_shadow[0] = mdl_example_core_set();
    real_shadow[1] = mdl_example_l2_set();
    real_shadow[0].t_be_ret = 16'd4;
    real_shadow[0].x_fixed = 16'd64;
    real_shadow[0].x_line = 16'd0;
    real_shadow[1].t_be_ret = 16'd16;
    real_shadow[1].x_fixed = 16'd256;
    real_shadow[1].x_line = 16'd256;
    ret_en = '0;
    ret_deep = '1;
    ret_promo_shift = {4'd2, 4'd2};
    ret_promo_dis = '0;
    ret_promo = {16'h0400, 16'h0200};
    resp_core_tx = 16'd64;
    resp_tbe_ret[0] = 16'd4;
    resp_tbe_ret[1] = 16'd16;
    for (int x = 0; x < N_CTX; x++) resp_tx[x] = 16'd256;
    for (int i = 0; i < QUEUE_DEPTH; i++) q_ret[i] = 1'b0;
    resp_tx_out = '0;
    resp_tbe_ret_out = '0;
    for (int i = 0; i < 5; i++) cov_ret_case[i] = 0;
    for (int i = 0; i < 3; i++) cov_ret_mavg[i] = 0;
    cov_ret_deep = 0;
    cov_ret_pw_sat = 0;
    real_dirty = {17'd131071, 17'd65536, 17'd30000, 17'd1000};
    real_factor = {N_BE_KIND{8'h20}};
    for (int i = 0; i < 8; i++) cov_dec_mode[i] = 0;
    cov_lost_select = 0;
    cov_emptied_wait = 0;
    cov_ignored_result = 0;
    cov_table_used = 0;
    cov_timer_core = 0;
    cov_timer_all = 0;
    cov_timer_some = 0;
    cov_no_prediction = 0;
    cov_clear_entry = 0;
    cov_train = 0;
    cov_score_win = 0;
    cov_score_loss = 0;
    cov_veto = 0;
    cov_short_veto = 0;
    cov_exact_inf = 0;
    for (int i = 0; i < 5; i++) cov_case[i] = 0;
    override_off();
    set_tbe_all(16'd100, 8'h20);
    clear_observations();

    test_reset_clear();
    test_modes();
    test_mavg_warmup();
    test_table();
    test_timers();
    test_storm();
    test_policy_change();
    test_stale_results();
    test_short_events();
    test_sampling();
    test_result_to_newer_event();
    test_chooser();
    test_chooser_cost();
    test_tag_window();
    test_all_idle();
    test_random(20000);
    test_reset_traffic();
    test_random(10000);
    test_reset_alone();
    test_ret_modes();
    test_ret_mavg();
    test_ret_table();
    test_ret_sampling();
    test_ret_mid_event();
    test_ret_all_idle();
    test_ret_random(20000);

    $display("COVER decisions by mode: %0d %0d %0d %0d %0d %0d %0d %0d", cov_dec_mode[0],
             cov_dec_mode[1], cov_dec_mode[2], cov_dec_mode[3], cov_dec_mode[4], cov_dec_mode[5],
             cov_dec_mode[6], cov_dec_mode[7]);
    $display("COVER selected but lost %0d, waiting emptied %0d, results ignored %0d",
             cov_lost_select, cov_emptied_wait, cov_ignored_result);
    $display("COVER table used %0d, timer core %0d, cluster all armed %0d, some armed %0d",
             cov_table_used, cov_timer_core, cov_timer_all, cov_timer_some);
    $display("COVER no prediction %0d, entries while clearing %0d, training writes %0d",
             cov_no_prediction, cov_clear_entry, cov_train);
    $display("COVER chooser gains %0d, losses %0d, vetoed gates %0d, exact never %0d",
             cov_score_win, cov_score_loss, cov_veto, cov_exact_inf);
    $display("COVER table cases A %0d, B %0d, C %0d, D %0d, E %0d, D by the short bit %0d",
             cov_case[0], cov_case[1], cov_case[2], cov_case[3], cov_case[4], cov_short_veto);
    $display("COVER retention table cases A %0d, B %0d, C %0d, D %0d, E %0d", cov_ret_case[0],
             cov_ret_case[1], cov_ret_case[2], cov_ret_case[3], cov_ret_case[4]);
    $display("COVER retention moving-average rows OFF %0d, R at once %0d, fallback %0d",
             cov_ret_mavg[0], cov_ret_mavg[1], cov_ret_mavg[2]);
    $display("COVER retention decisions with depth R %0d, saturated PW %0d", cov_ret_deep,
             cov_ret_pw_sat);
    $display("RESULT predict: %0d passed, %0d failed", n_pass, n_fail);
    $finish;
  end

endmodule
