// =============================================================================
// pnc_dvfs_rail.sv : ordered voltage and PLL steps of one rail
// =============================================================================

module pnc_dvfs_rail
  import pnc_pkg::*;
#(
    parameter int N_RAIL_PLL = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Targets from the selection pipeline
    input logic                              i_run,
    input logic [     VID_W-1:0]             i_target,
    input logic [N_RAIL_PLL-1:0][FREQ_W-1:0] i_word,
    input logic [N_RAIL_PLL-1:0][ VID_W-1:0] i_need,
    input logic [N_RAIL_PLL-1:0][ VID_W-1:0] i_freq_need,
    input logic [N_RAIL_PLL-1:0]             i_on,
    input logic [N_RAIL_PLL-1:0]             i_live_on,
    input logic                              i_io_on,
    input logic [     VID_W-1:0]             i_io_vid,
    input logic                              i_pkg_sleep,
    input logic [ TIMEOUT_W-1:0]             i_to_rail,
    input logic [ TIMEOUT_W-1:0]             i_to_pll,

    // Regulator
    output logic [VID_W-1:0] o_rail_vid,
    output logic             o_rail_req,
    input  logic             i_rail_ack,

    // PLLs of the rail
    output logic [N_RAIL_PLL-1:0][FREQ_W-1:0] o_pll_freq,
    output logic [N_RAIL_PLL-1:0]             o_pll_update,
    output logic [N_RAIL_PLL-1:0]             o_pll_en,
    input  logic [N_RAIL_PLL-1:0]             i_pll_lock,

    // Readiness terms and status
    output logic                             o_known,
    output logic [     VID_W-1:0]            o_vid_safe,
    output logic [     VID_W-1:0]            o_vid_now,
    output logic [N_RAIL_PLL-1:0][VID_W-1:0] o_need,
    output logic [N_RAIL_PLL-1:0]            o_pll_ok,
    output logic                             o_settled,

    // Timeout pulses
    output logic                  o_to_rail,
    output logic                  o_to_pll,
    output logic [N_RAIL_PLL-1:0] o_to_pll_which
);

  localparam int SEL_W = (N_RAIL_PLL > 1) ? $clog2(N_RAIL_PLL) : 1;
  localparam int TO_CYCLE_W = 4;
  localparam int QUIET_W = 2;

  // Third acknowledge low in a row, synchronizer depth plus one
  localparam logic [QUIET_W-1:0] QUIET_LAST = QUIET_W'(2);

  typedef enum logic [2:0] {
    E_IDLE     = 3'd0,
    E_RAIL_REQ = 3'd1,
    E_RAIL_REL = 3'd2,
    E_PLL_ACK  = 3'd3,
    E_PLL_LOCK = 3'd4,
    E_EN_LOCK  = 3'd5
  } eng_state_e;

  // ===========================================================================
  // Registers
  // ===========================================================================
  eng_state_e                              state_r;
  eng_state_e                              state_nxt;
  logic       [     SEL_W-1:0]             current_r;
  logic       [     SEL_W-1:0]             current_nxt;
  logic       [     SEL_W-1:0]             turn_r;
  logic       [     SEL_W-1:0]             turn_nxt;

  logic       [     VID_W-1:0]             vid_r;
  logic       [     VID_W-1:0]             vid_nxt;
  logic       [     VID_W-1:0]             req_vid_r;
  logic       [     VID_W-1:0]             req_vid_nxt;
  logic                                    req_r;
  logic                                    req_nxt;
  logic                                    sync_r;
  logic                                    sync_nxt;
  logic                                    known_r;
  logic                                    known_nxt;

  logic       [N_RAIL_PLL-1:0]             en_r;
  logic       [N_RAIL_PLL-1:0]             en_nxt;
  logic       [N_RAIL_PLL-1:0]             upd_r;
  logic       [N_RAIL_PLL-1:0]             upd_nxt;
  logic       [N_RAIL_PLL-1:0]             lost_r;
  logic       [N_RAIL_PLL-1:0]             lost_nxt;
  logic       [N_RAIL_PLL-1:0][FREQ_W-1:0] freq_r;
  logic       [N_RAIL_PLL-1:0][FREQ_W-1:0] freq_nxt;
  logic       [N_RAIL_PLL-1:0][ VID_W-1:0] need_r;
  logic       [N_RAIL_PLL-1:0][ VID_W-1:0] need_nxt;

  logic       [TO_CYCLE_W-1:0]             to_cycle_r;
  logic       [ TIMEOUT_W-1:0]             to_count_r;
  logic       [   QUIET_W-1:0]             quiet_r;

  // ===========================================================================
  // Rail decisions
  // ===========================================================================
  logic       [     VID_W-1:0]             vid_safe;
  logic                                    want_up;
  logic                                    want_down;
  logic                                    down_safe;
  logic                                    rail_go;

  // A request lowering the rail may already have moved it below vid_r
  assign vid_safe  = (state_r == E_RAIL_REQ && req_vid_r < vid_r) ? req_vid_r : vid_r;

  assign want_up   = (i_target > vid_r) || (!sync_r && i_target == vid_r);
  assign want_down = i_target < vid_r;

  always_comb begin
    down_safe = !i_io_on || (i_io_vid <= i_target);
    for (int i = 0; i < N_RAIL_PLL; i++) begin
      if (i_live_on[i] && en_r[i] && (need_r[i] > i_target)) begin
        down_safe = 1'b0;
      end
    end
  end

  // ===========================================================================
  // PLL decisions
  // ===========================================================================
  logic [N_RAIL_PLL-1:0] can_en;
  logic [N_RAIL_PLL-1:0] can_upd;
  logic [N_RAIL_PLL-1:0] eligible;
  logic [SEL_W-1:0] pick;
  logic [SEL_W-1:0] pick_next;

  // Only a PLL with a domain not off is enabled, so no wake waits for the
  // lock of a PLL that none of its domains uses
  always_comb begin
    for (int i = 0; i < N_RAIL_PLL; i++) begin
      can_en[i] = i_on[i] && !en_r[i] && !i_pll_lock[i] && known_r && (freq_r[i] == i_word[i])
               && (i_need[i] <= vid_r);
      can_upd[i] = en_r[i] && i_pll_lock[i] && (lost_r[i] || (freq_r[i] != i_word[i]))
                && (i_need[i] <= vid_r);
      eligible[i] = !i_pkg_sleep && (can_en[i] || can_upd[i]);
    end
  end

  // Enables go lowest PLL first, so the uncore PLL, whose domains are the
  // parents of the NPU, locks before the NPU PLL after a package sleep.
  // Updates take turns from turn_r.
  always_comb begin
    int   idx;
    logic found;
    pick  = turn_r;
    found = 1'b0;
    for (int k = 0; k < N_RAIL_PLL; k++) begin
      if (!found && !i_pkg_sleep && can_en[k]) begin
        pick  = SEL_W'(k);
        found = 1'b1;
      end
    end
    for (int k = 0; k < N_RAIL_PLL; k++) begin
      idx = int'(turn_r) + k;
      if (idx >= N_RAIL_PLL) idx = idx - N_RAIL_PLL;
      if (!found && eligible[idx]) begin
        pick  = SEL_W'(idx);
        found = 1'b1;
      end
    end
    pick_next = (int'(pick) == N_RAIL_PLL - 1) ? '0 : pick + SEL_W'(1);
  end

  // Raising comes before any PLL step and lowering after every one
  assign rail_go = want_up || (want_down && down_safe && !(|eligible));

  // ===========================================================================
  // Timeout
  // ===========================================================================
  logic [TIMEOUT_W-1:0] to_limit;
  logic                 expired;

  assign to_limit = (state_r == E_RAIL_REQ || state_r == E_RAIL_REL) ? i_to_rail : i_to_pll;
  assign expired  = (to_limit != '0) && (to_count_r >= to_limit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      to_cycle_r <= '0;
      to_count_r <= '0;
    end else if (state_nxt != state_r || state_r == E_IDLE) begin
      to_cycle_r <= '0;
      to_count_r <= '0;
    end else begin
      to_cycle_r <= to_cycle_r + TO_CYCLE_W'(1);
      if ((&to_cycle_r) && !(&to_count_r)) begin
        to_count_r <= to_count_r + TIMEOUT_W'(1);
      end
    end
  end

  // ===========================================================================
  // Acknowledge quiet count
  // ===========================================================================
  // After a regulator timeout (sync clear) the regulator may have raised its
  // acknowledge in the last cycle of the request, and the synchronizer still
  // hides it. RAIL_REL therefore ends only on the third consecutive low, so
  // that late acknowledge is never taken for the next request.
  logic rel_quiet;

  assign rel_quiet = sync_r || (quiet_r == QUIET_LAST);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= '0;
    end else if (state_r != E_RAIL_REL || i_rail_ack) begin
      quiet_r <= '0;
    end else if (quiet_r != QUIET_LAST) begin
      quiet_r <= quiet_r + QUIET_W'(1);
    end
  end

  // ===========================================================================
  // Step rules
  // ===========================================================================
  always_comb begin
    state_nxt   = state_r;
    current_nxt = current_r;
    turn_nxt    = turn_r;
    vid_nxt     = vid_r;
    req_vid_nxt = req_vid_r;
    req_nxt     = req_r;
    sync_nxt    = sync_r;
    known_nxt   = known_r;
    en_nxt      = en_r;
    upd_nxt     = upd_r;
    lost_nxt    = lost_r;
    freq_nxt    = freq_r;
    need_nxt    = need_r;
    o_to_rail   = 1'b0;
    o_to_pll    = 1'b0;

    // A disabled PLL follows its target word, so the word is settled when
    // the enable rises.
    for (int i = 0; i < N_RAIL_PLL; i++) begin
      if (!en_r[i]) begin
        freq_nxt[i] = i_word[i];
      end
    end

    unique case (state_r)
      E_IDLE: begin
        if (i_run) begin
          if (i_pkg_sleep && (|en_r)) begin
            en_nxt = '0;
          end else if (rail_go) begin
            if (i_rail_ack) begin
              state_nxt = E_RAIL_REL;
            end else begin
              req_nxt     = 1'b1;
              req_vid_nxt = i_target;
              state_nxt   = E_RAIL_REQ;
            end
          end else if (|eligible) begin
            current_nxt = pick;
            turn_nxt    = pick_next;
            if (en_r[pick]) begin
              upd_nxt[pick]  = 1'b1;
              freq_nxt[pick] = i_word[pick];
              need_nxt[pick] = (i_need[pick] > need_r[pick]) ? i_need[pick] : need_r[pick];
              state_nxt      = E_PLL_ACK;
            end else begin
              en_nxt[pick] = 1'b1;
              state_nxt    = E_EN_LOCK;
            end
          end
        end
      end

      E_RAIL_REQ: begin
        if (i_rail_ack) begin
          req_nxt   = 1'b0;
          vid_nxt   = req_vid_r;
          sync_nxt  = 1'b1;
          known_nxt = 1'b1;
          state_nxt = E_RAIL_REL;
        end else if (expired) begin
          req_nxt   = 1'b0;
          vid_nxt   = vid_safe;
          sync_nxt  = 1'b0;
          o_to_rail = 1'b1;
          state_nxt = E_RAIL_REL;
        end
      end

      E_RAIL_REL: begin
        if (!i_rail_ack && rel_quiet) begin
          state_nxt = E_IDLE;
        end else if (expired) begin
          o_to_rail = 1'b1;
          state_nxt = E_IDLE;
        end
      end

      E_PLL_ACK: begin
        if (!i_pll_lock[current_r]) begin
          state_nxt = E_PLL_LOCK;
        end else if (expired) begin
          upd_nxt[current_r]  = 1'b0;
          lost_nxt[current_r] = 1'b1;
          o_to_pll            = 1'b1;
          state_nxt           = E_IDLE;
        end
      end

      E_PLL_LOCK: begin
        if (i_pll_lock[current_r]) begin
          upd_nxt[current_r]  = 1'b0;
          lost_nxt[current_r] = 1'b0;
          state_nxt           = E_IDLE;
        end else if (expired) begin
          upd_nxt[current_r]  = 1'b0;
          lost_nxt[current_r] = 1'b1;
          o_to_pll            = 1'b1;
          state_nxt           = E_IDLE;
        end
      end

      E_EN_LOCK: begin
        if (i_pll_lock[current_r]) begin
          state_nxt = E_IDLE;
        end else if (expired) begin
          o_to_pll  = 1'b1;
          state_nxt = E_IDLE;
        end
      end

      default: begin
        state_nxt = E_IDLE;
      end
    endcase

    // A PLL at rest or being enabled takes the need of the word it runs at,
    // whatever its target word, so a table write made while it waits for an
    // update is seen at once. During an update or after a lost one the need
    // only rises, because the PLL may still be at its old word.
    for (int i = 0; i < N_RAIL_PLL; i++) begin
      if (i_run && en_nxt[i]) begin
        if (!en_r[i] || (!upd_nxt[i] && !lost_nxt[i])) begin
          need_nxt[i] = i_freq_need[i];
        end else if (i_freq_need[i] > need_nxt[i]) begin
          need_nxt[i] = i_freq_need[i];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= E_IDLE;
      current_r <= '0;
      turn_r    <= '0;
      vid_r     <= '0;
      req_vid_r <= '0;
      req_r     <= 1'b0;
      sync_r    <= 1'b0;
      known_r   <= 1'b0;
      en_r      <= '0;
      upd_r     <= '0;
      lost_r    <= '0;
      freq_r    <= '0;
      need_r    <= '0;
    end else begin
      state_r   <= state_nxt;
      current_r <= current_nxt;
      turn_r    <= turn_nxt;
      vid_r     <= vid_nxt;
      req_vid_r <= req_vid_nxt;
      req_r     <= req_nxt;
      sync_r    <= sync_nxt;
      known_r   <= known_nxt;
      en_r      <= en_nxt;
      upd_r     <= upd_nxt;
      lost_r    <= lost_nxt;
      freq_r    <= freq_nxt;
      need_r    <= need_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_rail_vid     = req_vid_r;
  assign o_rail_req     = req_r;
  assign o_pll_freq     = freq_r;
  assign o_pll_update   = upd_r;
  assign o_pll_en       = en_r;
  assign o_known        = known_r;
  assign o_settled      = (state_r == E_IDLE) && sync_r && (vid_r == i_target) && (en_r == '0);
  assign o_vid_safe     = vid_safe;
  assign o_vid_now      = vid_r;
  assign o_need         = need_r;
  assign o_pll_ok       = en_r & i_pll_lock & ~upd_r & ~lost_r;

  // ===========================================================================
  // Timed-out PLL
  // ===========================================================================
  assign o_to_pll_which = o_to_pll ? (N_RAIL_PLL'(1) << current_r) : '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  // Past values are used only once the previous cycle was out of reset
  logic                  sva_live_r;
  logic [N_RAIL_PLL-1:0] sva_lock_fell_r;

  always_ff @(posedge i_clk) begin
    sva_live_r <= i_rst_n;
    if (!i_rst_n) begin
      sva_lock_fell_r <= '0;
    end else begin
      for (int i = 0; i < N_RAIL_PLL; i++) begin
        if (!upd_r[i]) begin
          sva_lock_fell_r[i] <= 1'b0;
        end else if (!i_pll_lock[i]) begin
          sva_lock_fell_r[i] <= 1'b1;
        end
      end
    end
  end

  a_rail_vid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !sva_live_r) o_rail_req && $past(
      o_rail_req
  ) |-> $stable(
      o_rail_vid
  ))
  else $error("rail VID changed during its request");

  a_rail_req_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !sva_live_r) $rose(
      o_rail_req
  ) |-> !$past(
      i_rail_ack
  ))
  else $error("rail request raised while its acknowledge was high");

  a_rail_req_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !sva_live_r) $fell(
      o_rail_req
  ) |-> $past(
      i_rail_ack
  ) || $past(
      expired
  ))
  else $error("rail request dropped before its acknowledge");

  a_rail_down_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !sva_live_r) $rose(
      o_rail_req
  ) && (o_rail_vid < $past(
      vid_r
  )) |-> $past(
      down_safe
  ) && ($past(
      upd_r
  ) == '0))
  else $error("rail lowered below the need of a PLL with a domain not off");

  a_one_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !sva_live_r) !(o_rail_req && (|o_pll_update)))
  else $error("rail request and PLL update at the same time");

  for (genvar i = 0; i < N_RAIL_PLL; i++) begin : g_sva_pll
    a_pll_freq_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !sva_live_r)
      o_pll_update[i] && $past(
        o_pll_update[i]
    ) |-> $stable(
        o_pll_freq[i]
    ))
    else $error("PLL word changed during its update");

    a_pll_upd_rise :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !sva_live_r) $rose(
        o_pll_update[i]
    ) |-> $past(
        i_pll_lock[i]
    ) && $past(
        o_pll_en[i]
    ))
    else $error("PLL update raised while unlocked or disabled");

    a_pll_upd_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !sva_live_r) $rose(
        o_pll_update[i]
    ) || $rose(
        o_pll_en[i]
    ) |-> $past(
        i_need[i]
    ) <= $past(
        vid_r
    ))
    else $error("PLL raised above the settled rail VID");

    a_pll_upd_fall :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !sva_live_r) $fell(
        o_pll_update[i]
    ) |-> ($past(
        sva_lock_fell_r[i]
    ) && $past(
        i_pll_lock[i]
    )) || $past(
        expired
    ))
    else $error("PLL update dropped before the relock completed");

    a_pll_en_rise :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !sva_live_r) $rose(
        o_pll_en[i]
    ) |-> !$past(
        i_pll_lock[i]
    ))
    else $error("PLL enabled while its lock was still high");

    a_pll_en_needed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !sva_live_r) $rose(
        o_pll_en[i]
    ) |-> $past(
        i_on[i]
    ))
    else $error("PLL enabled with every domain off");

    a_pll_en_fall :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !sva_live_r) $fell(
        o_pll_en[i]
    ) |-> $past(
        i_pkg_sleep
    ) && !$past(
        o_pll_update[i]
    ))
    else $error("PLL disabled outside package sleep or during an update");
  end

  // A lowering request leaves every PLL that was enabled with a domain not
  // off at or below the new VID
  for (genvar i = 0; i < N_RAIL_PLL; i++) begin : g_sva_down
    a_rail_down_need :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !sva_live_r) $rose(
        o_rail_req
    ) && (o_rail_vid < $past(
        vid_r
    )) && $past(
        i_live_on[i] && en_r[i]
    ) |-> $past(
        need_r[i]
    ) <= o_rail_vid)
    else $error("rail lowered below the recorded need of PLL %0d", i);

    a_update_need :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !sva_live_r) $rose(
        o_pll_update[i]
    ) |-> need_r[i] >= $past(
        need_r[i]
    ) && need_r[i] >= $past(
        i_need[i]
    ))
    else $error("recorded need of PLL %0d dropped below the old or new word at an update", i);
  end

  a_rail_down_io :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !sva_live_r) $rose(
      o_rail_req
  ) && (o_rail_vid < $past(
      vid_r
  )) && $past(
      i_io_on
  ) |-> $past(
      i_io_vid
  ) <= o_rail_vid)
  else $error("rail lowered below IO_VID with the I/O domain not off");

  // After a timeout, RAIL_REL ends on a low acknowledge only once it has
  // been low for three cycles in a row
  a_rel_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !sva_live_r)
    state_r == E_RAIL_REL && !sync_r && !i_rail_ack && !expired && state_nxt == E_IDLE |->
    $past(
      state_r == E_RAIL_REL && !i_rail_ack, 1
  ) && $past(
      state_r == E_RAIL_REL && !i_rail_ack, 2
  ))
  else $error("RAIL_REL left after a timeout before the acknowledge was quiet");

  a_safe_below_vid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vid_safe <= vid_r
                   && (state_r != E_RAIL_REQ || vid_safe <= req_vid_r))
  else $error("safe VID above the settled or requested VID");
`endif
`endif

endmodule
