// =============================================================================
// tb_dvfs.sv : unit testbench for voltage and frequency scaling
// =============================================================================
`timescale 1ns / 1ps

module tb_dvfs;
  import pnc_pkg::*;

  // ===========================================================================
  // Clock, reset and counters
  // ===========================================================================
  localparam int HALF = 5;
  localparam int WATCHDOG = 400000;
  localparam int MAX_REPORT = 30;

  logic clk;
  logic rst_n;
  logic por;
  int   cycle;
  int   passed;
  int   failed;

  initial begin
    clk = 1'b0;
    forever #HALF clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog: %0d cycles", cycle);
      failed = failed + 1;
      $display("RESULT tb_dvfs: %0d passed, %0d failed", passed, failed);
      $finish;
    end
  end

  task automatic note_fail(input string what);
    failed = failed + 1;
    if (failed <= MAX_REPORT) $display("FAIL cycle %0d: %s", cycle, what);
  endtask

  task automatic check(input string what, input int expected, input int seen);
    if (expected == seen) begin
      passed = passed + 1;
    end else begin
      note_fail($sformatf("%s: expected 0x%0h seen 0x%0h", what, expected, seen));
    end
  endtask

  task automatic check_true(input string what, input logic cond);
    if (cond) begin
      passed = passed + 1;
    end else begin
      note_fail(what);
    end
  endtask

  // ===========================================================================
  // Stimulus generator (xorshift, identical in every simulator)
  // ===========================================================================
  logic [31:0] rng;

  function automatic logic [31:0] rand32();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  // True with probability num/1024
  function automatic logic chance(input int num);
    return int'(rand32() % 1024) < num;
  endfunction

  function automatic int range(input int lo, input int hi);
    return lo + int'(rand32() % (hi - lo + 1));
  endfunction

  // ===========================================================================
  // Domain, rail and PLL map
  // ===========================================================================
  // Written out here rather than taken from the package, so that a wrong
  // table in the design shows up as a mismatch.
  localparam int TB_UNCORE = 4;
  localparam int TB_GPU = 5;
  localparam int TB_NPU = 6;
  localparam int TB_SOC = 5;
  localparam int TB_IO = 26;

  function automatic int pll_of(input int d);
    if (d < 16) return d / 4;
    if (d < 20) return d - 16;
    if (d < 22) return TB_UNCORE;
    if (d < 25) return TB_GPU;
    if (d == 25) return TB_NPU;
    return -1;
  endfunction

  function automatic int rail_of_pll(input int p);
    if (p < 4) return p;
    if (p == TB_GPU) return 4;
    return TB_SOC;
  endfunction

  function automatic int rail_of(input int d);
    if (d == TB_IO) return TB_SOC;
    return rail_of_pll(pll_of(d));
  endfunction

  function automatic logic st_off(input logic [4:0] s);
    return s == SEQ_OFF || s == SEQ_FAULT;
  endfunction

  // Down: switched off with the state given up or retained
  function automatic logic st_down(input logic [4:0] s);
    return st_off(s) || s == SEQ_RET || s == SEQ_R_LOST;
  endfunction

  function automatic logic st_past(input logic [4:0] s);
    return st_down(s) || s == SEQ_N_FLUSH || s == SEQ_N_SAVE || s == SEQ_N_RETAIN ||
        s == SEQ_N_ISO || s == SEQ_N_RST || s == SEQ_N_SWOFF;
  endfunction

  // From the commit cycle of an R entry until power good of its exit
  function automatic logic st_ret_dark(input logic [4:0] s);
    return s == SEQ_N_RST || s == SEQ_N_SWOFF || s == SEQ_RET || s == SEQ_X_SEG ||
        s == SEQ_X_CLK || s == SEQ_X_HOLD;
  endfunction

  function automatic logic st_clocked(input logic [4:0] s);
    return !(st_down(s) || s == SEQ_X_SEG || s == SEQ_X_CLK || s == SEQ_X_HOLD);
  endfunction

  // ===========================================================================
  // DUT
  // ===========================================================================
  pstate_t [     N_PLL-1:0][N_PSTATE-1:0] pstate;
  int                                     tbl_freq     [N_PLL][N_PSTATE];
  int                                     tbl_vid      [N_PLL][N_PSTATE];
  logic    [     N_PLL-1:0][PSTATE_W-1:0] pstate_req;
  logic    [     N_PLL-1:0][PSTATE_W-1:0] idle_pstate;
  logic    [     N_PLL-1:0]               idle_en;
  logic    [    N_RAIL-1:0][   VID_W-1:0] floor_vid;
  logic    [    N_RAIL-1:0][   VID_W-1:0] sleep_vid;
  logic    [     VID_W-1:0]               io_vid;
  logic                                   llc_follow;
  logic    [ TIMEOUT_W-1:0]               to_rail;
  logic    [ TIMEOUT_W-1:0]               to_pll;
  logic    [     N_DOM-1:0][         4:0] dstate;
  logic    [     N_PLL-1:0][  FREQ_W-1:0] ceiling;
  logic                                   pkg_sleep;
  logic    [     N_DOM-1:0]               ddown;
  logic    [     N_DOM-1:0]               dret;
  logic    [     N_DOM-1:0]               ret_held;
  logic    [     N_DOM-1:0]               dret_in;
  logic    [    N_RAIL-1:0][   VID_W-1:0] ret_vid;
  logic    [    N_RAIL-1:0][   VID_W-1:0] rail_vid;
  logic    [    N_RAIL-1:0]               rail_req;
  logic    [    N_RAIL-1:0]               rail_ack_s;
  logic    [     N_PLL-1:0][  FREQ_W-1:0] pll_freq;
  logic    [     N_PLL-1:0]               pll_update;
  logic    [     N_PLL-1:0]               pll_en;
  logic    [     N_PLL-1:0]               pll_lock_s;
  logic    [     N_DOM-1:0]               dom_ready;
  logic    [     N_DOM-1:0]               ret_vid_ok;
  logic    [     N_PLL-1:0]               pll_relock;
  logic    [    N_RAIL-1:0][   VID_W-1:0] rail_vid_now;
  logic    [     N_PLL-1:0][  FREQ_W-1:0] pll_freq_now;
  logic                                   sleep_ready;
  logic                                   evt_valid;
  logic    [EVT_CODE_W-1:0]               evt_code;
  logic                                   evt_ack;

  pnc_dvfs u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_pstate        (pstate),
      .i_pstate_req    (pstate_req),
      .i_idle_pstate   (idle_pstate),
      .i_idle_pstate_en(idle_en),
      .i_rail_floor    (floor_vid),
      .i_rail_sleep    (sleep_vid),
      .i_io_vid        (io_vid),
      .i_llc_follow    (llc_follow),
      .i_to_rail       (to_rail),
      .i_to_pll        (to_pll),
      .i_dom_state     (dstate),
      .i_ceiling       (ceiling),
      .i_pkg_sleep     (pkg_sleep),
      .i_dom_down      (ddown),
      .i_dom_ret       (dret_in),
      .i_ret_vid       (ret_vid),
      .o_rail_vid      (rail_vid),
      .o_rail_req      (rail_req),
      .i_rail_ack      (rail_ack_s),
      .o_pll_freq      (pll_freq),
      .o_pll_update    (pll_update),
      .o_pll_en        (pll_en),
      .i_pll_lock      (pll_lock_s),
      .o_dom_ready     (dom_ready),
      .o_dom_ret_vid_ok(ret_vid_ok),
      .o_pll_relock    (pll_relock),
      .o_rail_vid_now  (rail_vid_now),
      .o_pll_freq_now  (pll_freq_now),
      .o_sleep_ready   (sleep_ready),
      .o_evt_valid     (evt_valid),
      .o_evt_code      (evt_code),
      .i_evt_ack       (evt_ack)
  );

  // The sequencer's down status is a decode of its state, and a domain is
  // retained when a test says so or the driver holds its retained state
  always @* begin
    for (int d = 0; d < N_DOM; d++) ddown[d] = st_down(dstate[d]);
    dret_in = dret | ret_held;
  end

  // The table is kept as integers and packed for the DUT
  localparam int ENTRY_W = FREQ_W + VID_W;

  logic [N_PLL*N_PSTATE*ENTRY_W-1:0] ptable;

  always @* begin
    for (int i = 0; i < N_PLL * N_PSTATE; i++) begin
      ptable[i*ENTRY_W+:ENTRY_W] = {
        FREQ_W'(tbl_freq[i/N_PSTATE][i%N_PSTATE]), VID_W'(tbl_vid[i/N_PSTATE][i%N_PSTATE])
      };
    end
  end

  assign pstate = ptable;

  // The VID a word needs: the first entry from 0 whose word reaches it
  function automatic int tb_need(input int p, input int w);
    for (int e = 0; e < N_PSTATE; e++) begin
      if (tbl_freq[p][e] >= w) return tbl_vid[p][e];
    end
    return tbl_vid[p][N_PSTATE-1];
  endfunction

  // ===========================================================================
  // Regulator models
  // ===========================================================================
  // Each regulator slews one VID step per rg_slew cycles towards the VID
  // latched at its request's rising edge, settles, and acknowledges only a
  // request that is still high. The acknowledge reaches the DUT through two
  // flops, as through the synchronizers. With rg_late set it also
  // acknowledges a request that fell before it settled, as a regulator
  // cut off by a control reset may. rg_ack_on names one cycle in which a
  // regulator with rg_noack set acknowledges a request that is high.
  localparam int RG_IDLE = 0;
  localparam int RG_SLEW = 1;
  localparam int RG_SETTLE = 2;
  localparam int RG_ACKED = 3;
  localparam int RG_DROP = 4;

  int                rg_vout    [N_RAIL];
  int                rg_tgt     [N_RAIL];
  int                rg_phase   [N_RAIL];
  int                rg_cnt     [N_RAIL];
  int                rg_slew    [N_RAIL];
  int                rg_settle  [N_RAIL];
  int                rg_drop    [N_RAIL];
  logic              rg_noack   [N_RAIL];
  logic              rg_hold    [N_RAIL];
  logic              rg_late    [N_RAIL];
  int                rg_ack_on  [N_RAIL];
  logic              rg_req_q   [N_RAIL];
  logic [N_RAIL-1:0] rg_ack_pin;
  logic [N_RAIL-1:0] rg_sync1;

  always @(posedge clk) begin
    if (por) begin
      for (int r = 0; r < N_RAIL; r++) begin
        rg_vout[r]  = 'h30;
        rg_tgt[r]   = 'h30;
        rg_phase[r] = RG_IDLE;
        rg_cnt[r]   = 0;
        rg_req_q[r] = 1'b0;
      end
    end
    for (int r = 0; r < N_RAIL; r++) begin
      if (rail_req[r] && !rg_req_q[r]) begin
        rg_tgt[r]   = int'(rail_vid[r]);
        rg_phase[r] = RG_SLEW;
        rg_cnt[r]   = 0;
      end
      if (rg_ack_on[r] == cycle && rail_req[r] && rg_phase[r] != RG_ACKED) begin
        rg_ack_pin[r] <= 1'b1;
        rg_phase[r] = RG_ACKED;
      end
      case (rg_phase[r])
        RG_SLEW: begin
          if (rg_vout[r] == rg_tgt[r]) begin
            rg_phase[r] = RG_SETTLE;
            rg_cnt[r]   = 0;
          end else begin
            rg_cnt[r] = rg_cnt[r] + 1;
            if (rg_cnt[r] >= rg_slew[r]) begin
              rg_cnt[r]  = 0;
              rg_vout[r] = (rg_vout[r] < rg_tgt[r]) ? rg_vout[r] + 1 : rg_vout[r] - 1;
            end
          end
        end
        RG_SETTLE: begin
          if (rg_cnt[r] < rg_settle[r]) begin
            rg_cnt[r] = rg_cnt[r] + 1;
          end else if (!rail_req[r] && !rg_late[r]) begin
            rg_phase[r] = RG_IDLE;
          end else if (!rg_noack[r]) begin
            rg_ack_pin[r] <= 1'b1;
            rg_phase[r] = RG_ACKED;
          end
        end
        RG_ACKED: begin
          if (!rail_req[r] && !rg_hold[r]) begin
            rg_phase[r] = RG_DROP;
            rg_cnt[r]   = 0;
          end
        end
        RG_DROP: begin
          rg_cnt[r] = rg_cnt[r] + 1;
          if (rg_cnt[r] >= rg_drop[r]) begin
            rg_ack_pin[r] <= 1'b0;
            rg_phase[r] = RG_IDLE;
          end
        end
        default: ;
      endcase
      rg_req_q[r] = rail_req[r];
    end
    if (por) begin
      rg_ack_pin <= '0;
      rg_sync1   <= '0;
      rail_ack_s <= '0;
    end else begin
      rg_sync1   <= rg_ack_pin;
      rail_ack_s <= rg_sync1;
    end
  end

  // ===========================================================================
  // PLL models
  // ===========================================================================
  // Enabling starts a lock. An update seen while locked drops lock after
  // pl_ackd cycles, takes the new word and relocks after pl_lockc cycles.
  // pl_fact is the highest frequency the PLL can be giving in the cycle.
  localparam int PL_OFF = 0;
  localparam int PL_LOCKING = 1;
  localparam int PL_LOCKED = 2;
  localparam int PL_DROP = 3;

  int               pl_phase    [N_PLL];
  int               pl_cnt      [N_PLL];
  int               pl_word     [N_PLL];
  int               pl_fact     [N_PLL];
  int               pl_lockc    [N_PLL];
  int               pl_ackd     [N_PLL];
  logic             pl_nolock   [N_PLL];
  logic             pl_ignore   [N_PLL];
  logic             pl_served   [N_PLL];
  int               pl_relocks  [N_PLL];
  logic [N_PLL-1:0] pl_lock_pin;
  logic [N_PLL-1:0] pl_sync1;

  always @(posedge clk) begin
    if (por) begin
      for (int p = 0; p < N_PLL; p++) begin
        pl_phase[p]   = PL_OFF;
        pl_cnt[p]     = 0;
        pl_word[p]    = 0;
        pl_fact[p]    = 0;
        pl_served[p]  = 1'b0;
        pl_relocks[p] = 0;
      end
    end
    for (int p = 0; p < N_PLL; p++) begin
      if (!pll_en[p]) begin
        pl_phase[p] = PL_OFF;
        pl_fact[p]  = 0;
        pl_lock_pin[p] <= 1'b0;
      end else begin
        case (pl_phase[p])
          PL_OFF: begin
            pl_word[p]  = int'(pll_freq[p]);
            pl_fact[p]  = pl_word[p];
            pl_cnt[p]   = 0;
            pl_phase[p] = PL_LOCKING;
          end
          PL_LOCKING: begin
            if (!pl_nolock[p]) pl_cnt[p] = pl_cnt[p] + 1;
            if (!pl_nolock[p] && pl_cnt[p] >= pl_lockc[p]) begin
              pl_lock_pin[p] <= 1'b1;
              pl_fact[p]   = pl_word[p];
              pl_served[p] = pll_update[p];
              pl_phase[p]  = PL_LOCKED;
            end
          end
          PL_LOCKED: begin
            if (!pll_update[p]) begin
              pl_served[p] = 1'b0;
            end else if (!pl_served[p] && !pl_ignore[p]) begin
              pl_cnt[p]   = 0;
              pl_phase[p] = PL_DROP;
            end
          end
          default: begin
            pl_cnt[p] = pl_cnt[p] + 1;
            if (pl_cnt[p] >= pl_ackd[p]) begin
              pl_lock_pin[p] <= 1'b0;
              if (int'(pll_freq[p]) > pl_fact[p]) pl_fact[p] = int'(pll_freq[p]);
              pl_word[p]    = int'(pll_freq[p]);
              pl_cnt[p]     = 0;
              pl_relocks[p] = pl_relocks[p] + 1;
              pl_phase[p]   = PL_LOCKING;
            end
          end
        endcase
      end
    end
    if (por) begin
      pl_lock_pin <= '0;
      pl_sync1    <= '0;
      pll_lock_s  <= '0;
    end else begin
      pl_sync1   <= pl_lock_pin;
      pll_lock_s <= pl_sync1;
    end
  end

  // ===========================================================================
  // Domain driver
  // ===========================================================================
  // A reduced sequencer per domain: it leaves X_CLK only on readiness, and a
  // wake in the clock-gated steps turns the clock on at once through
  // A_UNWIND, as the real sequencer does. Its state is registered, so the DUT
  // sees a state change in the cycle after the readiness that caused it.
  logic [N_DOM-1:0] want;
  logic [N_DOM-1:0] manual;
  logic [      4:0] dman       [N_DOM];
  int               dwell      [N_DOM];
  int               clk_wait   [N_DOM];
  int               hold_limit;
  int               holds;
  logic             fault_on;
  logic             ret_path_on;
  int               ret_entries;

  function automatic logic [4:0] entry_first(input int d);
    if (d < 16) return SEQ_N_QUIESCE;
    if (d < 20) return SEQ_N_HOLD;
    return SEQ_N_CLKGATE;
  endfunction

  always @(posedge clk) begin
    for (int d = 0; d < N_DOM; d++) begin
      logic [4:0] s;
      logic       h;
      s = dstate[d];
      h = ret_held[d];
      if (!rst_n) begin
        s = SEQ_OFF;
        h = 1'b0;
      end else if (manual[d]) begin
        s = dman[d];
      end else begin
        if (dwell[d] > 0) dwell[d] = dwell[d] - 1;
        case (dstate[d])
          SEQ_OFF, SEQ_FAULT: begin
            if (want[d]) begin
              s        = SEQ_X_SEG;
              dwell[d] = range(2, 6);
            end
          end
          SEQ_X_SEG: begin
            if (dwell[d] == 0) begin
              s = SEQ_X_CLK;
              clk_wait[d] = 0;
            end
          end
          SEQ_X_CLK: begin
            clk_wait[d] = clk_wait[d] + 1;
            if (dom_ready[d]) begin
              s = h ? SEQ_X_RRESTORE : SEQ_X_RST;
            end else if (clk_wait[d] > hold_limit) begin
              s        = SEQ_X_HOLD;
              dwell[d] = 30;
              holds    = holds + 1;
            end
          end
          SEQ_X_HOLD: begin
            if (dwell[d] == 0) begin
              s = SEQ_X_CLK;
              clk_wait[d] = 0;
            end
          end
          SEQ_X_RST:     s = SEQ_X_RESTORE;
          SEQ_X_RRESTORE: begin
            if (chance(300)) begin
              h = 1'b0;
              s = SEQ_X_ISO;
            end
          end
          SEQ_X_RESTORE: s = SEQ_X_ISO;
          SEQ_X_ISO:     s = (d < 16) ? SEQ_X_QUIESCE : SEQ_RUN;
          SEQ_X_QUIESCE: s = SEQ_RUN;
          SEQ_RUN: begin
            if (!want[d] && chance(200)) s = entry_first(d);
          end
          SEQ_N_HOLD, SEQ_N_QUIESCE: begin
            s = want[d] ? ((dstate[d] == SEQ_N_HOLD) ? SEQ_RUN : SEQ_A_UNWIND) : SEQ_N_CLKGATE;
          end
          SEQ_N_CLKGATE: begin
            if (want[d]) begin
              s = SEQ_A_UNWIND;
            end else begin
              s        = SEQ_N_WAIT;
              dwell[d] = range(1, 80);
            end
          end
          SEQ_N_WAIT: begin
            if (want[d]) begin
              s = SEQ_A_UNWIND;
            end else if (dwell[d] == 0 && d < 20 && ret_path_on && chance(400)) begin
              s           = SEQ_N_RETAIN;
              dwell[d]    = range(4, 12);
              ret_entries = ret_entries + 1;
            end else if (dwell[d] == 0) begin
              s        = (d >= 16 && d < 20) ? SEQ_N_FLUSH : SEQ_N_SAVE;
              dwell[d] = range(1, 40);
            end
          end
          SEQ_N_RETAIN: begin
            if (want[d]) begin
              s = SEQ_A_UNWIND;
            end else if (dwell[d] == 0) begin
              h = 1'b1;
              s = SEQ_N_ISO;
            end
          end
          SEQ_N_FLUSH, SEQ_N_SAVE: begin
            if (want[d]) begin
              s = SEQ_A_UNWIND;
            end else if (dwell[d] == 0) begin
              s        = (dstate[d] == SEQ_N_FLUSH) ? SEQ_N_SAVE : SEQ_N_ISO;
              dwell[d] = range(1, 20);
            end
          end
          // An R entry commits only once its rail is at RET_VID
          SEQ_N_ISO: begin
            if (want[d]) s = h ? SEQ_X_RRESTORE : SEQ_A_UNWIND;
            else if (!h || ret_vid_ok[d]) s = SEQ_N_RST;
          end
          SEQ_N_RST: begin
            if (want[d]) begin
              s = h ? SEQ_X_RRESTORE : SEQ_X_RST;
            end else begin
              s        = SEQ_N_SWOFF;
              dwell[d] = range(1, 8);
            end
          end
          SEQ_N_SWOFF: begin
            if (dwell[d] == 0 && h) s = SEQ_RET;
            else if (dwell[d] == 0) s = (fault_on && chance(100)) ? SEQ_FAULT : SEQ_OFF;
          end
          // An idle domain in RET drops to OFF now and then, so that
          // package sleep can still be reached
          SEQ_RET: begin
            if (want[d]) begin
              s        = SEQ_X_SEG;
              dwell[d] = range(2, 6);
            end else if (!ret_path_on || chance(20)) begin
              h = 1'b0;
              s = SEQ_OFF;
            end
          end
          SEQ_A_UNWIND:  s = SEQ_RUN;
          default:       s = SEQ_OFF;
        endcase
      end
      dstate[d]   <= s;
      ret_held[d] <= h;
    end
  end

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // A cycle model of the specification. model_step runs at every rising
  // edge on the inputs of the cycle that ends there and produces the
  // register values of the next cycle.
  localparam int M_IDLE = 0;
  localparam int M_RAIL_REQ = 1;
  localparam int M_RAIL_REL = 2;
  localparam int M_PLL_ACK = 3;
  localparam int M_PLL_LOCK = 4;
  localparam int M_EN_LOCK = 5;

  int   m_age;
  int   m_follow;
  int   m_word1       [ N_PLL];
  logic m_on1         [ N_PLL];
  logic m_ion1;
  int   m_word2       [ N_PLL];
  int   m_need2       [ N_PLL];
  logic m_on2         [ N_PLL];
  logic m_ion2;
  logic m_ret1        [N_RAIL];
  logic m_ret2        [N_RAIL];
  int   m_tgt         [N_RAIL];

  int   m_st          [N_RAIL];
  int   m_k           [N_RAIL];
  int   m_lows        [N_RAIL];
  int   m_vid         [N_RAIL];
  int   m_rvid        [N_RAIL];
  logic m_req         [N_RAIL];
  logic m_sync        [N_RAIL];
  logic m_known       [N_RAIL];
  int   m_cur         [N_RAIL];
  int   m_turn        [N_RAIL];
  logic m_en          [ N_PLL];
  logic m_sleep_tgt;
  logic m_sleep_tgt_d;
  logic m_upd         [ N_PLL];
  logic m_lost        [ N_PLL];
  int   m_freq        [ N_PLL];
  int   m_need        [ N_PLL];
  logic m_ready       [ N_PLL];
  logic m_ret_ok      [N_RAIL];
  logic m_io_ready;
  logic m_sleep_d;
  logic m_sleep_ready;
  logic m_evt_valid;
  int   m_evt_code;

  // The PLLs of a rail, in serving order from turn 0
  function automatic int rail_n(input int r);
    return (r == TB_SOC) ? 2 : 1;
  endfunction

  function automatic int rail_p(input int r, input int i);
    if (r < 4) return r;
    if (r == 4) return TB_GPU;
    return (i == 0) ? TB_UNCORE : TB_NPU;
  endfunction

  task automatic model_reset();
    m_sleep_d     = 1'b0;
    m_sleep_tgt   = 1'b0;
    m_sleep_tgt_d = 1'b0;
    m_sleep_ready = 1'b0;
    m_age         = 0;
    for (int p = 0; p < N_PLL; p++) begin
      m_word1[p] = 0;
      m_on1[p]   = 1'b0;
      m_word2[p] = 0;
      m_need2[p] = 0;
      m_on2[p]   = 1'b0;
      m_en[p]    = 1'b0;
      m_upd[p]   = 1'b0;
      m_lost[p]  = 1'b0;
      m_freq[p]  = 0;
      m_need[p]  = 0;
      m_ready[p] = 1'b0;
    end
    m_ion1   = 1'b0;
    m_ion2   = 1'b0;
    m_follow = 0;
    for (int r = 0; r < N_RAIL; r++) begin
      m_ret1[r]  = 1'b0;
      m_ret2[r]  = 1'b0;
      m_tgt[r]   = 0;
      m_st[r]    = M_IDLE;
      m_k[r]     = 0;
      m_lows[r]  = 0;
      m_vid[r]   = 0;
      m_rvid[r]  = 0;
      m_req[r]   = 1'b0;
      m_sync[r]  = 1'b0;
      m_known[r] = 1'b0;
      m_cur[r]   = 0;
      m_turn[r]  = 0;
      m_ret_ok[r] = 1'b0;
    end
    m_io_ready  = 1'b0;
    m_evt_valid = 1'b0;
    m_evt_code  = 0;
  endtask

  function automatic int safe_vid(input int r);
    if (m_st[r] == M_RAIL_REQ && m_rvid[r] < m_vid[r]) return m_rvid[r];
    return m_vid[r];
  endfunction

  // Next-cycle copies
  int   n_word1 [ N_PLL];
  int   n_need2 [ N_PLL];
  int   n_tgt   [N_RAIL];
  int   n_st    [N_RAIL];
  int   n_vid   [N_RAIL];
  int   n_rvid  [N_RAIL];
  logic n_req   [N_RAIL];
  logic n_sync  [N_RAIL];
  logic n_known [N_RAIL];
  int   n_cur   [N_RAIL];
  int   n_turn  [N_RAIL];
  logic n_en    [ N_PLL];
  logic n_upd   [ N_PLL];
  logic n_lost  [ N_PLL];
  int   n_freq  [ N_PLL];
  int   n_need  [ N_PLL];
  logic n_ready [ N_PLL];
  logic n_ret_ok[N_RAIL];
  logic on_now  [ N_PLL];
  logic idle_now[ N_PLL];
  logic ret_now [N_RAIL];

  task automatic model_step();
    logic io_now;
    logic run;
    logic any_to_rail;
    logic any_to_pll;
    int   follow;

    // Domain classes of this cycle
    for (int p = 0; p < N_PLL; p++) begin
      on_now[p]   = 1'b0;
      idle_now[p] = 1'b1;
    end
    for (int r = 0; r < N_RAIL; r++) ret_now[r] = 1'b0;
    for (int d = 0; d < N_DOM; d++) begin
      if (pll_of(d) >= 0) begin
        if (!st_down(dstate[d])) on_now[pll_of(d)] = 1'b1;
        if (!st_past(dstate[d])) idle_now[pll_of(d)] = 1'b0;
      end
      if (dret_in[d] || dstate[d] == SEQ_N_RETAIN) ret_now[rail_of(d)] = 1'b1;
    end
    io_now = !st_down(dstate[TB_IO]);

    // Stage 1, with the follow word registered from the stage-1 words and
    // limited to the word of the top uncore entry
    follow = 0;
    for (int c = 0; c < 4; c++) begin
      if (m_on1[c] && m_word1[c] > follow) follow = m_word1[c];
    end
    if (follow > tbl_freq[TB_UNCORE][N_PSTATE-1]) follow = tbl_freq[TB_UNCORE][N_PSTATE-1];
    for (int p = 0; p < N_PLL; p++) begin
      int v;
      int w;
      v = (idle_en[p] && idle_now[p]) ? int'(idle_pstate[p]) : int'(pstate_req[p]);
      w = tbl_freq[p][v];
      if (p == TB_UNCORE && llc_follow && m_follow > w) w = m_follow;
      if (int'(ceiling[p]) < w) w = int'(ceiling[p]);
      n_word1[p] = w;
    end

    // Stage 2
    for (int p = 0; p < N_PLL; p++) n_need2[p] = tb_need(p, m_word1[p]);

    // Stage 3: sleep VIDs only once every PLL of the die is disabled
    m_sleep_tgt = pkg_sleep;
    for (int p = 0; p < N_PLL; p++) if (m_en[p]) m_sleep_tgt = 1'b0;
    for (int r = 0; r < N_RAIL; r++) begin
      int   top;
      logic any;
      top = 0;
      any = 1'b0;
      for (int i = 0; i < rail_n(r); i++) begin
        if (m_on2[rail_p(r, i)]) begin
          any = 1'b1;
          if (m_need2[rail_p(r, i)] > top) top = m_need2[rail_p(r, i)];
        end
      end
      if (r == TB_SOC && m_ion2) begin
        any = 1'b1;
        if (int'(io_vid) > top) top = int'(io_vid);
      end
      if (m_sleep_tgt) n_tgt[r] = int'(sleep_vid[r]);
      else if (any) n_tgt[r] = top;
      else n_tgt[r] = int'(floor_vid[r]);
      // Retention VID above every other rule
      if (m_ret2[r] && int'(ret_vid[r]) > n_tgt[r]) n_tgt[r] = int'(ret_vid[r]);
    end

    // Readiness, from the engine registers of this cycle
    for (int p = 0; p < N_PLL; p++) begin
      int r;
      r = rail_of_pll(p);
      n_ready[p] = m_en[p] && pll_lock_s[p] && !m_upd[p] && !m_lost[p] && m_known[r] &&
          (safe_vid(r) >= m_need[p]);
    end
    for (int r = 0; r < N_RAIL; r++) begin
      n_ret_ok[r] = m_known[r] && (safe_vid(r) >= int'(ret_vid[r]));
    end

    // Engines
    run         = m_age >= 3;
    any_to_rail = 1'b0;
    any_to_pll  = 1'b0;
    for (int p = 0; p < N_PLL; p++) begin
      n_en[p]   = m_en[p];
      n_upd[p]  = m_upd[p];
      n_lost[p] = m_lost[p];
      n_freq[p] = m_en[p] ? m_freq[p] : m_word2[p];
      n_need[p] = m_need[p];
    end
    for (int r = 0; r < N_RAIL; r++) begin
      int   lim;
      logic expire;
      logic ack;
      logic lock;
      int   cp;
      n_st[r]    = m_st[r];
      n_vid[r]   = m_vid[r];
      n_rvid[r]  = m_rvid[r];
      n_req[r]   = m_req[r];
      n_sync[r]  = m_sync[r];
      n_known[r] = m_known[r];
      n_cur[r]   = m_cur[r];
      n_turn[r]  = m_turn[r];
      lim        = (m_st[r] == M_RAIL_REQ || m_st[r] == M_RAIL_REL) ? int'(to_rail) : int'(to_pll);
      expire     = (lim != 0) && (m_k[r] >= 16 * lim);
      ack        = rail_ack_s[r];
      cp         = rail_p(r, m_cur[r]);
      lock       = pll_lock_s[cp];
      case (m_st[r])
        M_IDLE: begin
          if (run) begin
            logic any_en;
            logic up;
            logic down;
            logic dsafe;
            int   pick;
            any_en = 1'b0;
            dsafe  = !(r == TB_SOC && io_now && int'(io_vid) > m_tgt[r]);
            pick   = -1;
            // A PLL that can be enabled comes first, lowest of the rail first
            for (int i = 0; i < rail_n(r); i++) begin
              int p;
              p = rail_p(r, i);
              if (pick < 0 && !pkg_sleep && m_need2[p] <= m_vid[r] && !m_en[p] && !pll_lock_s[p]
                  && m_known[r] && m_freq[p] == m_word2[p] && m_on2[p])
                pick = i;
            end
            for (int j = 0; j < rail_n(r); j++) begin
              int   i;
              int   p;
              logic el;
              i = (m_turn[r] + j) % rail_n(r);
              p = rail_p(r, i);
              if (m_en[p]) any_en = 1'b1;
              if (on_now[p] && m_en[p] && m_need[p] > m_tgt[r]) dsafe = 1'b0;
              el = !pkg_sleep && (m_need2[p] <= m_vid[r])
                && ((!m_en[p] && !pll_lock_s[p] && m_known[r] && m_freq[p] == m_word2[p]
                     && m_on2[p])
                 || (m_en[p] && pll_lock_s[p] && (m_lost[p] || m_freq[p] != m_word2[p])));
              if (el && pick < 0) pick = i;
            end
            up   = (m_tgt[r] > m_vid[r]) || (!m_sync[r] && m_tgt[r] == m_vid[r]);
            down = m_tgt[r] < m_vid[r];
            if (pkg_sleep && any_en) begin
              for (int i = 0; i < rail_n(r); i++) n_en[rail_p(r, i)] = 1'b0;
            end else if (up || (pick < 0 && down && dsafe)) begin
              if (ack) begin
                n_st[r] = M_RAIL_REL;
              end else begin
                n_req[r]  = 1'b1;
                n_rvid[r] = m_tgt[r];
                n_st[r]   = M_RAIL_REQ;
              end
            end else if (pick >= 0) begin
              int p;
              p         = rail_p(r, pick);
              n_cur[r]  = pick;
              n_turn[r] = (pick + 1) % rail_n(r);
              if (m_en[p]) begin
                n_upd[p]  = 1'b1;
                n_freq[p] = m_word2[p];
                n_need[p] = (m_need2[p] > m_need[p]) ? m_need2[p] : m_need[p];
                n_st[r]   = M_PLL_ACK;
              end else begin
                n_en[p] = 1'b1;
                n_st[r] = M_EN_LOCK;
              end
            end
          end
        end
        M_RAIL_REQ: begin
          if (ack) begin
            n_req[r]   = 1'b0;
            n_vid[r]   = m_rvid[r];
            n_sync[r]  = 1'b1;
            n_known[r] = 1'b1;
            n_st[r]    = M_RAIL_REL;
          end else if (expire) begin
            n_req[r]    = 1'b0;
            n_vid[r]    = safe_vid(r);
            n_sync[r]   = 1'b0;
            any_to_rail = 1'b1;
            n_st[r]     = M_RAIL_REL;
          end
        end
        M_RAIL_REL: begin
          if (!ack && (m_sync[r] || m_lows[r] >= 2)) begin
            n_st[r] = M_IDLE;
          end else if (expire) begin
            any_to_rail = 1'b1;
            n_st[r]     = M_IDLE;
          end
        end
        M_PLL_ACK: begin
          if (!lock) begin
            n_st[r] = M_PLL_LOCK;
          end else if (expire) begin
            n_upd[cp]  = 1'b0;
            n_lost[cp] = 1'b1;
            any_to_pll = 1'b1;
            n_st[r]    = M_IDLE;
          end
        end
        M_PLL_LOCK: begin
          if (lock) begin
            n_upd[cp]  = 1'b0;
            n_lost[cp] = 1'b0;
            n_st[r]    = M_IDLE;
          end else if (expire) begin
            n_upd[cp]  = 1'b0;
            n_lost[cp] = 1'b1;
            any_to_pll = 1'b1;
            n_st[r]    = M_IDLE;
          end
        end
        default: begin
          if (lock) begin
            n_st[r] = M_IDLE;
          end else if (expire) begin
            any_to_pll = 1'b1;
            n_st[r]    = M_IDLE;
          end
        end
      endcase
    end

    // Recorded need: the need of the PLL's freq in this cycle's table, taken
    // as it is at an enable and at rest, and only as a raise during an update
    // or once lost
    for (int p = 0; p < N_PLL; p++) begin
      if (run && n_en[p]) begin
        int fneed;
        fneed = tb_need(p, m_freq[p]);
        if (!m_en[p] || (!n_upd[p] && !n_lost[p])) n_need[p] = fneed;
        else if (fneed > n_need[p]) n_need[p] = fneed;
      end
    end

    // Event
    if (!m_evt_valid || evt_ack) begin
      m_evt_valid = any_to_rail || any_to_pll;
      if (any_to_rail) m_evt_code = int'(EVT_TO_RAIL);
      else if (any_to_pll) m_evt_code = int'(EVT_TO_PLL);
    end

    // Package sleep reached: request held a cycle, every PLL off and every
    // engine idle and in step with its sleep target
    begin
      logic settled;
      settled = pkg_sleep && m_sleep_d && m_sleep_tgt_d;
      for (int r = 0; r < N_RAIL; r++) begin
        if (!(m_st[r] == M_IDLE && m_sync[r] && m_vid[r] == m_tgt[r])) settled = 1'b0;
      end
      for (int p = 0; p < N_PLL; p++) if (m_en[p]) settled = 1'b0;
      m_sleep_ready = settled;
      m_sleep_d     = pkg_sleep;
      m_sleep_tgt_d = m_sleep_tgt;
    end

    // Commit
    m_io_ready = m_known[TB_SOC] && (safe_vid(TB_SOC) >= int'(io_vid));
    for (int r = 0; r < N_RAIL; r++) begin
      m_k[r]     = (n_st[r] != m_st[r] || m_st[r] == M_IDLE) ? 0 : m_k[r] + 1;
      m_lows[r]  = (m_st[r] == M_RAIL_REL && !rail_ack_s[r]) ? m_lows[r] + 1 : 0;
      m_st[r]    = n_st[r];
      m_vid[r]   = n_vid[r];
      m_rvid[r]  = n_rvid[r];
      m_req[r]   = n_req[r];
      m_sync[r]  = n_sync[r];
      m_known[r] = n_known[r];
      m_cur[r]   = n_cur[r];
      m_turn[r]  = n_turn[r];
      m_tgt[r]   = n_tgt[r];
      m_ret_ok[r] = n_ret_ok[r];
      m_ret2[r]  = m_ret1[r];
      m_ret1[r]  = ret_now[r];
    end
    for (int p = 0; p < N_PLL; p++) begin
      m_en[p]    = n_en[p];
      m_upd[p]   = n_upd[p];
      m_lost[p]  = n_lost[p];
      m_freq[p]  = n_freq[p];
      m_need[p]  = n_need[p];
      m_ready[p] = n_ready[p];
      m_word2[p] = m_word1[p];
      m_need2[p] = n_need2[p];
      m_on2[p]   = m_on1[p];
      m_word1[p] = n_word1[p];
      m_on1[p]   = on_now[p];
    end
    m_ion2 = m_ion1;
    m_ion1 = io_now;
    m_follow = follow;
    m_age = m_age + 1;
  endtask

  always @(posedge clk) begin
    if (!rst_n) model_reset();
    else model_step();
  end

  // ===========================================================================
  // Output comparison and invariants
  // ===========================================================================
  // Checked at the falling edge, after the DUT and the model have moved.
  int cmp_cycles;
  int cmp_fail;
  int inv_fail;

  localparam int K_RAIL_VID = 0;
  localparam int K_RAIL_REQ = 1;
  localparam int K_VID_NOW = 2;
  localparam int K_PLL_FREQ = 3;
  localparam int K_PLL_UPD = 4;
  localparam int K_PLL_EN = 5;
  localparam int K_RELOCK = 6;
  localparam int K_FREQ_NOW = 7;
  localparam int K_READY = 8;
  localparam int K_EVT_VALID = 9;
  localparam int K_EVT_CODE = 10;
  localparam int K_SLEEP_READY = 11;
  localparam int K_RET_VID_OK = 12;

  function automatic string kind_name(input int kind);
    case (kind)
      K_RAIL_VID:  return "o_rail_vid";
      K_RAIL_REQ:  return "o_rail_req";
      K_VID_NOW:   return "o_rail_vid_now";
      K_PLL_FREQ:  return "o_pll_freq";
      K_PLL_UPD:   return "o_pll_update";
      K_PLL_EN:    return "o_pll_en";
      K_RELOCK:    return "o_pll_relock";
      K_FREQ_NOW:  return "o_pll_freq_now";
      K_READY:     return "o_dom_ready";
      K_EVT_VALID: return "o_evt_valid";
      K_EVT_CODE:  return "o_evt_code";
      K_RET_VID_OK: return "o_dom_ret_vid_ok";
      default:     return "o_sleep_ready";
    endcase
  endfunction

  task automatic cmp(input int kind, input int idx, input int expected, input int seen);
    if (expected != seen) begin
      cmp_fail = cmp_fail + 1;
      note_fail(
          $sformatf(
          "model mismatch %s[%0d]: expected 0x%0h seen 0x%0h", kind_name(kind), idx, expected, seen
          ));
    end
  endtask

  // Expected outputs packed like the DUT's, compared whole every cycle and
  // element by element only on a mismatch
  logic [N_RAIL-1:0][ VID_W-1:0] x_rail_vid;
  logic [N_RAIL-1:0]             x_rail_req;
  logic [N_RAIL-1:0][ VID_W-1:0] x_vid_now;
  logic [ N_PLL-1:0][FREQ_W-1:0] x_pll_freq;
  logic [ N_PLL-1:0]             x_pll_upd;
  logic [ N_PLL-1:0]             x_pll_en;
  logic [ N_PLL-1:0][FREQ_W-1:0] x_freq_now;
  logic [ N_DOM-1:0]             x_ready;
  logic [ N_DOM-1:0]             x_ret_ok;
  int                            pll_need_act[N_PLL];

  always @(negedge clk) begin
    if (rst_n) begin
      int fails_before;
      fails_before = cmp_fail;
      for (int r = 0; r < N_RAIL; r++) begin
        x_rail_vid[r] = VID_W'(m_rvid[r]);
        x_rail_req[r] = m_req[r];
        x_vid_now[r]  = VID_W'(m_vid[r]);
      end
      for (int p = 0; p < N_PLL; p++) begin
        x_pll_freq[p] = FREQ_W'(m_freq[p]);
        x_pll_upd[p]  = m_upd[p];
        x_pll_en[p]   = m_en[p];
        x_freq_now[p] = m_en[p] ? FREQ_W'(m_freq[p]) : '0;
      end
      for (int d = 0; d < N_DOM; d++) x_ready[d] = (d == TB_IO) ? m_io_ready : m_ready[pll_of(d)];
      if (x_rail_vid != rail_vid || x_rail_req != rail_req || x_vid_now != rail_vid_now) begin
        for (int r = 0; r < N_RAIL; r++) begin
          cmp(K_RAIL_VID, r, m_rvid[r], int'(rail_vid[r]));
          cmp(K_RAIL_REQ, r, int'(m_req[r]), int'(rail_req[r]));
          cmp(K_VID_NOW, r, m_vid[r], int'(rail_vid_now[r]));
        end
      end
      if (x_pll_freq != pll_freq || x_pll_upd != pll_update || x_pll_en != pll_en
          || x_pll_upd != pll_relock || x_freq_now != pll_freq_now) begin
        for (int p = 0; p < N_PLL; p++) begin
          cmp(K_PLL_FREQ, p, m_freq[p], int'(pll_freq[p]));
          cmp(K_PLL_UPD, p, int'(m_upd[p]), int'(pll_update[p]));
          cmp(K_PLL_EN, p, int'(m_en[p]), int'(pll_en[p]));
          cmp(K_RELOCK, p, int'(m_upd[p]), int'(pll_relock[p]));
          cmp(K_FREQ_NOW, p, int'(x_freq_now[p]), int'(pll_freq_now[p]));
        end
      end
      if (x_ready != dom_ready) begin
        for (int d = 0; d < N_DOM; d++) cmp(K_READY, d, int'(x_ready[d]), int'(dom_ready[d]));
      end
      for (int d = 0; d < N_DOM; d++) x_ret_ok[d] = m_ret_ok[rail_of(d)];
      if (x_ret_ok != ret_vid_ok) begin
        for (int d = 0; d < N_DOM; d++)
          cmp(K_RET_VID_OK, d, int'(x_ret_ok[d]), int'(ret_vid_ok[d]));
      end
      cmp(K_EVT_VALID, 0, int'(m_evt_valid), int'(evt_valid));
      if (m_evt_valid) cmp(K_EVT_CODE, 0, m_evt_code, int'(evt_code));
      cmp(K_SLEEP_READY, 0, int'(m_sleep_ready), int'(sleep_ready));
      cmp_cycles = cmp_cycles + 1;
      if (cmp_fail == fails_before) passed = passed + 1;

      // Rail invariant on the models: regulator voltage against the need of
      // the highest frequency each PLL can be giving
      for (int p = 0; p < N_PLL; p++) pll_need_act[p] = -1;
      for (int d = 0; d < N_DOM; d++) begin
        if (st_clocked(dstate[d])) begin
          int r;
          int p;
          int need;
          r = rail_of(d);
          p = pll_of(d);
          if (d == TB_IO) begin
            need = int'(io_vid);
          end else begin
            if (pll_need_act[p] < 0)
              pll_need_act[p] = (pl_fact[p] > 0) ? tb_need(p, pl_fact[p]) : 0;
            need = pll_need_act[p];
          end
          if (rg_vout[r] < need) begin
            inv_fail = inv_fail + 1;
            note_fail($sformatf(
                      "rail invariant: domain %0d state %0d rail %0d at 0x%0h needs 0x%0h",
                      d,
                      dstate[d],
                      r,
                      rg_vout[r],
                      need
                      ));
          end
        end
      end

      // Retained state on the driver's R path with the switches off, against
      // the regulator voltage
      for (int d = 0; d < N_DOM; d++) begin
        if (ret_held[d] && st_ret_dark(dstate[d])
            && int'(rg_vout[rail_of(d)]) < int'(ret_vid[rail_of(d)])) begin
          inv_fail = inv_fail + 1;
          note_fail($sformatf(
                    "retention invariant: domain %0d state %0d rail at 0x%0h below RET_VID 0x%0h",
                    d,
                    dstate[d],
                    rg_vout[rail_of(d)],
                    ret_vid[rail_of(d)]
                    ));
        end
      end
    end
  end

  // ===========================================================================
  // Pin protocol checks and history
  // ===========================================================================
  localparam int HIST = 64;

  int                            rq_n      [N_RAIL];
  int                            rq_at     [N_RAIL] [HIST];
  int                            rq_vid    [N_RAIL] [HIST];
  int                            ackh_at   [N_RAIL];
  int                            ackl_at   [N_RAIL];
  int                            ackl_first[N_RAIL];
  int                            up_n      [ N_PLL];
  int                            up_at     [ N_PLL] [HIST];
  int                            up_word   [ N_PLL] [HIST];
  int                            upf_at    [ N_PLL];
  int                            en_at     [ N_PLL];
  int                            lockh_at  [ N_PLL];
  int                            ev_n;
  int                            rdy_at    [ N_DOM];
  int                            don_at    [ N_DOM];
  int                            en_n      [ N_PLL];
  int                            ev_at     [  HIST];
  int                            ev_code   [  HIST];

  logic [N_RAIL-1:0]             q_req;
  logic [N_RAIL-1:0][ VID_W-1:0] q_vid;
  logic [N_RAIL-1:0]             q_ack;
  logic [ N_PLL-1:0]             q_upd;
  logic [ N_PLL-1:0]             q_en;
  logic [ N_PLL-1:0][FREQ_W-1:0] q_freq;
  logic [ N_PLL-1:0]             q_lock;
  logic                          q_evt;
  logic                          q_rst;
  logic [ N_DOM-1:0]             q_ready;
  logic [ N_DOM-1:0]             q_don;

  // Highest word the uncore PLL has run at since clear_hist
  int                            unc_peak;

  always @(negedge clk) begin
    if (int'(pll_freq_now[TB_UNCORE]) > unc_peak) unc_peak = int'(pll_freq_now[TB_UNCORE]);
  end

  task automatic clear_hist();
    unc_peak = 0;
    for (int r = 0; r < N_RAIL; r++) begin
      rq_n[r]    = 0;
      ackh_at[r] = -1;
      ackl_at[r] = -1;
      ackl_first[r] = -1;
    end
    for (int p = 0; p < N_PLL; p++) begin
      up_n[p]     = 0;
      upf_at[p]   = -1;
      en_at[p]    = -1;
      lockh_at[p] = -1;
    end
    ev_n = 0;
    for (int d = 0; d < N_DOM; d++) begin
      rdy_at[d] = -1;
      don_at[d] = -1;
    end
    for (int p = 0; p < N_PLL; p++) en_n[p] = 0;
  endtask

  always @(negedge clk) begin
    if (rst_n && q_rst) begin
      for (int r = 0; r < N_RAIL; r++) begin
        if (rail_req[r] && !q_req[r]) begin
          if (q_ack[r])
            note_fail($sformatf("rail %0d request raised with the acknowledge high", r));
          if (rq_n[r] < HIST) begin
            rq_at[r][rq_n[r]]  = cycle;
            rq_vid[r][rq_n[r]] = int'(rail_vid[r]);
          end
          rq_n[r] = rq_n[r] + 1;
        end
        if (rail_req[r] && q_req[r] && rail_vid[r] != q_vid[r])
          note_fail($sformatf("rail %0d VID changed during its request", r));
        if (rail_ack_s[r] && !q_ack[r]) ackh_at[r] = cycle;
        if (!rail_ack_s[r] && q_ack[r]) begin
          ackl_at[r] = cycle;
          if (ackl_first[r] < 0) ackl_first[r] = cycle;
        end
        if (rail_req[r] && (|pll_update))
          if ((pll_update[rail_p(r, 0)]) || (r == TB_SOC && pll_update[TB_NPU]))
            note_fail($sformatf("rail %0d request during a PLL update on it", r));
      end
      for (int p = 0; p < N_PLL; p++) begin
        if (pll_update[p] && !q_upd[p]) begin
          if (!q_lock[p] || !q_en[p]) note_fail($sformatf("PLL %0d update raised unlocked", p));
          if (up_n[p] < HIST) begin
            up_at[p][up_n[p]]   = cycle;
            up_word[p][up_n[p]] = int'(pll_freq[p]);
          end
          up_n[p] = up_n[p] + 1;
        end
        if (!pll_update[p] && q_upd[p]) upf_at[p] = cycle;
        if (pll_update[p] && q_upd[p] && pll_freq[p] != q_freq[p])
          note_fail($sformatf("PLL %0d word changed during its update", p));
        if (pll_en[p] && !q_en[p]) begin
          if (q_lock[p]) note_fail($sformatf("PLL %0d enabled with lock high", p));
          en_at[p] = cycle;
          en_n[p]  = en_n[p] + 1;
        end
        if (pll_lock_s[p] && !q_lock[p]) lockh_at[p] = cycle;
      end
      if (evt_valid && (!q_evt || evt_ack)) begin
        if (ev_n < HIST) begin
          ev_at[ev_n]   = cycle;
          ev_code[ev_n] = int'(evt_code);
        end
        ev_n = ev_n + 1;
      end
    end
    q_req  = rail_req;
    q_vid  = rail_vid;
    q_ack  = rail_ack_s;
    q_upd  = pll_update;
    q_en   = pll_en;
    q_freq = pll_freq;
    q_lock = pll_lock_s;
    q_evt  = evt_valid && !evt_ack;
    q_rst  = rst_n;
    for (int d = 0; d < N_DOM; d++) begin
      if (rst_n && dom_ready[d] && !q_ready[d]) rdy_at[d] = cycle;
      if (rst_n && !st_off(dstate[d]) && !q_don[d]) don_at[d] = cycle;
      q_ready[d] = dom_ready[d];
      q_don[d]   = !st_off(dstate[d]);
    end
  end

  // Event acknowledge: random delay while ack_auto is set
  logic ack_auto;

  always @(posedge clk) begin
    #1;
    if (ack_auto) evt_ack = evt_valid && chance(300);
  end

  // ===========================================================================
  // Test steps
  // ===========================================================================
  task automatic step(input int n);
    repeat (n) @(posedge clk);
    #2;
  endtask

  task automatic set_defaults();
    for (int p = 0; p < N_PLL; p++) begin
      for (int e = 0; e < N_PSTATE; e++) begin
        tbl_freq[p][e] = 'h080 * (e + 1);
        tbl_vid[p][e]  = 'h30 + 8 * e;
      end
      pstate_req[p]  = 3'd4;
      idle_pstate[p] = 3'd0;
      ceiling[p]     = '1;
    end
    idle_en    = '0;
    floor_vid  = {N_RAIL{8'h30}};
    sleep_vid  = {N_RAIL{8'h20}};
    io_vid     = 8'h40;
    llc_follow = 1'b1;
    to_rail    = 16'h1000;
    to_pll     = 16'h0800;
    pkg_sleep  = 1'b0;
    ret_vid    = {N_RAIL{8'h30}};
    dret       = '0;
  endtask

  task automatic set_models(input int slew, input int settle, input int lockc);
    for (int r = 0; r < N_RAIL; r++) begin
      rg_slew[r]   = slew;
      rg_settle[r] = settle;
      rg_drop[r]   = 1;
      rg_noack[r]  = 1'b0;
      rg_hold[r]   = 1'b0;
      rg_late[r]   = 1'b0;
      rg_ack_on[r] = -1;
    end
    for (int p = 0; p < N_PLL; p++) begin
      pl_lockc[p]  = lockc;
      pl_ackd[p]   = 2;
      pl_nolock[p] = 1'b0;
      pl_ignore[p] = 1'b0;
    end
  endtask

  task automatic control_reset(input int cycles);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // Waits until every domain in mask is running, or fails after limit cycles
  task automatic wait_running(input string what, input logic [N_DOM-1:0] mask, input int limit);
    int   n;
    logic all;
    n = 0;
    do begin
      step(1);
      all = 1'b1;
      for (int d = 0; d < N_DOM; d++) if (mask[d] && dstate[d] != SEQ_RUN) all = 1'b0;
      n++;
    end while (!all && n < limit);
    check_true($sformatf("%s: domains running within %0d cycles", what, limit), all);
  endtask

  task automatic wait_off(input string what, input logic [N_DOM-1:0] mask, input int limit);
    int   n;
    logic all;
    n = 0;
    do begin
      step(1);
      all = 1'b1;
      for (int d = 0; d < N_DOM; d++) if (mask[d] && !st_off(dstate[d])) all = 1'b0;
      n++;
    end while (!all && n < limit);
    check_true($sformatf("%s: domains off within %0d cycles", what, limit), all);
  endtask

  logic [N_RAIL-1:0][VID_W-1:0] q_vid_now_s;
  int                           cycle_of_change;

  // Waits until no rail or PLL handshake is open and nothing changed for a while
  task automatic wait_quiet(input string what, input int limit);
    int n;
    int calm;
    n    = 0;
    calm = 0;
    do begin
      step(1);
      if ((|rail_req) || (|pll_update) || (|rail_ack_s) || (|(pll_en & ~pll_lock_s))
          || (rail_vid_now != q_vid_now_s))
        calm = 0;
      else calm++;
      q_vid_now_s = rail_vid_now;
      n++;
    end while (calm < 40 && n < limit);
    check_true($sformatf("%s: handshakes at rest within %0d cycles", what, limit), calm >= 40);
  endtask

  localparam logic [N_DOM-1:0] TB_BOOT = (27'(1) << 21) | (27'(1) << 20) | (27'(1) << 16)
                                       | (27'(1) << 0) | (27'(1) << 26);

  function automatic logic [N_DOM-1:0] cluster_mask(input int c);
    logic [N_DOM-1:0] m;
    m = '0;
    for (int i = 0; i < 4; i++) m[4*c+i] = 1'b1;
    m[16+c] = 1'b1;
    return m;
  endfunction

  // ===========================================================================
  // Directed tests
  // ===========================================================================
  // Boot: every rail first goes to its floor, then CL0 and SOC to the need of
  // P-state 4 (0x50), and only the PLLs of the boot domains are enabled.
  task automatic test_boot();
    $display("test boot");
    set_defaults();
    set_models(2, 4, 40);
    want   = TB_BOOT;
    manual = '0;
    control_reset(3);
    clear_hist();
    wait_running("boot", TB_BOOT, 3000);
    wait_quiet("boot", 3000);
    for (int r = 0; r < N_RAIL; r++) begin
      check($sformatf("boot rail %0d first request VID", r), 'h30, rq_vid[r][0]);
    end
    check("boot rail 0 requests", 2, rq_n[0]);
    check("boot rail 0 second VID", 'h50, rq_vid[0][1]);
    check("boot rail 5 requests", 2, rq_n[5]);
    check("boot rail 5 second VID", 'h50, rq_vid[5][1]);
    for (int r = 1; r < 5; r++) check($sformatf("boot rail %0d requests", r), 1, rq_n[r]);
    check("boot PLL enables, NPU off", 'b0010001, int'(pll_en));
    check("boot PLL 0 word", 'h280, int'(pll_freq_now[0]));
    check("boot PLL 4 word", 'h280, int'(pll_freq_now[4]));
    check("boot PLL 6 word reads 0 while disabled", 0, int'(pll_freq_now[6]));
    check("boot PLL 1 word reads 0 while disabled", 0, int'(pll_freq_now[1]));
    check("boot CL0 VID", 'h50, int'(rail_vid_now[0]));
    check("boot CL1 VID", 'h30, int'(rail_vid_now[1]));
    check("boot SOC VID", 'h50, int'(rail_vid_now[5]));
    check("boot PLL 0 enabled after rail 0 settled", 1, int'(en_at[0] > ackh_at[0]));
    check("boot ready", 1, int'(dom_ready[0] && dom_ready[16] && dom_ready[20] && dom_ready[26]));
    check("boot not ready", 0, int'(dom_ready[4] || dom_ready[22]));
  endtask

  // A raise goes rail first, then PLL; a drop goes PLL first, then rail
  task automatic test_pstate_order();
    $display("test P-state order");
    clear_hist();
    pstate_req[0]   = 3'd7;
    cycle_of_change = cycle;
    wait_quiet("raise", 3000);
    check("raise: one rail request", 1, rq_n[0]);
    check("raise: rail VID", 'h68, rq_vid[0][0]);
    check("raise: one update", 1, up_n[0]);
    check("raise: update word", 'h400, up_word[0][0]);
    check("raise: request at t+4", cycle_of_change + 4, rq_at[0][0]);
    check("raise: update two cycles after the acknowledge fell", ackl_at[0] + 2, up_at[0][0]);
    check("raise: final word", 'h400, int'(pll_freq_now[0]));
    check("raise: uncore follows", 'h400, int'(pll_freq_now[4]));

    clear_hist();
    pstate_req[0]   = 3'd1;
    cycle_of_change = cycle;
    wait_quiet("drop", 3000);
    check("drop: one update", 1, up_n[0]);
    check("drop: update word", 'h100, up_word[0][0]);
    check("drop: update at t+3", cycle_of_change + 3, up_at[0][0]);
    check("drop: one rail request", 1, rq_n[0]);
    check("drop: rail VID", 'h38, rq_vid[0][0]);
    check("drop: rail request two cycles after the relock", lockh_at[0] + 2, rq_at[0][0]);
    check("drop: uncore back at its own word", 'h280, int'(pll_freq_now[4]));
    pstate_req[0] = 3'd4;
    wait_quiet("back", 3000);
  endtask

  // Ready drops while a PLL relocks, and the relock output covers the update
  task automatic test_relock_ready();
    int low_cycles;
    int relock_cycles;
    int upd_cycles;
    $display("test relock readiness");
    clear_hist();
    pstate_req[0] = 3'd3;
    low_cycles    = 0;
    relock_cycles = 0;
    upd_cycles    = 0;
    for (int i = 0; i < 400; i++) begin
      step(1);
      if (pll_update[0]) upd_cycles++;
      if (pll_relock[0]) relock_cycles++;
      if (!dom_ready[0]) low_cycles++;
    end
    check("relock: one update", 1, up_n[0]);
    check("relock: relock covers the update", upd_cycles, relock_cycles);
    check("relock: readiness low for the update", upd_cycles, low_cycles);
    check_true("relock: the update took the lock time", upd_cycles > 40);
    pstate_req[0] = 3'd4;
    wait_quiet("relock back", 3000);
  endtask

  // DR1: clock-gated domains keep the PLL at its P-state, a wake from clock
  // gate needs no relock, and the idle P-state is taken once every domain is
  // off or past its wait.
  task automatic test_idle_vote();
    int relocks0;
    logic [N_DOM-1:0] m1;
    $display("test idle vote");
    m1             = cluster_mask(1);
    idle_en[1]     = 1'b1;
    idle_pstate[1] = 3'd0;
    want[4]        = 1'b1;
    want[17]       = 1'b1;
    wait_running("cluster 1", (27'(1) << 4) | (27'(1) << 17), 3000);
    wait_quiet("cluster 1 up", 3000);
    check("cluster 1 at P-state 4", 'h280, int'(pll_freq_now[1]));

    // Clock gated and waiting: no relock
    manual[4]  = 1'b1;
    manual[17] = 1'b1;
    dman[4]    = SEQ_N_WAIT;
    dman[17]   = SEQ_N_WAIT;
    relocks0   = pl_relocks[1];
    clear_hist();
    step(300);
    check("clock gated: no update", 0, up_n[1]);
    check("clock gated: rail unchanged", 0, rq_n[1]);

    // Wake from clock gate: clock on at once, no readiness wait
    dman[4] = SEQ_A_UNWIND;
    step(1);
    dman[4] = SEQ_RUN;
    step(50);
    check("wake from clock gate: no relock", relocks0, pl_relocks[1]);

    // Core off and L2 flushing: idle P-state, relock paused flush
    clear_hist();
    dman[4] = SEQ_OFF;
    dman[17] = SEQ_N_FLUSH;
    cycle_of_change = cycle;
    wait_quiet("idle vote", 3000);
    check("idle vote: one update", 1, up_n[1]);
    check("idle vote: idle word", 'h080, up_word[1][0]);
    check("idle vote: rail lowered to the idle need", 'h30, int'(rail_vid_now[1]));
    check("idle vote: rail after the update", 1, int'(rq_n[1] == 1 && rq_at[1][0] > upf_at[1]));

    // Everything off, then a power-gated wake: rail up before the word
    clear_hist();
    dman[17] = SEQ_OFF;
    step(20);
    manual[4]  = 1'b0;
    manual[17] = 1'b0;
    want[4]    = 1'b1;
    want[17]   = 1'b1;
    wait_running("cluster 1 wake", (27'(1) << 4) | (27'(1) << 17), 3000);
    wait_quiet("cluster 1 wake", 3000);
    check("wake: rail request to 0x50", 'h50, rq_vid[1][0]);
    check("wake: update to 0x280", 'h280, up_word[1][0]);
    check("wake: update after the rail", 1, int'(up_at[1][0] > ackh_at[1]));
    idle_en[1] = 1'b0;
    want[4]    = 1'b0;
    want[17]   = 1'b0;
    wait_off("cluster 1 down", m1, 3000);
    wait_quiet("cluster 1 down", 3000);
    check("cluster 1 off: rail at its floor", 'h30, int'(rail_vid_now[1]));
  endtask

  // LLC follow, ceiling and the need lookup
  // Back to the reset uncore table in a safe order: park the uncore on
  // entry 0 (at word park_word), restore the entries it does not use, move it
  // to entry 1, restore entry 0
  task automatic restore_uncore_table(input int park_word);
    llc_follow    = 1'b0;
    pstate_req[4] = 3'd0;
    wait_quiet("park", 3000);
    check("park: uncore at entry 0", park_word, int'(pll_freq_now[4]));
    for (int e = 1; e < N_PSTATE; e++) begin
      tbl_freq[4][e] = 'h080 * (e + 1);
      tbl_vid[4][e]  = 'h30 + 8 * e;
    end
    pstate_req[4] = 3'd1;
    wait_quiet("entry 1", 3000);
    tbl_freq[4][0] = 'h080;
    tbl_vid[4][0]  = 'h30;
  endtask

  task automatic test_follow_lookup();
    $display("test follow and lookup");
    clear_hist();
    pstate_req[0] = 3'd7;
    wait_quiet("follow", 3000);
    check("follow: uncore at the cluster word", 'h400, int'(pll_freq_now[4]));
    check("follow: SOC at the need of 0x400", 'h68, int'(rail_vid_now[5]));

    ceiling[4] = 12'h2C0;
    wait_quiet("uncore ceiling", 3000);
    check("ceiling: uncore word", 'h2C0, int'(pll_freq_now[4]));
    check("ceiling: SOC at entry 5", 'h58, int'(rail_vid_now[5]));

    llc_follow = 1'b0;
    ceiling[4] = '1;
    wait_quiet("no follow", 3000);
    check("no follow: uncore at its own word", 'h280, int'(pll_freq_now[4]));
    check("no follow: SOC back at 0x50", 'h50, int'(rail_vid_now[5]));
    llc_follow = 1'b1;

    // Cluster ceiling between entries rounds the need up
    ceiling[0] = 12'h1C0;
    wait_quiet("cluster ceiling", 3000);
    check("ceiling: cluster word", 'h1C0, int'(pll_freq_now[0]));
    check("ceiling: CL0 at entry 3", 'h48, int'(rail_vid_now[0]));
    check("ceiling: uncore keeps its own higher word", 'h280, int'(pll_freq_now[4]));
    ceiling[0] = '1;
    wait_quiet("cluster ceiling off", 3000);

    // Cluster word above every uncore entry: the follow word stops at the
    // top uncore word. The new table only lowers the need of the running word.
    for (int e = 0; e < N_PSTATE; e++) begin
      tbl_freq[4][e] = 'h040 * (e + 1);
      tbl_vid[4][e]  = 'h28 + 4 * e;
    end
    wait_quiet("no entry", 3000);
    check("no entry: uncore at the top uncore word", 'h200, int'(pll_freq_now[4]));
    check("no entry: SOC at the top uncore VID", 'h44, int'(rail_vid_now[5]));
    tbl_vid[4][7] = 'h3C;
    wait_quiet("no entry, top lowered", 3000);
    check("no entry: SOC held at IO_VID", 'h40, int'(rail_vid_now[5]));

    restore_uncore_table('h040);
    pstate_req[4]  = 3'd4;
    llc_follow     = 1'b1;
    pstate_req[0]  = 3'd4;
    wait_quiet("restore", 3000);
    check("restore: uncore at 0x280", 'h280, int'(pll_freq_now[4]));
    check("restore: SOC at 0x50", 'h50, int'(rail_vid_now[5]));

    // Non-monotonic table on cluster 0: the first qualifying entry decides
    tbl_freq[0][0] = 'h300;
    tbl_vid[0][0]  = 'h44;
    pstate_req[0]  = 3'd1;
    wait_quiet("non-monotonic", 3000);
    check("non-monotonic: word of entry 1", 'h100, int'(pll_freq_now[0]));
    check("non-monotonic: need of entry 0", 'h44, int'(rail_vid_now[0]));
    tbl_freq[0][0] = 'h080;
    tbl_vid[0][0]  = 'h30;
    wait_quiet("non-monotonic restored", 3000);
    check("non-monotonic restored: need of entry 1", 'h38, int'(rail_vid_now[0]));
    pstate_req[0] = 3'd4;
    wait_quiet("restore", 3000);

    // Lowering the VID of the entry in use lets the rail follow without a
    // relock; the old VID is restored after moving off the entry
    clear_hist();
    tbl_vid[0][4] = 'h48;
    wait_quiet("lower VID in use", 3000);
    check("lower VID in use: no relock", 0, up_n[0]);
    check("lower VID in use: rail follows", 'h48, int'(rail_vid_now[0]));
    pstate_req[0] = 3'd3;
    wait_quiet("move off", 3000);
    tbl_vid[0][4] = 'h50;
    pstate_req[0] = 3'd4;
    wait_quiet("restore", 3000);
    check("restored VID: rail raised", 'h50, int'(rail_vid_now[0]));
  endtask

  // Uncore table below the cluster tables: entry e at word 0x060 x (e + 1)
  // and VID 0x30 + 5e, so the top uncore entry is word 0x300 at VID 0x53.
  // Cores, L2 and the LLC and fabric of the boot set run, the NPU is off.
  task automatic test_follow_clamp();
    $display("test follow limited to the uncore table");
    for (int e = 0; e < N_PSTATE; e++) begin
      tbl_freq[4][e] = 'h060 * (e + 1);
      tbl_vid[4][e]  = 'h30 + 5 * e;
    end
    wait_quiet("small uncore table", 3000);
    check("small uncore table: uncore keeps the cluster word", 'h280, int'(pll_freq_now[4]));
    check("small uncore table: SOC at entry 6", 'h4E, int'(rail_vid_now[5]));

    // P-state 7 everywhere: cluster 0 at 0x400, uncore at its top word
    clear_hist();
    for (int p = 0; p < N_PLL; p++) pstate_req[p] = 3'd7;
    wait_quiet("P-state 7", 3000);
    check("P-state 7: cluster 0 word", 'h400, int'(pll_freq_now[0]));
    check("P-state 7: CL0 at the cluster top VID", 'h68, int'(rail_vid_now[0]));
    check("P-state 7: uncore at the top uncore word", 'h300, int'(pll_freq_now[4]));
    check("P-state 7: uncore never above the top uncore word", 'h300, unc_peak);
    check("P-state 7: SOC at the top uncore VID", 'h53, int'(rail_vid_now[5]));

    // Own request at entry 7, follow off: the same word
    llc_follow = 1'b0;
    wait_quiet("P-state 7, no follow", 3000);
    check("no follow: uncore at its own top word", 'h300, int'(pll_freq_now[4]));
    llc_follow = 1'b1;

    // Cluster word below the top uncore word is followed as it is
    clear_hist();
    pstate_req[4] = 3'd2;
    pstate_req[0] = 3'd4;
    wait_quiet("cluster below the top", 3000);
    check("cluster below the top: uncore at the cluster word", 'h280, int'(pll_freq_now[4]));
    check("cluster below the top: SOC at entry 6", 'h4E, int'(rail_vid_now[5]));
    pstate_req[0] = 3'd7;
    wait_quiet("cluster back at P-state 7", 3000);
    check("cluster at P-state 7 again: uncore at the top word", 'h300, int'(pll_freq_now[4]));
    check("cluster at P-state 7 again: uncore never above the top", 'h300, unc_peak);

    // Ceiling below the limit
    ceiling[4] = 12'h200;
    wait_quiet("uncore ceiling", 3000);
    check("ceiling: uncore word", 'h200, int'(pll_freq_now[4]));
    check("ceiling: SOC at entry 5", 'h49, int'(rail_vid_now[5]));
    ceiling[4] = '1;

    restore_uncore_table('h060);
    for (int p = 0; p < N_PLL; p++) pstate_req[p] = 3'd4;
    llc_follow = 1'b1;
    wait_quiet("restore", 3000);
    check("restore: uncore at 0x280", 'h280, int'(pll_freq_now[4]));
    check("restore: SOC at 0x50", 'h50, int'(rail_vid_now[5]));
    check("restore: CL0 at 0x50", 'h50, int'(rail_vid_now[0]));
  endtask

  // Floors, package sleep and the return from it
  task automatic test_floor_sleep();
    logic [N_DOM-1:0] all;
    logic [N_PLL-1:0] en_before;
    $display("test floor and package sleep");
    all       = '1;
    en_before = pll_en;
    want      = '0;
    wait_off("all off", all, 4000);
    wait_quiet("all off", 4000);
    for (int r = 0; r < N_RAIL; r++) begin
      check($sformatf("all off: rail %0d at floor", r), 'h30, int'(rail_vid_now[r]));
    end
    floor_vid[2] = 8'h28;
    wait_quiet("floor", 3000);
    check("floor follows", 'h28, int'(rail_vid_now[2]));
    check("domains off: PLLs stay enabled", int'(en_before), int'(pll_en));

    clear_hist();
    pkg_sleep = 1'b1;
    step(2);
    check("sleep: PLLs disabled at once", 0, int'(pll_en));
    wait_quiet("sleep", 3000);
    for (int r = 0; r < N_RAIL; r++) begin
      check($sformatf("sleep: rail %0d at sleep VID", r), 'h20, int'(rail_vid_now[r]));
    end
    check("sleep: no domain ready", 0, int'(|dom_ready));
    check("sleep: sleep reached reported", 1, int'(sleep_ready));
    pkg_sleep = 1'b0;
    wait_quiet("sleep exit", 3000);
    check("sleep exit: rail 2 at its floor", 'h28, int'(rail_vid_now[2]));
    check("sleep exit: PLLs off below their need", 0, int'(pll_en));
    floor_vid[2] = 8'h30;
    want         = TB_BOOT;
    wait_running("after sleep", TB_BOOT, 4000);
    wait_quiet("after sleep", 3000);
  endtask

  // Package sleep with every domain off, then the domains of wmask woken
  // while the request is still high, so that stage 3 goes from the sleep
  // VIDs straight to the needs of the woken domains
  task automatic sleep_then_wake(input string what, input logic [N_DOM-1:0] wmask);
    want = '0;
    wait_off(what, '1, 4000);
    wait_quiet(what, 3000);
    pkg_sleep = 1'b1;
    wait_quiet(what, 3000);
    check_true($sformatf("%s: sleep reached", what), sleep_ready);
    clear_hist();
    want = wmask;
    step(8);
    pkg_sleep = 1'b0;
  endtask

  // Only a PLL with a domain not off is enabled: after reset, after a
  // package sleep, and for a domain in FAULT. A PLL that becomes needed
  // later is enabled by the normal steps.
  task automatic test_needed_pll();
    logic [N_DOM-1:0] uncore_doms;
    logic [N_DOM-1:0] gpu_doms;
    int               t_on;
    $display("test PLL enabled only when needed");
    uncore_doms = (27'(1) << 20) | (27'(1) << 21);
    gpu_doms    = (27'(1) << 22) | (27'(1) << 23) | (27'(1) << 24);

    // Two uncore updates leave the SOC turn at the NPU PLL
    pstate_req[TB_UNCORE] = 3'd5;
    wait_quiet("uncore up", 3000);
    pstate_req[TB_UNCORE] = 3'd4;
    wait_quiet("uncore back", 3000);
    check("needed: NPU PLL disabled although SOC supports its word", 0, int'(pll_en[TB_NPU]));

    // Fabric and LLC wake after a sleep: one raise, then the uncore enable
    // at once, and the NPU PLL stays off
    sleep_then_wake("uncore wake", uncore_doms);
    wait_running("uncore wake", uncore_doms, 3000);
    wait_quiet("uncore wake", 3000);
    check("uncore wake: one SOC request", 1, rq_n[TB_SOC]);
    check("uncore wake: SOC raised to the uncore need", 'h50, rq_vid[TB_SOC][0]);
    check("uncore wake: uncore enabled two cycles after the acknowledge fell",
          ackl_first[TB_SOC] + 2, en_at[TB_UNCORE]);
    check("uncore wake: fabric ready one cycle after the uncore lock", lockh_at[TB_UNCORE] + 1,
          rdy_at[21]);
    check("uncore wake: NPU PLL never enabled", 0, en_n[TB_NPU]);
    check("uncore wake: only the uncore PLL enabled", 'b0010000, int'(pll_en));

    // The NPU wakes later at a P-state above the SOC VID: rail first, then
    // its enable
    clear_hist();
    pstate_req[TB_NPU] = 3'd6;
    step(10);
    want[25] = 1'b1;
    wait_running("NPU wake", 27'(1) << 25, 3000);
    wait_quiet("NPU wake", 3000);
    t_on = don_at[25];
    check("NPU wake: SOC request in t + 4", t_on + 4, rq_at[TB_SOC][0]);
    check("NPU wake: SOC raised to the NPU need", 'h60, rq_vid[TB_SOC][0]);
    check("NPU wake: NPU enabled two cycles after the acknowledge fell", ackl_first[TB_SOC] + 2,
          en_at[TB_NPU]);
    check("NPU wake: NPU word", 'h380, int'(pll_freq_now[TB_NPU]));
    check("NPU wake: NPU ready one cycle after its lock", lockh_at[TB_NPU] + 1, rdy_at[25]);
    check("NPU wake: no uncore step", 0, up_n[TB_UNCORE] + en_n[TB_UNCORE]);

    // The NPU off and on again at a word the rail supports: it stays
    // enabled, so no step at all
    clear_hist();
    want[25] = 1'b0;
    wait_off("NPU off", 27'(1) << 25, 3000);
    wait_quiet("NPU off", 3000);
    check("NPU off: PLL stays enabled", 1, int'(pll_en[TB_NPU]));
    want[25] = 1'b1;
    wait_running("NPU again", 27'(1) << 25, 3000);
    check("NPU again: no enable", 0, en_n[TB_NPU]);
    want[25] = 1'b0;
    pstate_req[TB_NPU] = 3'd4;
    wait_off("NPU off", 27'(1) << 25, 3000);
    wait_quiet("NPU off", 3000);

    // Disabled NPU woken at a word the rail supports: enable in t + 3
    sleep_then_wake("uncore wake 2", uncore_doms);
    wait_running("uncore wake 2", uncore_doms, 3000);
    wait_quiet("uncore wake 2", 3000);
    check("uncore wake 2: NPU PLL disabled", 0, int'(pll_en[TB_NPU]));
    clear_hist();
    want[25] = 1'b1;
    wait_running("NPU wake 2", 27'(1) << 25, 3000);
    wait_quiet("NPU wake 2", 3000);
    check("NPU wake 2: enable in t + 3", don_at[25] + 3, en_at[TB_NPU]);
    check("NPU wake 2: no SOC request", 0, rq_n[TB_SOC]);

    // Fabric, LLC and NPU woken together: one raise to the larger need,
    // then one enable after the other
    pstate_req[TB_NPU] = 3'd5;
    sleep_then_wake("SOC wake", uncore_doms | (27'(1) << 25));
    wait_running("SOC wake", uncore_doms | (27'(1) << 25), 3000);
    wait_quiet("SOC wake", 3000);
    check("SOC wake: one SOC request", 1, rq_n[TB_SOC]);
    check("SOC wake: SOC raised to the NPU need", 'h58, rq_vid[TB_SOC][0]);
    check("SOC wake: each PLL enabled once", 2, en_n[TB_UNCORE] + en_n[TB_NPU]);
    check("SOC wake: uncore first, two cycles after the acknowledge fell", ackl_first[TB_SOC] + 2,
          en_at[TB_UNCORE]);
    check("SOC wake: NPU two cycles after the uncore lock", lockh_at[TB_UNCORE] + 2,
          en_at[TB_NPU]);
    check("SOC wake: fabric ready one cycle after the uncore lock", lockh_at[TB_UNCORE] + 1,
          rdy_at[21]);
    want[25] = 1'b0;
    pstate_req[TB_NPU] = 3'd4;
    wait_off("NPU off", 27'(1) << 25, 3000);
    wait_quiet("NPU off", 3000);

    // GPU at P-state 0, whose word the GFX floor supports. FAULT counts as
    // off, and the first domain that leaves it enables the PLL.
    clear_hist();
    pstate_req[TB_GPU] = 3'd0;
    manual[22] = 1'b1;
    dman[22]   = SEQ_FAULT;
    step(100);
    check("GPU in FAULT: PLL disabled", 0, en_n[TB_GPU]);
    manual[22] = 1'b0;
    want[22]   = 1'b1;
    wait_running("GPU wake", 27'(1) << 22, 3000);
    wait_quiet("GPU wake", 3000);
    check("GPU wake: enable in t + 3", don_at[22] + 3, en_at[TB_GPU]);
    check("GPU wake: no GFX request", 0, rq_n[4]);
    check("GPU wake: ready one cycle after the lock", lockh_at[TB_GPU] + 1, rdy_at[22]);
    want[22]           = 1'b0;
    pstate_req[TB_GPU] = 3'd4;
    wait_off("GPU off", gpu_doms, 3000);

    want = TB_BOOT;
    wait_running("needed done", TB_BOOT, 4000);
    wait_quiet("needed done", 3000);
  endtask

  // Timeouts of regulators and PLLs, with the event held until taken
  task automatic test_timeouts();
    $display("test timeouts");
    ack_auto   = 1'b0;
    evt_ack    = 1'b0;
    to_rail    = 16'd2;
    to_pll     = 16'd4;
    hold_limit = 200;

    // Regulator never acknowledges
    clear_hist();
    rg_noack[2] = 1'b1;
    want[8]     = 1'b1;
    want[18]    = 1'b1;
    step(200);
    check_true("rail timeout: requests repeated", rq_n[2] >= 2);
    check("rail timeout: event at request + 33", rq_at[2][0] + 33, ev_at[0]);
    check("rail timeout: code", int'(EVT_TO_RAIL), ev_code[0]);
    check("rail timeout: retry after three acknowledge lows", rq_at[2][0] + 37, rq_at[2][1]);
    check("rail timeout: one event held", 1, ev_n);
    check("rail timeout: event still pending", 1, int'(evt_valid));
    check("rail timeout: domain not ready", 0, int'(dom_ready[8]));
    @(posedge clk);
    #1;
    evt_ack = 1'b1;
    @(posedge clk);
    #1;
    evt_ack = 1'b0;
    step(100);
    check_true("rail timeout: next event after the acknowledge", ev_n >= 2);
    rg_noack[2] = 1'b0;
    ack_auto    = 1'b1;
    holds       = 0;
    hold_limit  = 4000;
    step(60);
    wait_running("rail recovered", (27'(1) << 8) | (27'(1) << 18), 4000);
    wait_quiet("rail recovered", 3000);
    to_rail  = 16'h1000;

    // PLL ignores its update
    ack_auto = 1'b0;
    step(10);
    clear_hist();
    pl_ignore[2]  = 1'b1;
    pstate_req[2] = 3'd2;
    step(200);
    check_true("PLL timeout: update tried", up_n[2] >= 2);
    check("PLL timeout: event at update + 65", up_at[2][0] + 65, ev_at[0]);
    check("PLL timeout: code", int'(EVT_TO_PLL), ev_code[0]);
    check("PLL timeout: retried at once", up_at[2][0] + 66, up_at[2][1]);
    check("PLL timeout: domains not ready", 0, int'(dom_ready[8]));
    pl_ignore[2] = 1'b0;
    ack_auto     = 1'b1;
    wait_quiet("PLL recovered", 3000);
    check("PLL recovered: word", 'h180, int'(pll_freq_now[2]));
    check("PLL recovered: rail lowered", 'h40, int'(rail_vid_now[2]));
    check("PLL recovered: ready", 1, int'(dom_ready[8]));

    // PLL never relocks after dropping its lock
    ack_auto = 1'b0;
    step(10);
    clear_hist();
    pl_nolock[2]  = 1'b1;
    pstate_req[2] = 3'd4;
    step(200);
    check("relock timeout: one update", 1, up_n[2]);
    check("relock timeout: code", int'(EVT_TO_PLL), ev_code[0]);
    check("relock timeout: update dropped", 0, int'(pll_update[2]));
    check("relock timeout: not ready", 0, int'(dom_ready[8]));
    pl_nolock[2] = 1'b0;
    ack_auto     = 1'b1;
    wait_quiet("relock recovered", 3000);
    check("relock recovered: retried once lock returned", 2, up_n[2]);
    check("relock recovered: ready", 1, int'(dom_ready[8]));

    // Regulator holds its acknowledge high after a request
    ack_auto = 1'b0;
    to_rail  = 16'd2;
    step(10);
    clear_hist();
    rg_hold[2]    = 1'b1;
    pstate_req[2] = 3'd5;
    step(150);
    check("ack held: one request", 1, rq_n[2]);
    check("ack held: code", int'(EVT_TO_RAIL), ev_code[0]);
    check("ack held: event 32 cycles after the acknowledge", ackh_at[2] + 1 + 33, ev_at[0]);
    check("ack held: PLL moved once the handshake ended", 'h300, int'(pll_freq_now[2]));
    pstate_req[2] = 3'd4;
    step(200);
    check("ack held: PLL lowered", 'h280, int'(pll_freq_now[2]));
    check("ack held: rail not lowered", 'h58, int'(rail_vid_now[2]));
    check("ack held: no new request", 1, rq_n[2]);
    rg_hold[2] = 1'b0;
    ack_auto   = 1'b1;
    wait_quiet("ack released", 3000);
    check("ack released: rail lowered", 'h50, int'(rail_vid_now[2]));
    to_rail  = 16'h1000;

    // PLL that never locks after its enable
    want[8]  = 1'b0;
    want[18] = 1'b0;
    wait_off("cluster 2 off", cluster_mask(2), 4000);
    wait_quiet("cluster 2 off", 3000);
    ack_auto = 1'b0;
    step(10);
    clear_hist();
    pkg_sleep = 1'b1;
    want      = '0;
    wait_off("all off", '1, 4000);
    wait_quiet("sleep", 3000);
    pl_nolock[3] = 1'b1;
    pkg_sleep    = 1'b0;
    want[12]     = 1'b1;
    want[19]     = 1'b1;
    step(400);
    check("lock timeout: PLL 3 enabled", 1, int'(pll_en[3]));
    check("lock timeout: event", int'(EVT_TO_PLL), ev_code[0]);
    check("lock timeout: event at enable + 65", en_at[3] + 65, ev_at[0]);
    check("lock timeout: not ready", 0, int'(dom_ready[12]));
    pl_nolock[3] = 1'b0;
    ack_auto     = 1'b1;
    want         = TB_BOOT | (27'(1) << 12) | (27'(1) << 19);
    wait_running("lock recovered", (27'(1) << 12) | (27'(1) << 19) | TB_BOOT, 4000);
    want[12] = 1'b0;
    want[19] = 1'b0;
    wait_off("cluster 3 off", cluster_mask(3), 4000);
    to_rail = 16'h1000;
    to_pll  = 16'h0800;
    wait_quiet("timeouts done", 3000);
  endtask

  // Acknowledge raised in the last cycle of a request that times out. It
  // reaches the DUT two cycles into RAIL_REL and must not be taken for the
  // retry, which asks for a higher VID.
  task automatic test_ack_race();
    int   t_req;
    int   t_last;
    int   vid_before;
    logic held;
    $display("test acknowledge race at a regulator timeout");
    set_models(0, 4, 40);
    to_rail = 16'd3;
    clear_hist();
    vid_before  = int'(rail_vid_now[2]);
    rg_noack[2] = 1'b1;
    want[8]     = 1'b1;
    want[18]    = 1'b1;
    for (int n = 0; n < 200 && rq_n[2] == 0; n++) step(1);
    check("ack race: first request", 1, rq_n[2]);
    t_req = rq_at[2][0];
    t_last = t_req + 16 * 3;
    rg_ack_on[2] = t_last;

    // Raise the P-state so the retry asks for more than the first request
    while (cycle < t_last - 12) step(1);
    pstate_req[2] = 3'd6;

    // Settled VID held and domain not ready until a real acknowledge
    held = 1'b1;
    while (cycle < t_last + 60) begin
      step(1);
      if (int'(rail_vid_now[2]) != vid_before || dom_ready[8]) held = 1'b0;
    end
    check("ack race: late acknowledge seen", 1, int'(ackh_at[2] == t_last + 3));
    check_true("ack race: request retried", rq_n[2] >= 2);
    check("ack race: retry four cycles after the acknowledge fell", ackl_first[2] + 4, rq_at[2][1]);
    check("ack race: retry at the need of P-state 6", 'h60, rq_vid[2][1]);
    check("ack race: settled VID kept without an acknowledge", 1, int'(held));

    // Regulator answers again
    rg_noack[2]  = 1'b0;
    rg_ack_on[2] = -1;
    wait_running("ack race recovered", (27'(1) << 8) | (27'(1) << 18), 4000);
    wait_quiet("ack race recovered", 3000);
    check("ack race: rail at the need of P-state 6", 'h60, int'(rail_vid_now[2]));
    want[8]       = 1'b0;
    want[18]      = 1'b0;
    pstate_req[2] = 3'd4;
    wait_off("cluster 2 off", cluster_mask(2), 4000);
    wait_quiet("ack race done", 3000);
    to_rail = 16'h1000;
    set_models(2, 4, 40);
  endtask

  // Control reset in the middle of handshakes: an acknowledge left high by
  // the cut request is never taken for a new one
  task automatic test_reset_mid();
    int t_rst;
    $display("test control reset in mid-handshake");
    set_models(3, 10, 60);
    rg_drop[0] = 30;
    rg_late[0] = 1'b1;
    clear_hist();
    pstate_req[0] = 3'd6;
    do step(1); while (!rg_ack_pin[0]);
    control_reset(2);
    t_rst = cycle;
    clear_hist();
    step(2);
    check("reset: outputs off", 0, int'((|rail_req) || (|pll_en) || (|pll_update) || (|dom_ready)));
    wait_running("after reset", TB_BOOT, 6000);
    wait_quiet("after reset", 6000);
    check_true("reset: stale acknowledge seen after the reset", ackl_first[0] > t_rst);
    check_true("reset: rail 0 requested after the stale acknowledge fell",
               rq_n[0] >= 1 && rq_at[0][0] > ackl_first[0]);
    check("reset: CL0 at the need of P-state 6", 'h60, int'(rail_vid_now[0]));
    check("reset: PLL 0 word", 'h380, int'(pll_freq_now[0]));

    // Reset in the middle of a PLL update
    rg_late[0]    = 1'b0;
    rg_drop[0]    = 1;
    pstate_req[0] = 3'd4;
    do step(1); while (!pll_update[0]);
    step(10);
    control_reset(2);
    clear_hist();
    wait_running("after reset in update", TB_BOOT, 6000);
    wait_quiet("after reset in update", 6000);
    check("reset in update: PLL 0 at 0x280", 'h280, int'(pll_freq_now[0]));
    check_true("reset in update: enabled after its lock fell", en_at[0] > 0);
    set_models(2, 4, 40);
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================
  int wake_block[N_PLL];

  task automatic random_traffic(input int cycles, input int rate);
    int n_reset;
    int n_sleep;
    int n_word;
    $display("test random traffic %0d cycles", cycles);
    ack_auto    = 1'b1;
    fault_on    = 1'b1;
    ret_path_on = 1'b1;
    hold_limit  = 3000;
    holds      = 0;
    n_reset     = 0;
    n_sleep     = 0;
    n_word      = 0;
    ret_entries = 0;
    for (int p = 0; p < N_PLL; p++) wake_block[p] = 0;
    for (int i = 0; i < cycles; i++) begin
      @(posedge clk);
      #1;
      for (int p = 0; p < N_PLL; p++) if (wake_block[p] > 0) wake_block[p]--;

      // Domain wants
      if (chance(rate)) begin
        int d;
        d = range(0, N_DOM - 1);
        if (d == TB_IO || pll_of(d) < 0 || wake_block[pll_of(d)] == 0) want[d] = !want[d];
      end
      if (chance(rate / 4)) begin
        int c;
        c = range(0, 3);
        if (wake_block[c] == 0) begin
          for (int k = 0; k < 4; k++) want[4*c+k] = chance(512);
          want[16+c] = (|want[4*c+:4]) || chance(300);
        end
      end

      // Firmware settings
      if (chance(rate / 2)) pstate_req[range(0, N_PLL-1)] = PSTATE_W'(range(0, 7));
      if (chance(rate / 8)) begin
        int p;
        p              = range(0, N_PLL - 1);
        idle_en[p]     = chance(600);
        idle_pstate[p] = PSTATE_W'(range(0, 3));
      end
      if (chance(rate / 8)) begin
        int p;
        p = range(0, N_PLL - 1);
        ceiling[p] = chance(500) ? '1 : FREQ_W'(range(12'h060, 12'h420));
      end
      if (chance(rate / 16)) llc_follow = !llc_follow;
      if (chance(rate / 16)) floor_vid[range(0, N_RAIL-1)] = VID_W'(range(8'h24, 8'h40));
      if (chance(rate / 16)) sleep_vid[range(0, N_RAIL-1)] = VID_W'(range(8'h18, 8'h30));

      // RET_VID: lowered at any time, raised only while no domain of the rail
      // retains
      if (chance(rate / 16)) begin
        int   r;
        logic busy;
        r    = range(0, N_RAIL - 1);
        busy = 1'b0;
        for (int d = 0; d < N_DOM; d++) begin
          if (rail_of(d) == r && (dret_in[d] || dstate[d] == SEQ_N_RETAIN)) busy = 1'b1;
        end
        if (!busy) ret_vid[r] = VID_W'(range(8'h28, 8'h58));
        else if (ret_vid[r] > 8'h28) ret_vid[r] = ret_vid[r] - 8'd1;
      end

      // IO_VID: lowered at any time, raised only while the I/O domain is off
      if (chance(rate / 16)) begin
        if (st_off(dstate[TB_IO]) && !want[TB_IO]) io_vid = VID_W'(range(8'h30, 8'h58));
        else if (io_vid > 8'h30) io_vid = io_vid - 8'd1;
      end

      // Table writes that never raise a running need: lower a VID or raise a
      // word within the monotonic order; any write while the PLL's domains
      // are off, with their wakes held back for a few cycles
      if (chance(rate / 8)) begin
        int   p;
        int   e;
        logic all_off;
        p = range(0, N_PLL - 1);
        e = range(0, N_PSTATE - 1);
        all_off = 1'b1;
        for (int d = 0; d < N_DOM; d++) begin
          if (pll_of(d) == p && (!st_off(dstate[d]) || want[d])) all_off = 1'b0;
        end
        if (all_off) begin
          tbl_vid[p][e] = ((e == 0) ? 'h28 : tbl_vid[p][e-1]) + range(0, 10);
          if (e < N_PSTATE - 1 && tbl_vid[p][e] > tbl_vid[p][e+1]) tbl_vid[p][e] = tbl_vid[p][e+1];
          wake_block[p] = 8;
        end else if (chance(512)) begin
          if (tbl_vid[p][e] > ((e == 0) ? 'h20 : tbl_vid[p][e-1]))
            tbl_vid[p][e] = tbl_vid[p][e] - 1;
        end else begin
          if (e < N_PSTATE - 1 && tbl_freq[p][e] + 8 < tbl_freq[p][e+1])
            tbl_freq[p][e] = tbl_freq[p][e] + 8;
        end
      end

      // Words rewritten while the PLL's domains are off, which can leave an
      // idle PLL at a word whose need has risen
      if (chance(rate / 2)) begin
        int   p;
        int   e;
        int   lo;
        int   hi;
        logic all_off;
        p = range(0, N_PLL - 1);
        e = range(0, N_PSTATE - 1);
        all_off = 1'b1;
        for (int d = 0; d < N_DOM; d++) begin
          if (pll_of(d) == p && (!st_off(dstate[d]) || want[d])) all_off = 1'b0;
        end
        lo = (e == 0) ? 'h020 : tbl_freq[p][e-1];
        hi = (e == N_PSTATE - 1) ? 'h800 : tbl_freq[p][e+1];
        if (all_off && hi - lo >= 2) begin
          tbl_freq[p][e] = range(lo + 1, hi - 1);
          wake_block[p]  = 8;
          n_word++;
        end
      end

      // Model speeds
      if (chance(rate / 8)) begin
        int r;
        r = range(0, N_RAIL - 1);
        rg_slew[r] = range(1, 4);
        rg_settle[r] = range(0, 8);
        rg_drop[r] = range(1, 4);
      end
      if (chance(rate / 8)) begin
        int p;
        p = range(0, N_PLL - 1);
        pl_lockc[p] = range(1, 80);
        pl_ackd[p] = range(1, 4);
      end

      // Occasional control reset in mid-traffic
      if (chance(1)) begin
        n_reset++;
        control_reset(range(1, 3));
      end

      // Occasional package sleep once every domain is off
      if (chance(1) && chance(256)) begin
        logic [N_DOM-1:0] all;
        logic [N_DOM-1:0] keep;
        all  = '1;
        keep = want;
        want = '0;
        wait_off("random sleep", all, 6000);
        pkg_sleep = 1'b1;
        step(range(20, 400));
        pkg_sleep = 1'b0;
        want      = keep;
        n_sleep++;
      end
    end
    $display("random traffic: %0d resets, %0d package sleeps, %0d held exits", n_reset, n_sleep,
             holds);
    $display("random traffic: %0d R entries, %0d word writes with the PLL's domains off",
             ret_entries, n_word);
    check("random traffic: no exit held for readiness", 0, holds);
    check_true("random traffic: R entries made", ret_entries > 0);
    check_true("random traffic: table words written", n_word > 0);

    // Every domain still reaches running afterwards
    want = '1;
    for (int p = 0; p < N_PLL; p++) pstate_req[p] = PSTATE_W'(range(0, 7));
    wait_running("random traffic end", '1, 6000);
    wait_quiet("random traffic end", 6000);
    want = TB_BOOT;
    hold_limit = 4000;
    fault_on = 1'b0;
    ret_path_on = 1'b0;
  endtask

  // Retention: a retained domain holds its rail at RET_VID or above, and a
  // down domain counts as off for its PLL and for the idle vote
  task automatic set_retained(input logic [N_DOM-1:0] mask, input logic [4:0] state,
                              input logic ret);
    for (int d = 0; d < N_DOM; d++) begin
      if (mask[d]) begin
        manual[d] = 1'b1;
        dman[d]   = state;
        dret[d]   = ret;
      end
    end
  endtask

  task automatic release_manual(input logic [N_DOM-1:0] mask);
    for (int d = 0; d < N_DOM; d++) begin
      if (mask[d]) begin
        want[d]   = 1'b0;
        dman[d]   = SEQ_OFF;
        dret[d]   = 1'b0;
      end
    end
    step(2);
    for (int d = 0; d < N_DOM; d++) if (mask[d]) manual[d] = 1'b0;
  endtask

  task automatic test_retention();
    logic [N_DOM-1:0] m1;
    logic [N_DOM-1:0] m2;
    logic [N_DOM-1:0] core4_l2;
    int               t_ret;
    $display("test retention");
    m1       = cluster_mask(1);
    m2       = cluster_mask(2);
    core4_l2 = (27'(1) << 4) | (27'(1) << 17);

    // From a package sleep every PLL is disabled
    sleep_then_wake("retention", TB_BOOT);
    wait_running("retention boot", TB_BOOT, 4000);
    wait_quiet("retention boot", 3000);

    // Cluster 2 retained: its rail rises to RET_VID, its PLL stays disabled
    clear_hist();
    ret_vid[2] = 8'h38;
    set_retained(m2, SEQ_RET, 1'b1);
    t_ret = cycle;
    wait_quiet("cluster 2 retained", 3000);
    check("retained: rail 2 request in t + 4", t_ret + 4, rq_at[2][0]);
    check("retained: rail 2 requested at RET_VID", 'h38, rq_vid[2][0]);
    check("retained: rail 2 at RET_VID", 'h38, int'(rail_vid_now[2]));
    check("retained: cluster 2 PLL never enabled", 0, en_n[2]);
    check("retained: cluster 2 not ready", 0, int'(dom_ready[18]));

    // A RET_VID below the floor leaves the floor
    ret_vid[2] = 8'h28;
    wait_quiet("RET_VID below floor", 3000);
    check("RET_VID below floor: rail 2 at its floor", 'h30, int'(rail_vid_now[2]));
    ret_vid[2] = 8'h38;
    wait_quiet("RET_VID raised", 3000);
    check("RET_VID raised: rail 2 at RET_VID", 'h38, int'(rail_vid_now[2]));

    // Retention above the sleep VID
    want = '0;
    wait_off("retention sleep", ~m2, 4000);
    wait_quiet("retention sleep", 3000);
    pkg_sleep = 1'b1;
    wait_quiet("retention sleep", 3000);
    check("sleep: rail 2 held at RET_VID", 'h38, int'(rail_vid_now[2]));
    check("sleep: rail 1 at its sleep VID", 'h20, int'(rail_vid_now[1]));
    check("sleep: sleep reached with rail 2 at RET_VID", 1, int'(sleep_ready));
    pkg_sleep = 1'b0;
    want      = TB_BOOT;
    wait_running("retention wake", TB_BOOT, 4000);
    wait_quiet("retention wake", 3000);

    // Release of the retained state: back to the floor
    clear_hist();
    release_manual(m2);
    t_ret = cycle - 2;
    wait_quiet("cluster 2 released", 3000);
    check("released: rail 2 request in t + 4", t_ret + 4, rq_at[2][0]);
    check("released: rail 2 at its floor", 'h30, int'(rail_vid_now[2]));
    ret_vid[2] = 8'h30;

    // RET_VID above the need of a running cluster
    clear_hist();
    ret_vid[0] = 8'h58;
    set_retained(27'(1) << 1, SEQ_RET, 1'b1);
    wait_quiet("core 1 retained", 3000);
    check("core 1 retained: rail 0 at RET_VID above the need", 'h58, int'(rail_vid_now[0]));
    check("core 1 retained: core 0 still ready", 1, int'(dom_ready[0]));
    ret_vid[0] = 8'h30;
    wait_quiet("core 1 retained, RET_VID low", 3000);
    check("core 1 retained, RET_VID low: rail 0 at the need", 'h50, int'(rail_vid_now[0]));
    release_manual(27'(1) << 1);
    wait_quiet("core 1 released", 3000);

    // Idle vote: a retained core and an L2 in its retain step vote idle
    idle_en[1]     = 1'b1;
    idle_pstate[1] = 3'd0;
    floor_vid[1]   = 8'h34;
    ret_vid[1]     = 8'h2C;
    want[4]        = 1'b1;
    want[17]       = 1'b1;
    wait_running("cluster 1", core4_l2, 3000);
    wait_quiet("cluster 1 up", 3000);
    check("cluster 1 at P-state 4", 'h280, int'(pll_freq_now[1]));
    clear_hist();
    set_retained(27'(1) << 4, SEQ_RET, 1'b1);
    set_retained(27'(1) << 17, SEQ_N_WAIT, 1'b0);
    step(300);
    check("core retained, L2 waiting: no update", 0, up_n[1]);
    set_retained(27'(1) << 17, SEQ_N_RETAIN, 1'b0);
    wait_quiet("L2 retaining", 3000);
    check("L2 retaining: one update", 1, up_n[1]);
    check("L2 retaining: idle word", 'h080, up_word[1][0]);
    check("L2 retaining: rail at the idle need", 'h30, int'(rail_vid_now[1]));

    // Cluster retained: the PLL is not on, so the floor applies
    set_retained(27'(1) << 17, SEQ_RET, 1'b1);
    wait_quiet("cluster 1 retained", 3000);
    check("cluster 1 retained: rail 1 at its floor", 'h34, int'(rail_vid_now[1]));
    ret_vid[1] = 8'h3C;
    wait_quiet("cluster 1 RET_VID", 3000);
    check("cluster 1 retained: rail 1 at RET_VID", 'h3C, int'(rail_vid_now[1]));
    check("cluster 1 retained: PLL stays enabled", 1, int'(pll_en[1]));

    release_manual(m1);
    idle_en[1]   = 1'b0;
    floor_vid[1] = 8'h30;
    ret_vid[1]   = 8'h30;
    wait_quiet("cluster 1 released", 3000);
    check("cluster 1 released: rail 1 at its floor", 'h30, int'(rail_vid_now[1]));
  endtask

  // P-state table of PLL 1 rewritten while cluster 1 is off and PLL 1 idles
  // at the old entry 0 word, then core 4 and L2 1 woken. The running word
  // needs more in the new table than the target word, so the PLL must move
  // to the target word before its domains are ready. Readiness is checked
  // against the highest word the PLL model can be giving.
  task automatic reset_table(input int p);
    for (int e = 0; e < N_PSTATE; e++) begin
      tbl_freq[p][e] = 'h080 * (e + 1);
      tbl_vid[p][e]  = 'h30 + 8 * e;
    end
  endtask

  task automatic test_table_write_wake();
    logic [N_DOM-1:0] m1;
    logic [N_DOM-1:0] core4_l2;
    int               run_need;
    int               target_need;
    int               first_ready;
    int               low_ready;
    int               n;
    $display("test table write, then wake");
    m1       = cluster_mask(1);
    core4_l2 = (27'(1) << 4) | (27'(1) << 17);

    // Cluster 1 up once, then off with PLL 1 left enabled at entry 0
    want = want & ~m1;
    wait_off("table write setup", m1, 3000);
    reset_table(1);
    ceiling[1]    = '1;
    idle_en[1]    = 1'b0;
    pstate_req[1] = 3'd4;
    want          = want | m1;
    wait_running("table write cluster 1", m1, 3000);
    wait_quiet("table write cluster 1", 3000);
    want = want & ~m1;
    wait_off("table write cluster 1 off", m1, 3000);
    pstate_req[1] = 3'd0;
    wait_quiet("table write PLL 1 idle", 3000);
    check("table write: PLL 1 enabled", 1, int'(pll_en[1]));
    check("table write: PLL 1 at the old entry 0 word", 'h080, int'(pll_freq[1]));
    check("table write: rail 1 at its floor", 'h30, int'(rail_vid_now[1]));

    // New table, words and VIDs rising with the entry, written one entry at a
    // time from entry 0 as register writes arrive
    tbl_freq[1][0] = 'h040;
    tbl_vid[1][0]  = 'h40;
    for (int e = 1; e < N_PSTATE; e++) begin
      step(4);
      tbl_freq[1][e] = 'h100 + 'h20 * (e - 1);
      tbl_vid[1][e]  = 'h60 + e;
    end
    step(50);
    run_need    = tb_need(1, int'(pll_freq[1]));
    target_need = tb_need(1, tbl_freq[1][0]);
    check("table write: running word needs 0x61", 'h61, run_need);
    check("table write: target word needs 0x40", 'h40, target_need);

    // Wake, with readiness watched against the running word's need
    clear_hist();
    want        = want | core4_l2;
    first_ready = -1;
    low_ready   = 0;
    n           = 0;
    do begin
      step(1);
      n++;
      if (dom_ready[4] || dom_ready[17]) begin
        if (first_ready < 0) first_ready = cycle;
        if (int'(rail_vid_now[1]) < tb_need(1, pl_fact[1]) || rg_vout[1] < tb_need(1, pl_fact[1]))
          low_ready++;
      end
    end while (!(dstate[4] == SEQ_RUN && dstate[17] == SEQ_RUN) && n < 3000);
    wait_quiet("table write wake", 3000);
    check("table write: no readiness below the running word's need", 0, low_ready);
    check("table write: one rail request", 1, rq_n[1]);
    check("table write: rail raised to the target word's need", target_need, rq_vid[1][0]);
    check("table write: one update", 1, up_n[1]);
    check("table write: update to the target word", tbl_freq[1][0], up_word[1][0]);
    check("table write: update after the rail", 1, int'(up_at[1][0] > ackh_at[1]));
    check("table write: first readiness two cycles after the relock", lockh_at[1] + 2,
          first_ready);
    check("table write: rail at the target word's need", target_need, int'(rail_vid_now[1]));

    // Reset table again, written with the cluster off
    want = want & ~m1;
    wait_off("table write restore", m1, 3000);
    reset_table(1);
    wait_quiet("table write restore", 3000);
  endtask

  // A core of cluster 1 starts its retain step on a rail below RET_VID. The
  // target is raised from the retain step on, and o_dom_ret_vid_ok rises two
  // cycles after the regulator acknowledge, as readiness does.
  task automatic test_retain_vid();
    logic [N_DOM-1:0] run_set;
    logic [N_DOM-1:0] core5;
    int               t_retain;
    int               first_ok;
    int               fell_at;
    int               rose_at;
    int               high_low;
    int               n;
    $display("test retain step and RET_VID reached");
    core5   = 27'(1) << 5;
    run_set = (27'(1) << 4) | core5 | (27'(1) << 17);

    // Cluster 1 at entry 0 on the reset table
    pstate_req[1] = 3'd0;
    want          = want | run_set;
    wait_running("retain cluster 1", run_set, 3000);
    wait_quiet("retain cluster 1", 3000);
    check("retain: rail 1 at the need of entry 0", tb_need(1, tbl_freq[1][0]),
          int'(rail_vid_now[1]));
    ret_vid[1] = 8'h40;
    step(2);
    check("retain: bit low with the rail below RET_VID", 0, int'(ret_vid_ok[5]));
    check("retain: bit of core 0 high with rail 0 above RET_VID", 1, int'(ret_vid_ok[0]));

    // Retain step: request in t + 4, bit two cycles after the acknowledge
    clear_hist();
    set_retained(core5, SEQ_N_RETAIN, 1'b0);
    t_retain = cycle + 1;
    first_ok = -1;
    high_low = 0;
    n        = 0;
    do begin
      step(1);
      n++;
      if (ret_vid_ok[5] && first_ok < 0) first_ok = cycle;
      if (ret_vid_ok[5] && rg_vout[1] < 'h40) high_low++;
    end while (first_ok < 0 && n < 3000);
    check("retain: rail request in t + 4", t_retain + 4, rq_at[1][0]);
    check("retain: request at RET_VID", 'h40, rq_vid[1][0]);
    check("retain: bit two cycles after the acknowledge", ackh_at[1] + 2, first_ok);
    check("retain: bit never high below RET_VID", 0, high_low);

    // Retained, then RET_VID raised: the bit falls in the next cycle
    dman[5] = SEQ_N_ISO;
    dret[5] = 1'b1;
    step(2);
    dman[5] = SEQ_RET;
    wait_quiet("retained", 3000);
    check("retained: rail 1 at RET_VID", 'h40, int'(rail_vid_now[1]));
    check("retained: bit high", 1, int'(ret_vid_ok[5]));
    ret_vid[1] = 8'h48;
    step(1);
    check("RET_VID raised: bit low in the next cycle", 0, int'(ret_vid_ok[5]));
    wait_quiet("RET_VID raised", 3000);
    check("RET_VID raised: rail 1 at the new RET_VID", 'h48, int'(rail_vid_now[1]));
    check("RET_VID raised: bit high again", 1, int'(ret_vid_ok[5]));
    release_manual(core5);
    ret_vid[1] = 8'h30;
    wait_quiet("retain released", 3000);
    check("retain released: rail 1 back at the need", tb_need(1, tbl_freq[1][0]),
          int'(rail_vid_now[1]));

    // Retain step that starts as the rail is being lowered below RET_VID
    pstate_req[1] = 3'd4;
    wait_quiet("retain lowering setup", 3000);
    ret_vid[1] = 8'h40;
    step(4);
    check("lowering: bit high with the rail above RET_VID", 1, int'(ret_vid_ok[5]));
    clear_hist();
    pstate_req[1] = 3'd0;
    fell_at       = -1;
    rose_at       = -1;
    high_low      = 0;
    n             = 0;
    do begin
      step(1);
      n++;
      if (rq_n[1] > 0 && !manual[5]) set_retained(core5, SEQ_N_RETAIN, 1'b0);
      if (!ret_vid_ok[5] && fell_at < 0) fell_at = cycle;
      if (ret_vid_ok[5] && fell_at >= 0 && rose_at < 0) rose_at = cycle;
      if (ret_vid_ok[5] && rg_vout[1] < 'h40) high_low++;
    end while (rose_at < 0 && n < 3000);
    wait_quiet("lowering", 3000);
    check("lowering: first request to the old target", tb_need(1, tbl_freq[1][0]), rq_vid[1][0]);
    check("lowering: second request to RET_VID", 'h40, rq_vid[1][1]);
    check("lowering: bit low the cycle after the lowering request", rq_at[1][0] + 1, fell_at);
    check("lowering: bit two cycles after the second acknowledge", ackh_at[1] + 2, rose_at);
    check("lowering: bit never high below RET_VID", 0, high_low);
    release_manual(core5);
    ret_vid[1]    = 8'h30;
    pstate_req[1] = 3'd4;
    want          = want & ~run_set;
    wait_off("retain end", run_set, 3000);
    wait_quiet("retain end", 3000);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    rng        = 32'h1234_5678;
    rst_n      = 1'b0;
    cycle      = 0;
    passed     = 0;
    failed     = 0;
    cmp_cycles = 0;
    cmp_fail   = 0;
    inv_fail   = 0;
    ack_auto   = 1'b1;
    evt_ack    = 1'b0;
    fault_on   = 1'b0;
    ret_path_on = 1'b0;
    ret_entries = 0;
    hold_limit = 4000;
    holds      = 0;
    want       = '0;
    manual     = '0;
    por        = 1'b1;
    for (int d = 0; d < N_DOM; d++) begin
      dman[d]     = SEQ_OFF;
      dwell[d]    = 0;
      clk_wait[d] = 0;
    end
    cycle_of_change = 0;
    set_defaults();
    set_models(2, 4, 40);
    clear_hist();
    repeat (3) @(posedge clk);
    #1;
    por = 1'b0;

    test_boot();
    cycle_of_change = cycle;
    test_pstate_order();
    test_relock_ready();
    test_idle_vote();
    test_follow_lookup();
    test_follow_clamp();
    test_floor_sleep();
    test_needed_pll();
    test_timeouts();
    test_ack_race();
    test_reset_mid();
    test_retention();
    test_table_write_wake();
    test_retain_vid();
    // Icarus runs about a tenth of the random traffic to keep its run short
`ifdef VERILATOR
    random_traffic(60000, 40);
    random_traffic(30000, 120);
`else
    random_traffic(6000, 40);
    random_traffic(3000, 120);
`endif

    $display("model compared on %0d cycles, %0d mismatches, %0d invariant failures", cmp_cycles,
             cmp_fail, inv_fail);
    $display("RESULT tb_dvfs: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
