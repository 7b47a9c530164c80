// =============================================================================
// pnc_pkg_seq.sv : package sleep sequence and package event source
// =============================================================================

module pnc_pkg_seq
  import pnc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Entry condition
    input logic              i_en,
    input logic [ N_DOM-1:0] i_sw_on,
    input logic [ N_DOM-1:0] i_off,
    input logic [ N_DOM-1:0] i_faulted,
    input logic              i_wake_any,
    input logic              i_psel,
    input logic [TICK_W-1:0] i_now,
    input logic              i_now_valid,

    // Wake timers
    input logic [N_CORE-1:0]             i_timer_arm,
    input logic [N_CORE-1:0][TICK_W-1:0] i_timer_deadline,

    // Voltage and frequency scaling
    output logic             o_dvfs_sleep,
    input  logic [N_PLL-1:0] i_pll_en,
    input  logic             i_dvfs_ready,

    // APB hold and always-on handoff
    output logic              o_apb_hold,
    output logic              o_handoff_req,
    output logic [TICK_W-1:0] o_deadline,
    output logic              o_deadline_valid,
    output logic              o_cancel,
    input  logic              i_handoff_ack,
    input  logic              i_wake_pulse,
    input  logic              i_slept,

    // Status and interrupts
    output logic [PKG_STATE_W-1:0] o_state,
    output logic [     TICK_W-1:0] o_residency,
    output logic                   o_irq_sleep,
    output logic                   o_irq_wake,

    // Package event source
    input  logic                  i_aon_reset,
    input  logic                  i_dvfs_evt_valid,
    input  logic [EVT_CODE_W-1:0] i_dvfs_evt_code,
    input  logic [ EVT_ARG_W-1:0] i_dvfs_evt_arg,
    output logic                  o_dvfs_evt_ack,
    output logic                  o_evt_valid,
    output logic [EVT_CODE_W-1:0] o_evt_code,
    output logic [ EVT_ARG_W-1:0] o_evt_arg,
    input  logic                  i_evt_ack
);

  localparam int DWELL_CYCLES = 32;
  localparam int DWELL_W = $clog2(DWELL_CYCLES);
  localparam int HOLD_CYCLES = 4;
  localparam int STEP_W = $clog2(N_CORE);

  typedef enum logic [PKG_STATE_W-1:0] {
    PS_RUN     = 4'd0,
    PS_PLL_OFF = 4'd1,
    PS_RAIL    = 4'd2,
    PS_HOLD    = 4'd3,
    PS_SCAN    = 4'd4,
    PS_HANDOFF = 4'd5,
    PS_RESUME  = 4'd6,
    PS_RELEASE = 4'd7
  } pkg_state_e;

  // ===========================================================================
  // Registers
  // ===========================================================================
  pkg_state_e               state_r;
  pkg_state_e               state_nxt;
  logic       [DWELL_W-1:0] dwell_r;
  logic       [ STEP_W-1:0] step_r;
  logic       [ TICK_W-1:0] best_r;
  logic                     best_valid_r;
  logic       [ TICK_W-1:0] start_r;
  logic                     slept_r;
  logic                     cancel_r;
  logic                     sleep_r;
  logic                     hold_r;
  logic                     req_r;
  logic       [ TICK_W-1:0] residency_r;
  logic                     aon_pend_r;
  logic                     sleep_pend_r;
  logic                     wake_pend_r;
  logic                     refused_pend_r;

  // ===========================================================================
  // Entry and abort conditions
  // ===========================================================================
  logic                     all_asleep;
  logic                     pkg_pend;
  logic                     ready_terms;
  logic                     entry_ok;
  logic                     dwell_done;
  logic                     entering;
  logic                     abort;

  assign all_asleep = (i_off & ~i_faulted) == '1;
  assign pkg_pend = sleep_pend_r || wake_pend_r || refused_pend_r || aon_pend_r;
  assign ready_terms = i_en && i_now_valid && all_asleep && (i_sw_on == '0) && !i_wake_any;
  assign entry_ok = ready_terms && !pkg_pend;
  assign dwell_done = dwell_r == DWELL_W'(DWELL_CYCLES - 1);
  assign entering = (state_r == PS_PLL_OFF) || (state_r == PS_RAIL) || (state_r == PS_HOLD)
                  || (state_r == PS_SCAN);

  // ===========================================================================
  // Earliest deadline, one timer per SCAN cycle
  // ===========================================================================
  logic [TICK_W-1:0] scan_dl;
  logic [TICK_W-1:0] since;
  logic [TICK_W-1:0] ahead_of_best;
  logic              scan_armed;
  logic              scan_due;
  logic              scan_better;

  assign scan_dl = i_timer_deadline[step_r];
  assign scan_armed = i_timer_arm[step_r];
  assign since = i_now - scan_dl;
  assign ahead_of_best = scan_dl - best_r;
  assign scan_due = (state_r == PS_SCAN) && scan_armed && !since[TICK_W-1];
  assign scan_better = scan_armed && (!best_valid_r || ahead_of_best[TICK_W-1]);

  assign abort = entering && (!ready_terms
                 || (i_psel && (state_r == PS_HOLD || state_r == PS_SCAN)) || scan_due);

  // ===========================================================================
  // Steps
  // ===========================================================================
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      PS_RUN: if (entry_ok && dwell_done) state_nxt = PS_PLL_OFF;
      PS_PLL_OFF: if (i_pll_en == '0) state_nxt = PS_RAIL;
      PS_RAIL: if (i_dvfs_ready) state_nxt = PS_HOLD;
      PS_HOLD: if (step_r == STEP_W'(HOLD_CYCLES - 1)) state_nxt = PS_SCAN;
      PS_SCAN: if (step_r == STEP_W'(N_CORE - 1)) state_nxt = PS_HANDOFF;
      PS_HANDOFF: if (i_wake_pulse) state_nxt = PS_RESUME;
      PS_RESUME: state_nxt = PS_RELEASE;
      PS_RELEASE: if (!i_handoff_ack) state_nxt = PS_RUN;
      // The package state uses 8 of its 16 codes, and no step enters the others
      // verilator coverage_off
      default: state_nxt = PS_RUN;
      // verilator coverage_on
    endcase
    if (abort) begin
      state_nxt = PS_RUN;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= PS_RUN;
      dwell_r <= '0;
      step_r  <= '0;
      sleep_r <= 1'b0;
      hold_r  <= 1'b0;
      req_r   <= 1'b0;
    end else begin
      state_r <= state_nxt;
      dwell_r <= (state_r == PS_RUN && entry_ok && !dwell_done) ? dwell_r + 1'b1 : '0;
      step_r <= (state_nxt == state_r) ? step_r + 1'b1 : '0;
      sleep_r <= (state_nxt != PS_RUN) && (state_nxt != PS_RESUME) && (state_nxt != PS_RELEASE);
      hold_r  <= (state_nxt == PS_HOLD) || (state_nxt == PS_SCAN) || (state_nxt == PS_HANDOFF)
               || (state_nxt == PS_RESUME);
      req_r <= state_nxt == PS_HANDOFF;
    end
  end

  // Best deadline, held from the end of SCAN until the handoff ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_r       <= '0;
      best_valid_r <= 1'b0;
    end else if (state_r == PS_HOLD) begin
      best_valid_r <= 1'b0;
    end else if (state_r == PS_SCAN && scan_better) begin
      best_r       <= scan_dl;
      best_valid_r <= 1'b1;
    end
  end

  // A wake seen during the handoff is passed on until the handoff ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cancel_r <= 1'b0;
    end else if (state_r != PS_HANDOFF || i_wake_pulse) begin
      cancel_r <= 1'b0;
    end else if (i_wake_any || !all_asleep) begin
      cancel_r <= 1'b1;
    end
  end

  // ===========================================================================
  // Residency
  // ===========================================================================
  // The start time becomes the elapsed time at the wake pulse, and is added
  // one cycle later to keep the subtract and the add in separate cycles.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r     <= '0;
      slept_r     <= 1'b0;
      residency_r <= '0;
    end else begin
      if (state_r == PS_SCAN && step_r == STEP_W'(N_CORE - 1)) begin
        start_r <= i_now;
      end else if (state_r == PS_HANDOFF && i_wake_pulse) begin
        start_r <= i_now - start_r;
        slept_r <= i_slept;
      end
      if (state_r == PS_RESUME && slept_r) begin
        residency_r <= residency_r + start_r;
      end
    end
  end

  // ===========================================================================
  // Package event source
  // ===========================================================================
  logic take_aon;
  logic take_sleep;
  logic take_wake;
  logic take_refused;
  logic resume_slept;
  logic resume_refused;

  assign take_aon = i_evt_ack && aon_pend_r;
  assign take_sleep = i_evt_ack && !aon_pend_r && sleep_pend_r;
  assign take_wake = i_evt_ack && !aon_pend_r && !sleep_pend_r && wake_pend_r;
  assign take_refused = i_evt_ack && !aon_pend_r && !sleep_pend_r && !wake_pend_r && refused_pend_r;
  assign resume_slept = state_r == PS_RESUME && slept_r;
  assign resume_refused = (state_r == PS_RESUME && !slept_r) || abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aon_pend_r     <= 1'b0;
      sleep_pend_r   <= 1'b0;
      wake_pend_r    <= 1'b0;
      refused_pend_r <= 1'b0;
    end else begin
      aon_pend_r     <= i_aon_reset || (aon_pend_r && !take_aon);
      sleep_pend_r   <= resume_slept || (sleep_pend_r && !take_sleep);
      wake_pend_r    <= resume_slept || (wake_pend_r && !take_wake);
      refused_pend_r <= resume_refused || (refused_pend_r && !take_refused);
    end
  end

  always_comb begin
    o_evt_valid = 1'b1;
    o_evt_arg   = '0;
    if (aon_pend_r) begin
      o_evt_code = EVT_AON_RESET;
    end else if (sleep_pend_r) begin
      o_evt_code = EVT_PKG_SLEEP;
    end else if (wake_pend_r) begin
      o_evt_code = EVT_PKG_WAKE;
    end else if (refused_pend_r) begin
      o_evt_code = EVT_PKG_REFUSED;
    end else begin
      o_evt_valid = i_dvfs_evt_valid;
      o_evt_code  = i_dvfs_evt_code;
      o_evt_arg   = i_dvfs_evt_arg;
    end
  end

  assign o_dvfs_evt_ack   = i_evt_ack && !pkg_pend;

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_dvfs_sleep     = sleep_r;
  assign o_apb_hold       = hold_r;
  assign o_handoff_req    = req_r;
  assign o_deadline       = best_r;
  assign o_deadline_valid = best_valid_r;
  assign o_cancel         = cancel_r;
  assign o_state          = state_r;
  assign o_residency      = residency_r;
  assign o_irq_sleep      = resume_slept;
  assign o_irq_wake       = resume_slept;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  a_req_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      req_r
  ) |-> $past(
      state_r == PS_SCAN
  ) && hold_r && sleep_r)
  else $error("pkg_seq: handoff request raised outside the end of SCAN");

  a_req_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      req_r
  ) && $past(
      i_rst_n
  ) |-> $past(
      i_wake_pulse
  ))
  else $error("pkg_seq: handoff request dropped before the wake pulse");

  a_deadline_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_r && $past(
      req_r
  ) |-> $stable(
      best_r
  ) && $stable(
      best_valid_r
  ))
  else $error("pkg_seq: deadline changed during the handoff");

  a_hold_covers_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_r |-> hold_r)
  else $error("pkg_seq: handoff request without the APB hold");

  a_cancel_in_handoff :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cancel_r |-> state_r == PS_HANDOFF)
  else $error("pkg_seq: cancel outside the handoff");

  a_evt_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pkg_pend && !i_evt_ack |=> o_evt_valid && $stable(
      o_evt_code
  ) || aon_pend_r)
  else $error("pkg_seq: pending package event changed before it was taken");

  a_wake_after_sleep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sleep_pend_r |-> wake_pend_r)
  else $error("pkg_seq: PKG_WAKE pending ahead of PKG_SLEEP");

  a_entry_all_asleep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == PS_RUN && state_nxt == PS_PLL_OFF |-> all_asleep)
  else $error("pkg_seq: entry started with a domain not asleep");

  // Entry terms held in every cycle from PLL_OFF to the end of SCAN
  logic sva_terms_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == PS_RUN) begin
      sva_terms_r <= 1'b1;
    end else if (entering) begin
      sva_terms_r <= sva_terms_r && ready_terms;
    end
  end

  a_req_after_clean_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      req_r
  ) |-> sva_terms_r && $past(
      all_asleep && !i_wake_any && i_sw_on == '0
  ))
  else $error("pkg_seq: handoff requested after a wake or a domain not asleep in the entry");

  a_cancel_on_wake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == PS_HANDOFF && !i_wake_pulse && (i_wake_any || !all_asleep) |=> cancel_r)
  else $error("pkg_seq: wake in the handoff not passed on as cancel");

  a_cancel_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cancel_r && !i_wake_pulse |=> cancel_r)
  else $error("pkg_seq: cancel dropped before the wake pulse");
`endif
`endif

endmodule
