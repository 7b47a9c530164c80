// =============================================================================
// formal_dep.sv : domain tree proof harness
// =============================================================================

module pnc_formal_dep
  import pnc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Free inputs of the tree
    input logic [COST_W-1:0]             i_rush_budget,
    input logic [N_KIND-1:0][COST_W-1:0] i_seg_cost,
    input logic [ N_DOM-1:0]             i_sw_on,
    input logic [N_CORE-1:0]             i_core_idle,
    input logic [N_CORE-1:0]             i_core_irq,
    input logic [N_CORE-1:0]             i_timer_fire,
    input logic [ N_DEV-1:0]             i_dev_wake,
    input logic                          i_ext_wake,
    input logic [ N_DOM-1:0]             i_gated,
    input logic [ N_DOM-1:0]             i_clk_on,
    input logic [ N_DOM-1:0]             i_iso,
    input logic [ N_DOM-1:0]             i_awake,
    input logic [ N_DOM-1:0]             i_promote,
    input logic [ N_DOM-1:0]             i_seg_req,
    input logic [ N_DOM-1:0][ N_SEG-1:0] i_seg_en,
    input logic [ N_DOM-1:0][ N_SEG-1:0] i_up_ack,
    input logic [ N_DOM-1:0]             i_ret_busy,
    input logic [ N_DOM-1:0]             i_ret_fail,
    input logic [ N_DOM-1:0]             i_deep,
    input logic [ N_DOM-1:0]             i_deep_hold,
    input logic [ N_DOM-1:0]             i_flush_hold,
    input logic [ N_DOM-1:0]             i_run,

    // Choices of the abstract sequencers
    input logic [N_DOM-1:0]            i_step,
    input logic [N_DOM-1:0]            i_fail,
    input logic [N_DOM-1:0][N_SEG-1:0] i_stuck,
    input logic [N_DOM-1:0]            i_retain,
    input logic [N_DOM-1:0]            i_lose
);

  // ===========================================================================
  // Abstract sequencers
  // ===========================================================================
  // Each domain follows the sequencer's power rules only: it leaves OFF on a
  // wake while its parent has power good, raises isolation only with
  // permission, and is switched off at the commit unless a wake arrives first.
  // A commit may time out into FAULT with some acknowledges stuck high, which
  // can then only fall. A core or an L2 may instead retain (RET), and a
  // retained one may lose its state (LOST) in RET or in its exit before power
  // good, with its switches falling. A retry takes a lost domain to OFF.
  typedef enum logic [2:0] {
    ABS_OFF   = 3'd0,
    ABS_UP    = 3'd1,
    ABS_ON    = 3'd2,
    ABS_ISO   = 3'd3,
    ABS_FAULT = 3'd4,
    ABS_RET   = 3'd5,
    ABS_LOST  = 3'd6
  } abs_state_e;

  abs_state_e [ N_DOM-1:0]            state_r;
  logic       [ N_DOM-1:0][N_SEG-1:0] stuck_r;
  logic       [ N_DOM-1:0]            ret_r;
  logic       [ N_DOM-1:0]            off;
  logic       [ N_DOM-1:0]            down;
  logic       [ N_DOM-1:0]            lost;
  logic       [ N_DOM-1:0]            switch_on;
  logic       [ N_DOM-1:0]            pwr_good;
  logic       [ N_DOM-1:0][N_SEG-1:0] seg_ack;
  logic       [ N_DOM-1:0]            powered;
  logic       [ N_DOM-1:0]            dark;

  logic       [ N_DOM-1:0]            wake;
  logic       [ N_DOM-1:0]            entry_ok;
  logic       [ N_DOM-1:0]            iso_ok;
  logic       [ N_DOM-1:0]            parent_pg;
  logic       [ N_DOM-1:0]            parent_clk;
  logic       [ N_DOM-1:0]            parent_iso_off;
  logic       [N_CORE-1:0]            core_promote;
  logic       [ N_DOM-1:0]            seg_grant;
  logic       [ N_DOM-1:0]            ret_ok;
  logic       [ N_DOM-1:0]            depth_off;
  logic       [N_CORE-1:0]            promote_deep;
  logic       [ N_DOM-1:0]            promote_now;
  logic       [ N_DOM-1:0]            parent_run;
  logic       [ N_DOM-1:0]            parent_lost;
  logic       [ N_DOM-1:0]            child_ret_fail;
  logic       [ N_DOM-1:0]            child_ret_busy;

  for (genvar d = 0; d < N_DOM; d++) begin : g_abs
    localparam bit HAS_RET = d < DOM_LLC;
    localparam bit IS_L2 = d >= DOM_L2_0 && d < DOM_LLC;
    localparam logic [N_SEG-1:0] USED = N_SEG'((1 << dom_segs(d)) - 1);

    always_comb begin
      off[d]       = state_r[d] == ABS_OFF || state_r[d] == ABS_FAULT || state_r[d] == ABS_LOST;
      down[d]      = off[d] || state_r[d] == ABS_RET;
      lost[d]      = state_r[d] == ABS_LOST;
      switch_on[d] = state_r[d] == ABS_UP || state_r[d] == ABS_ON || state_r[d] == ABS_ISO;
      pwr_good[d]  = state_r[d] == ABS_ON || state_r[d] == ABS_ISO;
      unique case (state_r[d])
        ABS_OFF:   seg_ack[d] = '0;
        ABS_RET:   seg_ack[d] = '0;
        ABS_UP:    seg_ack[d] = i_up_ack[d];
        ABS_FAULT: seg_ack[d] = stuck_r[d];
        ABS_LOST:  seg_ack[d] = stuck_r[d];
        default:   seg_ack[d] = '1;
      endcase
      powered[d] = !(down[d] && (seg_ack[d] & USED) == '0);
      dark[d]    = ((d < N_CORE) ? down[d] : off[d]) && ((seg_ack[d] | i_seg_en[d]) & USED) == '0;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r[d] <= ABS_OFF;
        stuck_r[d] <= '0;
        ret_r[d]   <= 1'b0;
      end else begin
        unique case (state_r[d])
          ABS_OFF: if (wake[d] && parent_pg[d] && i_step[d]) state_r[d] <= ABS_UP;
          ABS_UP: begin
            if (HAS_RET && ret_r[d] && i_lose[d]) begin
              state_r[d] <= ABS_LOST;
              stuck_r[d] <= seg_ack[d] & i_stuck[d];
              ret_r[d]   <= 1'b0;
            end else if (i_step[d]) begin
              state_r[d] <= ABS_ON;
              ret_r[d]   <= 1'b0;
            end
          end
          ABS_ON:  if (!wake[d] && iso_ok[d] && i_step[d]) state_r[d] <= ABS_ISO;
          ABS_ISO: begin
            if (wake[d]) begin
              state_r[d] <= ABS_ON;
            end else if (i_fail[d]) begin
              state_r[d] <= ABS_FAULT;
              stuck_r[d] <= i_stuck[d];
            end else if (HAS_RET && i_retain[d] && (!IS_L2 || ret_ok[d]) && i_step[d]) begin
              state_r[d] <= ABS_RET;
              ret_r[d]   <= 1'b1;
            end else if (i_step[d]) begin
              state_r[d] <= ABS_OFF;
            end
          end
          ABS_FAULT: begin
            stuck_r[d] <= stuck_r[d] & i_stuck[d];
            if (wake[d] && parent_pg[d] && i_step[d]) state_r[d] <= ABS_UP;
          end
          ABS_RET: begin
            if (i_lose[d]) begin
              state_r[d] <= ABS_LOST;
              stuck_r[d] <= '0;
              ret_r[d]   <= 1'b0;
            end else if (wake[d] && parent_pg[d] && i_step[d]) begin
              state_r[d] <= ABS_UP;
            end
          end
          ABS_LOST: begin
            stuck_r[d] <= stuck_r[d] & i_stuck[d];
            if (i_step[d] && (stuck_r[d] & USED) == '0) state_r[d] <= ABS_OFF;
          end
          default: state_r[d] <= ABS_OFF;
        endcase
      end
    end
  end

  // ===========================================================================
  // Unit
  // ===========================================================================
  pnc_dep u_dep (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rush_budget   (i_rush_budget),
      .i_seg_cost      (i_seg_cost),
      .i_sw_on         (i_sw_on),
      .i_core_idle     (i_core_idle),
      .i_core_irq      (i_core_irq),
      .i_timer_fire    (i_timer_fire),
      .i_dev_wake      (i_dev_wake),
      .i_ext_wake      (i_ext_wake),
      .i_off           (off),
      .i_gated         (i_gated),
      .i_pwr_good      (pwr_good),
      .i_clk_on        (i_clk_on),
      .i_iso           (i_iso),
      .i_awake         (i_awake),
      .i_promote       (i_promote),
      .i_down          (down),
      .i_ret           (ret_r),
      .i_ret_busy      (i_ret_busy),
      .i_committed     (down),
      .i_ret_fail      (i_ret_fail),
      .i_deep          (i_deep),
      .i_deep_hold     (i_deep_hold),
      .i_flush_hold    (i_flush_hold),
      .i_run           (i_run),
      .i_lost          (lost),
      .i_seg_req       (i_seg_req),
      .i_seg_en        (i_seg_en),
      .i_seg_ack       (seg_ack),
      .o_wake          (wake),
      .o_entry_ok      (entry_ok),
      .o_iso_ok        (iso_ok),
      .o_parent_pg     (parent_pg),
      .o_parent_clk    (parent_clk),
      .o_parent_iso_off(parent_iso_off),
      .o_core_promote  (core_promote),
      .o_seg_grant     (seg_grant),
      .o_ret_ok        (ret_ok),
      .o_depth_off     (depth_off),
      .o_promote_deep  (promote_deep),
      .o_promote_now   (promote_now),
      .o_parent_run    (parent_run),
      .o_parent_lost   (parent_lost),
      .o_child_ret_fail(child_ret_fail),
      .o_child_ret_busy(child_ret_busy)
  );

  // ===========================================================================
  // Reference tree
  // ===========================================================================
  // Own wake of each domain, and its ancestors from the domain table. A lost
  // core or L2 and the cores of a lost L2 have none.
  logic [N_DOM-1:0] own_wake;

  always_comb begin
    for (int d = 0; d < N_DOM; d++) begin
      if (d < N_CORE) begin
        own_wake[d] = (i_core_irq[d] || i_timer_fire[d] || i_sw_on[d]
                   || (!i_core_idle[d] && i_awake[d]) || (d == 0 && i_ext_wake))
                   && !lost[d] && !lost[dom_parent(d)];
      end else if (d < DOM_LLC) begin
        own_wake[d] = i_sw_on[d] && !lost[d];
      end else if (d >= DOM_GPU) begin
        own_wake[d] = i_dev_wake[d-DOM_GPU] || i_sw_on[d];
      end else begin
        own_wake[d] = i_sw_on[d];
      end
    end
  end

  function automatic logic [N_DOM-1:0] subtree(input int a);
    logic [N_DOM-1:0] mask;
    mask = '0;
    for (int d = 0; d < N_DOM; d++) begin
      int up;
      up = d;
      for (int level = 0; level < 5; level++) begin
        if (up == a) mask[d] = 1'b1;
        if (up != DOM_NONE) up = dom_parent(up);
      end
    end
    return mask;
  endfunction

  function automatic logic [N_DOM-1:0] children(input int p);
    logic [N_DOM-1:0] mask;
    mask = '0;
    for (int d = 0; d < N_DOM; d++) mask[d] = dom_parent(d) == p;
    return mask;
  endfunction

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  localparam logic [N_DOM-1:0] L2S = N_DOM'(((1 << N_CLUSTER) - 1) << DOM_L2_0);

  for (genvar d = 0; d < N_DOM; d++) begin : g_check
    localparam int PARENT = dom_parent(d);
    localparam logic [N_DOM-1:0] SUBTREE = subtree(d);
    localparam logic [N_DOM-1:0] CHILDREN = children(d);
    localparam logic [N_DOM-1:0] CORES = (d >= DOM_L2_0 && d < DOM_LLC) ? CHILDREN : '0;

    always_comb begin
      if (!init_r && i_rst_n) begin
        p_wake_tree : assert (wake[d] == |(own_wake & SUBTREE));
        p_iso_ok : assert (iso_ok[d] == &(dark | ~CHILDREN));
        if (d >= DOM_L2_0 && d < DOM_LLC) begin
          p_entry_ok_l2 : assert (entry_ok[d] == &(i_gated | ~CORES));
        end else begin
          p_entry_ok : assert (entry_ok[d] == iso_ok[d]);
        end
        if (PARENT == DOM_NONE) begin
          p_root_status : assert (parent_pg[d] && parent_clk[d] && parent_iso_off[d]);
        end else begin
          p_parent_powered : assert (!powered[d] || pwr_good[PARENT]);
          p_parent_status :
          assert (parent_pg[d] == pwr_good[PARENT]
                                    && parent_clk[d] == i_clk_on[PARENT]
                                    && parent_iso_off[d] == !i_iso[PARENT]);
        end
        if (d < N_CORE) begin
          p_promote : assert (core_promote[d] == i_promote[PARENT]);
        end

        // Retention outputs
        p_ret_ok : assert (ret_ok[d] == &(down | ~CHILDREN));
        p_child_ret_fail : assert (child_ret_fail[d] == |(i_ret_fail & CHILDREN));
        p_child_ret_busy : assert (child_ret_busy[d] == |(i_ret_busy & CHILDREN));
        if (PARENT == DOM_NONE) begin
          p_root_run : assert (parent_run[d]);
        end else begin
          p_parent_run : assert (parent_run[d] == i_run[PARENT]);
        end
        if (d < N_CORE) begin
          p_depth_off : assert (depth_off[d] == i_deep_hold[PARENT]);
          p_promote_now : assert (promote_now[d] == i_flush_hold[PARENT]);
          p_promote_deep : assert (promote_deep[d] == i_deep[PARENT]);
          p_core_parent_up :
          assert (!switch_on[d] || (pwr_good[PARENT] && !down[PARENT] && !lost[PARENT]));
          p_core_lost_wake : assert (!(lost[d] || lost[PARENT]) || !wake[d]);
          p_parent_lost : assert (parent_lost[d] == lost[PARENT]);
        end else begin
          p_depth_off_zero : assert (!depth_off[d] && !promote_now[d] && !parent_lost[d]);
        end
        if (d >= DOM_L2_0 && d < DOM_LLC) begin
          p_l2_iso_down : assert (state_r[d] == ABS_ON || &(down | ~CORES));
          p_l2_lost_wake : assert (!lost[d] || !wake[d]);
        end
        if (d == DOM_LLC || d == DOM_FABRIC) begin
          p_no_iso_over_ret : assert (state_r[d] == ABS_ON || (ret_r & L2S) == '0);
        end
      end
    end
  end

endmodule
