// =============================================================================
// formal_pkg_seq.sv : package sleep handoff proof harness, both clocks
// =============================================================================

module pnc_formal_pkg_seq
  import pnc_pkg::*;
#(
    parameter int TB_W         = TICK_W,
    parameter int REF_PER_TICK = 24,
    parameter bit CHECK_ENTRY  = 1'b1,
    parameter bit CHECK_STOP   = 1'b1,
    parameter bit CHECK_WAKE   = 1'b1
) (
    // Free-running clock sources, gated below by the clock controller model
    input logic i_clk_src,
    input logic i_ref_clk,
    input logic i_rst_n,
    input logic i_clk_stop,
    input logic i_clk_start,

    // Wake pin and control-domain inputs of the sequence
    input logic                              i_wake_pin,
    input logic                              i_psel,
    input logic                              i_en,
    input logic [     N_DOM-1:0]             i_sw_on,
    input logic [     N_DOM-1:0]             i_off,
    input logic [     N_DOM-1:0]             i_faulted,
    input logic [    TICK_W-1:0]             i_now,
    input logic                              i_now_valid,
    input logic [    N_CORE-1:0]             i_timer_arm,
    input logic [    N_CORE-1:0][TICK_W-1:0] i_timer_deadline,
    input logic [     N_PLL-1:0]             i_pll_en,
    input logic                              i_dvfs_ready,
    input logic                              i_aon_reset,
    input logic                              i_dvfs_evt_valid,
    input logic [EVT_CODE_W-1:0]             i_dvfs_evt_code,
    input logic                              i_evt_ack
);

  // ===========================================================================
  // Always-on reset and clock controller
  // ===========================================================================
  logic       clk_req;
  logic       clk_run;
  logic       ref_rst_n;
  logic [3:0] ref_edges;
  logic       ctl_clk;

  pnc_formal_clk_ctrl u_clk_ctrl (
      .i_ref_clk  (i_ref_clk),
      .i_clk_req  (clk_req),
      .i_clk_stop (i_clk_stop),
      .i_clk_start(i_clk_start),
      .o_ref_rst_n(ref_rst_n),
      .o_ref_edges(ref_edges),
      .o_clk_run  (clk_run)
  );

  assign ctl_clk = i_clk_src && clk_run;

  // ===========================================================================
  // Always-on part
  // ===========================================================================
  logic [TB_W-1:0] gray;
  logic            restart;
  logic            ctl_rst_n;
  logic            handoff_req;
  logic [TB_W-1:0] deadline;
  logic            deadline_valid;
  logic            cancel;
  logic            aon_ack;
  logic            aon_slept;

  pnc_aon #(
      .TB_W        (TB_W),
      .REF_PER_TICK(REF_PER_TICK)
  ) u_aon (
      .i_ref_clk           (i_ref_clk),
      .i_ref_rst_n         (ref_rst_n),
      .i_rst_n             (i_rst_n),
      .o_ctl_rst_n         (ctl_rst_n),
      .o_gray              (gray),
      .o_restart           (restart),
      .i_restart_ack       (restart),
      .i_pkg_sleep_req     (handoff_req),
      .i_pkg_deadline      (deadline),
      .i_pkg_deadline_valid(deadline_valid),
      .i_pkg_cancel        (cancel),
      .o_pkg_sleep_ack     (aon_ack),
      .o_pkg_slept         (aon_slept),
      .i_core_irq          ('0),
      .i_dev_wake          ('0),
      .i_ext_wake          (i_wake_pin),
      .i_psel              (i_psel),
      .o_clk_req           (clk_req),
      .i_clk_ready         (clk_run)
  );

  // ===========================================================================
  // Control-domain crossing as pnc_rst_clk builds it
  // ===========================================================================
  logic rst_early_n;
  logic rst_n;
  logic ack_s;
  logic slept_s;
  logic ack_d_r;
  logic wake_pulse_r;
  logic wake_any;

  pnc_rst_sync #(
      .STAGES(2)
  ) u_rst_early (
      .i_clk  (ctl_clk),
      .i_rst_n(ctl_rst_n),
      .o_rst_n(rst_early_n)
  );

  pnc_rst_sync #(
      .STAGES(8)
  ) u_rst_main (
      .i_clk  (ctl_clk),
      .i_rst_n(ctl_rst_n),
      .o_rst_n(rst_n)
  );

  pnc_sync #(
      .WIDTH      (3),
      .RESET_VALUE('0)
  ) u_sync (
      .i_clk  (ctl_clk),
      .i_rst_n(rst_early_n),
      .i_async({i_wake_pin, aon_slept, aon_ack}),
      .o_sync ({wake_any, slept_s, ack_s})
  );

  always_ff @(posedge ctl_clk) begin
    if (!rst_early_n) begin
      ack_d_r <= 1'b1;
    end else begin
      ack_d_r <= ack_s;
    end
  end

  always_ff @(posedge ctl_clk) begin
    if (!rst_n) begin
      wake_pulse_r <= 1'b0;
    end else begin
      wake_pulse_r <= ack_s && !ack_d_r;
    end
  end

  // ===========================================================================
  // Package sleep sequence
  // ===========================================================================
  logic                   dvfs_sleep;
  logic                   apb_hold;
  logic [PKG_STATE_W-1:0] pkg_state;
  logic [     TICK_W-1:0] residency;
  logic                   irq_sleep;
  logic                   irq_wake;
  logic                   dvfs_evt_ack;
  logic                   evt_valid;
  logic [ EVT_CODE_W-1:0] evt_code;
  logic [     TICK_W-1:0] deadline_full;

  pnc_pkg_seq u_pkg_seq (
      .i_clk           (ctl_clk),
      .i_rst_n         (rst_n),
      .i_en            (i_en),
      .i_sw_on         (i_sw_on),
      .i_off           (i_off),
      .i_faulted       (i_faulted),
      .i_wake_any      (wake_any),
      .i_psel          (i_psel),
      .i_now           (i_now),
      .i_now_valid     (i_now_valid),
      .i_timer_arm     (i_timer_arm),
      .i_timer_deadline(i_timer_deadline),
      .o_dvfs_sleep    (dvfs_sleep),
      .i_pll_en        (i_pll_en),
      .i_dvfs_ready    (i_dvfs_ready),
      .o_apb_hold      (apb_hold),
      .o_handoff_req   (handoff_req),
      .o_deadline      (deadline_full),
      .o_deadline_valid(deadline_valid),
      .o_cancel        (cancel),
      .i_handoff_ack   (ack_s),
      .i_wake_pulse    (wake_pulse_r),
      .i_slept         (slept_s),
      .o_state         (pkg_state),
      .o_residency     (residency),
      .o_irq_sleep     (irq_sleep),
      .o_irq_wake      (irq_wake),
      .i_aon_reset     (i_aon_reset),
      .i_dvfs_evt_valid(i_dvfs_evt_valid),
      .i_dvfs_evt_code (i_dvfs_evt_code),
      .o_dvfs_evt_ack  (dvfs_evt_ack),
      .o_evt_valid     (evt_valid),
      .o_evt_code      (evt_code),
      .i_evt_ack       (i_evt_ack)
  );

  assign deadline = deadline_full[TB_W-1:0];

  // ===========================================================================
  // Control-domain observers
  // ===========================================================================
  logic all_asleep;
  logic entry_terms;
  logic terms_r;
  logic wake_seen_r;
  logic run_edge_r = 1'b0;
  logic [3:0] power_edges_r = '0;

  assign all_asleep  = (i_off & ~i_faulted) == '1;
  assign entry_terms = i_en && i_now_valid && all_asleep && (i_sw_on == '0) && !wake_any;

  // Entry terms held in every control cycle from PLL_OFF to the end of SCAN
  always_ff @(posedge ctl_clk) begin
    run_edge_r <= 1'b1;
    if (power_edges_r != 4'd9) power_edges_r <= power_edges_r + 4'd1;
    if (!rst_n || pkg_state == 4'd0) begin
      terms_r <= 1'b1;
    end else if (pkg_state <= 4'd4) begin
      terms_r <= terms_r && entry_terms;
    end
    if (!rst_n || wake_pulse_r) begin
      wake_seen_r <= 1'b0;
    end else if (handoff_req && (wake_any || !all_asleep)) begin
      wake_seen_r <= 1'b1;
    end
  end

  // ===========================================================================
  // Reference-domain observers
  // ===========================================================================
  logic [1:0] pin_age_r = '0;
  logic       clk_req_r = 1'b1;
  logic       in_handoff_r = 1'b0;

  // Sequence state at each reference edge, and the age of a wake at the pin
  always_ff @(posedge i_ref_clk) begin
    clk_req_r    <= clk_req;
    in_handoff_r <= handoff_req && (pkg_state == 4'd5);
    if (!i_wake_pin) begin
      pin_age_r <= '0;
    end else if (pin_age_r != 2'd3) begin
      pin_age_r <= pin_age_r + 2'd1;
    end
  end

  // ===========================================================================
  // Assumptions
  // ===========================================================================
  // The control reset pin starts low with the always-on reset and is held
  // until the control clock has reset every control flop. A wake pin
  // stays high for three reference cycles and until the control domain has
  // seen it.
  always_comb begin
    if (!ref_rst_n || power_edges_r != 4'd9) assume (!i_rst_n);
    if (!i_wake_pin && pin_age_r != '0) assume (pin_age_r == 2'd3 && wake_any);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    // Handoff requested only after an entry in which every domain stayed
    // off and no wake was seen
    if (CHECK_ENTRY && run_edge_r && rst_n && handoff_req) assert (terms_r);

    // The control clock is stopped only while the control domain is in
    // HANDOFF with its request high, as sampled at the deciding edge
    if (CHECK_STOP && ref_rst_n && clk_req_r && !clk_req) assert (in_handoff_r);

    // A wake seen by the control domain in the handoff is offered to the
    // always-on part as cancel until the handoff ends
    if (CHECK_ENTRY && run_edge_r && rst_n && wake_seen_r) assert (cancel);
  end

  // ===========================================================================
  // Wake restarts a stopped control clock
  // ===========================================================================
  logic       wake_src;
  logic       psel_r = 1'b0;
  logic [2:0] wake_wait_r = '0;

  assign wake_src = i_wake_pin || i_psel || cancel;

  // Reference cycles in which a wake source meets a low clock request,
  // whether the clock has stopped or not
  always_ff @(posedge i_ref_clk) begin
    psel_r <= i_psel;
    if (wake_src && !clk_req) begin
      wake_wait_r <= (wake_wait_r == 3'd7) ? wake_wait_r : wake_wait_r + 3'd1;
    end else begin
      wake_wait_r <= '0;
    end
  end

  // An APB select seen while the clock is stopped is held until it runs,
  // because the bus cannot complete the transfer before.
  always_comb begin
    if (CHECK_WAKE && psel_r && !clk_run) assume (i_psel);
  end

  // The control domain sees the acknowledge only on a running clock
  always_comb begin
    if (CHECK_WAKE && ref_rst_n) begin
      assert (wake_wait_r <= 3'd3);
      if (u_aon.ack_r) assert (clk_run);
    end
  end

  // ===========================================================================
  // Helper invariants of the stop and wake proofs
  // ===========================================================================
  // These invariants of the handshake and of both resets are asserted with
  // the properties and proved with them.
  localparam logic [2:0] AON_RUN = 3'd0;
  localparam logic [2:0] AON_SLEEP = 3'd1;
  localparam logic [2:0] AON_WAKE = 3'd2;
  localparam logic [2:0] AON_ACK = 3'd3;
  localparam logic [2:0] AON_CLEAR = 3'd4;

  logic [2:0] aon_state;
  logic       aon_boot;
  logic       req_meta;
  logic       req_sync;
  logic       ready_meta;
  logic       ready_sync;
  logic       ack_meta;
  logic       req_ready;
  logic       pkg_pre;
  logic       pkg_handoff;
  logic       pkg_post;
  logic       rst_seen_r;
  logic       early_seen_r;

  assign aon_state   = u_aon.state_r;
  assign aon_boot    = u_aon.boot_r || !u_aon.ctl_rst_seen_n;
  assign req_meta    = u_aon.u_sync_in.meta_r[2];
  assign req_sync    = u_aon.u_sync_in.sync_r[2];
  assign ready_meta  = u_aon.u_sync_in.meta_r[3];
  assign ready_sync  = u_aon.u_sync_in.sync_r[3];
  assign ack_meta    = u_sync.meta_r[0];
  assign req_ready   = (req_sync && ready_sync) || (req_meta && ready_meta);
  assign pkg_pre     = pkg_state <= 4'd4;
  assign pkg_handoff = pkg_state == 4'd5;
  assign pkg_post    = pkg_state == 4'd6 || pkg_state == 4'd7;

  // Control resets as sampled at each control edge
  always_ff @(posedge ctl_clk) begin
    rst_seen_r   <= rst_n;
    early_seen_r <= rst_early_n;
  end

  always_comb begin
    if (CHECK_STOP || CHECK_WAKE) begin
      // Reset chains
      for (int i = 0; i < 7; i++) begin
        assert (!u_rst_main.stage_r[i+1] || u_rst_main.stage_r[i]);
      end
      assert (!u_rst_early.stage_r[1] || u_rst_early.stage_r[0]);
      assert (u_rst_main.stage_r[0] == u_rst_early.stage_r[0]);
      assert (u_rst_main.stage_r[1] == u_rst_early.stage_r[1]);
      assert (!u_aon.u_rst_sync_ctl.stage_r[1] || u_aon.u_rst_sync_ctl.stage_r[0]);

      // Control flops after a control edge in reset
      if (power_edges_r != '0) begin
        assert (handoff_req == pkg_handoff);
        assert (pkg_state <= 4'd7);
        if (u_rst_main.stage_r[2]) assert (early_seen_r);
        if (power_edges_r != 4'd9 || ref_edges <= 4'd8) assert (!rst_seen_r && !early_seen_r);
        if (!rst_seen_r) assert (pkg_state == 4'd0 && !wake_pulse_r);
        if (!early_seen_r) assert (u_sync.meta_r == '0 && u_sync.sync_r == '0 && ack_d_r);
      end

      // Always-on reset at power-up
      if (ref_edges <= 4'd7) assert (u_aon.u_rst_sync_ctl.stage_r == '0);
      if (ref_edges <= 4'd8) assert (!u_aon.u_rst_sync_ctl.stage_r[1]);
      if (ref_edges >= 4'd1) assert (u_aon.u_sync_ref_rst.meta_r == (ref_edges >= 4'd8));
      if (ref_edges >= 4'd2) assert (u_aon.aon_rst_n == (ref_edges >= 4'd9));
      if (ref_edges >= 4'd3 && ref_edges <= 4'd9) begin
        assert (aon_state == AON_RUN && u_aon.clk_req_r && !u_aon.ack_r && !u_aon.boot_r);
        assert (u_aon.u_sync_in.meta_r == 4'b0100 && u_aon.u_sync_in.sync_r == 4'b0100);
      end

      if (ref_edges >= 4'd9) begin
        // Always-on state
        assert (aon_state <= AON_CLEAR);
        assert (u_aon.clk_req_r == (aon_state != AON_SLEEP));
        assert (u_aon.ack_r == (aon_state == AON_ACK));
        if (aon_state == AON_CLEAR) assert (u_aon.boot_r);
        if (ref_edges >= 4'd10 && u_aon.u_rst_sync_ctl.stage_r[0] && !u_aon.ctl_rst_seen_n) begin
          assert (u_aon.boot_r);
        end
        // Clock running as seen through the synchronizer. Ready only falls
        // in SLEEP and only rises outside SLEEP and WAKE, where no stop is
        // begun. In WAKE a begun stop may still complete.
        if (aon_state == AON_SLEEP) begin
          assert ((ready_sync || !ready_meta) && (ready_meta || !clk_run));
        end else if (aon_state != AON_WAKE) begin
          assert ((!ready_sync || ready_meta) && (!ready_meta || clk_run));
          assert (!u_clk_ctrl.begun_r);
        end

        // Request left from before a control reset
        if (u_aon.boot_r && handoff_req) assert (req_meta && (req_sync || !u_aon.ctl_rst_seen_n));
        if (u_aon.boot_r && u_aon.ctl_rst_seen_n) assert (req_sync || !req_meta);

        // A request seen with the clock running belongs to the handoff
        if (aon_state == AON_RUN && !aon_boot && req_ready) begin
          assert (handoff_req && pkg_handoff && rst_n);
        end

        // Control reset released, sequence not yet running
        if (!rst_n && !aon_boot) begin
          assert (aon_state == AON_RUN && !handoff_req && !u_aon.ack_r);
          assert (!(req_meta && ready_meta) && !(req_sync && ready_sync));
          if (u_rst_main.stage_r[1]) assert (!ack_meta && !ack_s);
          if (u_rst_main.stage_r[2]) assert (!ack_d_r && !wake_pulse_r);
        end

        // Handshake phases
        if (rst_n && pkg_pre) begin
          assert (aon_state == AON_RUN && !handoff_req && !u_aon.ack_r);
          assert (!(req_meta && ready_meta) && !(req_sync && ready_sync));
          assert (!ack_meta && !ack_s && !ack_d_r && !wake_pulse_r);
        end
        if (rst_n && pkg_handoff) begin
          assert (aon_state inside {AON_RUN, AON_SLEEP, AON_WAKE, AON_ACK});
          assert (!(req_sync && ready_sync) || req_meta);
          if (aon_state != AON_RUN) assert (req_meta && req_sync);
          if (aon_state != AON_ACK) assert (!ack_meta && !ack_s && !ack_d_r && !wake_pulse_r);
          if (aon_state == AON_ACK) begin
            assert (!ack_s || ack_meta);
            assert (!wake_pulse_r || (ack_s && ack_d_r));
            assert (!ack_d_r || ack_s);
            assert (!(ack_s && ack_d_r) || wake_pulse_r);
          end
        end
        if (rst_n && pkg_post) begin
          assert (aon_state inside {AON_RUN, AON_ACK});
          assert (!req_sync || aon_state == AON_ACK);
          assert (!req_meta || req_sync);
          if (aon_state == AON_RUN) assert (!req_meta && !req_sync && !u_aon.ack_r);
          assert (!wake_pulse_r);
          assert (!ack_s || ack_d_r);
          assert (ack_s || !ack_meta);
          if (aon_state == AON_ACK) assert (ack_meta && ack_s);
        end
      end
    end
  end

  // ===========================================================================
  // Helper invariants of the wake proof
  // ===========================================================================
  always_comb begin
    if (CHECK_WAKE) begin
      if (ref_edges >= 4'd5 && ref_edges <= 4'd9) assert (wake_wait_r == '0);
      if (ref_edges >= 4'd9 && wake_wait_r != '0) begin
        assert (u_aon.u_sync_in.meta_r[0]);
        if (wake_wait_r >= 3'd2) assert (u_aon.u_sync_in.sync_r[0]);
        if (wake_wait_r >= 3'd3) assert (aon_state != AON_SLEEP);
      end
    end
  end

endmodule
