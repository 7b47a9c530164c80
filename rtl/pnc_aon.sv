// =============================================================================
// pnc_aon.sv : always-on time base, clock request and package wake
// =============================================================================

module pnc_aon
  import pnc_pkg::*;
#(
    parameter int TB_W         = TICK_W,
    parameter int REF_PER_TICK = 24
) (
    input  logic i_ref_clk,
    input  logic i_ref_rst_n,
    input  logic i_rst_n,
    output logic o_ctl_rst_n,

    // Time base to the control domain
    output logic [TB_W-1:0] o_gray,
    output logic            o_restart,
    input  logic            i_restart_ack,

    // Package sleep handoff
    input  logic            i_pkg_sleep_req,
    input  logic [TB_W-1:0] i_pkg_deadline,
    input  logic            i_pkg_deadline_valid,
    input  logic            i_pkg_cancel,
    output logic            o_pkg_sleep_ack,
    output logic            o_pkg_slept,

    // Wake sources
    input logic [N_CORE-1:0] i_core_irq,
    input logic [ N_DEV-1:0] i_dev_wake,
    input logic              i_ext_wake,
    input logic              i_psel,

    // Control clock request
    output logic o_clk_req,
    input  logic i_clk_ready
);

  localparam int PRESCALE_W = $clog2(REF_PER_TICK);

  // A controller that has begun a stop drops ready within 8 reference cycles
  // of the request rising again. Two synchronizer stages and one late
  // resolution put the last such fall in cycle 10 of WAKE.
  localparam int CONFIRM_CYCLES = 11;
  localparam int CONFIRM_W = $clog2(CONFIRM_CYCLES);

  typedef enum logic [2:0] {
    PKG_RUN   = 3'd0,
    PKG_SLEEP = 3'd1,
    PKG_WAKE  = 3'd2,
    PKG_ACK   = 3'd3,
    PKG_CLEAR = 3'd4
  } pkg_state_e;

  function automatic logic [TB_W-1:0] gray_to_bin(input logic [TB_W-1:0] gray);
    logic [TB_W-1:0] bin;
    bin[TB_W-1] = gray[TB_W-1];
    for (int i = TB_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // ===========================================================================
  // Resets
  // ===========================================================================
  logic aon_rst_n;
  logic ctl_rst_seen_n;

  pnc_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync_ref_rst (
      .i_clk  (i_ref_clk),
      .i_rst_n(1'b1),
      .i_async(i_ref_rst_n),
      .o_sync (aon_rst_n)
  );

  // The control reset pin is captured asynchronously, because a pulse may be
  // far shorter than a reference cycle while the control clock runs.
  pnc_rst_sync #(
      .STAGES(2)
  ) u_rst_sync_ctl (
      .i_clk  (i_ref_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(ctl_rst_seen_n)
  );

  // ===========================================================================
  // Input synchronizers
  // ===========================================================================
  logic wake_any;
  logic ready_s;
  logic req_s;
  logic restart_ack_s;
  logic wake_s;

  // The sources share one synchronizer. Their OR can only glitch low, which
  // delays a wake by one reference cycle at most.
  assign wake_any = (|i_core_irq) | (|i_dev_wake) | i_ext_wake | i_psel | i_pkg_cancel;

  // The request resets to 1, so that no decision and no clearing of the
  // restart guard is taken on a reset value.
  pnc_sync #(
      .WIDTH      (4),
      .RESET_VALUE(4'b0100)
  ) u_sync_in (
      .i_clk  (i_ref_clk),
      .i_rst_n(aon_rst_n),
      .i_async({i_clk_ready, i_pkg_sleep_req, i_restart_ack, wake_any}),
      .o_sync ({ready_s, req_s, restart_ack_s, wake_s})
  );

  // ===========================================================================
  // Time base
  // ===========================================================================
  logic [PRESCALE_W-1:0] prescale_r;
  logic [      TB_W-1:0] gray_r;
  logic [      TB_W-1:0] now_bin;
  logic [      TB_W-1:0] now_inc;
  logic                  tick_due;
  logic                  restart_r;
  logic                  restarted_r;

  assign now_bin  = gray_to_bin(gray_r);
  assign now_inc  = now_bin + 1'b1;
  assign tick_due = prescale_r == PRESCALE_W'(REF_PER_TICK - 1);

  always_ff @(posedge i_ref_clk) begin
    if (!aon_rst_n) begin
      prescale_r <= '0;
      gray_r     <= '0;
    end else begin
      prescale_r <= tick_due ? '0 : prescale_r + 1'b1;
      if (tick_due) begin
        gray_r <= now_inc ^ (now_inc >> 1);
      end
    end
  end

  // Restart flag, raised in the cycle the counter is cleared
  always_ff @(posedge i_ref_clk) begin
    if (!aon_rst_n) begin
      restart_r <= 1'b1;
    end else if (restart_ack_s) begin
      restart_r <= 1'b0;
    end
  end

  // A request pending across an always-on reset is always refused, because
  // its deadline belongs to the old time base and the control domain must
  // see the timers fire before the package may sleep.
  always_ff @(posedge i_ref_clk) begin
    if (!aon_rst_n) begin
      restarted_r <= 1'b1;
    end else if (!req_s) begin
      restarted_r <= 1'b0;
    end
  end

  assign o_gray    = gray_r;
  assign o_restart = restart_r;

  // ===========================================================================
  // Package sleep and clock request
  // ===========================================================================
  pkg_state_e                 state_r;
  pkg_state_e                 state_nxt;
  logic                       boot_r;
  logic                       boot;
  logic                       clear_done;
  logic       [     TB_W-1:0] deadline_diff;
  logic                       deadline_hit;
  logic                       refuse;
  logic                       wake;
  logic                       clk_req_r;
  logic                       ack_r;
  logic                       slept_r;
  logic       [CONFIRM_W-1:0] confirm_r;
  logic                       confirmed;

  // The deadline is stable from the request until the acknowledge
  assign deadline_diff = now_bin - i_pkg_deadline;
  assign deadline_hit  = i_pkg_deadline_valid && !deadline_diff[TB_W-1];

  assign boot          = boot_r || !ctl_rst_seen_n;
  assign refuse        = wake_s || deadline_hit || restart_r || restart_ack_s || restarted_r;
  assign wake          = wake_s || deadline_hit || boot;
  assign clear_done    = (state_r == PKG_CLEAR) && ctl_rst_seen_n && ready_s && !req_s;

  // Ready high in WAKE is taken as a running clock only after it was seen
  // low in the handoff, or once no permitted late stop can still show.
  assign confirmed     = ready_s && (slept_r || confirm_r == CONFIRM_W'(CONFIRM_CYCLES - 1));

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      PKG_RUN: begin
        if (boot) begin
          state_nxt = PKG_CLEAR;
        end else if (req_s && ready_s && refuse) begin
          state_nxt = PKG_ACK;
        end else if (req_s && ready_s) begin
          state_nxt = PKG_SLEEP;
        end
      end
      PKG_SLEEP: begin
        if (wake) begin
          state_nxt = PKG_WAKE;
        end
      end
      PKG_WAKE: begin
        if (confirmed && boot) begin
          state_nxt = PKG_CLEAR;
        end else if (confirmed) begin
          state_nxt = PKG_ACK;
        end
      end
      PKG_ACK: begin
        if (boot) begin
          state_nxt = PKG_CLEAR;
        end else if (!req_s) begin
          state_nxt = PKG_RUN;
        end
      end
      PKG_CLEAR: begin
        if (clear_done) begin
          state_nxt = PKG_RUN;
        end
      end
      default: state_nxt = PKG_RUN;
    endcase
  end

  always_ff @(posedge i_ref_clk) begin
    if (!aon_rst_n) begin
      state_r   <= PKG_RUN;
      clk_req_r <= 1'b1;
      ack_r     <= 1'b0;
    end else begin
      state_r   <= state_nxt;
      clk_req_r <= state_nxt != PKG_SLEEP;
      ack_r     <= state_nxt == PKG_ACK;
    end
  end

  // Slept flag, set once ready is seen low in the handoff and stable
  // through the acknowledge of the handoff it describes
  always_ff @(posedge i_ref_clk) begin
    if (!aon_rst_n) begin
      slept_r <= 1'b0;
    end else if ((state_r == PKG_SLEEP || state_r == PKG_WAKE) && !ready_s) begin
      slept_r <= 1'b1;
    end else if (state_nxt == PKG_RUN || state_nxt == PKG_CLEAR) begin
      slept_r <= 1'b0;
    end
  end

  // Cycles of WAKE, held at the last one
  always_ff @(posedge i_ref_clk) begin
    if (!aon_rst_n || state_r != PKG_WAKE) begin
      confirm_r <= '0;
    end else if (confirm_r != CONFIRM_W'(CONFIRM_CYCLES - 1)) begin
      confirm_r <= confirm_r + 1'b1;
    end
  end

  // Control reset hold, kept until the clock runs and the old request is gone
  always_ff @(posedge i_ref_clk) begin
    if (!aon_rst_n) begin
      boot_r <= 1'b0;
    end else if (!ctl_rst_seen_n) begin
      boot_r <= 1'b1;
    end else if (clear_done) begin
      boot_r <= 1'b0;
    end
  end

  assign o_ctl_rst_n     = ctl_rst_seen_n && !boot_r;
  assign o_clk_req       = clk_req_r;
  assign o_pkg_sleep_ack = ack_r;
  assign o_pkg_slept     = slept_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  // The reset synchronizer itself is unknown for the first edges
  /* verilator lint_off PROCASSINIT */  // simulation-only edge count, starts at 0
  int unsigned sva_edges = 0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge i_ref_clk) begin
    if (sva_edges < 4) begin
      sva_edges <= sva_edges + 1;
    end
  end

  a_gray_one_bit :
  assert property (@(posedge i_ref_clk) disable iff (sva_edges < 4) aon_rst_n && $past(
      aon_rst_n
  ) |-> $countones(
      gray_r ^ $past(gray_r)
  ) <= 1);

  a_clk_req_state :
  assert property (@(posedge i_ref_clk) disable iff (sva_edges < 4)
                   clk_req_r == (state_r != PKG_SLEEP));

  a_ack_state :
  assert property (@(posedge i_ref_clk) disable iff (sva_edges < 4) ack_r == (state_r == PKG_ACK));

  a_clk_req_falls_when_ready :
  assert property (@(posedge i_ref_clk) disable iff (sva_edges < 4) $fell(
      clk_req_r
  ) |-> $past(
      ready_s
  ));

  a_clk_req_rises_on_exit :
  assert property (@(posedge i_ref_clk) disable iff (sva_edges < 4) $rose(
      clk_req_r
  ) |-> $past(
      state_r == PKG_SLEEP
  ) || !$past(
      aon_rst_n
  ));

  a_ack_rises_on_request :
  assert property (@(posedge i_ref_clk) disable iff (sva_edges < 4) $rose(ack_r) |-> $past(req_s));

  a_ack_falls_on_release :
  assert property (@(posedge i_ref_clk) disable iff (sva_edges < 4) $fell(
      ack_r
  ) |-> !$past(
      req_s
  ) || $past(
      boot
  ) || !$past(
      aon_rst_n
  ));

  a_no_sleep_in_boot :
  assert property (@(posedge i_ref_clk) disable iff (sva_edges < 4)
                   aon_rst_n && boot |=> state_r != PKG_SLEEP ||
                   $past(
      state_r == PKG_SLEEP
  ));

  a_slept_stable :
  assert property (@(posedge i_ref_clk) disable iff (sva_edges < 4) aon_rst_n && ack_r && $past(
      ack_r
  ) |-> $stable(
      slept_r
  ));

  a_clear_holds_reset :
  assert property (@(posedge i_ref_clk) disable iff (sva_edges < 4)
                   state_r == PKG_CLEAR |-> boot_r);

  a_sleep_on_request :
  assert property (@(posedge i_ref_clk) disable iff (sva_edges < 4) $fell(
      clk_req_r
  ) && $past(
      aon_rst_n
  ) |-> $past(
      req_s && ready_s && !refuse && !boot
  ));

  a_wake_restarts_clock :
  assert property (@(posedge i_ref_clk) disable iff (sva_edges < 4)
                   aon_rst_n && state_r == PKG_SLEEP && wake |=> clk_req_r);

  a_kept_clock_waits :
  assert property (@(posedge i_ref_clk) disable iff (sva_edges < 4)
                   aon_rst_n && state_r == PKG_WAKE && !slept_r &&
                   confirm_r != CONFIRM_W'(CONFIRM_CYCLES - 1) |=> state_r == PKG_WAKE ||
                   !aon_rst_n);

  a_slept_on_stop :
  assert property (@(posedge i_ref_clk) disable iff (sva_edges < 4) $rose(
      slept_r
  ) |-> $past(
      (state_r == PKG_SLEEP || state_r == PKG_WAKE) && !ready_s
  ));

`endif
`endif

endmodule
