// =============================================================================
// pnc_domain_bfm.sv : power domain model with switches and retention
// =============================================================================

module pnc_domain_bfm
  import pnc_pkg::*;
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
    output logic [15:0] o_restores
);

  localparam int NSEG = dom_segs(ID);

  // ===========================================================================
  // Switch segments
  // ===========================================================================
  // Each used acknowledge follows its enable after that segment's delay in
  // the direction of travel. Unused segments never acknowledge. The switches
  // are not touched by the cold reset, only by power-on.
  logic [N_SEG-1:0][15:0] seg_cnt_r;
  logic [N_SEG-1:0]       ack_r;
  logic [N_SEG-1:0]       used;

  for (genvar s = 0; s < N_SEG; s++) begin : g_seg
    assign used[s] = (s < NSEG);

    always_ff @(posedge i_clk) begin
      if (!i_por_n || !used[s]) begin
        ack_r[s]     <= 1'b0;
        seg_cnt_r[s] <= '0;
      end else if (i_seg_en[s] == ack_r[s]) begin
        seg_cnt_r[s] <= '0;
      end else if (i_seg_en[s] ? i_seg_stuck_on[s] : i_seg_stuck_off[s]) begin
        seg_cnt_r[s] <= '0;
      end else if (seg_cnt_r[s] + 1 >= (i_seg_en[s] ? i_seg_on_delay[s] : i_seg_off_delay[s])) begin
        ack_r[s]     <= i_seg_en[s];
        seg_cnt_r[s] <= '0;
      end else begin
        seg_cnt_r[s] <= seg_cnt_r[s] + 1'b1;
      end
    end
  end

  assign o_seg_ack  = ack_r;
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

  assign save_done = i_save_req && !save_ack_r && !i_save_stuck && i_clk_en && o_pwr_good
                   && (save_cnt_r + 1 >= i_save_delay);
  assign restore_done = i_restore_req && !restore_ack_r && !i_restore_stuck && i_clk_en
                      && o_pwr_good && i_rst_n && (restore_cnt_r + 1 >= i_restore_delay);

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
        if (save_ack_r && save_rel_r + 1 >= i_release_delay) begin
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
        if (restore_ack_r && restore_rel_r + 1 >= i_release_delay) begin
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

  assign o_save_ack    = save_ack_r;
  assign o_restore_ack = restore_ack_r;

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
