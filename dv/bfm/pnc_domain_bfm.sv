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
  // Architectural state tracking
  // ===========================================================================
  // The domain may change its state once it runs: isolation released, or
  // its clock enabled outside isolation. A completed save covers it until
  // then. Reset or loss of power destroys the live state; if a saved copy
  // exists it must be restored before isolation is released.
  logic        iso_q_r;
  logic        clk_q_r;
  logic        rst_q_r;
  logic        pg_q_r;
  logic        released;
  logic        destroyed;
  logic        saved_r;
  logic        unsaved_r;
  logic        need_restore_r;
  logic        lost_r;
  logic        exposed_r;
  logic [15:0] err_lost_r;
  logic [15:0] err_exposed_r;
  logic [15:0] saves_r;
  logic [15:0] restores_r;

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
    end else begin
      iso_q_r <= i_iso;
      clk_q_r <= i_clk_en;
      rst_q_r <= i_rst_n;
      pg_q_r  <= o_pwr_good;

      if (save_done) begin
        saved_r   <= 1'b1;
        unsaved_r <= 1'b0;
        saves_r   <= saves_r + 1'b1;
      end else if (released) begin
        unsaved_r <= 1'b1;
      end

      if (destroyed && !save_done) begin
        if (unsaved_r && i_chk_en) begin
          lost_r     <= 1'b1;
          err_lost_r <= err_lost_r + 1'b1;
          $display("%0t BFM dom %0d: state lost, %s with unsaved state", $time, ID,
                   (rst_q_r && !i_rst_n) ? "reset asserted" : "power dropped");
        end
        need_restore_r <= saved_r && !unsaved_r;
        unsaved_r      <= 1'b0;
      end else if (restore_done) begin
        need_restore_r <= 1'b0;
        restores_r     <= restores_r + 1'b1;
      end

      // Reset-state outputs seen outside isolation before the restore
      if (!i_iso && need_restore_r && !exposed_r) begin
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

endmodule
