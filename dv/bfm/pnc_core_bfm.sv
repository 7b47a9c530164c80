// =============================================================================
// pnc_core_bfm.sv : core model with WFI, wake, quiesce and activity
// =============================================================================

module pnc_core_bfm
  import pnc_pkg::*;
  import pnc_bfm_pkg::*;
#(
    parameter int ID = 0
) (
    input logic i_clk,
    input logic i_cold_rst_n,

    // Domain controls
    input logic i_clk_en,
    input logic i_rst_n,
    input logic i_iso,
    input logic i_pwr_good,

    // Core port group
    input  logic               i_irq,
    input  logic               i_quiesce_req,
    output logic               o_quiesce_ack,
    output logic               o_idle,
    output logic [N_CLASS-1:0] o_activity,

    // Testbench controls
    input logic        i_wfi,
    input logic [15:0] i_quiesce_delay,
    input logic [15:0] i_wake_delay,
    input logic [ 7:0] i_act_rate,
    input logic        i_rand_en,
    input logic [31:0] i_seed,

    // Status
    output logic        o_awake,
    output logic        o_executing,
    output logic [31:0] o_wakes,
    output logic        o_busy,
    output logic [15:0] o_resp_last
);

  // ===========================================================================
  // Domain conditions
  // ===========================================================================
  logic        awake;
  logic        wfi_r;
  logic        ack_r;
  logic        ack_hold_r;
  logic        idle_hold_r;
  logic        iso_q_r;
  logic [15:0] qcount_r;
  logic [15:0] wcount_r;
  logic [31:0] lfsr_r;
  logic [31:0] lfsr_nxt;
  logic [31:0] wakes_r;
  logic [31:0] rng_r;
  logic [15:0] qtarget_r;
  logic [15:0] qspan_r;

  assign awake       = i_clk_en && i_rst_n && !i_iso && i_pwr_good;
  assign o_awake     = awake;
  assign o_executing = awake && !wfi_r && !ack_r;
  assign o_wakes     = wakes_r;

  // ===========================================================================
  // WFI and wake
  // ===========================================================================
  // The WFI flag is architectural state: it survives a domain reset and a
  // power cycle, which the domain model checks were covered by save and
  // restore. Only the cold reset clears it.
  always_ff @(posedge i_clk) begin
    if (!i_cold_rst_n) begin
      wfi_r    <= 1'b0;
      wcount_r <= '0;
      wakes_r  <= '0;
    end else begin
      if (!wfi_r) begin
        wcount_r <= '0;
        if (i_wfi && awake && !ack_r) wfi_r <= 1'b1;
      end else if (i_irq && awake) begin
        if (wcount_r >= i_wake_delay) begin
          wfi_r    <= 1'b0;
          wcount_r <= '0;
          wakes_r  <= wakes_r + 1;
        end else begin
          wcount_r <= wcount_r + 1'b1;
        end
      end else begin
        wcount_r <= '0;
      end
    end
  end

  // ===========================================================================
  // Quiesce handshake
  // ===========================================================================
  // The acknowledge follows the request after the configured number of
  // clocked cycles, or with random delays after a number drawn from 0 to
  // that many at each request. Held in reset, the core reports the request
  // as done.
  always_ff @(posedge i_clk) begin
    if (!i_cold_rst_n) begin
      rng_r     <= rng_seed(i_seed, 0, ID);
      qtarget_r <= '0;
    end else begin
      rng_r <= rng_next(rng_r);
      if (i_quiesce_req == ack_r) qtarget_r <= rng_pick(rng_r, 0, int'(i_quiesce_delay));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_cold_rst_n) begin
      ack_r       <= 1'b0;
      qcount_r    <= '0;
      qspan_r     <= '0;
      o_resp_last <= '0;
    end else if (!i_rst_n || !i_pwr_good) begin
      ack_r    <= i_quiesce_req;
      qcount_r <= '0;
      qspan_r  <= '0;
    end else if (i_quiesce_req != ack_r) begin
      qspan_r <= qspan_r + 1'b1;
      if (i_clk_en) begin
        if (qcount_r >= (i_rand_en ? qtarget_r : i_quiesce_delay)) begin
          o_resp_last <= qspan_r + 1'b1;
          ack_r    <= i_quiesce_req;
          qcount_r <= '0;
        end else begin
          qcount_r <= qcount_r + 1'b1;
        end
      end
    end else begin
      qcount_r <= '0;
      qspan_r  <= '0;
    end
  end

  assign o_busy = i_rst_n && i_pwr_good && (i_quiesce_req != ack_r);

  // ===========================================================================
  // Isolation clamps
  // ===========================================================================
  // Clamped outputs hold the value seen when isolation rose.
  always_ff @(posedge i_clk) begin
    if (!i_cold_rst_n) begin
      iso_q_r     <= 1'b1;
      ack_hold_r  <= 1'b0;
      idle_hold_r <= 1'b0;
    end else begin
      iso_q_r <= i_iso;
      if (!i_iso) begin
        ack_hold_r  <= ack_r;
        idle_hold_r <= wfi_r;
      end
    end
  end

  assign o_quiesce_ack = i_iso ? ack_hold_r : ack_r;
  assign o_idle        = i_iso ? idle_hold_r : wfi_r;

  // ===========================================================================
  // Activity pulses
  // ===========================================================================
  always_comb begin
    lfsr_nxt = lfsr_r ^ (lfsr_r << 13);
    lfsr_nxt = lfsr_nxt ^ (lfsr_nxt >> 17);
    lfsr_nxt = lfsr_nxt ^ (lfsr_nxt << 5);
  end

  always_ff @(posedge i_clk) begin
    if (!i_cold_rst_n) begin
      lfsr_r     <= 32'h9E37_79B9 ^ (32'(ID) * 32'h0101_0101) ^ 32'h1;
      o_activity <= '0;
    end else begin
      lfsr_r <= lfsr_nxt;
      for (int k = 0; k < N_CLASS; k++) begin
        o_activity[k] <= o_executing && (lfsr_r[8*k+:8] < i_act_rate);
      end
    end
  end

endmodule
