// =============================================================================
// pnc_idle_mon.sv : idle events, durations, bins, rings and storms
// =============================================================================

module pnc_idle_mon
  import pnc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Policy
    input logic [      1:0]            i_ma_len,
    input logic [N_BIN-2:0][DUR_W-1:0] i_bin_edge,
    input logic [DUR_W-1:0]            i_storm_interval,
    input logic [      7:0]            i_storm_thresh,

    // Time base
    input logic [TICK_W-1:0] i_now,
    input logic              i_now_valid,
    input logic              i_tick,
    input logic              i_aon_reset,

    // Cores
    input logic [N_CORE-1:0] i_core_idle,
    input logic [N_CORE-1:0] i_core_wake,
    input logic [N_CORE-1:0] i_core_awake,
    input logic [N_CORE-1:0] i_core_down,

    // L2s
    input logic [N_CLUSTER-1:0] i_l2_wake,
    input logic [N_CLUSTER-1:0] i_l2_awake,

    // Context levels
    output logic [N_CTX-1:0] o_ctx_idle,
    output evt_tag_t [N_CTX-1:0] o_ctx_tag,

    // Event stream
    output logic                  o_evt_valid,
    output logic     [ CTX_W-1:0] o_evt_ctx,
    output logic                  o_evt_entry,
    output evt_tag_t              o_evt_tag,
    output logic     [ DUR_W-1:0] o_evt_dur,
    output logic     [ BIN_W-1:0] o_evt_bin,
    output logic     [HIST_W-1:0] o_evt_hist,
    output logic     [ DUR_W-1:0] o_evt_ma,
    output logic                  o_evt_ma_valid,
    output logic                  o_evt_demoted,

    output logic o_init_done
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int RING_DEPTH = 32;
  localparam int SLOT_W = $clog2(RING_DEPTH);
  localparam int RF_DEPTH = N_CTX * RING_DEPTH;
  localparam int RF_ADDR_W = $clog2(RF_DEPTH);
  localparam int STAMP_W = DUR_W + 1;
  localparam int SUM_W = DUR_W + SLOT_W;
  localparam int STORM_W = 8;
  localparam int EPOCH_W = 2;
  localparam int LEN_W = 2;

  localparam logic [EPOCH_W-1:0] EPOCH_LONG = 2'd2;
  localparam logic [LEN_W-1:0] LEN_32 = 2'd2;

  // ===========================================================================
  // Helpers
  // ===========================================================================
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

  // Lowest bin whose edge is above the duration
  function automatic logic [BIN_W-1:0] bin_of(input logic [DUR_W-1:0] dur,
                                              input logic [N_BIN-2:0][DUR_W-1:0] edges);
    logic [BIN_W-1:0] bin;
    bin = BIN_W'(N_BIN - 1);
    for (int b = N_BIN - 2; b >= 0; b--) begin
      if (dur < edges[b]) bin = BIN_W'(b);
    end
    return bin;
  endfunction

  // ===========================================================================
  // Idle flags and tags
  // ===========================================================================
  logic [N_CTX-1:0] idle_r;
  logic [N_CTX-1:0] idle_nxt;
  evt_tag_t [N_CTX-1:0] tag_r;
  logic [N_CTX-1:0] entry_edge;
  logic [N_CTX-1:0] exit_edge;
  logic [N_CORE-1:0] core_down_r;
  logic [N_CORE-1:0] core_off;
  logic [N_CORE-1:0] core_member;

  // A core that times out in its switch-off with a wake kept spends one cycle
  // in FAULT with no wake at the input, so down must hold for two cycles.
  assign core_off = i_core_down & core_down_r & ~i_core_wake;

  always_comb begin
    for (int i = 0; i < N_CORE; i++) begin
      if (idle_r[i]) begin
        idle_nxt[i] = !(i_core_wake[i] || (!i_core_idle[i] && i_core_awake[i]));
      end else begin
        idle_nxt[i] = i_core_idle[i] && i_core_awake[i] && !i_core_wake[i];
      end
    end
    core_member = idle_nxt[N_CORE-1:0] | core_off;

    // Cluster flags
    for (int k = 0; k < N_CLUSTER; k++) begin
      idle_nxt[N_CORE+k] = (&core_member[k*CORES_PER_CLUSTER+:CORES_PER_CLUSTER])
                        && !i_l2_wake[k]
                        && (idle_r[N_CORE+k] || !(&core_off[k*CORES_PER_CLUSTER+:CORES_PER_CLUSTER])
                            || i_l2_awake[k]);
    end
  end

  assign entry_edge = idle_nxt & ~idle_r;
  assign exit_edge  = ~idle_nxt & idle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r      <= '0;
      tag_r       <= '0;
      core_down_r <= '0;
    end else begin
      idle_r      <= idle_nxt;
      core_down_r <= i_core_down;
      for (int c = 0; c < N_CTX; c++) begin
        if (entry_edge[c]) begin
          tag_r[c] <= tag_r[c] + 1'b1;
        end
      end
    end
  end

  assign o_ctx_idle = idle_r;
  assign o_ctx_tag  = tag_r;

  // ===========================================================================
  // Pending bits and round-robin service
  // ===========================================================================
  logic     [N_CTX-1:0] pend_entry_r;
  logic     [N_CTX-1:0] pend_exit_r;
  evt_tag_t [N_CTX-1:0] exit_tag_r;
  logic     [N_CTX-1:0] exit_kept;
  logic     [N_CTX-1:0] grant_entry;
  logic     [N_CTX-1:0] grant_exit;
  logic     [CTX_W-1:0] rr_ptr_r;
  logic     [CTX_W-1:0] pick;
  logic                 pick_any;
  logic                 pick_exit;
  evt_tag_t             pick_tag;

  assign pick_any  = |(pend_entry_r | pend_exit_r);
  assign pick      = rr_pick(pend_entry_r | pend_exit_r, rr_ptr_r);
  assign pick_exit = pend_exit_r[pick];
  assign pick_tag  = pick_exit ? exit_tag_r[pick] : tag_r[pick];

  always_comb begin
    grant_entry = '0;
    grant_exit  = '0;
    if (pick_any) begin
      grant_exit[pick]  = pick_exit;
      grant_entry[pick] = !pick_exit;
    end
  end

  // An exit is kept only when its entry is issued, at the latest in this cycle
  assign exit_kept = exit_edge & (~pend_entry_r | grant_entry);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_entry_r <= '0;
      pend_exit_r  <= '0;
      exit_tag_r   <= '0;
      rr_ptr_r     <= '0;
    end else begin
      pend_entry_r <= entry_edge | (pend_entry_r & ~grant_entry & ~exit_edge);
      pend_exit_r  <= exit_kept | (pend_exit_r & ~grant_exit);
      for (int c = 0; c < N_CTX; c++) begin
        if (exit_kept[c]) begin
          exit_tag_r[c] <= tag_r[c];
        end
      end
      if (pick_any) begin
        rr_ptr_r <= rr_next(pick);
      end
    end
  end

  // ===========================================================================
  // Stage 1: timestamps, durations and storm counts
  // ===========================================================================
  logic                 s1_valid_r;
  logic                 s1_exit_r;
  logic     [CTX_W-1:0] s1_ctx_r;
  evt_tag_t             s1_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_exit_r  <= 1'b0;
      s1_ctx_r   <= '0;
      s1_tag_r   <= '0;
    end else begin
      s1_valid_r <= pick_any;
      s1_exit_r  <= pick_exit;
      s1_ctx_r   <= pick;
      s1_tag_r   <= pick_tag;
    end
  end

  logic                    s1_entry;
  logic                    s1_leave;
  logic                    bad_time;
  logic [TICK_W-STAMP_W:0] now_high_r;
  logic [TICK_W-STAMP_W:0] high_step;
  logic                    epoch_step;
  logic                    epoch_jump;

  assign s1_entry   = s1_valid_r && !s1_exit_r;
  assign s1_leave   = s1_valid_r && s1_exit_r;
  assign bad_time   = !i_now_valid || i_aon_reset;

  // The time base jumps by a whole package sleep when the clock restarts, so
  // the bit-16 changes of a step are counted from bits 31-16, not one a cycle.
  assign high_step  = i_now[TICK_W-1:STAMP_W-1] - now_high_r;
  assign epoch_step = high_step != '0;
  assign epoch_jump = high_step[TICK_W-STAMP_W:1] != '0;

  // Entry times: 17 bits plus a count of bit-16 changes since, up to two
  logic [STAMP_W-1:0] stamp_r[N_CTX];
  logic [EPOCH_W-1:0] epoch_r[N_CTX];
  logic [  N_CTX-1:0] void_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_high_r <= '0;
      void_r     <= '0;
      for (int c = 0; c < N_CTX; c++) begin
        stamp_r[c] <= '0;
        epoch_r[c] <= '0;
      end
    end else begin
      now_high_r <= i_now[TICK_W-1:STAMP_W-1];
      for (int c = 0; c < N_CTX; c++) begin
        if (s1_entry && s1_ctx_r == CTX_W'(c)) begin
          stamp_r[c] <= i_now[STAMP_W-1:0];
          epoch_r[c] <= '0;
          void_r[c]  <= bad_time;
        end else begin
          if (epoch_jump) begin
            epoch_r[c] <= EPOCH_LONG;
          end else if (epoch_step && epoch_r[c] != EPOCH_LONG) begin
            epoch_r[c] <= epoch_r[c] + 1'b1;
          end
          void_r[c] <= void_r[c] | bad_time;
        end
      end
    end
  end

  // Duration of an exit
  logic [STAMP_W-1:0] elapsed;
  logic [EPOCH_W-1:0] epoch_sel;
  logic               too_long;
  logic [  DUR_W-1:0] s1_dur;
  logic               s1_kept;

  assign elapsed = i_now[STAMP_W-1:0] - stamp_r[s1_ctx_r];
  assign epoch_sel = epoch_r[s1_ctx_r];
  assign too_long  = (epoch_sel == EPOCH_LONG) || (epoch_sel == 2'd1 && epoch_step)
                   || epoch_jump || elapsed[STAMP_W-1];
  assign s1_dur = too_long ? WAIT_INF : elapsed[DUR_W-1:0];
  assign s1_kept = !void_r[s1_ctx_r] && !bad_time;

  // Storm interval
  logic [DUR_W-1:0] interval_cnt_r;
  logic             interval_end;

  assign interval_end = i_tick && ({1'b0, interval_cnt_r} + 1'b1 >= {1'b0, i_storm_interval});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      interval_cnt_r <= '0;
    end else if (i_tick) begin
      interval_cnt_r <= interval_end ? '0 : interval_cnt_r + 1'b1;
    end
  end

  // Storm counts, one shared incrementer for the entry in stage 1
  logic [STORM_W-1:0] storm_cnt_r  [N_CTX];
  logic [STORM_W-1:0] storm_cnt_nxt[N_CTX];
  logic [STORM_W-1:0] storm_sel;
  logic [STORM_W-1:0] storm_inc;
  logic [  N_CTX-1:0] demoted_r;

  assign storm_sel = storm_cnt_r[s1_ctx_r];
  assign storm_inc = (storm_sel == '1) ? storm_sel : storm_sel + 1'b1;

  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      storm_cnt_nxt[c] = (s1_entry && s1_ctx_r == CTX_W'(c)) ? storm_inc : storm_cnt_r[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      demoted_r <= '0;
      for (int c = 0; c < N_CTX; c++) begin
        storm_cnt_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < N_CTX; c++) begin
        if (interval_end) begin
          demoted_r[c]   <= storm_cnt_nxt[c] >= i_storm_thresh;
          storm_cnt_r[c] <= '0;
        end else begin
          storm_cnt_r[c] <= storm_cnt_nxt[c];
        end
      end
    end
  end

  // ===========================================================================
  // Ring state and register file
  // ===========================================================================
  logic [    SUM_W-1:0] sum_r    [N_CTX];
  logic [   SLOT_W-1:0] wptr_r   [N_CTX];
  logic [    N_CTX-1:0] full_r;
  logic [   HIST_W-1:0] hist_r   [N_CTX];

  logic                 rf_re;
  logic [RF_ADDR_W-1:0] rf_raddr;
  logic [    DUR_W-1:0] rf_rdata;
  logic                 rf_we;
  logic [RF_ADDR_W-1:0] rf_waddr;
  logic [    DUR_W-1:0] rf_wdata;

  // Only a full ring has an oldest duration to take out of the sum
  assign rf_re    = s1_leave && s1_kept && full_r[s1_ctx_r];
  assign rf_raddr = RF_ADDR_W'({s1_ctx_r, wptr_r[s1_ctx_r]});

  pnc_rf_1r1w #(
      .DEPTH(RF_DEPTH),
      .WIDTH(DUR_W)
  ) u_ring (
      .i_clk  (i_clk),
      .i_re   (rf_re),
      .i_raddr(rf_raddr),
      .o_rdata(rf_rdata),
      .i_we   (rf_we),
      .i_waddr(rf_waddr),
      .i_wdata(rf_wdata)
  );

  // ===========================================================================
  // Stage 2: rings, bins and history
  // ===========================================================================
  logic                 s2_valid_r;
  logic                 s2_exit_r;
  logic     [CTX_W-1:0] s2_ctx_r;
  evt_tag_t             s2_tag_r;
  logic     [DUR_W-1:0] s2_dur_r;
  logic                 s2_demoted_r;

  // A void exit leaves stage 1 as a bubble
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r   <= 1'b0;
      s2_exit_r    <= 1'b0;
      s2_ctx_r     <= '0;
      s2_tag_r     <= '0;
      s2_dur_r     <= '0;
      s2_demoted_r <= 1'b0;
    end else begin
      s2_valid_r   <= s1_entry || (s1_leave && s1_kept);
      s2_exit_r    <= s1_exit_r;
      s2_ctx_r     <= s1_ctx_r;
      s2_tag_r     <= s1_tag_r;
      s2_dur_r     <= s1_exit_r ? s1_dur : '0;
      s2_demoted_r <= demoted_r[s1_ctx_r];
    end
  end

  // Ring length and restart
  logic [ LEN_W-1:0] len_r;
  logic [ LEN_W-1:0] len_in;
  logic              restart;
  logic [SLOT_W-1:0] last_slot;

  assign len_in    = (i_ma_len > LEN_32) ? LEN_32 : i_ma_len;
  assign restart   = len_in != len_r;
  assign last_slot = {len_r == LEN_32, len_r != 2'd0, 3'b111};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      len_r <= '0;
    end else begin
      len_r <= len_in;
    end
  end

  logic              s2_entry;
  logic              s2_leave;
  logic [ SUM_W-1:0] sum_sel;
  logic [SLOT_W-1:0] wptr_sel;
  logic              full_sel;
  logic [HIST_W-1:0] hist_sel;
  logic [ DUR_W-1:0] oldest;
  logic [ SUM_W-1:0] sum_new;
  logic              wrap;
  logic [SLOT_W-1:0] wptr_new;
  logic [ BIN_W-1:0] bin;
  logic [ DUR_W-1:0] ma;

  assign s2_entry = s2_valid_r && !s2_exit_r;
  assign s2_leave = s2_valid_r && s2_exit_r;
  assign sum_sel  = sum_r[s2_ctx_r];
  assign wptr_sel = wptr_r[s2_ctx_r];
  assign full_sel = full_r[s2_ctx_r];
  assign hist_sel = hist_r[s2_ctx_r];
  assign oldest   = full_sel ? rf_rdata : '0;
  assign sum_new  = sum_sel + SUM_W'(s2_dur_r) - SUM_W'(oldest);
  assign wrap     = wptr_sel == last_slot;
  assign wptr_new = wrap ? '0 : wptr_sel + 1'b1;
  assign bin      = bin_of(s2_dur_r, i_bin_edge);

  // Average over N = 8, 16 or 32
  always_comb begin
    unique case (len_r)
      2'd0:    ma = sum_sel[DUR_W+2:3];
      2'd1:    ma = sum_sel[DUR_W+3:4];
      default: ma = sum_sel[DUR_W+4:5];
    endcase
  end

  assign rf_we    = s2_leave;
  assign rf_waddr = RF_ADDR_W'({s2_ctx_r, wptr_sel});
  assign rf_wdata = s2_dur_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= '0;
      for (int c = 0; c < N_CTX; c++) begin
        sum_r[c]  <= '0;
        wptr_r[c] <= '0;
        hist_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < N_CTX; c++) begin
        if (restart) begin
          sum_r[c]  <= '0;
          wptr_r[c] <= '0;
          full_r[c] <= 1'b0;
        end else if (s2_leave && s2_ctx_r == CTX_W'(c)) begin
          sum_r[c]  <= sum_new;
          wptr_r[c] <= wptr_new;
          full_r[c] <= full_sel | wrap;
        end
        if (s2_leave && s2_ctx_r == CTX_W'(c)) begin
          hist_r[c] <= {hist_sel[HIST_W-BIN_W-1:0], bin};
        end
      end
    end
  end

  // ===========================================================================
  // Event outputs
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_evt_valid    <= 1'b0;
      o_evt_ctx      <= '0;
      o_evt_entry    <= 1'b0;
      o_evt_tag      <= '0;
      o_evt_dur      <= '0;
      o_evt_bin      <= '0;
      o_evt_hist     <= '0;
      o_evt_ma       <= '0;
      o_evt_ma_valid <= 1'b0;
      o_evt_demoted  <= 1'b0;
    end else begin
      o_evt_valid    <= s2_valid_r;
      o_evt_ctx      <= s2_valid_r ? s2_ctx_r : '0;
      o_evt_entry    <= s2_entry;
      o_evt_tag      <= s2_valid_r ? s2_tag_r : '0;
      o_evt_dur      <= s2_leave ? s2_dur_r : '0;
      o_evt_bin      <= s2_leave ? bin : '0;
      o_evt_hist     <= s2_valid_r ? hist_sel : '0;
      o_evt_ma       <= s2_entry ? ma : '0;
      o_evt_ma_valid <= s2_entry && full_sel;
      o_evt_demoted  <= s2_entry && s2_demoted_r;
    end
  end

  // The ring is read only after it was written, so nothing is cleared
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_init_done <= 1'b0;
    end else begin
      o_init_done <= 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  logic [N_CORE-1:0] core_off_r;
  logic [ N_CTX-1:0] cluster_cores_idle;

  always_ff @(posedge i_clk) begin
    core_off_r <= core_off;
  end

  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      if (c < N_CORE) begin
        cluster_cores_idle[c] = 1'b1;
      end else begin
        cluster_cores_idle[c] = &(idle_r[(c-N_CORE)*CORES_PER_CLUSTER+:CORES_PER_CLUSTER]
                                | core_off_r[(c-N_CORE)*CORES_PER_CLUSTER+:CORES_PER_CLUSTER]);
      end
    end
  end

  // A pending entry belongs to the event in progress
  a_pend_entry_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pend_entry_r & ~idle_r) == '0);

  // An event ends only after the exit of the one before was served
  a_one_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (exit_edge & ~pend_entry_r & pend_exit_r) == '0);

  // Every core of an idle cluster is idle or off
  a_cluster_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (idle_r & ~cluster_cores_idle) == '0);

  // L2 wake and four cores off
  for (genvar k = 0; k < N_CLUSTER; k++) begin : g_cluster_l2
    logic all_off;

    assign all_off = &core_off[k*CORES_PER_CLUSTER+:CORES_PER_CLUSTER];

    a_cluster_l2_wake :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_l2_wake[k] |=> !idle_r[N_CORE+k]);

    a_cluster_off_no_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !idle_r[N_CORE+k] && all_off && !i_l2_awake[k] |=> !idle_r[N_CORE+k]);

    a_cluster_off_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     all_off && i_l2_awake[k] && !i_l2_wake[k] |=> idle_r[N_CORE+k]);

    a_cluster_off_keep :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     idle_r[N_CORE+k] && all_off && !i_l2_wake[k] |=> idle_r[N_CORE+k]);
  end

  // Tags step exactly when an event starts
  for (genvar c = 0; c < N_CTX; c++) begin : g_tag_step
    a_tag_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ##1 tag_r[c] == $past(
        tag_r[c]
    ) + EVT_TAG_W'(idle_r[c] && !$past(
        idle_r[c]
    )));
  end

  a_pick_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_any |-> pick < CTX_W'(N_CTX));

  a_evt_ctx_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_evt_valid |-> o_evt_ctx < CTX_W'(N_CTX));

  // Two exits of one context are at least two services apart
  a_ring_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rf_re && rf_we |-> rf_raddr != rf_waddr);

  a_ring_read_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_leave && full_sel |-> $past(
      rf_re
  ) && $past(
      rf_raddr
  ) == rf_waddr);

  a_sum_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s2_valid_r |-> (sum_sel >> (3 + len_r)) <= SUM_W'(WAIT_INF));
`endif
`endif

endmodule
