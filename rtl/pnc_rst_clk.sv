// =============================================================================
// pnc_rst_clk.sv : resets, time base, wake timers and synchronizers
// =============================================================================

module pnc_rst_clk
  import pnc_pkg::*;
#(
    parameter int TB_W         = TICK_W,
    parameter int REF_PER_TICK = 24
) (
    // Clocks and resets
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_ref_clk,
    input  logic i_ref_rst_n,
    output logic o_rst_n,
    output logic o_rst_sw_n,

    // Time base
    output logic [TB_W-1:0] o_now,
    output logic            o_now_valid,
    output logic            o_tick,
    output logic            o_aon_reset,

    // Wake timers
    input  logic [N_CORE-1:0][TB_W-1:0] i_timer_deadline,
    input  logic [N_CORE-1:0]           i_timer_arm,
    output logic [N_CORE-1:0]           o_timer_fire,

    // Asynchronous inputs
    input logic [   N_CORE-1:0]              i_core_idle,
    input logic [   N_CORE-1:0]              i_core_quiesce_ack,
    input logic [   N_CORE-1:0]              i_core_irq,
    input logic [N_CLUSTER-1:0][DIRTY_W-1:0] i_l2_dirty_gray,
    input logic [N_CLUSTER-1:0]              i_l2_flush_done,
    input logic [    N_DOM-1:0]              i_dom_save_ack,
    input logic [    N_DOM-1:0]              i_dom_restore_ack,
    input logic [    N_RET-1:0]              i_dom_ret_ack,
    input logic [    N_DOM-1:0][  N_SEG-1:0] i_dom_seg_ack,
    input logic [   N_RAIL-1:0]              i_rail_ack,
    input logic [    N_PLL-1:0]              i_pll_lock,
    input logic [    N_DEV-1:0]              i_dev_wake,
    input logic                              i_ext_wake,

    // Synchronized inputs
    output logic [   N_CORE-1:0]              o_core_idle_s,
    output logic [   N_CORE-1:0]              o_core_quiesce_ack_s,
    output logic [   N_CORE-1:0]              o_core_irq_s,
    output logic [N_CLUSTER-1:0][DIRTY_W-1:0] o_l2_dirty_gray_s,
    output logic [N_CLUSTER-1:0]              o_l2_flush_done_s,
    output logic [    N_DOM-1:0]              o_dom_save_ack_s,
    output logic [    N_DOM-1:0]              o_dom_restore_ack_s,
    output logic [    N_RET-1:0]              o_dom_ret_ack_s,
    output logic [    N_DOM-1:0][  N_SEG-1:0] o_dom_seg_ack_s,
    output logic [   N_RAIL-1:0]              o_rail_ack_s,
    output logic [    N_PLL-1:0]              o_pll_lock_s,
    output logic [    N_DEV-1:0]              o_dev_wake_s,
    output logic                              o_ext_wake_s,

    // Domain clock-enable and reset outputs
    input  logic [N_DOM-1:0] i_dom_clk_en_nxt,
    input  logic [N_DOM-1:0] i_dom_rst_n_nxt,
    output logic [N_DOM-1:0] o_dom_clk_en,
    output logic [N_DOM-1:0] o_dom_rst_n,

    // Package sleep handoff
    input  logic            i_pkg_sleep_req,
    input  logic [TB_W-1:0] i_pkg_deadline,
    input  logic            i_pkg_deadline_valid,
    output logic            o_pkg_sleep_ack,
    output logic            o_pkg_wake,
    output logic            o_pkg_slept,
    input  logic            i_pkg_cancel,
    input  logic            i_psel,

    // Control clock request
    output logic o_clk_req,
    input  logic i_clk_ready
);

  localparam int RST_EARLY_STAGES = 2;
  localparam int RST_STAGES = 8;

  function automatic logic [TB_W-1:0] gray_to_bin(input logic [TB_W-1:0] gray);
    logic [TB_W-1:0] bin;
    bin[TB_W-1] = gray[TB_W-1];
    for (int i = TB_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // ===========================================================================
  // Always-on part
  // ===========================================================================
  logic            ctl_rst_n;
  logic [TB_W-1:0] aon_gray;
  logic            aon_restart;
  logic            aon_pkg_ack;
  logic            aon_pkg_slept;
  logic            restart_ack_r;

  pnc_aon #(
      .TB_W        (TB_W),
      .REF_PER_TICK(REF_PER_TICK)
  ) u_aon (
      .i_ref_clk           (i_ref_clk),
      .i_ref_rst_n         (i_ref_rst_n),
      .i_rst_n             (i_rst_n),
      .o_ctl_rst_n         (ctl_rst_n),
      .o_gray              (aon_gray),
      .o_restart           (aon_restart),
      .i_restart_ack       (restart_ack_r),
      .i_pkg_sleep_req     (i_pkg_sleep_req),
      .i_pkg_deadline      (i_pkg_deadline),
      .i_pkg_deadline_valid(i_pkg_deadline_valid),
      .i_pkg_cancel        (i_pkg_cancel),
      .o_pkg_sleep_ack     (aon_pkg_ack),
      .o_pkg_slept         (aon_pkg_slept),
      .i_core_irq          (i_core_irq),
      .i_dev_wake          (i_dev_wake),
      .i_ext_wake          (i_ext_wake),
      .i_psel              (i_psel),
      .o_clk_req           (o_clk_req),
      .i_clk_ready         (i_clk_ready)
  );

  // ===========================================================================
  // Control reset
  // ===========================================================================
  logic       rst_early_n;
  logic       rst_n;
  logic [1:0] sw_delay_r;

  // The early reset releases six cycles ahead and clears the synchronizers,
  // so they hold live values by the time the rest of the logic leaves reset.
  pnc_rst_sync #(
      .STAGES(RST_EARLY_STAGES)
  ) u_rst_sync_early (
      .i_clk  (i_clk),
      .i_rst_n(ctl_rst_n),
      .o_rst_n(rst_early_n)
  );

  pnc_rst_sync #(
      .STAGES(RST_STAGES)
  ) u_rst_sync_main (
      .i_clk  (i_clk),
      .i_rst_n(ctl_rst_n),
      .o_rst_n(rst_n)
  );

  // Switch-enable reset lags by two cycles and releases with the main reset.
  // The delay flops carry no reset of their own.
  always_ff @(posedge i_clk) begin
    sw_delay_r <= {sw_delay_r[0], rst_n};
  end

  assign o_rst_n    = rst_n;
  assign o_rst_sw_n = rst_n | sw_delay_r[1];

  // ===========================================================================
  // Time base receiver
  // ===========================================================================
  logic [TB_W-1:0] gray_s;
  logic            restart_s;
  logic [TB_W-1:0] now_nxt;
  logic [TB_W-1:0] now_r;
  logic [TB_W-1:0] now_gray;
  logic            now_valid;
  logic            restart_seen;
  logic            tick_r;
  logic            aon_reset_r;

  pnc_sync #(
      .WIDTH      (TB_W),
      .RESET_VALUE('0)
  ) u_sync_gray (
      .i_clk  (i_clk),
      .i_rst_n(rst_early_n),
      .i_async(aon_gray),
      .o_sync (gray_s)
  );

  // A control reset leaves the flag and its acknowledge high, so a restart
  // in flight completes without a pulse.
  pnc_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_sync_restart (
      .i_clk  (i_clk),
      .i_rst_n(rst_early_n),
      .i_async(aon_restart),
      .o_sync (restart_s)
  );

  assign now_nxt      = gray_to_bin(gray_s);
  assign now_valid    = !restart_s && !restart_ack_r;
  assign restart_seen = restart_s && !restart_ack_r;

  // The tick compares in Gray code, keeping the decode chain off its path
  assign now_gray     = now_r ^ (now_r >> 1);

  always_ff @(posedge i_clk) begin
    if (!rst_early_n) begin
      restart_ack_r <= 1'b1;
      now_r         <= '0;
      tick_r        <= 1'b0;
    end else begin
      restart_ack_r <= restart_s;
      now_r         <= now_nxt;
      tick_r        <= now_valid && (gray_s != now_gray);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      aon_reset_r <= 1'b0;
    end else begin
      aon_reset_r <= restart_seen;
    end
  end

  // Validity drops with the synchronized flag itself, one cycle ahead of a
  // torn sample reaching now_r.
  assign o_now       = now_r;
  assign o_now_valid = now_valid;
  assign o_tick      = tick_r && now_valid;
  assign o_aon_reset = aon_reset_r;

  // ===========================================================================
  // Wake timers
  // ===========================================================================
  pnc_timers #(
      .N_TIMER(N_CORE),
      .TB_W   (TB_W)
  ) u_timers (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_now      (now_r),
      .i_now_valid(now_valid),
      .i_fire_all (restart_seen),
      .i_arm      (i_timer_arm),
      .i_deadline (i_timer_deadline),
      .o_fire     (o_timer_fire)
  );

  // ===========================================================================
  // Package sleep acknowledge
  // ===========================================================================
  logic pkg_ack_s;
  logic pkg_ack_d;
  logic pkg_wake_r;

  logic pkg_slept_s;

  pnc_sync #(
      .WIDTH      (2),
      .RESET_VALUE(2'b00)
  ) u_sync_pkg_ack (
      .i_clk  (i_clk),
      .i_rst_n(rst_early_n),
      .i_async({aon_pkg_slept, aon_pkg_ack}),
      .o_sync ({pkg_slept_s, pkg_ack_s})
  );

  always_ff @(posedge i_clk) begin
    if (!rst_early_n) begin
      pkg_ack_d <= 1'b1;
    end else begin
      pkg_ack_d <= pkg_ack_s;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      pkg_wake_r <= 1'b0;
    end else begin
      pkg_wake_r <= pkg_ack_s && !pkg_ack_d;
    end
  end

  assign o_pkg_sleep_ack = pkg_ack_s;
  assign o_pkg_wake      = pkg_wake_r;
  assign o_pkg_slept     = pkg_slept_s;

  // ===========================================================================
  // Synchronizer bank
  // ===========================================================================
  pnc_sync #(
      .WIDTH      (N_CORE),
      .RESET_VALUE('0)
  ) u_sync_core_idle (
      .i_clk  (i_clk),
      .i_rst_n(rst_early_n),
      .i_async(i_core_idle),
      .o_sync (o_core_idle_s)
  );

  pnc_sync #(
      .WIDTH      (N_CORE),
      .RESET_VALUE('0)
  ) u_sync_core_quiesce_ack (
      .i_clk  (i_clk),
      .i_rst_n(rst_early_n),
      .i_async(i_core_quiesce_ack),
      .o_sync (o_core_quiesce_ack_s)
  );

  pnc_sync #(
      .WIDTH      (N_CORE),
      .RESET_VALUE('0)
  ) u_sync_core_irq (
      .i_clk  (i_clk),
      .i_rst_n(rst_early_n),
      .i_async(i_core_irq),
      .o_sync (o_core_irq_s)
  );

  pnc_sync #(
      .WIDTH      (N_CLUSTER * DIRTY_W),
      .RESET_VALUE('0)
  ) u_sync_l2_dirty_gray (
      .i_clk  (i_clk),
      .i_rst_n(rst_early_n),
      .i_async(i_l2_dirty_gray),
      .o_sync (o_l2_dirty_gray_s)
  );

  pnc_sync #(
      .WIDTH      (N_CLUSTER),
      .RESET_VALUE('0)
  ) u_sync_l2_flush_done (
      .i_clk  (i_clk),
      .i_rst_n(rst_early_n),
      .i_async(i_l2_flush_done),
      .o_sync (o_l2_flush_done_s)
  );

  pnc_sync #(
      .WIDTH      (N_DOM),
      .RESET_VALUE('0)
  ) u_sync_dom_save_ack (
      .i_clk  (i_clk),
      .i_rst_n(rst_early_n),
      .i_async(i_dom_save_ack),
      .o_sync (o_dom_save_ack_s)
  );

  pnc_sync #(
      .WIDTH      (N_DOM),
      .RESET_VALUE('0)
  ) u_sync_dom_restore_ack (
      .i_clk  (i_clk),
      .i_rst_n(rst_early_n),
      .i_async(i_dom_restore_ack),
      .o_sync (o_dom_restore_ack_s)
  );

  pnc_sync #(
      .WIDTH      (N_RET),
      .RESET_VALUE('0)
  ) u_sync_dom_ret_ack (
      .i_clk  (i_clk),
      .i_rst_n(rst_early_n),
      .i_async(i_dom_ret_ack),
      .o_sync (o_dom_ret_ack_s)
  );

  pnc_sync #(
      .WIDTH      (N_DOM * N_SEG),
      .RESET_VALUE('0)
  ) u_sync_dom_seg_ack (
      .i_clk  (i_clk),
      .i_rst_n(rst_early_n),
      .i_async(i_dom_seg_ack),
      .o_sync (o_dom_seg_ack_s)
  );

  pnc_sync #(
      .WIDTH      (N_RAIL),
      .RESET_VALUE('0)
  ) u_sync_rail_ack (
      .i_clk  (i_clk),
      .i_rst_n(rst_early_n),
      .i_async(i_rail_ack),
      .o_sync (o_rail_ack_s)
  );

  pnc_sync #(
      .WIDTH      (N_PLL),
      .RESET_VALUE('0)
  ) u_sync_pll_lock (
      .i_clk  (i_clk),
      .i_rst_n(rst_early_n),
      .i_async(i_pll_lock),
      .o_sync (o_pll_lock_s)
  );

  pnc_sync #(
      .WIDTH      (N_DEV + 1),
      .RESET_VALUE('0)
  ) u_sync_wake (
      .i_clk  (i_clk),
      .i_rst_n(rst_early_n),
      .i_async({i_ext_wake, i_dev_wake}),
      .o_sync ({o_ext_wake_s, o_dev_wake_s})
  );

  // ===========================================================================
  // Domain clock-enable and reset outputs
  // ===========================================================================
  logic [N_DOM-1:0] dom_clk_en_r;
  logic [N_DOM-1:0] dom_rst_n_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      dom_clk_en_r <= '0;
      dom_rst_n_r  <= '0;
    end else begin
      dom_clk_en_r <= i_dom_clk_en_nxt;
      dom_rst_n_r  <= i_dom_rst_n_nxt;
    end
  end

  assign o_dom_clk_en = dom_clk_en_r;
  assign o_dom_rst_n  = dom_rst_n_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  // The switch reset delay flops are unknown for the first two edges
  /* verilator lint_off PROCASSINIT */  // simulation-only edge count, starts at 0
  int unsigned sva_edges = 0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge i_clk) begin
    if (sva_edges < 4) begin
      sva_edges <= sva_edges + 1;
    end
  end

  a_rst_sw_lags :
  assert property (@(posedge i_clk) disable iff (sva_edges < 4) $fell(
      rst_n
  ) |-> o_rst_sw_n ##1 o_rst_sw_n ##1 !o_rst_sw_n);

  a_rst_sw_releases :
  assert property (@(posedge i_clk) disable iff (sva_edges < 4) rst_n |-> o_rst_sw_n);

  a_dom_outputs_off :
  assert property (@(posedge i_clk) disable iff (sva_edges < 4)
                   !rst_n |=> dom_clk_en_r == '0 && dom_rst_n_r == '0);

  a_aon_reset_pulse :
  assert property (@(posedge i_clk) disable iff (!rst_n || sva_edges < 4) aon_reset_r |-> !now_valid ##1 !aon_reset_r);

  // The time base steps by one tick, except across a package sleep, when
  // the control clock may have been stopped
  a_now_steps :
  assert property (@(posedge i_clk) disable iff (!rst_n || sva_edges < 4) now_valid && $past(
      now_valid
  ) && !$past(
      i_pkg_sleep_req
  ) |-> now_r - $past(
      now_r
  ) <= TB_W'(1));

  a_tick_on_step :
  assert property (@(posedge i_clk) disable iff (!rst_n || sva_edges < 4) $past(
      rst_n
  ) |-> o_tick == (now_valid && $past(
      now_valid
  ) && now_r != $past(
      now_r
  )));

  a_pkg_wake_pulse :
  assert property (@(posedge i_clk) disable iff (!rst_n || sva_edges < 4) pkg_wake_r |-> $past(
      pkg_ack_s
  ) ##1 !pkg_wake_r);

  a_pkg_ack_on_request :
  assert property (@(posedge i_clk) disable iff (!rst_n || sva_edges < 4) $past(
      rst_n
  ) && $rose(
      pkg_ack_s
  ) |-> i_pkg_sleep_req);

  a_pkg_req_held :
  assert property (@(posedge i_clk) disable iff (!rst_n || sva_edges < 4) $fell(
      i_pkg_sleep_req
  ) |-> $past(
      pkg_ack_s
  ));

  a_pkg_req_after_ack_low :
  assert property (@(posedge i_clk) disable iff (!rst_n || sva_edges < 4) $rose(
      i_pkg_sleep_req
  ) |-> !$past(
      pkg_ack_s
  ));

  a_pkg_deadline_stable :
  assert property (@(posedge i_clk) disable iff (!rst_n || sva_edges < 4) i_pkg_sleep_req && $past(
      i_pkg_sleep_req
  ) && !$past(
      pkg_ack_s
  ) |-> $stable(
      i_pkg_deadline
  ) && $stable(
      i_pkg_deadline_valid
  ));
`endif
`endif

endmodule
