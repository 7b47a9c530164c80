// =============================================================================
// tb_idle_mon.sv : idle monitor against a behavioural model
// =============================================================================

module tb_idle_mon;
  import pnc_pkg::*;

  localparam int CYCLES = 32000;
  localparam int WATCHDOG = CYCLES + 20000;
  localparam int MAX_FAIL = 20;

  logic clk = 1'b0;
  logic rst_n;
  int   passed = 0;
  int   failed = 0;
  int   cycle = 0;

  always #5 clk = ~clk;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic     [       1:0]            ma_len;
  logic     [ N_BIN-2:0][DUR_W-1:0] bin_edge;
  logic     [ DUR_W-1:0]            storm_interval;
  logic     [       7:0]            storm_thresh;
  logic     [TICK_W-1:0]            now;
  logic                             now_valid;
  logic                             tick;
  logic                             aon_reset;
  logic     [N_CORE-1:0]            core_idle;
  logic     [N_CORE-1:0]            core_wake;
  logic     [N_CORE-1:0]            core_awake;
  logic     [N_CORE-1:0]            core_down;
  logic     [ N_CTX-1:0]            ctx_idle;
  evt_tag_t [ N_CTX-1:0]            ctx_tag;
  logic                             evt_valid;
  logic     [ CTX_W-1:0]            evt_ctx;
  logic                             evt_entry;
  evt_tag_t                         evt_tag;
  logic     [ DUR_W-1:0]            evt_dur;
  logic     [ BIN_W-1:0]            evt_bin;
  logic     [HIST_W-1:0]            evt_hist;
  logic     [ DUR_W-1:0]            evt_ma;
  logic                             evt_ma_valid;
  logic                             evt_demoted;
  logic                             init_done;
  logic     [N_CLUSTER-1:0]         l2_wake;
  logic     [N_CLUSTER-1:0]         l2_awake;

  pnc_idle_mon u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_ma_len        (ma_len),
      .i_bin_edge      (bin_edge),
      .i_storm_interval(storm_interval),
      .i_storm_thresh  (storm_thresh),
      .i_now           (now),
      .i_now_valid     (now_valid),
      .i_tick          (tick),
      .i_aon_reset     (aon_reset),
      .i_core_idle     (core_idle),
      .i_core_wake     (core_wake),
      .i_core_awake    (core_awake),
      .i_core_down     (core_down),
      .i_l2_wake       (l2_wake),
      .i_l2_awake      (l2_awake),
      .o_ctx_idle      (ctx_idle),
      .o_ctx_tag       (ctx_tag),
      .o_evt_valid     (evt_valid),
      .o_evt_ctx       (evt_ctx),
      .o_evt_entry     (evt_entry),
      .o_evt_tag       (evt_tag),
      .o_evt_dur       (evt_dur),
      .o_evt_bin       (evt_bin),
      .o_evt_hist      (evt_hist),
      .o_evt_ma        (evt_ma),
      .o_evt_ma_valid  (evt_ma_valid),
      .o_evt_demoted   (evt_demoted),
      .o_init_done     (init_done)
  );

  // ===========================================================================
  // Predictor on the event stream, with a break-even responder
  // ===========================================================================
  logic [N_CLUSTER-1:0][MODE_W-1:0] mode;
  logic [   CONF_W-1:0]             conf_thresh;
  logic [    DUR_W-1:0]             fixed_delay;
  logic [   N_CORE-1:0][TICK_W-1:0] timer_deadline;
  logic [   N_CORE-1:0]             timer_arm;
  logic                             be_req;
  logic [    CTX_W-1:0]             be_ctx;
  logic                             be_valid;
  logic [    CTX_W-1:0]             be_res_ctx;
  logic [    DUR_W-1:0]             be_tbe;
  logic [    DUR_W-1:0]             be_fallback;
  logic                             dec_valid;
  logic [    CTX_W-1:0]             dec_ctx;
  logic [    DUR_W-1:0]             dec_wait;
  logic                             pred_init_done;

  pnc_predict u_predict (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_mode          (mode),
      .i_conf_thresh   (conf_thresh),
      .i_fixed_delay   (fixed_delay),
      .i_bin_edge      (bin_edge),
      .i_ret_en        ('0),
      .i_ret_deep      ('1),
      .i_ret_promo_shift('0),
      .i_ret_promo_dis ('0),
      .i_ret_promo     ('0),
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
      .o_be_ret        (),
      .i_be_valid      (be_valid),
      .i_be_ctx        (be_res_ctx),
      .i_be_tbe        (be_tbe),
      .i_be_fallback   (be_fallback),
      .i_be_tx         ('0),
      .i_be_tbe_ret    ('0),
      .i_core_tx       ('0),
      .o_dec_valid     (dec_valid),
      .o_dec_ctx       (dec_ctx),
      .o_dec_wait      (dec_wait),
      .o_dec_deep      (),
      .o_dec_promo     (),
      .o_init_done     (pred_init_done)
  );

  // Each request is answered after BE_DELAY cycles, one result per cycle
  localparam int BE_DELAY = 11;
  int               be_due        [N_CTX];
  logic [DUR_W-1:0] resp_tbe;
  logic [DUR_W-1:0] resp_fallback;

  bit               resp_sent;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < N_CTX; c++) be_due[c] <= 0;
      be_valid    <= 1'b0;
      be_res_ctx  <= '0;
      be_tbe      <= '0;
      be_fallback <= '0;
    end else begin
      resp_sent = 0;
      be_valid <= 1'b0;
      for (int c = 0; c < N_CTX; c++) begin
        if (be_due[c] > 1) begin
          be_due[c] <= be_due[c] - 1;
        end else if (be_due[c] == 1 && !resp_sent) begin
          resp_sent = 1;
          be_due[c]   <= 0;
          be_valid    <= 1'b1;
          be_res_ctx  <= CTX_W'(c);
          be_tbe      <= resp_tbe;
          be_fallback <= resp_fallback;
        end
      end
      if (be_req && be_due[be_ctx] == 0) be_due[be_ctx] <= BE_DELAY;
    end
  end

  // ===========================================================================
  // Model state, written from the specification
  // ===========================================================================
  bit       m_idle         [N_CTX];
  evt_tag_t m_tag          [N_CTX];
  bit       m_pend_in      [N_CTX];
  bit       m_pend_out     [N_CTX];
  evt_tag_t m_out_tag      [N_CTX];
  int       m_ptr;
  longint   m_enter_time   [N_CTX];
  bit       m_void         [N_CTX];
  bit       m_void_at_entry[N_CTX];
  int       n_span_void;
  int       m_hist         [N_CTX];
  int       m_ring         [N_CTX] [32];
  int       m_head         [N_CTX];
  int       m_size         [N_CTX];
  int       m_count        [N_CTX];
  int       m_len;
  int       m_storm        [N_CTX];
  bit       m_demoted      [N_CTX];
  int       m_interval;

  // Pipeline: served, timed
  bit p1_valid, p1_exit;
  evt_tag_t p1_tag;
  int p1_ctx;
  bit p2_valid, p2_exit, p2_demoted;
  evt_tag_t p2_tag;
  int p2_ctx, p2_dur;

  // Expected registered outputs
  bit e_valid, e_entry, e_ma_valid, e_demoted, e_init;
  evt_tag_t e_tag;
  int e_ctx, e_dur, e_bin, e_hist, e_ma;

  function automatic int len_code(input logic [1:0] code);
    return (code == 2'd3) ? 2 : int'(code);
  endfunction

  function automatic int bin_model(input int dur);
    for (int b = 0; b < N_BIN - 1; b++) begin
      if (dur < int'(bin_edge[b])) return b;
    end
    return N_BIN - 1;
  endfunction

  // Model event outputs of a cycle without an event
  task automatic clear_event();
    e_valid = 0;
    e_entry = 0;
    e_tag = 0;
    e_ma_valid = 0;
    e_demoted = 0;
    e_ctx = 0;
    e_dur = 0;
    e_bin = 0;
    e_hist = 0;
    e_ma = 0;
  endtask

  // Down level of each core in the cycle before
  logic [N_CORE-1:0] m_down_prev;
  int                n_off_entries;
  int                n_off_random;
  int                n_alone_entries;
  int                n_l2_wake_exits;
  int                n_l2_wake_holds;

  task automatic model_reset();
    for (int c = 0; c < N_CTX; c++) begin
      m_idle[c] = 0;
      m_tag[c] = 0;
      m_pend_in[c] = 0;
      m_pend_out[c] = 0;
      m_out_tag[c] = 0;
      m_enter_time[c] = 0;
      m_void[c] = 0;
      m_hist[c] = 0;
      m_head[c] = 0;
      m_size[c] = 0;
      m_count[c] = 0;
      m_storm[c] = 0;
      m_demoted[c] = 0;
    end
    m_down_prev = '0;
    m_ptr = 0;
    m_len = 0;
    m_interval = 0;
    p1_valid = 0;
    p2_valid = 0;
    clear_event();
    e_init = 0;
  endtask

  // One clock edge of the model, from the inputs before the edge
  task automatic model_step();
    bit nxt [N_CTX];
    bit bad;
    int n, sum, pick;
    bit pick_exit, any;
    bit     boundary;
    longint diff;

    // Stage 2: rings, bins, history and the event outputs
    clear_event();
    n = 8 << m_len;
    if (p2_valid) begin
      e_valid = 1;
      e_ctx   = p2_ctx;
      e_tag   = p2_tag;
      e_hist  = m_hist[p2_ctx];
      if (p2_exit) begin
        e_dur = p2_dur;
        e_bin = bin_model(p2_dur);
        m_hist[p2_ctx] = ((m_hist[p2_ctx] << 3) | e_bin) & 9'h1FF;
        if (m_size[p2_ctx] == n) begin
          m_head[p2_ctx] = (m_head[p2_ctx] + 1) % 32;
          m_size[p2_ctx]--;
        end
        m_ring[p2_ctx][(m_head[p2_ctx]+m_size[p2_ctx])%32] = p2_dur;
        m_size[p2_ctx]++;
        m_count[p2_ctx]++;
      end else begin
        sum = 0;
        for (int i = 0; i < m_size[p2_ctx]; i++) sum += m_ring[p2_ctx][(m_head[p2_ctx]+i)%32];
        e_entry    = 1;
        e_ma       = sum >> (3 + m_len);
        e_ma_valid = m_count[p2_ctx] >= n;
        e_demoted  = p2_demoted;
      end
    end
    if (len_code(ma_len) != m_len) begin
      for (int c = 0; c < N_CTX; c++) begin
        m_head[c]  = 0;
        m_size[c]  = 0;
        m_count[c] = 0;
      end
      m_len = len_code(ma_len);
    end

    // Stage 1: times, void marks and storm counts
    bad = !now_valid || aon_reset;
    p2_valid = 0;
    if (p1_valid) begin
      p2_ctx     = p1_ctx;
      p2_exit    = p1_exit;
      p2_tag     = p1_tag;
      p2_demoted = m_demoted[p1_ctx];
      p2_dur     = 0;
      if (p1_exit) begin
        diff = (longint'(now) - m_enter_time[p1_ctx]) & 64'hFFFF_FFFF;
        p2_dur = (diff > 65535) ? 65535 : int'(diff);
        p2_valid = !m_void[p1_ctx] && !bad;
        if (m_void[p1_ctx] && !bad && !m_void_at_entry[p1_ctx]) n_span_void++;
      end else begin
        p2_valid = 1;
        m_enter_time[p1_ctx] = longint'(now);
        m_void_at_entry[p1_ctx] = bad;
        if (m_storm[p1_ctx] < 255) m_storm[p1_ctx]++;
      end
    end
    for (int c = 0; c < N_CTX; c++) begin
      if (p1_valid && !p1_exit && p1_ctx == c) m_void[c] = bad;
      else m_void[c] = m_void[c] || bad;
    end
    if (tick) begin
      boundary = (m_interval + 1) >= int'(storm_interval);
      if (boundary) begin
        for (int c = 0; c < N_CTX; c++) begin
          m_demoted[c] = m_storm[c] >= int'(storm_thresh);
          m_storm[c]   = 0;
        end
        m_interval = 0;
      end else begin
        m_interval++;
      end
    end

    // Service
    any  = 0;
    pick = 0;
    for (int i = 0; i < N_CTX; i++) begin
      int c;
      c = (m_ptr + i) % N_CTX;
      if (!any && (m_pend_in[c] || m_pend_out[c])) begin
        any  = 1;
        pick = c;
      end
    end
    p1_valid  = any;
    pick_exit = 0;
    if (any) begin
      pick_exit = m_pend_out[pick];
      p1_ctx = pick;
      p1_exit = pick_exit;
      p1_tag = pick_exit ? m_out_tag[pick] : m_tag[pick];
      m_ptr = (pick + 1) % N_CTX;
    end

    // Idle flags, tags and pending bits
    for (int i = 0; i < N_CORE; i++) begin
      if (m_idle[i]) nxt[i] = !(core_wake[i] || (!core_idle[i] && core_awake[i]));
      else nxt[i] = core_idle[i] && core_awake[i] && !core_wake[i];
    end
    // A core is off when down in this cycle and the one before, and not woken.
    // Four cores off start a cluster event only under an awake L2, and the
    // L2's own wake ends the event or holds it off.
    for (int k = 0; k < N_CLUSTER; k++) begin
      bit all_in, any_on, any_off, off;
      all_in = 1;
      any_on = 0;
      any_off = 0;
      for (int j = 4 * k; j < 4 * k + 4; j++) begin
        off = core_down[j] && m_down_prev[j] && !core_wake[j];
        if (!nxt[j] && !off) all_in = 0;
        if (!off) any_on = 1;
        if (off && !nxt[j]) any_off = 1;
      end
      nxt[N_CORE+k] = all_in && !l2_wake[k] && (m_idle[N_CORE+k] || any_on || l2_awake[k]);
      if (nxt[N_CORE+k] && !m_idle[N_CORE+k] && any_off) n_off_entries++;
      if (nxt[N_CORE+k] && !m_idle[N_CORE+k] && !any_on) n_alone_entries++;
      if (all_in && l2_wake[k] && m_idle[N_CORE+k]) n_l2_wake_exits++;
      if (all_in && l2_wake[k] && !m_idle[N_CORE+k] && (any_on || l2_awake[k])) n_l2_wake_holds++;
    end
    m_down_prev = core_down;
    for (int c = 0; c < N_CTX; c++) begin
      bit served_in;
      served_in = any && pick == c && !pick_exit;
      if (any && pick == c && pick_exit) m_pend_out[c] = 0;
      if (served_in) m_pend_in[c] = 0;
      if (nxt[c] && !m_idle[c]) begin
        m_pend_in[c] = 1;
        m_tag[c] = m_tag[c] + 1'b1;
      end else if (!nxt[c] && m_idle[c]) begin
        if (m_pend_in[c]) begin
          m_pend_in[c] = 0;
        end else begin
          m_pend_out[c] = 1;
          m_out_tag[c]  = m_tag[c];
        end
      end
      m_idle[c] = nxt[c];
    end
    e_init = 1;
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================
  task automatic check(input string what, input longint seen, input longint expected);
    if (seen == expected) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_FAIL) begin
        $display("FAIL cycle %0d %s: expected %0d seen %0d", cycle, what, expected, seen);
      end
    end
  endtask

  task automatic compare_outputs();
    bit idle_ok, tag_ok;
    idle_ok = 1;
    tag_ok  = 1;
    for (int c = 0; c < N_CTX; c++) begin
      if (ctx_idle[c] !== m_idle[c]) idle_ok = 0;
      if (ctx_tag[c] !== m_tag[c]) tag_ok = 0;
    end
    check("ctx_idle", idle_ok, 1);
    check("ctx_tag", tag_ok, 1);
    check("init_done", init_done, e_init);
    check("evt_valid", evt_valid, e_valid);
    if (e_valid || evt_valid) begin
      check("evt_ctx", evt_ctx, e_ctx);
      check("evt_entry", evt_entry, e_entry);
      check("evt_tag", evt_tag, e_tag);
      check("evt_dur", evt_dur, e_dur);
      check("evt_bin", evt_bin, e_bin);
      check("evt_hist", evt_hist, e_hist);
      check("evt_ma", evt_ma, e_ma);
      check("evt_ma_valid", evt_ma_valid, e_ma_valid);
      check("evt_demoted", evt_demoted, e_demoted);
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  int tick_gap;
  int tick_cnt;
  int step_max;
  int n_jumps = 0;
  int idle_prob;
  int wake_prob;
  int awake_drop;
  int down_prob;
  logic [N_CORE-1:0] wake_seen;
  int n_entries;
  int n_exits;
  int n_long;
  int n_ma_valid;
  int n_demoted;
  int n_decisions;
  int n_alone_random;
  int n_l2_wake_exits_random;
  int n_l2_wake_holds_random;

  // A core that is not awake can be down. A down core leaves after a wake,
  // or now and then without one, as at boot or after one cycle of FAULT.
  // Now and then a cluster goes dark: its cores stop and power off, and
  // rarely wake, so that all four are off for a while.
  logic [N_CLUSTER-1:0] dark;

  task automatic drive_cores();
    for (int k = 0; k < N_CLUSTER; k++) begin
      if (!dark[k] && $urandom_range(1999) == 0) dark[k] = 1'b1;
      else if (dark[k] && $urandom_range(299) == 0) dark[k] = 1'b0;
    end
    for (int i = 0; i < N_CORE; i++) begin
      bit in_dark;
      in_dark = dark[i/CORES_PER_CLUSTER];
      core_wake[i] = ($urandom_range(999) < (in_dark ? wake_prob / 8 : wake_prob));
      if (core_awake[i]) begin
        if (!core_idle[i] && $urandom_range(999) < idle_prob) core_idle[i] = 1'b1;
        else if (core_idle[i] && $urandom_range(999) < wake_prob) core_idle[i] = 1'b0;
        if ($urandom_range(999) < (in_dark ? 100 : awake_drop)) core_awake[i] = 1'b0;
      end else if (core_down[i]) begin
        if (wake_seen[i] || (!in_dark && $urandom_range(999) < 8)) core_down[i] = 1'b0;
      end else if ($urandom_range(999) < (in_dark ? 300 : down_prob)) begin
        core_down[i] = 1'b1;
      end else if (!in_dark && $urandom_range(999) < 50) begin
        core_awake[i] = 1'b1;
      end
    end
    wake_seen = core_wake;
  endtask

  // The L2 wake is a firmware level (DOM_ON) with short pulses on top, and
  // the L2 comes and goes on its own
  logic [N_CLUSTER-1:0] l2_on;

  task automatic drive_l2();
    for (int k = 0; k < N_CLUSTER; k++) begin
      if (!l2_on[k] && $urandom_range(999) < 4) l2_on[k] = 1'b1;
      else if (l2_on[k] && $urandom_range(999) < 40) l2_on[k] = 1'b0;
      l2_wake[k] = l2_on[k] || ($urandom_range(999) < wake_prob / 4);
      if ($urandom_range(999) < 6) l2_awake[k] = !l2_awake[k];
    end
  endtask

  task automatic drive_time();
    tick      = 1'b0;
    aon_reset = 1'b0;
    tick_cnt++;
    if (tick_cnt >= tick_gap) begin
      tick_cnt = 0;
      tick     = 1'b1;
      now      = now + TICK_W'($urandom_range(step_max, 1));
    end
    // Time base jump on a clock restart after a package sleep
    if ($urandom_range(1999) == 0) begin
      now = now + TICK_W'($urandom_range(1 << 22, 1 << 12));
      n_jumps++;
    end
    if ($urandom_range(2999) == 0) begin
      aon_reset = 1'b1;
      now_valid = 1'b0;
      now       = TICK_W'($urandom);
    end else if (!now_valid && $urandom_range(4) == 0) begin
      now_valid = 1'b1;
    end
  endtask

  task automatic drive_policy();
    if ($urandom_range(4999) == 0) ma_len = 2'($urandom);
    if ($urandom_range(9999) == 0) storm_thresh = 8'($urandom_range(6));
    if ($urandom_range(9999) == 0) storm_interval = DUR_W'($urandom_range(40));
    if ($urandom_range(19999) == 0) begin
      for (int b = 0; b < N_BIN - 1; b++) bin_edge[b] = DUR_W'($urandom_range(400));
    end
    if ($urandom_range(2999) == 0) mode[$urandom_range(3)] = MODE_W'($urandom);
    if ($urandom_range(999) == 0) begin
      int i;
      i                 = $urandom_range(N_CORE - 1);
      timer_arm[i]      = $urandom_range(1);
      timer_deadline[i] = now + TICK_W'($urandom_range(200)) - 32'd20;
    end
    if ($urandom_range(999) == 0) resp_tbe = DUR_W'($urandom_range(60));
  endtask

  // Scenario settings per phase
  task automatic set_phase(input int phase);
    unique case (phase)
      0: begin  // short events, fine time steps
        tick_gap   = 4;
        step_max   = 3;
        idle_prob  = 30;
        wake_prob  = 15;
        awake_drop = 2;
        down_prob  = 40;
      end
      1: begin  // bursts of simultaneous changes
        tick_gap   = 2;
        step_max   = 2;
        idle_prob  = 300;
        wake_prob  = 200;
        awake_drop = 0;
        down_prob  = 0;
      end
      2: begin  // long events across bit-16 changes and the 32-bit wrap
        tick_gap   = 3;
        step_max   = 30000;
        idle_prob  = 20;
        wake_prob  = 8;
        awake_drop = 1;
        down_prob  = 20;
      end
      default: begin
        tick_gap   = 1;
        step_max   = 1;
        idle_prob  = 60;
        wake_prob  = 30;
        awake_drop = 5;
        down_prob  = 100;
      end
    endcase
  endtask

  initial begin
    rst_n          = 1'b0;
    ma_len         = 2'd0;
    storm_interval = 16'd20;
    storm_thresh   = 8'd3;
    for (int b = 0; b < N_BIN - 1; b++) bin_edge[b] = DUR_W'(4 + 6 * b * b);
    now            = 32'hFFFF_F000;
    now_valid      = 1'b1;
    tick           = 1'b0;
    aon_reset      = 1'b0;
    core_idle      = '0;
    core_wake      = '0;
    core_awake     = '1;
    core_down      = '0;
    l2_wake        = '0;
    l2_awake       = '1;
    l2_on          = '0;
    dark           = '0;
    wake_seen      = '0;
    tick_cnt       = 0;
    mode           = {MODE_TABLE, MODE_MAVG, MODE_STORM, MODE_FIXED};
    conf_thresh    = 2'd1;
    fixed_delay    = 16'd40;
    timer_deadline = '0;
    timer_arm      = '0;
    resp_tbe       = 16'd30;
    resp_fallback  = 16'd90;
    n_entries      = 0;
    n_exits        = 0;
    n_long         = 0;
    n_ma_valid     = 0;
    n_demoted      = 0;
    n_span_void    = 0;
    n_decisions    = 0;
    n_off_entries  = 0;
    n_alone_entries = 0;
    n_l2_wake_exits = 0;
    n_l2_wake_holds = 0;
    set_phase(0);
    model_reset();

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 8000 == 0) set_phase(cycle / 8000);
      // Reset in mid-traffic once
      if (cycle == 24000) rst_n = 1'b0;
      if (cycle == 24003) rst_n = 1'b1;
      drive_cores();
      drive_l2();
      drive_time();
      drive_policy();
      @(posedge clk);
      if (!rst_n) model_reset();
      else model_step();
      @(negedge clk);
      if (rst_n) compare_outputs();
      if (evt_valid && evt_entry) n_entries++;
      if (evt_valid && !evt_entry) n_exits++;
      if (evt_valid && !evt_entry && evt_dur == 16'hFFFF) n_long++;
      if (evt_valid && evt_ma_valid) n_ma_valid++;
      if (evt_valid && evt_demoted) n_demoted++;
      if (dec_valid) begin
        n_decisions++;
        if (!ctx_idle[dec_ctx]) begin
          failed++;
          $display("FAIL cycle %0d decision for context %0d which is not idle", cycle, dec_ctx);
        end
      end
    end

    n_off_random = n_off_entries;
    n_alone_random = n_alone_entries;
    n_l2_wake_exits_random = n_l2_wake_exits;
    n_l2_wake_holds_random = n_l2_wake_holds;
    l2_wake  = '0;
    l2_awake = '1;
    directed();
    sleep_jumps();
    decision_path();
    cluster_off();
    cluster_l2();

    // Coverage of the random run: each must have happened
    check("entries seen", n_entries > 1000, 1);
    check("exits seen", n_exits > 1000, 1);
    check("saturated durations seen", n_long > 10, 1);
    check("valid averages seen", n_ma_valid > 100, 1);
    check("demoted entries seen", n_demoted > 10, 1);
    check("exits voided by a reset inside the event", n_span_void > 5, 1);
    check("time base jumps", n_jumps > 5, 1);
    check("decisions during random traffic", n_decisions > 1000, 1);
    check("cluster entries with a core off", n_off_random > 50, 1);
    check("cluster entries with four cores off", n_alone_random > 20, 1);
    check("cluster events ended by an L2 wake", n_l2_wake_exits_random > 20, 1);
    check("cluster events held off by an L2 wake", n_l2_wake_holds_random > 20, 1);
    $display("entries %0d exits %0d saturated %0d ma_valid %0d demoted %0d span_void %0d",
             n_entries, n_exits, n_long, n_ma_valid, n_demoted, n_span_void);
    $display("cluster entries with a core off %0d, time base jumps %0d", n_off_random, n_jumps);
    $display("cluster entries with four cores off %0d, ended by an L2 wake %0d, held off %0d",
             n_alone_random, n_l2_wake_exits_random, n_l2_wake_holds_random);
    $display("RESULT tb_idle_mon: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // ===========================================================================
  // Directed case: one core event with hand-computed values
  // ===========================================================================
  // Decision log, indexed by context
  int step_count = 0;
  int dec_count      [N_CTX];
  int dec_last       [N_CTX];
  int dec_step       [N_CTX];
  int entry_count    [N_CTX];
  int exit_count     [N_CTX];
  int exit_dur       [N_CTX];
  int be_req_step;
  int be_res_step;
  int evt_step;

  task automatic step_cycle();
    @(posedge clk);
    model_step();
    @(negedge clk);
    compare_outputs();
    step_count++;
    if (dec_valid) begin
      dec_count[dec_ctx]++;
      dec_last[dec_ctx] = dec_wait;
      dec_step[dec_ctx] = step_count;
      if (!ctx_idle[dec_ctx]) begin
        failed++;
        $display("FAIL step %0d decision for context %0d which is not idle", step_count, dec_ctx);
      end
    end
    if (be_req) be_req_step = step_count;
    if (be_valid) be_res_step = step_count;
    if (evt_valid && evt_entry) evt_step = step_count;
    if (evt_valid && evt_entry) entry_count[evt_ctx]++;
    if (evt_valid && !evt_entry) begin
      exit_count[evt_ctx]++;
      exit_dur[evt_ctx] = evt_dur;
    end
  endtask

  task automatic clear_log();
    for (int c = 0; c < N_CTX; c++) begin
      dec_count[c] = 0;
      dec_last[c]  = -1;
      dec_step[c]  = -1;
    end
    for (int c = 0; c < N_CTX; c++) begin
      entry_count[c] = 0;
      exit_count[c]  = 0;
      exit_dur[c]    = -1;
    end
    step_count = 0;
  endtask

  task automatic directed();
    core_idle  = '0;
    core_wake  = '0;
    core_awake = '1;
    core_down  = '0;
    tick       = 1'b0;
    aon_reset  = 1'b0;
    now_valid  = 1'b1;
    repeat (50) step_cycle();

    // Edges 10, 20, ..., 70: 35 ticks falls in bin 3
    for (int b = 0; b < N_BIN - 1; b++) bin_edge[b] = DUR_W'(10 * (b + 1));
    core_event_at(5, 32'd1000, 35, 35, 3, "directed");
  endtask

  // ===========================================================================
  // Directed cases: single core events and time base jumps
  // ===========================================================================
  // One exit of a core checked against its duration and, unless negative,
  // its bin. The jump is the first step after a package sleep, so bit 16 may
  // change any number of times in one cycle.
  task automatic core_event_at(input int core, input logic [TICK_W-1:0] enter, input int step,
                               input int expect_dur, input int expect_bin, input string what);
    bit seen;
    now = enter;
    core_idle[core] = 1'b1;
    repeat (11) step_cycle();
    now = now + TICK_W'(step);
    core_wake[core] = 1'b1;
    core_idle[core] = 1'b0;
    step_cycle();
    core_wake[core] = 1'b0;
    seen = 0;
    for (int i = 0; i < 8; i++) begin
      step_cycle();
      if (evt_valid && !evt_entry && evt_ctx == CTX_W'(core)) begin
        seen = 1;
        check({what, " duration"}, evt_dur, expect_dur);
        if (expect_bin >= 0) check({what, " bin"}, evt_bin, expect_bin);
      end
    end
    check({what, " exit seen"}, seen, 1);
  endtask

  task automatic sleep_jumps();
    // Two bit-16 changes in one step, low bits 50 apart
    core_event_at(6, 32'h0001_0100, (1 << 17) + 50, 65535, -1, "jump of 2^17 + 50");
    // Four changes, low bits equal
    core_event_at(6, 32'h0003_0000, 1 << 18, 65535, -1, "jump of 2^18");
    // One change, shorter than 2^16
    core_event_at(6, 32'h0001_FFF0, 40000, 40000, -1, "jump of 40000 across bit 16");
    // One change, just past the saturation
    core_event_at(6, 32'h0000_0010, (1 << 16) + 5, 65535, -1, "jump of 2^16 + 5");
    // Across the 32-bit wrap
    core_event_at(6, 32'hFFFF_FF00, (1 << 17) + 3, 65535, -1, "jump of 2^17 + 3 across the wrap");
    core_event_at(6, 32'hFFFF_FF00, 1000, 1000, -1, "jump of 1000 across the wrap");
  endtask

  // ===========================================================================
  // Directed cases: decision path through the predictor
  // ===========================================================================
  task automatic path_reset();
    core_idle  = '0;
    core_wake  = '0;
    core_awake = '1;
    core_down  = '0;
    tick       = 1'b0;
    aon_reset  = 1'b0;
    now_valid  = 1'b1;
    timer_arm  = '0;
    rst_n      = 1'b0;
    @(posedge clk);
    model_reset();
    @(posedge clk);
    model_reset();
    @(negedge clk);
    rst_n = 1'b1;
    clear_log();
    while (!pred_init_done) step_cycle();
    check("table clearing takes 512 cycles", step_count, 512);
    repeat (4) step_cycle();
  endtask

  // One event of a core: idle at the current time, wake dur ticks later
  task automatic core_event(input int core, input int dur, input int ctx_check,
                            input int expect_wait, input string what);
    clear_log();
    core_idle[core] = 1'b1;
    repeat (40) step_cycle();
    check({what, " decision count"}, dec_count[ctx_check], 1);
    check({what, " wait"}, dec_last[ctx_check], expect_wait);
    now = now + TICK_W'(dur);
    core_wake[core] = 1'b1;
    core_idle[core] = 1'b0;
    step_cycle();
    core_wake[core] = 1'b0;
    repeat (10) step_cycle();
  endtask

  task automatic decision_path();
    bit all_ok;
    int last;

    for (int b = 0; b < N_BIN - 1; b++) bin_edge[b] = DUR_W'(10 * (b + 1));
    ma_len         = 2'd0;
    storm_thresh   = 8'd255;
    storm_interval = 16'd1000;
    conf_thresh    = 2'd2;
    fixed_delay    = 16'd123;
    resp_tbe       = 16'd50;
    resp_fallback  = 16'd77;
    now            = 32'd5000;

    // Modes that decide alone, 8 cycles from the idle input
    mode           = {MODE_NEVER, MODE_FIXED, MODE_ALWAYS, MODE_STORM};
    path_reset();
    core_event(1, 20, 1, 0, "storm, not demoted");
    check("storm decision latency", dec_step[1], 8);
    core_event(5, 20, 5, 0, "always");
    core_event(9, 20, 9, 123, "fixed delay");
    core_event(13, 20, 13, 65535, "never");

    // Threshold 0 demotes every context at the next interval end
    storm_thresh = 8'd0;
    storm_interval = 16'd1;
    tick = 1'b1;
    step_cycle();
    tick = 1'b0;
    core_event(2, 20, 2, 65535, "storm, demoted");
    storm_thresh = 8'd255;
    storm_interval = 16'd1000;

    // Moving average: fallback until eight durations of 100 are in the ring
    mode = {MODE_MAVG, MODE_TABLE, MODE_ALWAYS, MODE_ALWAYS};
    path_reset();
    for (int k = 0; k < 8; k++) core_event(12, 100, 12, 77, "average not yet valid");
    core_event(12, 100, 12, 0, "average above break-even");
    check("entry event to break-even request", be_req_step - evt_step, 3);
    check("break-even result to decision", dec_step[12] - be_res_step, 2);
    $display("entry event to request %0d cycles, result to decision %0d cycles",
             be_req_step - evt_step, dec_step[12] - be_res_step);
    resp_tbe = 16'd150;
    core_event(12, 100, 12, 77, "average below break-even");

    // Timer of the core overrides the average
    timer_arm[12] = 1'b1;
    timer_deadline[12] = now + 32'd500;
    core_event(12, 20, 12, 0, "timer beyond break-even");
    timer_deadline[12] = now + 32'd100;
    core_event(12, 20, 12, 77, "timer short of break-even");
    timer_deadline[12] = now - 32'd5;
    core_event(12, 20, 12, 77, "timer already past");
    timer_arm[12] = 1'b0;

    // Cluster 3: one duration of 2000 in its ring gives an invalid average
    // of 250, so a partial set of timers must still leave the fallback
    resp_tbe = 16'd150;
    path_reset();
    timer_arm = '0;
    clear_log();
    core_idle[15:12] = 4'hF;
    repeat (50) step_cycle();
    check("cluster, first event, fallback", dec_last[19], 77);
    now = now + 32'd2000;
    core_wake[15:12] = 4'hF;
    core_idle[15:12] = 4'h0;
    step_cycle();
    core_wake = '0;
    repeat (10) step_cycle();
    timer_arm[12] = 1'b1;
    timer_arm[13] = 1'b1;
    timer_deadline[12] = now + 32'd300;
    timer_deadline[13] = now + 32'd200;
    clear_log();
    core_idle[15:12] = 4'hF;
    repeat (50) step_cycle();
    check("cluster, two timers, decision", dec_count[19], 1);
    check("cluster, two timers, wait", dec_last[19], 77);
    check("core 12 timer 300", dec_last[12], 0);
    check("core 14 no timer, no average", dec_last[14], 77);
    core_wake[15:12] = 4'hF;
    core_idle[15:12] = 4'h0;
    step_cycle();
    core_wake = '0;
    repeat (10) step_cycle();
    timer_arm[15:12]   = 4'hF;
    timer_deadline[14] = now + 32'd400;
    timer_deadline[15] = now + 32'd250;
    clear_log();
    core_idle[15:12] = 4'hF;
    repeat (50) step_cycle();
    check("cluster, four timers, least 200", dec_last[19], 0);
    core_wake[15:12] = 4'hF;
    core_idle[15:12] = 4'h0;
    step_cycle();
    core_wake = '0;
    repeat (10) step_cycle();
    timer_deadline[15] = now + 32'd100;
    clear_log();
    core_idle[15:12] = 4'hF;
    repeat (50) step_cycle();
    check("cluster, four timers, least 100", dec_last[19], 77);
    core_wake[15:12] = 4'hF;
    core_idle[15:12] = 4'h0;
    step_cycle();
    core_wake = '0;
    repeat (10) step_cycle();
    timer_arm = '0;

    // Table on core 9. Edges 10, 20, ..., 70, so 35 ticks is bin 3 with
    // lower edge 30, and 5 or 0 ticks is bin 0. The ring (N = 32) never
    // fills, so a low confidence always gives the fixed delay of 4. Every
    // event outlasts that delay, so the chooser keeps trusting the table.
    // Index 0o333 is trained {3,0}, {3,1}, {3,2}, {3,3} by events 3 to 6.
    mode = {MODE_MAVG, MODE_TABLE, MODE_ALWAYS, MODE_ALWAYS};
    ma_len = 2'd2;
    resp_tbe = 16'd30;
    resp_fallback = 16'd99;
    fixed_delay = 16'd4;
    path_reset();
    for (int k = 0; k < 6; k++) core_event(9, 35, 9, 4, "table, low confidence");

    // The chooser starts untrusted, so this event takes the fixed delay at
    // once; it outlasts the delay and its break-even, which makes the score
    // positive and leaves the short bit clear
    core_event(9, 35, 9, 4, "table, confidence 2, untrusted chooser");
    core_event(9, 35, 9, 0, "table, lower edge equals break-even");

    // A miss at confidence 3 keeps the bin: 0o333 becomes {3,2}. A break-even
    // of 5 keeps the 5-tick event from setting the short bit, which would
    // veto the immediate gate of the kept bin below.
    resp_tbe = 16'd5;
    core_event(9, 5, 9, 0, "table, confidence 3");
    resp_tbe = 16'd30;
    core_event(9, 35, 9, 4, "table, index 0o330");
    core_event(9, 35, 9, 4, "table, index 0o303");
    core_event(9, 35, 9, 4, "table, index 0o033 at confidence 1");
    core_event(9, 35, 9, 0, "table, kept bin after a miss");

    // Lower edge 30 is short of a break-even of 31: 0o333 is {3,3} now
    resp_tbe = 16'd31;
    core_event(9, 35, 9, 4, "table, lower edge below break-even");
    resp_tbe = 16'd30;

    // An exit right behind its entry trains from the value just read:
    // 0o333 goes from {3,3} to {3,2} with a duration of 0
    clear_log();
    core_idle[9] = 1'b1;
    step_cycle();
    core_wake[9] = 1'b1;
    core_idle[9] = 1'b0;
    step_cycle();
    core_wake[9] = 1'b0;
    repeat (40) step_cycle();
    check("table, one-cycle event, no decision", dec_count[9], 0);
    core_event(9, 35, 9, 4, "table, index 0o330 again");
    core_event(9, 35, 9, 4, "table, index 0o303 again");
    core_event(9, 35, 9, 4, "table, index 0o033 at confidence 1 again");
    conf_thresh = 2'd3;
    core_event(9, 35, 9, 4, "table, confidence 2 under threshold 3");
    conf_thresh = 2'd2;
    fixed_delay = 16'd123;

    // A register whose event ended is dropped: event A ends before its
    // result, B lasts one cycle, C lasts
    mode = {MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS, MODE_MAVG};
    resp_fallback = 16'd77;
    clear_log();
    core_idle[0] = 1'b1;
    repeat (8) step_cycle();
    core_wake[0] = 1'b1;
    core_idle[0] = 1'b0;
    step_cycle();
    core_wake[0] = 1'b0;
    repeat (2) step_cycle();
    core_idle[0] = 1'b1;
    step_cycle();
    core_wake[0] = 1'b1;
    core_idle[0] = 1'b0;
    step_cycle();
    core_wake[0] = 1'b0;
    repeat (6) step_cycle();
    check("ended events, no decision", dec_count[0], 0);
    core_idle[0] = 1'b1;
    repeat (40) step_cycle();
    check("event C, one decision", dec_count[0], 1);
    check("event C, wait", dec_last[0], 77);
    core_wake[0] = 1'b1;
    core_idle[0] = 1'b0;
    step_cycle();
    core_wake[0] = 1'b0;
    repeat (10) step_cycle();

    // Three events of one cycle each, one cycle apart, then a long one: the
    // first entry is checked for liveness while the third event is idle
    for (int gap = 1; gap <= 2; gap++) begin
      clear_log();
      for (int ev = 0; ev < 3; ev++) begin
        core_idle[0] = 1'b1;
        step_cycle();
        core_wake[0] = 1'b1;
        core_idle[0] = 1'b0;
        step_cycle();
        core_wake[0] = 1'b0;
        repeat (gap - 1) step_cycle();
      end
      core_idle[0] = 1'b1;
      repeat (40) step_cycle();
      check($sformatf("four events %0d cycles apart, one decision", gap + 1), dec_count[0], 1);
      check($sformatf("four events %0d cycles apart, wait", gap + 1), dec_last[0], 77);
      core_wake[0] = 1'b1;
      core_idle[0] = 1'b0;
      step_cycle();
      core_wake[0] = 1'b0;
      repeat (10) step_cycle();
    end

    // Sixteen cores idle in one cycle: 20 decisions, in order
    mode = {MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS};
    path_reset();
    clear_log();
    core_idle = '1;
    repeat (60) step_cycle();
    all_ok = 1;
    last   = 0;
    for (int c = 0; c < N_CTX; c++) begin
      if (dec_count[c] != 1 || dec_last[c] != 0 || dec_step[c] != 8 + c) all_ok = 0;
      if (dec_step[c] > last) last = dec_step[c];
    end
    check("burst, one decision each, 8 + ctx cycles", all_ok, 1);
    $display("burst in mode always: last decision %0d cycles after the idle inputs", last);
    core_wake = '1;
    core_idle = '0;
    step_cycle();
    core_wake = '0;
    repeat (30) step_cycle();

    mode = {MODE_MAVG, MODE_MAVG, MODE_TABLE, MODE_TABLE};
    clear_log();
    core_idle = '1;
    repeat (80) step_cycle();
    all_ok = 1;
    last   = 0;
    // Clusters 0 and 1 are in table mode, which falls back to the fixed delay
    for (int c = 0; c < N_CTX; c++) begin
      int fallback;
      fallback = (((c < N_CORE) ? c / CORES_PER_CLUSTER : c - N_CORE) < 2) ? int'(fixed_delay)
               : int'(resp_fallback);
      if (dec_count[c] != 1 || dec_last[c] != fallback) all_ok = 0;
      if (dec_step[c] > last) last = dec_step[c];
    end
    check("burst through break-even, one fallback each", all_ok, 1);
    check("burst through break-even, last decision", last, 4 + 19 + 3 + BE_DELAY + 1 + 2);
    $display("burst through break-even: last decision %0d cycles after the idle inputs", last);
    core_wake = '1;
    core_idle = '0;
    step_cycle();
    core_wake = '0;
    repeat (30) step_cycle();

    // A core wakes before its cluster's result: no cluster decision. Table
    // mode decides at once when it has no prediction, so cluster 0 waits for
    // break-even in moving-average mode here.
    mode = {MODE_MAVG, MODE_MAVG, MODE_TABLE, MODE_MAVG};
    clear_log();
    core_idle[3:0] = 4'hF;
    repeat (12) step_cycle();
    core_wake[3] = 1'b1;
    core_idle[3] = 1'b0;
    step_cycle();
    core_wake[3] = 1'b0;
    repeat (40) step_cycle();
    check("cluster decision after a core woke", dec_count[16], 0);
    check("woken core decision", dec_count[3], 0);
    check("other cores decided", dec_count[0] + dec_count[1] + dec_count[2], 3);
    core_wake = '1;
    core_idle = '0;
    step_cycle();
    core_wake = '0;
    repeat (10) step_cycle();
  endtask

  // ===========================================================================
  // Directed cases: cluster contexts with cores that are off
  // ===========================================================================
  task automatic pulse_wake(input int core);
    core_wake[core] = 1'b1;
    core_idle[core] = 1'b0;
    step_cycle();
    core_wake[core] = 1'b0;
  endtask

  // The cluster flag must hold its value for the given number of cycles
  task automatic hold_cluster(input int cluster, input bit level, input int cycles,
                              input string what);
    bit held;
    held = 1;
    for (int n = 0; n < cycles; n++) begin
      step_cycle();
      if (ctx_idle[N_CORE+cluster] !== level) held = 0;
    end
    check(what, held, 1);
  endtask

  // Control reset with every core and L2 off, as at power-on
  task automatic power_on_reset(input logic [TICK_W-1:0] start);
    mode           = {MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS};
    ma_len         = 2'd0;
    storm_thresh   = 8'd255;
    storm_interval = 16'd1000;
    timer_arm      = '0;
    tick           = 1'b0;
    aon_reset      = 1'b0;
    now_valid      = 1'b1;
    now            = start;
    core_idle      = '0;
    core_wake      = '0;
    core_awake     = '0;
    core_down      = '1;
    l2_wake        = '0;
    l2_awake       = '0;
    rst_n          = 1'b0;
    @(posedge clk);
    model_reset();
    @(posedge clk);
    model_reset();
    @(negedge clk);
    rst_n = 1'b1;
    clear_log();
  endtask

  task automatic cluster_off();
    int quiet;

    power_on_reset(32'd70000);

    // Core 0 boots without a wake at its input under L2 0, the other cores
    // and L2s stay off
    step_cycle();
    core_down[0] = 1'b0;
    repeat (20) step_cycle();
    l2_awake[0] = 1'b1;
    repeat (10) step_cycle();
    core_awake[0] = 1'b1;
    while (!pred_init_done) step_cycle();
    repeat (20) step_cycle();
    quiet = 1;
    for (int c = 0; c < N_CTX; c++) begin
      if (entry_count[c] != 0 || exit_count[c] != 0 || dec_count[c] != 0) quiet = 0;
    end
    check("boot, no event and no decision", quiet, 1);
    check("boot, no context idle", ctx_idle, 0);

    // Core 0 idles with cores 1 to 3 off: both flags rise in one cycle
    clear_log();
    core_idle[0] = 1'b1;
    step_cycle();
    check("core 0 idle, cores 1-3 off: core 0 flag", ctx_idle[0], 1);
    check("core 0 idle, cores 1-3 off: cluster 0 flag", ctx_idle[N_CORE], 1);
    repeat (40) step_cycle();
    check("cluster 0 with off cores, entry", entry_count[N_CORE], 1);
    check("cluster 0 with off cores, decision", dec_count[N_CORE], 1);
    check("cluster 0 with off cores, wait", dec_last[N_CORE], 0);

    // Its wake 250 ticks later ends both events with that duration
    now = now + 32'd250;
    pulse_wake(0);
    check("core 0 woken, cluster 0 flag", ctx_idle[N_CORE], 0);
    repeat (10) step_cycle();
    check("cluster 0 exit", exit_count[N_CORE], 1);
    check("cluster 0 duration", exit_dur[N_CORE], 250);
    check("core 0 duration", exit_dur[0], 250);
    quiet = 1;
    for (int k = 1; k < N_CLUSTER; k++) begin
      if (entry_count[N_CORE+k] != 0 || dec_count[N_CORE+k] != 0) quiet = 0;
    end
    check("clusters 1-3 all off, no event", quiet, 1);

    // Core 2 is woken while off: its one-cycle wake ends the cluster event,
    // and its exit, neither awake nor down, keeps the cluster busy
    clear_log();
    core_idle[0] = 1'b1;
    repeat (40) step_cycle();
    now = now + 32'd90;
    core_wake[2] = 1'b1;
    step_cycle();
    core_wake[2] = 1'b0;
    core_down[2] = 1'b0;
    check("core 2 woken while off, cluster 0 flag", ctx_idle[N_CORE], 0);
    check("core 2 woken while off, core 0 flag", ctx_idle[0], 1);
    hold_cluster(0, 1'b0, 30, "core 2 in its exit, cluster 0 stays busy");
    check("core 2 woken, cluster exit", exit_count[N_CORE], 1);
    check("core 2 woken, cluster duration", exit_dur[N_CORE], 90);
    check("core 2 woken, no core 2 event", entry_count[2] + exit_count[2], 0);
    check("core 2 woken, no second cluster entry", entry_count[N_CORE], 1);

    // Core 2 runs and idles: the cluster event starts again with it
    core_awake[2] = 1'b1;
    repeat (3) step_cycle();
    check("core 2 running, cluster 0 flag", ctx_idle[N_CORE], 0);
    core_idle[2] = 1'b1;
    step_cycle();
    check("core 2 idle, cluster 0 flag", ctx_idle[N_CORE], 1);
    repeat (40) step_cycle();
    check("core 2 idle, second cluster decision", dec_count[N_CORE], 2);

    // Core 2 gates, is woken after its commit point and spends one cycle in
    // FAULT before its exit: down for one cycle only starts nothing
    core_awake[2] = 1'b0;
    repeat (3) step_cycle();
    pulse_wake(2);
    check("wake kept in switch-off, cluster 0 flag", ctx_idle[N_CORE], 0);
    repeat (2) step_cycle();
    core_down[2] = 1'b1;
    step_cycle();
    check("FAULT cycle, cluster 0 flag", ctx_idle[N_CORE], 0);
    core_down[2] = 1'b0;
    hold_cluster(0, 1'b0, 10, "down for one cycle, cluster 0 stays busy");
    check("down for one cycle, no cluster entry", entry_count[N_CORE], 2);

    // Down for two cycles without a wake, as R_LOST: the flag rises after
    // the second
    core_down[2] = 1'b1;
    step_cycle();
    check("down for one cycle, cluster 0 flag", ctx_idle[N_CORE], 0);
    step_cycle();
    check("down for two cycles, cluster 0 flag", ctx_idle[N_CORE], 1);
    repeat (40) step_cycle();
    check("down for two cycles, third cluster decision", dec_count[N_CORE], 3);

    // An always-on reset inside the event voids its exit
    clear_log();
    check("always-on reset, cluster 0 idle before", ctx_idle[N_CORE], 1);
    aon_reset = 1'b1;
    now_valid = 1'b0;
    now = 32'd0;
    step_cycle();
    aon_reset = 1'b0;
    repeat (3) step_cycle();
    now_valid = 1'b1;
    repeat (5) step_cycle();
    now = now + 32'd40;
    pulse_wake(0);
    repeat (10) step_cycle();
    check("always-on reset, core 0 exit void", exit_count[0], 0);
    check("always-on reset, cluster 0 exit void", exit_count[N_CORE], 0);
    check("always-on reset, cluster 0 flag", ctx_idle[N_CORE], 0);

    // Cluster 2 mixes idle, off and running cores: the last running core
    // starts the cluster event with its own
    clear_log();
    core_down[11:8]  = 4'b0110;
    core_awake[11:8] = 4'b1001;
    repeat (3) step_cycle();
    core_idle[8] = 1'b1;
    hold_cluster(2, 1'b0, 20, "core 11 running, cluster 2 stays busy");
    core_idle[11] = 1'b1;
    step_cycle();
    check("core 11 idle, core 11 flag", ctx_idle[11], 1);
    check("core 11 idle, cluster 2 flag", ctx_idle[N_CORE+2], 1);
    repeat (40) step_cycle();
    check("cluster 2 mixed, entry", entry_count[N_CORE+2], 1);
    check("cluster 2 mixed, decision", dec_count[N_CORE+2], 1);

    // Core 8 leaves WFI while awake: its own wake ends the cluster event
    now = now + 32'd17;
    core_idle[8] = 1'b0;
    step_cycle();
    check("core 8 leaves WFI, cluster 2 flag", ctx_idle[N_CORE+2], 0);
    repeat (10) step_cycle();
    check("cluster 2 mixed, duration", exit_dur[N_CORE+2], 17);
  endtask

  // ===========================================================================
  // Directed cases: cluster contexts with an L2 up over four cores off
  // ===========================================================================
  task automatic cluster_l2();
    bit quiet;

    power_on_reset(32'd90000);
    while (!pred_init_done) step_cycle();
    repeat (20) step_cycle();
    check("every core and L2 off, no context idle", ctx_idle, 0);

    // L2 1 comes up under its own wake while cores 4 to 7 stay off
    clear_log();
    l2_wake[1] = 1'b1;
    repeat (5) step_cycle();
    l2_awake[1] = 1'b1;
    hold_cluster(1, 1'b0, 20, "L2 1 up under its wake, cluster 1 stays busy");

    // The release starts the event in the same cycle
    l2_wake[1] = 1'b0;
    step_cycle();
    check("L2 1 released in RUN, cluster 1 flag", ctx_idle[N_CORE+1], 1);
    repeat (40) step_cycle();
    check("four cores off, L2 awake, entry", entry_count[N_CORE+1], 1);
    check("four cores off, L2 awake, decision", dec_count[N_CORE+1], 1);
    check("four cores off, L2 awake, wait", dec_last[N_CORE+1], 0);
    quiet = 1;
    for (int c = 4; c < 8; c++) if (entry_count[c] != 0 || ctx_idle[c]) quiet = 0;
    check("four cores off, L2 awake, no core event", quiet, 1);

    // The L2 powers down and the event goes on
    l2_awake[1] = 1'b0;
    hold_cluster(1, 1'b1, 30, "L2 1 powered down, cluster 1 event kept");
    check("L2 1 powered down, no exit", exit_count[N_CORE+1], 0);
    check("L2 1 powered down, no second decision", dec_count[N_CORE+1], 1);

    // A wake of the L2 alone ends the event
    now = now + 32'd321;
    l2_wake[1] = 1'b1;
    step_cycle();
    check("L2 1 woken during the event, cluster 1 flag", ctx_idle[N_CORE+1], 0);
    repeat (10) step_cycle();
    check("L2 1 woken, cluster 1 exit", exit_count[N_CORE+1], 1);
    check("L2 1 woken, cluster 1 duration", exit_dur[N_CORE+1], 321);

    // Released during its exit: the event starts in the first cycle of RUN
    repeat (5) step_cycle();
    l2_wake[1] = 1'b0;
    hold_cluster(1, 1'b0, 10, "L2 1 released before RUN, cluster 1 stays busy");
    check("L2 1 released before RUN, no entry", entry_count[N_CORE+1], 1);
    now = now + 32'd7;
    l2_awake[1] = 1'b1;
    step_cycle();
    check("L2 1 reaches RUN after its release, cluster 1 flag", ctx_idle[N_CORE+1], 1);
    repeat (40) step_cycle();
    check("L2 1 reaches RUN after its release, entry", entry_count[N_CORE+1], 2);
    check("L2 1 reaches RUN after its release, decision", dec_count[N_CORE+1], 2);

    // A wake of an off core ends it
    now = now + 32'd55;
    pulse_wake(5);
    core_down[5] = 1'b0;
    check("core 5 woken while off, cluster 1 flag", ctx_idle[N_CORE+1], 0);
    repeat (10) step_cycle();
    check("core 5 woken, cluster 1 duration", exit_dur[N_CORE+1], 55);
    hold_cluster(1, 1'b0, 10, "core 5 in its exit, cluster 1 stays busy");

    // Cores 8 to 11 idle and power off under L2 2 with their own events
    clear_log();
    l2_awake[2] = 1'b1;
    core_down[11:8] = 4'h0;
    repeat (5) step_cycle();
    core_awake[11:8] = 4'hF;
    repeat (5) step_cycle();
    core_idle[11:8] = 4'hF;
    step_cycle();
    check("cores 8 to 11 idle, cluster 2 flag", ctx_idle[N_CORE+2], 1);
    repeat (40) step_cycle();
    check("cores 8 to 11 idle, cluster 2 decision", dec_count[N_CORE+2], 1);
    core_awake[11:8] = 4'h0;
    repeat (3) step_cycle();
    core_down[11:8] = 4'hF;
    repeat (3) step_cycle();
    l2_awake[2] = 1'b0;
    hold_cluster(2, 1'b1, 20, "cores 8 to 11 and L2 2 off, cluster 2 event kept");
    check("cores 8 to 11 off, core flags kept", ctx_idle[11:8], 4'hF);

    // DOM_ON of L2 2 ends the event, and its core flags stay set
    now = now + 32'd200;
    l2_wake[2] = 1'b1;
    step_cycle();
    check("L2 2 woken, cluster 2 flag", ctx_idle[N_CORE+2], 0);
    check("L2 2 woken, core flags kept", ctx_idle[11:8], 4'hF);
    repeat (10) step_cycle();
    check("L2 2 woken, cluster 2 duration", exit_dur[N_CORE+2], 200);
    l2_awake[2] = 1'b1;
    hold_cluster(2, 1'b0, 20, "L2 2 up under its wake, cluster 2 stays busy");

    // Its release starts a new event over cores that are off with flags set
    l2_wake[2] = 1'b0;
    step_cycle();
    check("L2 2 released over flagged cores, cluster 2 flag", ctx_idle[N_CORE+2], 1);
    repeat (40) step_cycle();
    check("L2 2 released over flagged cores, entry", entry_count[N_CORE+2], 2);
    check("L2 2 released over flagged cores, decision", dec_count[N_CORE+2], 2);
    check("L2 2 released over flagged cores, wait", dec_last[N_CORE+2], 0);

    // A held L2 wake keeps cluster 3 busy while its cores idle
    clear_log();
    l2_wake[3] = 1'b1;
    l2_awake[3] = 1'b1;
    core_down[15:12] = 4'h0;
    repeat (5) step_cycle();
    core_awake[15:12] = 4'hF;
    repeat (5) step_cycle();
    core_idle[15:12] = 4'hF;
    hold_cluster(3, 1'b0, 40, "L2 3 wake held, cores 12 to 15 idle, cluster 3 stays busy");
    check("L2 3 wake held, core decisions",
          dec_count[12] + dec_count[13] + dec_count[14] + dec_count[15], 4);
    check("L2 3 wake held, no cluster decision", dec_count[N_CORE+3], 0);
    l2_wake[3] = 1'b0;
    step_cycle();
    check("L2 3 released over idle cores, cluster 3 flag", ctx_idle[N_CORE+3], 1);
    repeat (40) step_cycle();
    check("L2 3 released over idle cores, decision", dec_count[N_CORE+3], 1);
  endtask

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL watchdog expired at cycle %0d", cycle);
    $display("RESULT tb_idle_mon: %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
