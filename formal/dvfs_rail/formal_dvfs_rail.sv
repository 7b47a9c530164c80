// =============================================================================
// formal_dvfs_rail.sv : rail engine proof harness with regulator and PLLs
// =============================================================================

module pnc_formal_dvfs_rail
  import pnc_pkg::*;
#(
    parameter int N_RAIL_PLL = 2,
    parameter bit HAS_IO     = 1'b1,
    parameter bit ACK_RACE   = 1'b0,
    parameter int N_ENTRY    = N_PSTATE
) (
    input logic i_clk,
    input logic i_rst_n,

    // Firmware and P-state votes
    input logic [N_RAIL_PLL-1:0][FREQ_W-1:0] i_word,
    input logic [     VID_W-1:0]             i_floor,
    input logic [     VID_W-1:0]             i_sleep_vid,
    input logic                              i_pkg_sleep,
    input logic                              i_other_en,
    input logic [ TIMEOUT_W-1:0]             i_to_rail,
    input logic [ TIMEOUT_W-1:0]             i_to_pll,

    // Domain moves
    input logic [N_RAIL_PLL-1:0][1:0] i_dom_next,
    input logic [N_RAIL_PLL-1:0]      i_other_on,
    input logic [           1:0]      i_io_next,

    // Regulator and PLL behaviour
    input logic [     VID_W-1:0] i_volt_next,
    input logic                  i_ack_next,
    input logic [N_RAIL_PLL-1:0] i_lock_next
);

  typedef enum logic [1:0] {
    D_OFF   = 2'd0,
    D_WAIT  = 2'd1,
    D_CLOCK = 2'd2
  } dom_e;

  // ===========================================================================
  // Constant tables
  // ===========================================================================
  // Registers without reset that hold their initial value, which the
  // solver picks freely
  pstate_t [N_RAIL_PLL-1:0][N_ENTRY-1:0] table_c;
  logic    [     VID_W-1:0]              io_vid_c;

  always_ff @(posedge i_clk) begin
    table_c  <= table_c;
    io_vid_c <= io_vid_c;
  end

  function automatic logic [VID_W-1:0] need_of(input pstate_t [N_ENTRY-1:0] entries,
                                               input logic [FREQ_W-1:0] word);
    need_of = entries[N_ENTRY-1].vid;
    for (int e = N_ENTRY - 1; e >= 0; e--) begin
      if (entries[e].freq >= word) need_of = entries[e].vid;
    end
  endfunction

  function automatic logic [VID_W-1:0] vid_max(input logic [VID_W-1:0] a,
                                               input logic [VID_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // ===========================================================================
  // Reset start
  // ===========================================================================
  logic [1:0] init_r = 2'd3;
  logic       live_r = 1'b0;

  always_ff @(posedge i_clk) begin
    init_r <= (init_r != '0) ? init_r - 2'd1 : '0;
    live_r <= init_r == '0;
  end

  // ===========================================================================
  // Domains: one tracked domain per PLL, others only through i_other_on
  // ===========================================================================
  dom_e [N_RAIL_PLL-1:0] dom_r;
  dom_e                  io_r;
  logic [N_RAIL_PLL-1:0] pll_on;
  logic                  io_on;
  logic [N_RAIL_PLL-1:0] ready_r;
  logic                  io_ready_r;

  for (genvar p = 0; p < N_RAIL_PLL; p++) begin : g_on
    assign pll_on[p] = (dom_r[p] != D_OFF) || i_other_on[p];
  end
  assign io_on = HAS_IO && (io_r != D_OFF);

  // Off to waiting, waiting to clocked only when ready, clocked to anything.
  // A domain that leaves OFF waits at least two cycles, because its segments
  // must be granted and acknowledged before X_SEG can end.
  function automatic dom_e dom_step(input dom_e now, input logic [1:0] pick, input logic ready,
                                    input logic fresh);
    case (now)
      D_OFF:   return (pick[0]) ? D_WAIT : D_OFF;
      D_WAIT:  return (pick[0] && ready && !fresh) ? D_CLOCK : D_WAIT;
      default: return (pick == 2'd0) ? D_OFF : (pick == 2'd1) ? D_WAIT : D_CLOCK;
    endcase
  endfunction

  logic [N_RAIL_PLL-1:0] fresh_r;
  logic                  io_fresh_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dom_r      <= {N_RAIL_PLL{D_OFF}};
      io_r       <= D_OFF;
      fresh_r    <= '0;
      io_fresh_r <= 1'b0;
    end else begin
      for (int p = 0; p < N_RAIL_PLL; p++) begin
        dom_r[p]   <= dom_step(dom_r[p], i_dom_next[p], ready_r[p], fresh_r[p]);
        fresh_r[p] <= dom_r[p] == D_OFF;
      end
      io_r       <= HAS_IO ? dom_step(io_r, i_io_next, io_ready_r, io_fresh_r) : D_OFF;
      io_fresh_r <= io_r == D_OFF;
    end
  end

  // ===========================================================================
  // Selection pipeline of pnc_dvfs for this rail
  // ===========================================================================
  logic [N_RAIL_PLL-1:0][FREQ_W-1:0] word2_r;
  logic [N_RAIL_PLL-1:0][ VID_W-1:0] need2_r;
  logic [N_RAIL_PLL-1:0]             on1_r;
  logic [N_RAIL_PLL-1:0]             on2_r;
  logic                              io_on1_r;
  logic                              io_on2_r;
  logic [     VID_W-1:0]             target3_r;
  logic [           2:0]             valid_r;
  logic [N_RAIL_PLL-1:0][FREQ_W-1:0] word1_r;
  logic [N_RAIL_PLL-1:0]             pll_en;
  logic [N_RAIL_PLL-1:0][FREQ_W-1:0] pll_freq;
  logic [N_RAIL_PLL-1:0][ VID_W-1:0] freq_need;
  logic [     VID_W-1:0]             target;
  logic                              any_on;

  always_comb begin
    logic [VID_W-1:0] top;
    top    = '0;
    any_on = 1'b0;
    for (int p = 0; p < N_RAIL_PLL; p++) begin
      if (on2_r[p]) begin
        any_on = 1'b1;
        top    = vid_max(top, need2_r[p]);
      end
    end
    if (io_on2_r) begin
      any_on = 1'b1;
      top    = vid_max(top, io_vid_c);
    end
    if (i_pkg_sleep && (pll_en == '0) && !i_other_en) begin
      target = i_sleep_vid;
    end else if (any_on) begin
      target = top;
    end else begin
      target = i_floor;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word1_r   <= '0;
      word2_r   <= '0;
      need2_r   <= '0;
      on1_r     <= '0;
      on2_r     <= '0;
      io_on1_r  <= 1'b0;
      io_on2_r  <= 1'b0;
      target3_r <= '0;
      valid_r   <= '0;
    end else begin
      word1_r <= i_word;
      for (int p = 0; p < N_RAIL_PLL; p++) begin
        need2_r[p] <= need_of(table_c[p], word1_r[p]);
      end
      word2_r   <= word1_r;
      on1_r     <= pll_on;
      on2_r     <= on1_r;
      io_on1_r  <= io_on;
      io_on2_r  <= io_on1_r;
      target3_r <= target;
      valid_r   <= {valid_r[1:0], 1'b1};
    end
  end

  // ===========================================================================
  // Unit
  // ===========================================================================
  for (genvar p = 0; p < N_RAIL_PLL; p++) begin : g_freq_need
    assign freq_need[p] = need_of(table_c[p], pll_freq[p]);
  end

  logic [     VID_W-1:0]             rail_vid;
  logic                              rail_req;
  logic                              ack_r;
  logic [N_RAIL_PLL-1:0]             pll_update;
  logic [N_RAIL_PLL-1:0]             lock_r;
  logic                              known;
  logic [     VID_W-1:0]             vid_safe;
  logic [     VID_W-1:0]             vid_now;
  logic [N_RAIL_PLL-1:0][ VID_W-1:0] need_rec;
  logic [N_RAIL_PLL-1:0]             pll_ok;
  logic                              settled;
  logic                              to_rail;
  logic                              to_pll;

  pnc_dvfs_rail #(
      .N_RAIL_PLL(N_RAIL_PLL)
  ) u_rail (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_run       (valid_r[2]),
      .i_target    (target3_r),
      .i_word      (word2_r),
      .i_need      (need2_r),
      .i_freq_need (freq_need),
      .i_on        (on2_r),
      .i_live_on   (pll_on),
      .i_io_on     (io_on),
      .i_io_vid    (io_vid_c),
      .i_pkg_sleep (i_pkg_sleep),
      .i_to_rail   (i_to_rail),
      .i_to_pll    (i_to_pll),
      .o_rail_vid  (rail_vid),
      .o_rail_req  (rail_req),
      .i_rail_ack  (ack_r),
      .o_pll_freq  (pll_freq),
      .o_pll_update(pll_update),
      .o_pll_en    (pll_en),
      .i_pll_lock  (lock_r),
      .o_known     (known),
      .o_vid_safe  (vid_safe),
      .o_vid_now   (vid_now),
      .o_need      (need_rec),
      .o_pll_ok    (pll_ok),
      .o_settled   (settled),
      .o_to_rail   (to_rail),
      .o_to_pll    (to_pll)
  );

  // Readiness as pnc_dvfs registers it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r    <= '0;
      io_ready_r <= 1'b0;
    end else begin
      for (int p = 0; p < N_RAIL_PLL; p++) begin
        ready_r[p] <= pll_ok[p] && known && (vid_safe >= need_rec[p]);
      end
      io_ready_r <= known && (vid_safe >= io_vid_c);
    end
  end

  // ===========================================================================
  // Regulator: latches the VID at the request's rise, moves monotonically
  // towards it and acknowledges a request that is still high once there.
  // Its acknowledge reaches the unit through two synchronizer flops.
  // ===========================================================================
  logic [VID_W-1:0] volt_r;
  logic [VID_W-1:0] latched_r;
  logic             req_r1;
  logic             reg_ack_r;
  logic             ack_s1_r;
  logic             volt_ok;

  assign volt_ok = (latched_r >= volt_r) ? (i_volt_next >= volt_r && i_volt_next <= latched_r)
                                         : (i_volt_next <= volt_r && i_volt_next >= latched_r);

  always_ff @(posedge i_clk) begin
    req_r1    <= rail_req;
    volt_r    <= i_volt_next;
    reg_ack_r <= i_ack_next;
    ack_s1_r  <= reg_ack_r;
    ack_r     <= ack_s1_r;
    if (rail_req && !req_r1) begin
      latched_r <= rail_vid;
    end
  end

  // ===========================================================================
  // PLLs: lock only while enabled, and run at the new word once the lock has
  // fallen and risen again in an update
  // ===========================================================================
  logic [N_RAIL_PLL-1:0]            en_r1;
  logic [N_RAIL_PLL-1:0]            upd_r1;
  logic [N_RAIL_PLL-1:0]            lock_fell_r;
  logic [N_RAIL_PLL-1:0][VID_W-1:0] clock_need_r;
  logic [N_RAIL_PLL-1:0][VID_W-1:0] clock_need;

  // Highest need among the words each PLL may be running at
  always_comb begin
    for (int p = 0; p < N_RAIL_PLL; p++) begin
      logic [VID_W-1:0] new_need;
      new_need = need_of(table_c[p], pll_freq[p]);
      if (!pll_en[p]) begin
        clock_need[p] = '0;
      end else if (!en_r1[p]) begin
        clock_need[p] = new_need;
      end else if (pll_update[p] && lock_fell_r[p] && lock_r[p]) begin
        clock_need[p] = new_need;
      end else if (pll_update[p]) begin
        clock_need[p] = vid_max(clock_need_r[p], new_need);
      end else begin
        clock_need[p] = clock_need_r[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    en_r1        <= pll_en;
    upd_r1       <= pll_update;
    lock_r       <= i_lock_next;
    clock_need_r <= clock_need;
    for (int p = 0; p < N_RAIL_PLL; p++) begin
      if (!pll_update[p]) begin
        lock_fell_r[p] <= 1'b0;
      end else if (!lock_r[p]) begin
        lock_fell_r[p] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assumptions
  // ===========================================================================
  logic pkg_sleep_r;

  always_ff @(posedge i_clk) begin
    pkg_sleep_r <= i_pkg_sleep;
  end

  always_comb begin
    if (init_r != '0) begin
      assume (!i_rst_n);
      assume (latched_r == volt_r);
      assume (clock_need_r == '0);
    end

    // Regulator
    assume (volt_ok);
    if (i_ack_next && !reg_ack_r) assume (rail_req && req_r1 && volt_r == latched_r);
    if (!i_ack_next && reg_ack_r) assume (!rail_req);

    // Without ACK_RACE, no regulator timeout expires while an acknowledge
    // is still crossing the synchronizer. The ACK_RACE proof drops that
    // assumption and fixes the other inputs to keep the proof small.
    if (!ACK_RACE) assume (!(to_rail && (i_ack_next || reg_ack_r || ack_s1_r)));
    if (ACK_RACE) begin
      assume (i_dom_next == '0 && i_other_on == '0 && i_io_next == '0 && !i_pkg_sleep);
      assume (i_to_rail == TIMEOUT_W'(1) && i_to_pll == '0 && i_word == '0);
    end

    // PLL lock rises only while enabled
    assume ((i_lock_next & ~lock_r & ~pll_en) == '0);

    // Package sleep starts only with every domain off
    if (live_r && i_pkg_sleep && !pkg_sleep_r) begin
      assume (pll_on == '0 && !io_on);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic [     VID_W-1:0] vid_r1;
  logic [N_RAIL_PLL-1:0] pll_on_r1;
  logic [N_RAIL_PLL-1:0] on2_r1;
  logic                  io_on_r1;

  always_ff @(posedge i_clk) begin
    vid_r1    <= vid_now;
    pll_on_r1 <= pll_on;
    on2_r1    <= on2_r;
    io_on_r1  <= io_on;
  end

  always_comb begin
    if (live_r) begin
      // Settled VID is a lower bound of the rail
      assert (vid_safe <= volt_r);

      // Every clocked domain has its frequency's need on the rail
      for (int p = 0; p < N_RAIL_PLL; p++) begin
        if (dom_r[p] == D_CLOCK && pll_en[p]) begin
          assert (volt_r >= clock_need[p] && vid_safe >= clock_need[p]);
          assert (vid_safe >= need_rec[p]);
        end

        // Voltage before frequency: a PLL starts or moves only to a word the
        // settled VID already supports
        if ((pll_en[p] && !en_r1[p]) || (pll_update[p] && !upd_r1[p])) begin
          assert (need_of(table_c[p], pll_freq[p]) <= vid_r1);
        end

        // Recorded need of a PLL at rest is the need of the word it runs at
        if (pll_en[p] && !pll_update[p] && !u_rail.lost_r[p]) begin
          assert (need_rec[p] == need_of(table_c[p], pll_freq[p]));
        end

        // Needed only: a PLL is enabled only when a domain on it was not off
        // in the pipeline's view
        if (pll_en[p] && !en_r1[p]) assert (on2_r1[p]);

        // Frequency before voltage: a lowering request leaves every PLL that
        // had a domain not off when it was decided at or below the new VID,
        // with no relock running
        if (rail_req && !req_r1 && rail_vid < vid_r1 && pll_en[p] && pll_on_r1[p]) begin
          assert (clock_need[p] <= rail_vid && !pll_update[p]);
        end
      end

      if (io_r == D_CLOCK) assert (volt_r >= io_vid_c && vid_safe >= io_vid_c);
      if (rail_req && !req_r1 && rail_vid < vid_r1 && io_on_r1) assert (io_vid_c <= rail_vid);

      // A request rises only with no acknowledge on its way
      if (rail_req && !req_r1) assert (!reg_ack_r && !ack_s1_r && !ack_r);
    end
  end


  // ===========================================================================
  // Helper invariants for k-induction, proved with the properties
  // ===========================================================================
  logic [VID_W-1:0] vid_low;
  logic             rst_n_r1;

  assign vid_low = (vid_now < latched_r) ? vid_now : latched_r;

  always_ff @(posedge i_clk) begin
    rst_n_r1 <= i_rst_n;
  end

  always_comb begin
    if (live_r) begin
      // Engine bookkeeping
      assert (valid_r[0] == rst_n_r1);
      assert (rail_req == (u_rail.state_r == 3'd1));
      assert (!u_rail.sync_r || u_rail.known_r);
      assert (u_rail.known_r || vid_now == '0);
      assert (int'(u_rail.current_r) < N_RAIL_PLL && int'(u_rail.turn_r) < N_RAIL_PLL);
      for (int p = 0; p < N_RAIL_PLL; p++) begin
        assert (!pll_update[p] || pll_en[p]);
        assert (!pll_update[p] || (u_rail.state_r inside {3'd3, 3'd4} && u_rail.current_r == p));
        assert (!(u_rail.state_r inside {3'd3, 3'd4}) || pll_update[u_rail.current_r]);
        assert (!(u_rail.state_r == 3'd5) || pll_en[u_rail.current_r]);
        if (valid_r[0]) assert (need2_r[p] == need_of(table_c[p], word2_r[p]));
        assert (!pll_update[p] || lock_fell_r[p] || u_rail.state_r == 3'd3);
        assert (!(u_rail.state_r == 3'd4 && u_rail.current_r == p) || lock_fell_r[p]);

        // Recorded need covers every word the PLL may run at
        if (pll_en[p]) assert (need_rec[p] >= clock_need[p]);
        if (pll_en[p] && !pll_update[p] && !u_rail.lost_r[p]) begin
          assert (clock_need_r[p] == need_of(table_c[p], pll_freq[p]) || !en_r1[p]);
        end

        // A ready domain about to be clocked still has its need on the rail
        if (dom_r[p] == D_WAIT && !fresh_r[p] && ready_r[p] && pll_en[p]) begin
          assert (vid_safe >= need_rec[p]);
        end
        if (ready_r[p] && u_rail.state_r == 3'd1 && req_r1 && pll_en[p]) begin
          assert (rail_vid >= need_rec[p]);
        end

      end
      if (HAS_IO && io_r == D_WAIT && !io_fresh_r && io_ready_r) assert (vid_safe >= io_vid_c);

      // Regulator position against the settled VID
      if (!rail_req || !req_r1) begin
        assert (vid_now <= latched_r && vid_now <= volt_r);
      end else begin
        assert (latched_r == rail_vid && volt_r >= vid_low);
        if (reg_ack_r || ack_s1_r || ack_r) assert (volt_r == latched_r);
      end
      if (reg_ack_r) assert (volt_r == latched_r);
    end
  end

endmodule
