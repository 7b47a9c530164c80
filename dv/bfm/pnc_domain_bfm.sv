// =============================================================================
// pnc_domain_bfm.sv : power domain model with switches and retention
// =============================================================================

module pnc_domain_bfm
  import pnc_pkg::*;
  import pnc_bfm_pkg::*;
#(
    parameter int ID = 0
) (
    input logic i_clk,
    input logic i_por_n,
    input logic i_cold_rst_n,
    input logic i_chk_en,

    // Domain port group
    input  logic [N_SEG-1:0] i_seg_en,
    output logic [N_SEG-1:0] o_seg_ack,
    input  logic             i_clk_en,
    input  logic             i_iso,
    input  logic             i_rst_n,
    input  logic             i_save_req,
    output logic             o_save_ack,
    input  logic             i_restore_req,
    output logic             o_restore_ack,
    input  logic             i_ret_req,
    output logic             o_ret_ack,

    // Testbench controls
    input logic [N_SEG-1:0][15:0] i_seg_on_delay,
    input logic [N_SEG-1:0][15:0] i_seg_off_delay,
    input logic [N_SEG-1:0]       i_seg_stuck_on,
    input logic [N_SEG-1:0]       i_seg_stuck_off,
    input logic [     15:0]       i_save_delay,
    input logic [     15:0]       i_restore_delay,
    input logic [     15:0]       i_release_delay,
    input logic                   i_save_stuck,
    input logic                   i_restore_stuck,
    input logic                   i_rand_en,
    input logic [     31:0]       i_seed,

    // Retention handshake controls: capture and put-back delays, acknowledge
    // stuck low or high, dropped unasked after N held cycles or at once, and
    // a withdrawn request still taken
    input logic [15:0] i_ret_delay,
    input logic [15:0] i_ret_rel_delay,
    input logic        i_ret_stuck_low,
    input logic        i_ret_stuck_high,
    input logic [15:0] i_ret_drop_after,
    input logic        i_ret_drop,
    input logic        i_ret_take_late,

    // Status
    output logic        o_pwr_good,
    output logic        o_pwr_off,
    output logic        o_saved,
    output logic        o_unsaved,
    output logic        o_need_restore,
    output logic        o_state_lost,
    output logic [15:0] o_err_lost,
    output logic [15:0] o_err_exposed,
    output logic [15:0] o_saves,
    output logic [15:0] o_restores,

    // Retention status
    output logic        o_ret_held,
    output logic [15:0] o_ret_captures,
    output logic [15:0] o_ret_puts,
    output logic [15:0] o_ret_drops,
    output logic [15:0] o_err_ret_order,
    output logic [15:0] o_err_token,
    output logic [15:0] o_token_checks,

    // Response records: handshakes waiting on this model, last response
    output logic [N_SEG-1:0] o_seg_busy,
    output logic             o_save_busy,
    output logic             o_restore_busy,
    output logic [     15:0] o_on_resp_last,
    output logic [     15:0] o_restore_resp_last
);

  localparam int NSEG = dom_segs(ID);

  // ===========================================================================
  // Random delays
  // ===========================================================================
  // With random delays each handshake takes a delay drawn from 1 to its
  // setting, latched while the handshake is at rest.
  logic [31:0] rng_r;

  always_ff @(posedge i_clk) begin
    if (!i_por_n) rng_r <= rng_seed(i_seed, 1, ID);
    else rng_r <= rng_next(rng_r);
  end

  // ===========================================================================
  // Switch segments
  // ===========================================================================
  // Each used acknowledge follows its enable after that segment's delay in
  // the direction of travel. Unused segments never acknowledge. The switches
  // are not touched by the cold reset, only by power-on.
  logic [N_SEG-1:0][15:0] seg_cnt_r;
  logic [N_SEG-1:0][15:0] seg_dly_r;
  logic [N_SEG-1:0][15:0] seg_dly;
  logic [N_SEG-1:0]       ack_r;
  logic [N_SEG-1:0]       used;

  for (genvar s = 0; s < N_SEG; s++) begin : g_seg
    assign used[s] = (s < NSEG);
    assign seg_dly[s] = i_rand_en ? seg_dly_r[s]
                      : (i_seg_en[s] ? i_seg_on_delay[s] : i_seg_off_delay[s]);

    always_ff @(posedge i_clk) begin
      if (!i_por_n) seg_dly_r[s] <= '0;
      else if (i_seg_en[s] == ack_r[s])
        seg_dly_r[s] <= rng_pick(
            rng_next(rng_r ^ 32'(s)), 1, int'(i_seg_en[s] ? i_seg_off_delay[s] : i_seg_on_delay[s])
        );
    end

    always_ff @(posedge i_clk) begin
      if (!i_por_n || !used[s]) begin
        ack_r[s]     <= 1'b0;
        seg_cnt_r[s] <= '0;
      end else if (i_seg_en[s] == ack_r[s]) begin
        seg_cnt_r[s] <= '0;
      end else if (i_seg_en[s] ? i_seg_stuck_on[s] : i_seg_stuck_off[s]) begin
        seg_cnt_r[s] <= '0;
      end else if (seg_cnt_r[s] + 1 >= seg_dly[s]) begin
        ack_r[s]     <= i_seg_en[s];
        seg_cnt_r[s] <= '0;
      end else begin
        seg_cnt_r[s] <= seg_cnt_r[s] + 1'b1;
      end
    end
  end

  // Response of the last segment switched on, from its enable to its
  // acknowledge
  logic [N_SEG-1:0][15:0] on_span_r;
  logic [N_SEG-1:0]       ack_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_por_n) begin
      on_span_r      <= '0;
      ack_q_r        <= '0;
      o_on_resp_last <= '0;
    end else begin
      ack_q_r <= ack_r;
      for (int k = 0; k < N_SEG; k++) begin
        if (used[k] && i_seg_en[k] && !ack_r[k]) on_span_r[k] <= on_span_r[k] + 1'b1;
        else on_span_r[k] <= '0;
        if (used[k] && ack_r[k] && !ack_q_r[k]) o_on_resp_last <= on_span_r[k];
      end
    end
  end

  assign o_seg_ack  = ack_r;
  assign o_seg_busy = used & (i_seg_en ^ ack_r);
  assign o_pwr_good = ((ack_r & used) == used) && ((i_seg_en & used) == used);
  assign o_pwr_off  = ((ack_r & used) == '0);

  // ===========================================================================
  // Retention save and restore
  // ===========================================================================
  // Both run only with the clock enabled on a powered domain; restore also
  // needs the domain out of reset. An acknowledge falls i_release_delay
  // cycles after its request. The retention controller sits outside the
  // domain's cold reset, so an acknowledge can outlive a control reset.
  logic [15:0] save_cnt_r;
  logic [15:0] restore_cnt_r;
  logic [15:0] save_rel_r;
  logic [15:0] restore_rel_r;
  logic        save_ack_r;
  logic        restore_ack_r;
  logic        save_done;
  logic        restore_done;
  logic [15:0] save_dly_r;
  logic [15:0] restore_dly_r;
  logic [15:0] save_rel_dly_r;
  logic [15:0] restore_rel_dly_r;
  logic [15:0] save_dly;
  logic [15:0] restore_dly;
  logic [15:0] save_rel_dly;
  logic [15:0] restore_rel_dly;
  logic [15:0] restore_span_r;

  always_ff @(posedge i_clk) begin
    if (!i_por_n) begin
      save_dly_r        <= '0;
      restore_dly_r     <= '0;
      save_rel_dly_r    <= '0;
      restore_rel_dly_r <= '0;
    end else begin
      if (!i_save_req && !save_ack_r) begin
        save_dly_r     <= rng_pick(rng_r, 1, int'(i_save_delay));
        save_rel_dly_r <= rng_pick(rng_next(rng_r ^ 32'h5A5A), 1, int'(i_release_delay));
      end
      if (!i_restore_req && !restore_ack_r) begin
        restore_dly_r     <= rng_pick(rng_next(rng_r ^ 32'h3C3C), 1, int'(i_restore_delay));
        restore_rel_dly_r <= rng_pick(rng_next(rng_r ^ 32'hC3C3), 1, int'(i_release_delay));
      end
    end
  end

  assign save_dly = i_rand_en ? save_dly_r : i_save_delay;
  assign restore_dly = i_rand_en ? restore_dly_r : i_restore_delay;
  assign save_rel_dly = i_rand_en ? save_rel_dly_r : i_release_delay;
  assign restore_rel_dly = i_rand_en ? restore_rel_dly_r : i_release_delay;

  assign save_done = i_save_req && !save_ack_r && !i_save_stuck && i_clk_en && o_pwr_good
                   && (save_cnt_r + 1 >= save_dly);
  assign restore_done = i_restore_req && !restore_ack_r && !i_restore_stuck && i_clk_en
                      && o_pwr_good && i_rst_n && (restore_cnt_r + 1 >= restore_dly);

  always_ff @(posedge i_clk) begin
    if (!i_por_n) begin
      save_ack_r    <= 1'b0;
      restore_ack_r <= 1'b0;
      save_cnt_r    <= '0;
      restore_cnt_r <= '0;
      save_rel_r    <= '0;
      restore_rel_r <= '0;
    end else begin
      if (!i_save_req) begin
        save_cnt_r <= '0;
        if (save_ack_r && save_rel_r + 1 >= save_rel_dly) begin
          save_ack_r <= 1'b0;
          save_rel_r <= '0;
        end else if (save_ack_r) begin
          save_rel_r <= save_rel_r + 1'b1;
        end
      end else if (save_done) begin
        save_ack_r <= 1'b1;
        save_rel_r <= '0;
      end else if (!save_ack_r && i_clk_en && o_pwr_good && !i_save_stuck) begin
        save_cnt_r <= save_cnt_r + 1'b1;
      end

      if (!i_restore_req) begin
        restore_cnt_r <= '0;
        if (restore_ack_r && restore_rel_r + 1 >= restore_rel_dly) begin
          restore_ack_r <= 1'b0;
          restore_rel_r <= '0;
        end else if (restore_ack_r) begin
          restore_rel_r <= restore_rel_r + 1'b1;
        end
      end else if (restore_done) begin
        restore_ack_r <= 1'b1;
        restore_rel_r <= '0;
      end else if (!restore_ack_r && i_clk_en && o_pwr_good && i_rst_n && !i_restore_stuck) begin
        restore_cnt_r <= restore_cnt_r + 1'b1;
      end
    end
  end

  assign o_save_ack     = save_ack_r;
  assign o_restore_ack  = restore_ack_r;
  assign o_save_busy    = i_save_req && !save_ack_r;
  assign o_restore_busy = i_restore_req && !restore_ack_r;

  // Response of the last restore, from its request to its acknowledge
  always_ff @(posedge i_clk) begin
    if (!i_por_n) begin
      restore_span_r      <= '0;
      o_restore_resp_last <= '0;
    end else if (o_restore_busy) begin
      restore_span_r <= restore_span_r + 1'b1;
      if (restore_done) o_restore_resp_last <= restore_span_r + 1'b1;
    end else begin
      restore_span_r <= '0;
    end
  end

  // ===========================================================================
  // Retention handshake
  // ===========================================================================
  // The request rising starts a capture of the live state token, and the
  // acknowledge rises i_ret_delay cycles later. A request that falls before
  // then cancels the capture, unless i_ret_take_late is set: the domain then
  // took the request at the edge at which it fell, raises the acknowledge
  // late and drops it after the put-back delay. The request falling over a
  // high acknowledge asks for the put-back. When the live state was lost
  // since the capture, the put-back needs power good and a running clock,
  // and writes the held token back; otherwise the acknowledge only falls.
  // Without power the held state is discarded when the request falls. Like
  // the save and restore controller, this one sits outside the cold reset.
  localparam logic [31:0] TOKEN_LOST = 32'hDEAD_DEAD;

  logic        ret_ack_r;
  logic        ret_take_r;
  logic        ret_dropped_r;
  logic [15:0] ret_cnt_r;
  logic [15:0] ret_rel_r;
  logic [15:0] ret_held_cnt_r;
  logic [15:0] ret_dly_r;
  logic [15:0] ret_rel_dly_r;
  logic [15:0] ret_dly;
  logic [15:0] ret_rel_dly;
  logic [31:0] ret_tok_r;
  logic        ret_live_lost_r;
  logic        ret_capture;
  logic        ret_put;
  logic        ret_release;
  logic        ret_drop;
  logic        ret_put_ready;
  logic [15:0] ret_captures_r;
  logic [15:0] ret_puts_r;
  logic [15:0] ret_drops_r;
  logic [31:0] tok_r;
  logic        destroyed;

  always_ff @(posedge i_clk) begin
    if (!i_por_n) begin
      ret_dly_r     <= '0;
      ret_rel_dly_r <= '0;
    end else if (!i_ret_req && !ret_ack_r && !ret_take_r) begin
      ret_dly_r     <= rng_pick(rng_next(rng_r ^ 32'h6969), 1, int'(i_ret_delay));
      ret_rel_dly_r <= rng_pick(rng_next(rng_r ^ 32'h9696), 1, int'(i_ret_rel_delay));
    end
  end

  assign ret_dly = i_rand_en ? ret_dly_r : i_ret_delay;
  assign ret_rel_dly = i_rand_en ? ret_rel_dly_r : i_ret_rel_delay;

  assign ret_capture = ret_take_r && !ret_ack_r && !i_ret_stuck_low && (ret_cnt_r + 1 >= ret_dly)
                     && (i_ret_req || i_ret_take_late);
  assign ret_put_ready = !ret_live_lost_r || (o_pwr_good && i_clk_en);
  assign ret_release = ret_ack_r && !i_ret_req && !i_ret_stuck_high
                     && (ret_put_ready || !o_pwr_good) && (ret_rel_r + 1 >= ret_rel_dly);
  assign ret_put = ret_release && ret_live_lost_r && o_pwr_good;
  assign ret_drop = ret_ack_r && i_ret_req
                  && (i_ret_drop || (i_ret_drop_after != 0 && ret_held_cnt_r + 1 >= i_ret_drop_after));

  always @(posedge i_clk) begin
    if (!i_por_n) begin
      ret_ack_r       <= 1'b0;
      ret_take_r      <= 1'b0;
      ret_dropped_r   <= 1'b0;
      ret_cnt_r       <= '0;
      ret_rel_r       <= '0;
      ret_held_cnt_r  <= '0;
      ret_tok_r       <= TOKEN_LOST;
      ret_live_lost_r <= 1'b0;
      ret_captures_r  <= '0;
      ret_puts_r      <= '0;
      ret_drops_r     <= '0;
    end else begin
      // Capture
      if (!i_ret_req && !ret_ack_r) ret_dropped_r <= 1'b0;
      if (!ret_ack_r && !ret_take_r && i_ret_req && !ret_dropped_r) begin
        ret_take_r <= 1'b1;
        ret_cnt_r  <= '0;
      end else if (ret_take_r && !ret_ack_r && !i_ret_req && !i_ret_take_late) begin
        ret_take_r <= 1'b0;
      end else if (ret_capture) begin
        ret_ack_r       <= 1'b1;
        ret_take_r      <= 1'b0;
        ret_tok_r       <= o_pwr_good ? tok_r : TOKEN_LOST;
        ret_live_lost_r <= !o_pwr_good;
        ret_held_cnt_r  <= '0;
        ret_rel_r       <= '0;
        ret_captures_r  <= ret_captures_r + 1'b1;
      end else if (ret_take_r && !ret_ack_r && !i_ret_stuck_low) begin
        ret_cnt_r <= ret_cnt_r + 1'b1;
      end

      // Held state, put-back and loss
      if (ret_ack_r) begin
        if (destroyed) ret_live_lost_r <= 1'b1;
        if (ret_drop) begin
          ret_ack_r       <= 1'b0;
          ret_dropped_r   <= 1'b1;
          ret_tok_r       <= TOKEN_LOST;
          ret_live_lost_r <= 1'b0;
          ret_drops_r     <= ret_drops_r + 1'b1;
          $display("%0t BFM dom %0d: retention acknowledge dropped unasked", $time, ID);
        end else if (ret_release) begin
          ret_ack_r       <= 1'b0;
          ret_live_lost_r <= 1'b0;
          if (ret_put) ret_puts_r <= ret_puts_r + 1'b1;
        end else if (!i_ret_req) begin
          if (ret_put_ready || !o_pwr_good) ret_rel_r <= ret_rel_r + 1'b1;
        end else begin
          ret_rel_r <= '0;
          if (ret_held_cnt_r != '1) ret_held_cnt_r <= ret_held_cnt_r + 1'b1;
        end
      end
    end
  end

  assign o_ret_ack      = ret_ack_r;
  assign o_ret_held     = ret_ack_r;
  assign o_ret_captures = ret_captures_r;
  assign o_ret_puts     = ret_puts_r;
  assign o_ret_drops    = ret_drops_r;

  // ===========================================================================
  // Architectural state tracking
  // ===========================================================================
  // The domain may change its state once it runs: isolation released, or
  // its clock enabled outside isolation. A completed save or a held
  // retention covers it until then. Reset or loss of power destroys the live
  // state; if a saved copy exists it must be restored, and a retained one
  // put back, before isolation is released. The live state is a token that
  // steps at every release; each release first checks that the token is the
  // one the domain left with, so a lost, stale or foreign token is an error
  // unless the model itself dropped the retained copy.
  logic        iso_q_r;
  logic        clk_q_r;
  logic        rst_q_r;
  logic        pg_q_r;
  logic        released;
  logic        saved_r;
  logic        unsaved_r;
  logic        need_restore_r;
  logic        lost_r;
  logic        exposed_r;
  logic [15:0] err_lost_r;
  logic [15:0] err_exposed_r;
  logic [15:0] saves_r;
  logic [15:0] restores_r;
  logic [31:0] run_tok_r;
  logic [31:0] save_tok_r;
  logic        planned_loss_r;
  logic [15:0] err_token_r;
  logic [15:0] token_checks_r;
  logic [15:0] drops_seen_r;

  assign released = o_pwr_good && i_rst_n
                  && ((iso_q_r && !i_iso) || (!clk_q_r && i_clk_en && !i_iso)
                      || (!rst_q_r && !i_iso));
  assign destroyed = (rst_q_r && !i_rst_n) || (pg_q_r && !o_pwr_good);

  always @(posedge i_clk) begin
    if (!i_cold_rst_n) begin
      iso_q_r        <= 1'b1;
      clk_q_r        <= 1'b0;
      rst_q_r        <= 1'b0;
      pg_q_r         <= 1'b0;
      saved_r        <= 1'b0;
      unsaved_r      <= 1'b0;
      need_restore_r <= 1'b0;
      lost_r         <= 1'b0;
      exposed_r      <= 1'b0;
      err_lost_r     <= '0;
      err_exposed_r  <= '0;
      saves_r        <= '0;
      restores_r     <= '0;
      tok_r          <= {16'(ID), 16'h0001};
      run_tok_r      <= {16'(ID), 16'h0001};
      save_tok_r     <= TOKEN_LOST;
      planned_loss_r <= 1'b0;
      err_token_r    <= '0;
      token_checks_r <= '0;
      drops_seen_r   <= ret_drops_r;
    end else begin
      iso_q_r <= i_iso;
      clk_q_r <= i_clk_en;
      rst_q_r <= i_rst_n;
      pg_q_r  <= o_pwr_good;

      if (ret_drops_r != drops_seen_r) begin
        drops_seen_r   <= ret_drops_r;
        planned_loss_r <= 1'b1;
      end

      if (save_done) begin
        saved_r    <= 1'b1;
        unsaved_r  <= 1'b0;
        saves_r    <= saves_r + 1'b1;
        save_tok_r <= tok_r;
      end else if (released) begin
        unsaved_r <= 1'b1;
      end

      // Live token: lost, restored from the save, put back from retention,
      // or checked and stepped at a release
      if (destroyed) begin
        tok_r <= TOKEN_LOST;
      end else if (restore_done) begin
        tok_r <= save_tok_r;
      end else if (ret_put) begin
        tok_r <= ret_tok_r;
      end else if (released) begin
        if (tok_r != run_tok_r && !(tok_r == TOKEN_LOST && planned_loss_r) && i_chk_en) begin
          err_token_r <= err_token_r + 1'b1;
          $display("%0t BFM dom %0d: state token 0x%08h at release, 0x%08h expected", $time, ID,
                   tok_r, run_tok_r);
        end else begin
          token_checks_r <= token_checks_r + 1'b1;
        end
        tok_r          <= tok_r + 1'b1;
        run_tok_r      <= tok_r + 1'b1;
        planned_loss_r <= 1'b0;
      end

      if (destroyed && !save_done) begin
        if (unsaved_r && !ret_ack_r && !planned_loss_r && ret_drops_r == drops_seen_r && i_chk_en)
        begin
          lost_r     <= 1'b1;
          err_lost_r <= err_lost_r + 1'b1;
          $display("%0t BFM dom %0d: state lost, %s with unsaved state", $time, ID,
                   (rst_q_r && !i_rst_n) ? "reset asserted" : "power dropped");
        end
        // A held retention supersedes the save, which is older
        need_restore_r <= saved_r && !unsaved_r && !ret_ack_r;
        unsaved_r      <= 1'b0;
      end else if (restore_done) begin
        need_restore_r <= 1'b0;
        restores_r     <= restores_r + 1'b1;
      end

      // Reset-state outputs seen outside isolation before the restore or
      // the retention put-back
      if (!i_iso && (need_restore_r || (ret_ack_r && ret_live_lost_r)) && !exposed_r) begin
        exposed_r <= 1'b1;
        if (i_chk_en) begin
          err_exposed_r <= err_exposed_r + 1'b1;
          $display("%0t BFM dom %0d: isolation released before restore", $time, ID);
        end
      end else if (i_iso) begin
        exposed_r <= 1'b0;
      end
    end
  end

  assign o_saved        = saved_r;
  assign o_unsaved      = unsaved_r;
  assign o_need_restore = need_restore_r;
  assign o_state_lost   = lost_r;
  assign o_err_lost     = err_lost_r;
  assign o_err_exposed  = err_exposed_r;
  assign o_saves        = saves_r;
  assign o_restores     = restores_r;
  assign o_err_token    = err_token_r;
  assign o_token_checks = token_checks_r;

  // ===========================================================================
  // Retention pin order
  // ===========================================================================
  // Entry: clock low when the request rises and low until the exit, except
  // with the reset asserted on power; isolation after the acknowledge;
  // reset after isolation; segments off after the reset. Exit: power good
  // and the clock on with the reset held when the request falls over a
  // state to put back; reset released only with the acknowledge low and the
  // state put back; isolation released at least one cycle after the reset,
  // from the request rise until isolation falls. The clock also stays off
  // until the acknowledge has been low for 3 cycles.
  logic             ret_req_q_r;
  logic             ret_ack_q_r;
  logic [N_SEG-1:0] seg_en_q_r;
  logic [      1:0] ack_low_r;
  logic             ret_cycle_r;
  logic [     15:0] err_order_r;

  task automatic order_fail(input string what);
    if (i_chk_en) begin
      err_order_r <= err_order_r + 1'b1;
      $display("%0t BFM dom %0d: retention pin order: %s", $time, ID, what);
    end
  endtask

  always @(posedge i_clk) begin
    if (!i_cold_rst_n) begin
      ret_req_q_r <= 1'b0;
      ret_ack_q_r <= 1'b0;
      seg_en_q_r  <= '0;
      ack_low_r   <= 2'd3;
      ret_cycle_r <= 1'b0;
      err_order_r <= '0;
    end else begin
      ret_req_q_r <= i_ret_req;
      ret_ack_q_r <= ret_ack_r;
      seg_en_q_r  <= i_seg_en;
      if (ret_ack_r) ack_low_r <= 2'd0;
      else if (ack_low_r != 2'd3) ack_low_r <= ack_low_r + 2'd1;

      if (!ret_req_q_r && i_ret_req) begin
        ret_cycle_r <= 1'b1;
        if (i_clk_en) order_fail("request rose with the clock enabled");
      end
      if (!clk_q_r && i_clk_en && (i_ret_req || ret_ack_r || ack_low_r != 2'd3)
          && !(!i_rst_n && o_pwr_good))
        order_fail("clock enabled during the handshake outside a restore with the reset held");
      if (!iso_q_r && i_iso && i_ret_req && !ret_ack_q_r)
        order_fail("isolation rose before the acknowledge");
      if (rst_q_r && !i_rst_n && i_ret_req && ret_ack_r && !iso_q_r && !i_clk_en)
        order_fail("reset asserted before isolation");
      if (((seg_en_q_r & ~i_seg_en & used) != '0) && i_ret_req && !ret_dropped_r
          && (rst_q_r || !ret_ack_q_r))
        order_fail("segments switched off before the reset or the acknowledge");
      if (ret_req_q_r && !i_ret_req && ret_ack_r && ret_live_lost_r
          && !(o_pwr_good && i_clk_en && !i_rst_n))
        order_fail("request fell before power good and the clock with the reset held");
      if (!rst_q_r && i_rst_n && (ret_ack_r || ret_live_lost_r))
        order_fail("reset released before the acknowledge fell");
      if (iso_q_r && !i_iso && ret_cycle_r) begin
        ret_cycle_r <= i_ret_req;
        if (!rst_q_r || !i_rst_n) order_fail("isolation released before the reset");
      end
    end
  end

  assign o_err_ret_order = err_order_r;

endmodule
