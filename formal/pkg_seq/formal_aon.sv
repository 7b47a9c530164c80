// =============================================================================
// formal_aon.sv : always-on package wake proof harness
// =============================================================================

module pnc_formal_aon
  import pnc_pkg::*;
#(
    parameter int TB_W         = TICK_W,
    parameter int REF_PER_TICK = 24
) (
    input logic            i_ref_clk,
    input logic            i_rst_n,
    input logic            i_clk_stop,
    input logic            i_clk_start,
    input logic            i_pkg_sleep_req,
    input logic [TB_W-1:0] i_pkg_deadline,
    input logic            i_pkg_deadline_valid,
    input logic            i_pkg_cancel,
    input logic            i_restart_ack,
    input logic            i_wake_pin,
    input logic            i_psel
);

  // ===========================================================================
  // Always-on reset and clock controller
  // ===========================================================================
  logic       clk_req;
  logic       clk_run;
  logic       ref_rst_n;
  logic [3:0] ref_edges;

  pnc_formal_clk_ctrl u_clk_ctrl (
      .i_ref_clk  (i_ref_clk),
      .i_clk_req  (clk_req),
      .i_clk_stop (i_clk_stop),
      .i_clk_start(i_clk_start),
      .o_ref_rst_n(ref_rst_n),
      .o_ref_edges(ref_edges),
      .o_clk_run  (clk_run)
  );

  // ===========================================================================
  // Unit, every control-domain input free
  // ===========================================================================
  logic            ctl_rst_n;
  logic [TB_W-1:0] gray;
  logic            restart;
  logic            ack;
  logic            slept;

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
      .i_restart_ack       (i_restart_ack),
      .i_pkg_sleep_req     (i_pkg_sleep_req),
      .i_pkg_deadline      (i_pkg_deadline),
      .i_pkg_deadline_valid(i_pkg_deadline_valid),
      .i_pkg_cancel        (i_pkg_cancel),
      .o_pkg_sleep_ack     (ack),
      .o_pkg_slept         (slept),
      .i_core_irq          ('0),
      .i_dev_wake          ('0),
      .i_ext_wake          (i_wake_pin),
      .i_psel              (i_psel),
      .o_clk_req           (clk_req),
      .i_clk_ready         (clk_run)
  );

  // ===========================================================================
  // Observers
  // ===========================================================================
  logic       wake_src;
  logic [2:0] wait_r = '0;

  assign wake_src = i_wake_pin || i_psel || i_pkg_cancel;

  // Reference cycles in which a wake source meets a low clock request,
  // whether the clock has stopped or not
  always_ff @(posedge i_ref_clk) begin
    if (wake_src && !clk_req) begin
      wait_r <= (wait_r == 3'd7) ? wait_r : wait_r + 3'd1;
    end else begin
      wait_r <= '0;
    end
  end

  // The clock stopped since the always-on part last left RUN or CLEAR
  logic stopped_r = 1'b0;

  always_ff @(posedge i_ref_clk) begin
    if (u_aon.state_r == 3'd0 || u_aon.state_r == 3'd4) begin
      stopped_r <= 1'b0;
    end else if (!clk_run) begin
      stopped_r <= 1'b1;
    end
  end

  // ===========================================================================
  // Assumptions
  // ===========================================================================
  // Both resets start low. A wake source, once high, stays high while the
  // clock is stopped, as a level source or the cancel flop does.
  logic wake_src_r = 1'b0;

  always_ff @(posedge i_ref_clk) begin
    wake_src_r <= wake_src;
  end

  always_comb begin
    if (!ref_rst_n) assume (!i_rst_n);
    if (wake_src_r && !clk_run) assume (wake_src);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // A wake raises the clock request within three reference cycles. The
  // acknowledge is high only on a running clock, and its slept flag tells
  // whether the clock stopped in the handoff.
  always_comb begin
    if (ref_rst_n) begin
      assert (wait_r <= 3'd3);
      if (ack) assert (clk_run);
      if (ack) assert (slept == stopped_r);
    end
  end

endmodule
