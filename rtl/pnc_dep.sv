// =============================================================================
// pnc_dep.sv : domain tree rules and rush-current arbiter
// =============================================================================

module pnc_dep
  import pnc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Rush budget and segment costs by kind
    input logic [COST_W-1:0]             i_rush_budget,
    input logic [N_KIND-1:0][COST_W-1:0] i_seg_cost,

    // Wake sources
    input logic [ N_DOM-1:0] i_sw_on,
    input logic [N_CORE-1:0] i_core_idle,
    input logic [N_CORE-1:0] i_core_irq,
    input logic [N_CORE-1:0] i_timer_fire,
    input logic [ N_DEV-1:0] i_dev_wake,
    input logic              i_ext_wake,

    // Sequencer status; bits of domains that play no part in a rule are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [N_DOM-1:0] i_off,
    input logic [N_DOM-1:0] i_gated,
    input logic [N_DOM-1:0] i_pwr_good,
    input logic [N_DOM-1:0] i_clk_on,
    input logic [N_DOM-1:0] i_iso,
    input logic [N_DOM-1:0] i_awake,
    input logic [N_DOM-1:0] i_promote,

    // Retention status
    input logic [N_DOM-1:0] i_down,
    input logic [N_DOM-1:0] i_ret,
    input logic [N_DOM-1:0] i_ret_busy,
    input logic [N_DOM-1:0] i_committed,
    input logic [N_DOM-1:0] i_ret_fail,
    input logic [N_DOM-1:0] i_deep,
    input logic [N_DOM-1:0] i_deep_hold,
    input logic [N_DOM-1:0] i_flush_hold,
    input logic [N_DOM-1:0] i_run,
    input logic [N_DOM-1:0] i_lost,
    /* verilator lint_on UNUSEDSIGNAL */

    // Switch segments
    input logic [N_DOM-1:0]            i_seg_req,
    input logic [N_DOM-1:0][N_SEG-1:0] i_seg_en,
    input logic [N_DOM-1:0][N_SEG-1:0] i_seg_ack,

    // Tree outputs to the sequencers
    output logic [ N_DOM-1:0] o_wake,
    output logic [ N_DOM-1:0] o_entry_ok,
    output logic [ N_DOM-1:0] o_iso_ok,
    output logic [ N_DOM-1:0] o_parent_pg,
    output logic [ N_DOM-1:0] o_parent_clk,
    output logic [ N_DOM-1:0] o_parent_iso_off,
    output logic [N_CORE-1:0] o_core_promote,
    output logic [ N_DOM-1:0] o_seg_grant,

    // Retention outputs to the sequencers
    output logic [ N_DOM-1:0] o_ret_ok,
    output logic [ N_DOM-1:0] o_depth_off,
    output logic [N_CORE-1:0] o_promote_deep,
    output logic [ N_DOM-1:0] o_promote_now,
    output logic [ N_DOM-1:0] o_parent_run,
    output logic [ N_DOM-1:0] o_parent_lost,
    output logic [ N_DOM-1:0] o_child_ret_fail,
    output logic [ N_DOM-1:0] o_child_ret_busy
);

  // ===========================================================================
  // Tree views of the domain table
  // ===========================================================================
  // Called for localparams only, so it runs at elaboration
  // verilator coverage_off
  function automatic logic [N_DOM-1:0] children_of(input int p);
    logic [N_DOM-1:0] mask;
    mask = '0;
    for (int d = 0; d < N_DOM; d++) mask[d] = dom_parent(d) == p;
    return mask;
  endfunction
  // verilator coverage_on

  // ===========================================================================
  // Own wake
  // ===========================================================================
  logic [N_DOM-1:0] own_wake;

  // A lost domain and the cores of a lost L2 drop their wakes, so that
  // nothing above them is woken for a wake that no sequencer takes.
  for (genvar d = 0; d < N_DOM; d++) begin : g_own_wake
    if (d < N_CORE) begin : g_core
      logic external;
      logic source;
      assign external = (d == DOM_CORE0) ? i_ext_wake : 1'b0;
      assign source = i_core_irq[d] | i_timer_fire[d] | i_sw_on[d]
                    | (~i_core_idle[d] & i_awake[d]) | external;
      assign own_wake[d] = source & ~i_lost[d] & ~i_lost[dom_parent(d)];
    end else if (dom_kind(d) == KIND_L2) begin : g_l2
      assign own_wake[d] = ~i_lost[d] & i_sw_on[d];
    end else if (dom_kind(d) == KIND_DEVICE) begin : g_device
      assign own_wake[d] = i_dev_wake[d-DEV_BASE] | i_sw_on[d];
    end else begin : g_shared
      assign own_wake[d] = i_sw_on[d];
    end
  end

  // ===========================================================================
  // Wake up the tree
  // ===========================================================================
  // One net per level keeps the OR tree free of self-referencing vectors.
  logic [N_CLUSTER-1:0] l2_wake;
  logic                 gpu_wake;
  logic                 llc_wake;
  logic                 fabric_wake;

  for (genvar c = 0; c < N_CLUSTER; c++) begin : g_l2_wake
    assign l2_wake[c] = own_wake[DOM_L2_0+c] | (|own_wake[c*CORES_PER_CLUSTER+:CORES_PER_CLUSTER]);
  end

  assign gpu_wake = own_wake[DOM_GPU] | own_wake[DOM_GPU_S0] | own_wake[DOM_GPU_S1];
  assign llc_wake = own_wake[DOM_LLC] | (|l2_wake);
  assign fabric_wake = own_wake[DOM_FABRIC] | llc_wake | gpu_wake
                     | own_wake[DOM_NPU] | own_wake[DOM_IO];

  always_comb begin
    o_wake                      = own_wake;
    o_wake[DOM_L2_0+:N_CLUSTER] = l2_wake;
    o_wake[DOM_LLC]             = llc_wake;
    o_wake[DOM_FABRIC]          = fabric_wake;
    o_wake[DOM_GPU]             = gpu_wake;
  end

  // ===========================================================================
  // Entry and isolation permission
  // ===========================================================================
  // A faulted or lost child counts as off but may still hold a switch on, so
  // a parent also waits for every used enable and acknowledge of its
  // children to read low. A retained core is dark for its L2, while an L2 is
  // dark for the LLC only once it has given up its state.
  logic [N_DOM-1:0] dark;

  for (genvar d = 0; d < N_DOM; d++) begin : g_dark
    localparam logic [N_SEG-1:0] USED = N_SEG'((1 << dom_segs(d)) - 1);
    logic switch_off;
    assign switch_off = ((i_seg_ack[d] | i_seg_en[d]) & USED) == '0;
    if (d < N_CORE) begin : g_core
      assign dark[d] = i_down[d] && switch_off;
    end else begin : g_other
      assign dark[d] = i_off[d] && switch_off;
    end
  end

  for (genvar d = 0; d < N_DOM; d++) begin : g_permit
    localparam logic [N_DOM-1:0] CHILDREN = children_of(d);

    assign o_iso_ok[d] = &(dark | ~CHILDREN);

    // An L2 waits for its cores to gate, not to power off
    if (dom_kind(d) == KIND_L2) begin : g_l2
      assign o_entry_ok[d] = &(i_gated | ~CHILDREN);
    end else begin : g_other
      assign o_entry_ok[d] = o_iso_ok[d];
    end
  end

  // ===========================================================================
  // Parent status
  // ===========================================================================
  for (genvar d = 0; d < N_DOM; d++) begin : g_parent
    localparam int PARENT = dom_parent(d);

    if (PARENT == DOM_NONE) begin : g_root
      assign o_parent_pg[d]      = 1'b1;
      assign o_parent_clk[d]     = 1'b1;
      assign o_parent_iso_off[d] = 1'b1;
    end else begin : g_child
      assign o_parent_pg[d]      = i_pwr_good[PARENT];
      assign o_parent_clk[d]     = i_clk_on[PARENT];
      assign o_parent_iso_off[d] = ~i_iso[PARENT];
    end
  end

  // ===========================================================================
  // Cluster promotion
  // ===========================================================================
  for (genvar i = 0; i < N_CORE; i++) begin : g_promote
    assign o_core_promote[i] = i_promote[dom_parent(i)];
  end

  // ===========================================================================
  // Retention rules
  // ===========================================================================
  for (genvar d = 0; d < N_DOM; d++) begin : g_ret_child
    localparam logic [N_DOM-1:0] CHILDREN = children_of(d);

    assign o_ret_ok[d]         = &(i_committed | ~CHILDREN);
    assign o_child_ret_fail[d] = |(i_ret_fail & CHILDREN);
    assign o_child_ret_busy[d] = |(i_ret_busy & CHILDREN);
  end

  for (genvar d = 0; d < N_DOM; d++) begin : g_ret_parent
    localparam int PARENT = dom_parent(d);

    if (PARENT == DOM_NONE) begin : g_root
      assign o_parent_run[d] = 1'b1;
    end else begin : g_child
      assign o_parent_run[d] = i_run[PARENT];
    end

    if (d < N_CORE) begin : g_core
      assign o_depth_off[d]    = i_deep_hold[PARENT];
      assign o_promote_now[d]  = i_flush_hold[PARENT];
      assign o_promote_deep[d] = i_deep[PARENT];
      assign o_parent_lost[d]  = i_lost[PARENT];
    end else begin : g_other
      assign o_depth_off[d]   = 1'b0;
      assign o_promote_now[d] = 1'b0;
      assign o_parent_lost[d] = 1'b0;
    end
  end

  // ===========================================================================
  // Rush-current arbiter
  // ===========================================================================
  pnc_rush_arb u_rush_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_budget (i_rush_budget),
      .i_cost   (i_seg_cost),
      .i_req    (i_seg_req),
      .i_seg_en (i_seg_en),
      .i_seg_ack(i_seg_ack),
      .o_grant  (o_seg_grant)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  for (genvar d = 0; d < N_DOM; d++) begin : g_assert_tree
    localparam int PARENT = dom_parent(d);

    if (PARENT != DOM_NONE) begin : g_child
      a_parent_powered :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_seg_en[d] != '0) |-> !i_off[PARENT] || i_pwr_good[PARENT])
      else $error("dep: domain %0d has a segment on while parent %0d is off", d, PARENT);
    end
  end

  // A wake reaches the parent, and so every ancestor, in the same cycle
  for (genvar d = 0; d < N_DOM; d++) begin : g_assert_wake
    localparam int PARENT = dom_parent(d);

    a_own_wake :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) own_wake[d] |-> o_wake[d])
    else $error("dep: own wake of domain %0d lost", d);

    if (PARENT != DOM_NONE) begin : g_child
      a_wake_parent :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wake[d] |-> o_wake[PARENT])
      else $error("dep: wake of domain %0d did not reach parent %0d", d, PARENT);

      a_parent_status :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_parent_pg[d] == i_pwr_good[PARENT] && o_parent_clk[d] == i_clk_on[PARENT]
          && o_parent_iso_off[d] == !i_iso[PARENT])
      else $error("dep: domain %0d sees a wrong status of parent %0d", d, PARENT);
    end
  end

  for (genvar p = 0; p < N_DOM; p++) begin : g_assert_permit
    localparam logic [N_DOM-1:0] CHILDREN = children_of(p);

    logic children_dark;

    always_comb begin
      children_dark = 1'b1;
      for (int c = 0; c < N_DOM; c++) begin
        logic             child_down;
        logic [N_SEG-1:0] child_acks;
        child_down = (c < N_CORE) ? i_down[c] : i_off[c];
        child_acks = (i_seg_ack[c] | i_seg_en[c]) & N_SEG'((1 << dom_segs(c)) - 1);
        if (CHILDREN[c] && (!child_down || child_acks != '0)) children_dark = 1'b0;
      end
    end

    a_iso_ok_dark :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_iso_ok[p] |-> children_dark)
    else $error("dep: domain %0d may isolate while a child is powered", p);
  end

  for (genvar p = 0; p < N_DOM; p++) begin : g_assert_dark
    localparam logic [N_DOM-1:0] CHILDREN = children_of(p);

    if (CHILDREN != '0) begin : g_parent
      a_iso_children_dark :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
          i_iso[p]
      ) && $past(
          i_rst_n
      ) |-> $past(
          &(dark | ~CHILDREN)
      ))
      else $error("dep: parent %0d isolated while a child switch was on", p);
    end
  end

  // Retention: a core switches on only under an L2 that is up, and is
  // powered only while its L2 is. A lost L2 stays powered until its cores
  // have switched off.
  for (genvar d = 0; d < N_CORE; d++) begin : g_assert_core_ret
    localparam int PARENT = dom_parent(d);

    a_core_parent_up :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_seg_en[d] != '0) |-> i_pwr_good[PARENT])
    else $error("dep: core %0d has a segment on while L2 %0d is not up", d, PARENT);

    a_core_rise_up :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_seg_en[d] & ~$past(
        i_seg_en[d]
    )) != '0 |-> $past(
        i_pwr_good[PARENT] && !i_down[PARENT] && !i_lost[PARENT]
    ))
    else $error("dep: core %0d switched on while L2 %0d was not up", d, PARENT);

    a_core_lost_wake :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_lost[d] || i_lost[PARENT]) |-> !o_wake[d])
    else $error("dep: wake passed to core %0d that is lost or under a lost L2", d);
  end

  for (genvar c = 0; c < N_CLUSTER; c++) begin : g_assert_l2_ret
    localparam int L2 = DOM_L2_0 + c;
    localparam logic [N_DOM-1:0] CORES = children_of(L2);

    a_l2_iso_down :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
        i_iso[L2]
    ) && $past(
        i_rst_n
    ) |-> $past(
        &(i_down | ~CORES)
    ))
    else $error("dep: L2 %0d isolated while a core was not down", c);

    a_l2_lost_wake :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lost[L2] |-> !o_wake[L2])
    else $error("dep: wake passed to lost L2 %0d", c);
  end

  // The LLC and fabric never isolate over a retained L2
  localparam logic [N_DOM-1:0] L2S = N_DOM'(((1 << N_CLUSTER) - 1) << DOM_L2_0);

  a_llc_iso_ret :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      i_iso[DOM_LLC]
  ) && $past(
      i_rst_n
  ) |-> $past(
      (i_ret & L2S) == '0
  ))
  else $error("dep: LLC isolated while an L2 was retained");

  a_fabric_iso_ret :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      i_iso[DOM_FABRIC]
  ) && $past(
      i_rst_n
  ) |-> $past(
      (i_ret & L2S) == '0
  ))
  else $error("dep: fabric isolated while an L2 was retained");
`endif
`endif

endmodule
