// =============================================================================
// formal_idle_mon_equiv.sv : idle monitor and mutant copy miter
// =============================================================================

module pnc_formal_idle_mon_equiv
  import pnc_pkg::*;
#(
    parameter bit LEMMAS = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [          1:0]            i_ma_len,
    input logic [    N_BIN-2:0][DUR_W-1:0] i_bin_edge,
    input logic [    DUR_W-1:0]            i_storm_interval,
    input logic [          7:0]            i_storm_thresh,
    input logic [   TICK_W-1:0]            i_now,
    input logic                            i_now_valid,
    input logic                            i_tick,
    input logic                            i_aon_reset,
    input logic [   N_CORE-1:0]            i_core_idle,
    input logic [   N_CORE-1:0]            i_core_wake,
    input logic [   N_CORE-1:0]            i_core_awake,
    input logic [   N_CORE-1:0]            i_core_down,
    input logic [N_CLUSTER-1:0]            i_l2_wake,
    input logic [N_CLUSTER-1:0]            i_l2_awake
);

  // ===========================================================================
  // Design and mutant
  // ===========================================================================
  typedef struct packed {
    logic [N_CTX-1:0]     ctx_idle;
    evt_tag_t [N_CTX-1:0] ctx_tag;
    logic                 evt_valid;
    logic [CTX_W-1:0]     evt_ctx;
    logic                 evt_entry;
    evt_tag_t             evt_tag;
    logic [DUR_W-1:0]     evt_dur;
    logic [BIN_W-1:0]     evt_bin;
    logic [HIST_W-1:0]    evt_hist;
    logic [DUR_W-1:0]     evt_ma;
    logic                 evt_ma_valid;
    logic                 evt_demoted;
    logic                 init_done;
  } outputs_t;

  outputs_t design_out;
  outputs_t mutant_out;
  logic     same_state;
  logic     same_contexts;

  pnc_idle_mon u_design (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ma_len        (i_ma_len),
      .i_bin_edge      (i_bin_edge),
      .i_storm_interval(i_storm_interval),
      .i_storm_thresh  (i_storm_thresh),
      .i_now           (i_now),
      .i_now_valid     (i_now_valid),
      .i_tick          (i_tick),
      .i_aon_reset     (i_aon_reset),
      .i_core_idle     (i_core_idle),
      .i_core_wake     (i_core_wake),
      .i_core_awake    (i_core_awake),
      .i_core_down     (i_core_down),
      .i_l2_wake       (i_l2_wake),
      .i_l2_awake      (i_l2_awake),
      .o_ctx_idle      (design_out.ctx_idle),
      .o_ctx_tag       (design_out.ctx_tag),
      .o_evt_valid     (design_out.evt_valid),
      .o_evt_ctx       (design_out.evt_ctx),
      .o_evt_entry     (design_out.evt_entry),
      .o_evt_tag       (design_out.evt_tag),
      .o_evt_dur       (design_out.evt_dur),
      .o_evt_bin       (design_out.evt_bin),
      .o_evt_hist      (design_out.evt_hist),
      .o_evt_ma        (design_out.evt_ma),
      .o_evt_ma_valid  (design_out.evt_ma_valid),
      .o_evt_demoted   (design_out.evt_demoted),
      .o_init_done     (design_out.init_done)
  );

  pnc_idle_mon_mutant u_mutant (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ma_len        (i_ma_len),
      .i_bin_edge      (i_bin_edge),
      .i_storm_interval(i_storm_interval),
      .i_storm_thresh  (i_storm_thresh),
      .i_now           (i_now),
      .i_now_valid     (i_now_valid),
      .i_tick          (i_tick),
      .i_aon_reset     (i_aon_reset),
      .i_core_idle     (i_core_idle),
      .i_core_wake     (i_core_wake),
      .i_core_awake    (i_core_awake),
      .i_core_down     (i_core_down),
      .i_l2_wake       (i_l2_wake),
      .i_l2_awake      (i_l2_awake),
      .o_ctx_idle      (mutant_out.ctx_idle),
      .o_ctx_tag       (mutant_out.ctx_tag),
      .o_evt_valid     (mutant_out.evt_valid),
      .o_evt_ctx       (mutant_out.evt_ctx),
      .o_evt_entry     (mutant_out.evt_entry),
      .o_evt_tag       (mutant_out.evt_tag),
      .o_evt_dur       (mutant_out.evt_dur),
      .o_evt_bin       (mutant_out.evt_bin),
      .o_evt_hist      (mutant_out.evt_hist),
      .o_evt_ma        (mutant_out.evt_ma),
      .o_evt_ma_valid  (mutant_out.evt_ma_valid),
      .o_evt_demoted   (mutant_out.evt_demoted),
      .o_init_done     (mutant_out.init_done)
  );

  // ===========================================================================
  // Start in reset
  // ===========================================================================
  // Both copies power up in one common state, and the reset of the first
  // cycle then loads every reset flop. The stage contexts power up in range,
  // because the proof reads an array out of range as a free value that
  // differs between the copies, where a netlist gives both the same.
  logic started = 1'b0;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!i_rst_n);
      assume (same_state);
      assume (same_contexts);
      assume (design_out == mutant_out);
      assume (u_design.now_high_r == u_mutant.now_high_r);
      assume (u_design.s1_ctx_r < CTX_W'(N_CTX));
      assume (u_design.s2_ctx_r < CTX_W'(N_CTX));
    end
  end

  for (genvar c = 0; c < N_CTX; c++) begin : g_epoch_start
    always_comb begin
      if (!started) assume (u_design.epoch_r[c] == u_mutant.epoch_r[c]);
    end
  end

  // ===========================================================================
  // Ring files
  // ===========================================================================
  // The ring files are cut points (miter.ys), so their read
  // data is free. It is assumed equal in both copies, which holds because
  // both files power up alike, their inputs are asserted equal in every
  // cycle, and read data is registered, so it depends on earlier inputs only.
  logic same_ring_inputs;

  assign same_ring_inputs = u_design.rf_re == u_mutant.rf_re
                         && u_design.rf_raddr == u_mutant.rf_raddr
                         && u_design.rf_we == u_mutant.rf_we
                         && u_design.rf_waddr == u_mutant.rf_waddr
                         && u_design.rf_wdata == u_mutant.rf_wdata;

  always_comb begin
    assume (u_design.rf_rdata == u_mutant.rf_rdata);
    p_ring_inputs : assert (same_ring_inputs);
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    if (started) p_outputs : assert (design_out == mutant_out);
  end

  // ===========================================================================
  // Helper invariants
  // ===========================================================================
  // Every flop but now_high_r and the epoch counts is equal in both copies
  always_comb begin
    same_state = u_design.idle_r == u_mutant.idle_r
              && u_design.tag_r == u_mutant.tag_r
              && u_design.core_down_r == u_mutant.core_down_r
              && u_design.pend_entry_r == u_mutant.pend_entry_r
              && u_design.pend_exit_r == u_mutant.pend_exit_r
              && u_design.exit_tag_r == u_mutant.exit_tag_r
              && u_design.rr_ptr_r == u_mutant.rr_ptr_r
              && u_design.s1_valid_r == u_mutant.s1_valid_r
              && u_design.s1_exit_r == u_mutant.s1_exit_r
              && u_design.s1_ctx_r == u_mutant.s1_ctx_r
              && u_design.s1_tag_r == u_mutant.s1_tag_r
              && u_design.void_r == u_mutant.void_r
              && u_design.interval_cnt_r == u_mutant.interval_cnt_r
              && u_design.demoted_r == u_mutant.demoted_r
              && u_design.full_r == u_mutant.full_r
              && u_design.s2_valid_r == u_mutant.s2_valid_r
              && u_design.s2_exit_r == u_mutant.s2_exit_r
              && u_design.s2_ctx_r == u_mutant.s2_ctx_r
              && u_design.s2_tag_r == u_mutant.s2_tag_r
              && u_design.s2_dur_r == u_mutant.s2_dur_r
              && u_design.s2_demoted_r == u_mutant.s2_demoted_r
              && u_design.len_r == u_mutant.len_r;
  end

  logic [N_CTX-1:0] context_same;

  for (genvar c = 0; c < N_CTX; c++) begin : g_context_same
    assign context_same[c] = u_design.stamp_r[c] == u_mutant.stamp_r[c]
                          && u_design.storm_cnt_r[c] == u_mutant.storm_cnt_r[c]
                          && u_design.sum_r[c] == u_mutant.sum_r[c]
                          && u_design.wptr_r[c] == u_mutant.wptr_r[c]
                          && u_design.hist_r[c] == u_mutant.hist_r[c];
  end

  assign same_contexts = &context_same;

  always_comb begin
    if (LEMMAS && started) begin
      l_same_state : assert (same_state);
      l_same_contexts : assert (same_contexts);

      // Stage contexts stay in range, so no array read is out of bounds
      l_s1_range : assert (u_design.s1_ctx_r < CTX_W'(N_CTX));
      l_s2_range : assert (u_design.s2_ctx_r < CTX_W'(N_CTX));

      // Stage 1 holds an exit only as a valid event
      l_exit_valid : assert (!u_design.s1_exit_r || u_design.s1_valid_r);

      // The time-base register differs only in the cycle after a reset
      if (u_design.now_high_r != u_mutant.now_high_r) begin
        l_now_idle : assert (u_design.idle_r == '0);
        l_now_entry : assert (u_design.pend_entry_r == '0);
        l_now_exit : assert (u_design.pend_exit_r == '0);
        l_now_stage1 : assert (!u_design.s1_valid_r);
      end
    end
  end

  // An epoch count that differs belongs to a context whose entry has not yet
  // left stage 1, so no exit of that context is pending or in stage 1.
  for (genvar c = 0; c < N_CTX; c++) begin : g_epoch
    logic differ;
    logic entry_in_stage1;
    logic exit_in_stage1;

    assign differ = u_design.epoch_r[c] != u_mutant.epoch_r[c];
    assign entry_in_stage1 = u_design.s1_valid_r && !u_design.s1_exit_r
                          && u_design.s1_ctx_r == CTX_W'(c);
    assign exit_in_stage1 = u_design.s1_valid_r && u_design.s1_exit_r
                         && u_design.s1_ctx_r == CTX_W'(c);

    always_comb begin
      if (LEMMAS && started && differ) begin
        l_epoch_idle : assert (!u_design.idle_r[c] || u_design.pend_entry_r[c] || entry_in_stage1);
        l_epoch_exit : assert (!u_design.pend_exit_r[c] || entry_in_stage1);
        l_epoch_stage1 : assert (!exit_in_stage1);
      end
    end
  end

endmodule
