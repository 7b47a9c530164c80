// =============================================================================
// pnc_dvfs.sv : P-state selection, rail targets and readiness
// =============================================================================

module pnc_dvfs
  import pnc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Firmware settings
    input pstate_t [    N_PLL-1:0][N_PSTATE-1:0] i_pstate,
    input logic    [    N_PLL-1:0][PSTATE_W-1:0] i_pstate_req,
    input logic    [    N_PLL-1:0][PSTATE_W-1:0] i_idle_pstate,
    input logic    [    N_PLL-1:0]               i_idle_pstate_en,
    input logic    [   N_RAIL-1:0][   VID_W-1:0] i_rail_floor,
    input logic    [   N_RAIL-1:0][   VID_W-1:0] i_rail_sleep,
    input logic    [    VID_W-1:0]               i_io_vid,
    input logic                                  i_llc_follow,
    input logic    [TIMEOUT_W-1:0]               i_to_rail,
    input logic    [TIMEOUT_W-1:0]               i_to_pll,

    // Domains, limits and package sleep
    input seq_state_e [N_DOM-1:0]             i_dom_state,
    input logic       [N_PLL-1:0][FREQ_W-1:0] i_ceiling,
    input logic                               i_pkg_sleep,

    // Retention
    input logic [ N_DOM-1:0]            i_dom_down,
    input logic [ N_DOM-1:0]            i_dom_ret,
    input logic [N_RAIL-1:0][VID_W-1:0] i_ret_vid,

    // Regulators
    output logic [N_RAIL-1:0][VID_W-1:0] o_rail_vid,
    output logic [N_RAIL-1:0]            o_rail_req,
    input  logic [N_RAIL-1:0]            i_rail_ack,

    // PLLs
    output logic [N_PLL-1:0][FREQ_W-1:0] o_pll_freq,
    output logic [N_PLL-1:0]             o_pll_update,
    output logic [N_PLL-1:0]             o_pll_en,
    input  logic [N_PLL-1:0]             i_pll_lock,

    // Readiness and status
    output logic [ N_DOM-1:0]             o_dom_ready,
    output logic [ N_DOM-1:0]             o_dom_ret_vid_ok,
    output logic [ N_PLL-1:0]             o_pll_relock,
    output logic [N_RAIL-1:0][ VID_W-1:0] o_rail_vid_now,
    output logic [ N_PLL-1:0][FREQ_W-1:0] o_pll_freq_now,
    output logic                          o_sleep_ready,

    // Package event source of the log
    output logic                  o_evt_valid,
    output logic [EVT_CODE_W-1:0] o_evt_code,
    output logic [ EVT_ARG_W-1:0] o_evt_arg,
    input  logic                  i_evt_ack
);

  // ===========================================================================
  // Rail and PLL map
  // ===========================================================================
  function automatic int pll_rail(input int p);
    // An arm that returns never reads as hit in Verilator 5.052
    // verilator coverage_off
    if (p < N_CLUSTER) return RAIL_CL0 + p;
    if (p == PLL_GPU) return RAIL_GFX;
    // verilator coverage_on
    return RAIL_SOC;
  endfunction

  localparam int MAX_RAIL_PLL = 2;

  function automatic int rail_plls(input int r);
    return (r == RAIL_SOC) ? 2 : 1;
  endfunction

  function automatic int rail_pll(input int r, input int i);
    // An arm that returns never reads as hit in Verilator 5.052
    // verilator coverage_off
    if (r < RAIL_GFX) return PLL_CL0 + r;
    if (r == RAIL_GFX) return PLL_GPU;
    // verilator coverage_on
    return (i == 0) ? PLL_UNCORE : PLL_NPU;
  endfunction

  // Called for localparams only, so they run at elaboration
  // verilator coverage_off
  function automatic logic [N_DOM-1:0] pll_doms(input int p);
    for (int d = 0; d < N_DOM; d++) begin
      pll_doms[d] = dom_pll(d) == p;
    end
  endfunction

  function automatic logic [N_DOM-1:0] rail_doms(input int r);
    for (int d = 0; d < N_DOM; d++) begin
      rail_doms[d] = dom_rail(d) == r;
    end
  endfunction
  // verilator coverage_on

  // VID of the lowest entry whose word reaches the given word, else the top entry's
  function automatic logic [VID_W-1:0] need_of(input pstate_t [N_PSTATE-1:0] table_in,
                                               input logic [FREQ_W-1:0] word);
    need_of = table_in[N_PSTATE-1].vid;
    for (int e = N_PSTATE - 1; e >= 0; e--) begin
      if (table_in[e].freq >= word) need_of = table_in[e].vid;
    end
  endfunction

  function automatic logic [FREQ_W-1:0] max_word(input logic [FREQ_W-1:0] a,
                                                 input logic [FREQ_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // ===========================================================================
  // Domain decode
  // ===========================================================================
  logic [ N_DOM-1:0] dom_on;
  logic [ N_DOM-1:0] dom_past;
  logic [ N_PLL-1:0] pll_on;
  logic [ N_PLL-1:0] pll_idle;
  logic              io_on;
  logic [N_RAIL-1:0] rail_ret;
  logic [ N_DOM-1:0] dom_retain;

  // Not down, and down or past the pre-flush wait
  always_comb begin
    for (int d = 0; d < N_DOM; d++) begin
      dom_on[d] = !i_dom_down[d];
      dom_past[d] = !dom_on[d]
                 || (i_dom_state[d] == SEQ_N_FLUSH)
                 || (i_dom_state[d] == SEQ_N_SAVE)
                 || (i_dom_state[d] == SEQ_N_RETAIN)
                 || (i_dom_state[d] == SEQ_N_ISO)
                 || (i_dom_state[d] == SEQ_N_RST)
                 || (i_dom_state[d] == SEQ_N_SWOFF);
    end
  end

  for (genvar p = 0; p < N_PLL; p++) begin : g_pll_dec
    localparam logic [N_DOM-1:0] DOMS = pll_doms(p);
    assign pll_on[p]   = |(dom_on & DOMS);
    assign pll_idle[p] = &(dom_past | ~DOMS);
  end

  assign io_on = dom_on[DOM_IO];

  // Retaining from the start of the retain step until the restore completes
  always_comb begin
    for (int d = 0; d < N_DOM; d++) begin
      dom_retain[d] = i_dom_ret[d] || (i_dom_state[d] == SEQ_N_RETAIN);
    end
  end

  for (genvar r = 0; r < N_RAIL; r++) begin : g_rail_dec
    localparam logic [N_DOM-1:0] DOMS = rail_doms(r);
    assign rail_ret[r] = |(dom_retain & DOMS);
  end

  // ===========================================================================
  // Stage 1: P-state vote, LLC follow and ceiling
  // ===========================================================================
  logic [    N_PLL-1:0][  FREQ_W-1:0] word1_r;
  logic [    N_PLL-1:0]               on1_r;
  logic                               io_on1_r;
  logic [   N_RAIL-1:0]               ret1_r;
  logic [    N_PLL-1:0][PSTATE_W-1:0] vote;
  logic [    N_PLL-1:0][  FREQ_W-1:0] vote_word;
  logic [    N_PLL-1:0][  FREQ_W-1:0] req_word;
  logic [N_CLUSTER-1:0][  FREQ_W-1:0] cluster_word;
  logic [N_CLUSTER-1:0]               cluster_over;
  logic [   FREQ_W-1:0]               follow_top;
  logic [   FREQ_W-1:0]               follow_max;
  logic [   FREQ_W-1:0]               follow_word;
  logic [   FREQ_W-1:0]               follow_r;

  // The fastest cluster word is registered before the uncore uses it, which
  // keeps the maximum out of the stage 1 path at the cost of one cycle of lag.
  for (genvar c = 0; c < N_CLUSTER; c++) begin : g_follow
    assign cluster_word[c] = on1_r[PLL_CL0+c] ? word1_r[PLL_CL0+c] : '0;
    assign cluster_over[c] = cluster_word[c] > follow_top;
  end

  assign follow_max = max_word(
      max_word(cluster_word[0], cluster_word[1]), max_word(cluster_word[2], cluster_word[3])
  );

  // Limit to the top uncore entry. Each cluster word is compared with the
  // limit beside the maximum tree, so the limit adds one multiplexer to the
  // follow path instead of a third comparator.
  assign follow_top = i_pstate[PLL_UNCORE][N_PSTATE-1].freq;
  assign follow_word = (|cluster_over) ? follow_top : follow_max;

  always_comb begin
    for (int p = 0; p < N_PLL; p++) begin
      vote[p]      = (i_idle_pstate_en[p] && pll_idle[p]) ? i_idle_pstate[p] : i_pstate_req[p];
      vote_word[p] = i_pstate[p][vote[p]].freq;
      req_word[p]  = vote_word[p];
      if (p == PLL_UNCORE && i_llc_follow) begin
        req_word[p] = max_word(vote_word[p], follow_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word1_r  <= '0;
      on1_r    <= '0;
      io_on1_r <= 1'b0;
      ret1_r   <= '0;
      follow_r <= '0;
    end else begin
      for (int p = 0; p < N_PLL; p++) begin
        word1_r[p] <= (i_ceiling[p] < req_word[p]) ? i_ceiling[p] : req_word[p];
      end
      on1_r    <= pll_on;
      io_on1_r <= io_on;
      ret1_r   <= rail_ret;
      follow_r <= follow_word;
    end
  end

  // ===========================================================================
  // Stage 2: VID need of each word
  // ===========================================================================
  logic [ N_PLL-1:0][FREQ_W-1:0] word2_r;
  logic [ N_PLL-1:0][ VID_W-1:0] need2_r;
  logic [ N_PLL-1:0]             on2_r;
  logic                          io_on2_r;
  logic [N_RAIL-1:0]             ret2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word2_r  <= '0;
      need2_r  <= '0;
      on2_r    <= '0;
      io_on2_r <= 1'b0;
      ret2_r   <= '0;
    end else begin
      for (int p = 0; p < N_PLL; p++) begin
        need2_r[p] <= need_of(i_pstate[p], word1_r[p]);
      end
      word2_r  <= word1_r;
      on2_r    <= on1_r;
      io_on2_r <= io_on1_r;
      ret2_r   <= ret1_r;
    end
  end

  // ===========================================================================
  // Stage 3: rail targets
  // ===========================================================================
  logic [N_RAIL-1:0][VID_W-1:0] target3_r;
  logic [N_RAIL-1:0][VID_W-1:0] target;
  logic [       2:0]            valid_r;
  logic                         sleep_target;

  // Rails take their sleep VIDs only once every PLL of the die is disabled,
  // so no clock runs while any rail falls to its sleep VID
  assign sleep_target = i_pkg_sleep && (o_pll_en == '0);

  always_comb begin
    for (int r = 0; r < N_RAIL; r++) begin
      logic             any_on;
      logic [VID_W-1:0] top;
      any_on = 1'b0;
      top    = '0;
      for (int i = 0; i < MAX_RAIL_PLL; i++) begin
        if (i < rail_plls(r) && on2_r[rail_pll(r, i)]) begin
          any_on = 1'b1;
          if (need2_r[rail_pll(r, i)] > top) top = need2_r[rail_pll(r, i)];
        end
      end
      if (r == RAIL_SOC && io_on2_r) begin
        any_on = 1'b1;
        if (i_io_vid > top) top = i_io_vid;
      end
      if (sleep_target) begin
        target[r] = i_rail_sleep[r];
      end else if (any_on) begin
        target[r] = top;
      end else begin
        target[r] = i_rail_floor[r];
      end
      if (ret2_r[r] && (i_ret_vid[r] > target[r])) begin
        target[r] = i_ret_vid[r];
      end
    end
  end

  // The engines start once every stage holds data computed after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      target3_r <= '0;
      valid_r   <= '0;
    end else begin
      target3_r <= target;
      valid_r   <= {valid_r[1:0], 1'b1};
    end
  end

  // ===========================================================================
  // Rail engines
  // ===========================================================================
  logic [N_RAIL-1:0]            rail_known;
  logic [N_RAIL-1:0][VID_W-1:0] rail_vid_safe;
  logic [ N_PLL-1:0][VID_W-1:0] pll_need;
  logic [ N_PLL-1:0]            pll_ok;
  logic [N_RAIL-1:0]            to_rail;
  logic [N_RAIL-1:0]            to_pll;
  logic [ N_PLL-1:0]            to_pll_which;
  logic [N_RAIL-1:0]            rail_settled;

  for (genvar r = 0; r < N_RAIL; r++) begin : g_rail
    localparam int N_RAIL_PLL = rail_plls(r);
    localparam bit HAS_IO = r == RAIL_SOC;

    logic [N_RAIL_PLL-1:0][FREQ_W-1:0] word;
    logic [N_RAIL_PLL-1:0][ VID_W-1:0] need;
    logic [N_RAIL_PLL-1:0][ VID_W-1:0] freq_need;
    logic [N_RAIL_PLL-1:0]             on;
    logic [N_RAIL_PLL-1:0]             live_on;
    logic [N_RAIL_PLL-1:0][FREQ_W-1:0] freq;
    logic [N_RAIL_PLL-1:0]             update;
    logic [N_RAIL_PLL-1:0]             enable;
    logic [N_RAIL_PLL-1:0]             lock;
    logic [N_RAIL_PLL-1:0][ VID_W-1:0] need_now;
    logic [N_RAIL_PLL-1:0]             ok;
    logic [N_RAIL_PLL-1:0]             lock_lost;

    for (genvar i = 0; i < N_RAIL_PLL; i++) begin : g_pll
      localparam int P = rail_pll(r, i);
      assign word[i]         = word2_r[P];
      assign need[i]         = need2_r[P];
      assign freq_need[i]    = need_of(i_pstate[P], freq[i]);
      assign on[i]           = on2_r[P];
      assign live_on[i]      = pll_on[P];
      assign lock[i]         = i_pll_lock[P];
      assign o_pll_freq[P]   = freq[i];
      assign o_pll_update[P] = update[i];
      assign o_pll_en[P]     = enable[i];
      assign pll_need[P]     = need_now[i];
      assign pll_ok[P]       = ok[i];
      assign to_pll_which[P] = lock_lost[i];
    end

    pnc_dvfs_rail #(
        .N_RAIL_PLL(N_RAIL_PLL)
    ) u_rail (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_run         (valid_r[2]),
        .i_target      (target3_r[r]),
        .i_word        (word),
        .i_need        (need),
        .i_freq_need   (freq_need),
        .i_on          (on),
        .i_live_on     (live_on),
        .i_io_on       (HAS_IO && io_on),
        .i_io_vid      (i_io_vid),
        .i_pkg_sleep   (i_pkg_sleep),
        .i_to_rail     (i_to_rail),
        .i_to_pll      (i_to_pll),
        .o_rail_vid    (o_rail_vid[r]),
        .o_rail_req    (o_rail_req[r]),
        .i_rail_ack    (i_rail_ack[r]),
        .o_pll_freq    (freq),
        .o_pll_update  (update),
        .o_pll_en      (enable),
        .i_pll_lock    (lock),
        .o_known       (rail_known[r]),
        .o_vid_safe    (rail_vid_safe[r]),
        .o_vid_now     (o_rail_vid_now[r]),
        .o_need        (need_now),
        .o_pll_ok      (ok),
        .o_settled     (rail_settled[r]),
        .o_to_rail     (to_rail[r]),
        .o_to_pll      (to_pll[r]),
        .o_to_pll_which(lock_lost)
    );
  end

  // ===========================================================================
  // Readiness
  // ===========================================================================
  // One flop per PLL and one for the I/O domain, fanned out to the domains
  logic [N_PLL-1:0] pll_ready_r;
  logic             io_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pll_ready_r <= '0;
      io_ready_r  <= 1'b0;
    end else begin
      for (int p = 0; p < N_PLL; p++) begin
        pll_ready_r[p] <= pll_ok[p] && rail_known[pll_rail(p)] &&
            (rail_vid_safe[pll_rail(p)] >= pll_need[p]);
      end
      io_ready_r <= rail_known[RAIL_SOC] && (rail_vid_safe[RAIL_SOC] >= i_io_vid);
    end
  end

  for (genvar d = 0; d < N_DOM; d++) begin : g_ready
    if (dom_pll(d) == PLL_NONE) begin : g_io
      assign o_dom_ready[d] = io_ready_r;
    end else begin : g_pll
      assign o_dom_ready[d] = pll_ready_r[dom_pll(d)];
    end
  end

  // ===========================================================================
  // Retention VID reached
  // ===========================================================================
  // One flop per rail. Every domain takes its rail's bit, also the domains
  // without retention, which never read it.
  logic [N_RAIL-1:0] ret_vid_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_vid_ok_r <= '0;
    end else begin
      for (int r = 0; r < N_RAIL; r++) begin
        ret_vid_ok_r[r] <= rail_known[r] && (rail_vid_safe[r] >= i_ret_vid[r]);
      end
    end
  end

  for (genvar d = 0; d < N_DOM; d++) begin : g_ret_vid_ok
    assign o_dom_ret_vid_ok[d] = ret_vid_ok_r[dom_rail(d)];
  end

  // ===========================================================================
  // Package sleep reached
  // ===========================================================================
  // The sleep target must have been chosen a cycle before, so that every
  // stage-3 target is already the sleep VID.
  logic sleep_target_r;
  logic sleep_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sleep_target_r <= 1'b0;
      sleep_ready_r  <= 1'b0;
    end else begin
      sleep_target_r <= sleep_target;
      sleep_ready_r  <= i_pkg_sleep && sleep_target_r && (&rail_settled);
    end
  end

  assign o_sleep_ready = sleep_ready_r;

  // ===========================================================================
  // Status
  // ===========================================================================
  assign o_pll_relock  = o_pll_update;

  for (genvar p = 0; p < N_PLL; p++) begin : g_freq_now
    assign o_pll_freq_now[p] = o_pll_en[p] ? o_pll_freq[p] : '0;
  end

  // ===========================================================================
  // Event
  // ===========================================================================
  logic                  evt_valid_r;
  logic [EVT_CODE_W-1:0] evt_code_r;
  logic [ EVT_ARG_W-1:0] evt_arg_r;
  logic [ EVT_ARG_W-1:0] rail_first;
  logic [ EVT_ARG_W-1:0] pll_first;

  // Lowest rail and PLL that timed out
  always_comb begin
    rail_first = '0;
    pll_first  = '0;
    for (int r = N_RAIL - 1; r >= 0; r--) begin
      if (to_rail[r]) rail_first = EVT_ARG_W'(r);
    end
    for (int p = N_PLL - 1; p >= 0; p--) begin
      if (to_pll_which[p]) pll_first = EVT_ARG_W'(p);
    end
  end

  // One event is held until taken, and a timeout meeting a pending event is dropped
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_valid_r <= 1'b0;
      evt_code_r  <= EVT_NONE;
      evt_arg_r   <= '0;
    end else if (!evt_valid_r || i_evt_ack) begin
      evt_valid_r <= (|to_rail) || (|to_pll);
      if (|to_rail) begin
        evt_code_r <= EVT_TO_RAIL;
        evt_arg_r  <= rail_first;
      end else if (|to_pll) begin
        evt_code_r <= EVT_TO_PLL;
        evt_arg_r  <= pll_first;
      end
    end
  end

  assign o_evt_valid = evt_valid_r;
  assign o_evt_code  = evt_code_r;
  assign o_evt_arg   = evt_arg_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  // Domains whose clock can run: every state but OFF, FAULT, RET, R_LOST and
  // the exit steps that still wait for readiness
  function automatic logic clocked_of(input seq_state_e s);
    return !(s == SEQ_OFF || s == SEQ_FAULT || s == SEQ_RET || s == SEQ_R_LOST
             || s == SEQ_X_SEG || s == SEQ_X_CLK || s == SEQ_X_HOLD);
  endfunction

  // Word each enabled PLL ran at before its current update
  logic [N_PLL-1:0][FREQ_W-1:0] sva_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_word_r <= '0;
    end else begin
      for (int p = 0; p < N_PLL; p++) begin
        if (!o_pll_update[p]) sva_word_r[p] <= o_pll_freq[p];
      end
    end
  end

  // Rail of each domain at or above every need its clock can have
  logic [N_DOM-1:0] sva_rail_ok;

  always_comb begin
    for (int d = 0; d < N_DOM; d++) begin
      int               p;
      int               r;
      logic [VID_W-1:0] safe;
      p    = dom_pll(d);
      r    = dom_rail(d);
      safe = rail_vid_safe[r];
      if (p == PLL_NONE) begin
        sva_rail_ok[d] = rail_known[r] && (safe >= i_io_vid);
      end else begin
        sva_rail_ok[d] = !o_pll_en[p] || (rail_known[r] && (safe >= pll_need[p])
                       && (safe >= need_of(i_pstate[p], sva_word_r[p])) &&
            (!o_pll_update[p] || (safe >= need_of(i_pstate[p], o_pll_freq[p]))));
      end
    end
  end

  for (genvar d = 0; d < N_DOM; d++) begin : g_sva_dom
    a_rail_invariant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) clocked_of(
        i_dom_state[d]
    ) |-> sva_rail_ok[d])
    else $error("rail below the need of clocked domain %0d", d);
  end

  // Every stage-1 word has a qualifying entry once the table has held for
  // the follow register and stage 1
  pstate_t [N_PLL-1:0][N_PSTATE-1:0] sva_table_r;
  logic    [N_PLL-1:0]               sva_same_r;
  logic    [N_PLL-1:0]               sva_same;
  logic    [N_PLL-1:0]               sva_entry_found;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_table_r <= '0;
      sva_same_r  <= '0;
    end else begin
      sva_table_r <= i_pstate;
      sva_same_r  <= sva_same;
    end
  end

  always_comb begin
    for (int p = 0; p < N_PLL; p++) begin
      sva_same[p]        = i_pstate[p] == sva_table_r[p];
      sva_entry_found[p] = 1'b0;
      for (int e = 0; e < N_PSTATE; e++) begin
        if (i_pstate[p][e].freq >= word1_r[p]) sva_entry_found[p] = 1'b1;
      end
    end
  end

  for (genvar p = 0; p < N_PLL; p++) begin : g_sva_pll
    a_need_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sva_same[p] && sva_same_r[p] |-> sva_entry_found[p])
    else $error("no P-state entry of PLL %0d reaches its word 0x%03h", p, word1_r[p]);
  end

  // A PLL enable rises only for a PLL that had a domain not off three cycles
  // before, as stage 2 saw it
  logic [1:0] sva_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_age_r <= '0;
    end else if (sva_age_r != 2'd3) begin
      sva_age_r <= sva_age_r + 2'd1;
    end
  end

  for (genvar p = 0; p < N_PLL; p++) begin : g_sva_en
    a_pll_en_needed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || sva_age_r != 2'd3) $rose(
        o_pll_en[p]
    ) |-> $past(
        pll_on[p], 3
    ))
    else $error("PLL %0d enabled with every domain off", p);
  end

  // A ready PLL had its running word's need on the rail, in the table of
  // the cycle before, whenever that table had held for a cycle
  for (genvar p = 0; p < N_PLL; p++) begin : g_sva_ready
    a_ready_need :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || sva_age_r != 2'd3)
      pll_ready_r[p] && $past(
        sva_same[p]
    ) |-> $past(
        rail_vid_safe[pll_rail(p)] >= need_of(i_pstate[p], o_pll_freq[p])
    ))
    else $error("PLL %0d ready below the need of its running word", p);
  end

  // Three cycles after a domain starts to retain, its rail's target is at
  // least RET_VID
  for (genvar r = 0; r < N_RAIL; r++) begin : g_sva_ret
    a_ret_target :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || sva_age_r != 2'd3) $past(
        rail_ret[r], 3
    ) |-> target3_r[r] >= $past(
        i_ret_vid[r]
    ))
    else $error("rail %0d target below RET_VID while a domain retains", r);
  end

  a_sleep_ready_dark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sleep_ready |-> o_pll_en == '0 && o_pll_update == '0 && o_rail_req == '0)
  else $error("sleep reported with a PLL enabled or a rail moving");

  a_sleep_ready_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sleep_ready |-> $past(i_pkg_sleep))
  else $error("sleep reported without a request");

  a_evt_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_evt_valid && !i_evt_ack |=> o_evt_valid && $stable(
      o_evt_code
  ))
  else $error("pending DVFS event changed before it was taken");
`endif
`endif

endmodule
