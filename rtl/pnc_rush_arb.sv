// =============================================================================
// pnc_rush_arb.sv : die-wide rush-current segment arbiter
// =============================================================================

module pnc_rush_arb
  import pnc_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic [COST_W-1:0]             i_budget,
    input  logic [N_KIND-1:0][COST_W-1:0] i_cost,
    input  logic [ N_DOM-1:0]             i_req,
    input  logic [ N_DOM-1:0][ N_SEG-1:0] i_seg_en,
    // Acknowledges of unused segments are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ N_DOM-1:0][ N_SEG-1:0] i_seg_ack,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ N_DOM-1:0]             o_grant
);

  // ===========================================================================
  // Domain table views
  // ===========================================================================
  localparam int DOM_IDX_W = $clog2(N_DOM);
  localparam int KIND_IDX_W = $clog2(N_KIND);
  localparam int HEAD_W = COST_W + 1;

  // Called for localparams only, so they run at elaboration
  // verilator coverage_off
  function automatic logic [N_DOM-1:0] kind_domains(input int k);
    logic [N_DOM-1:0] mask;
    mask = '0;
    for (int d = 0; d < N_DOM; d++) mask[d] = int'(dom_kind(d)) == k;
    return mask;
  endfunction

  function automatic int kind_segments(input int k);
    int total;
    total = 0;
    for (int d = 0; d < N_DOM; d++) if (int'(dom_kind(d)) == k) total += dom_segs(d);
    return total;
  endfunction
  // verilator coverage_on

  // Position of a domain's first segment among the segments of its kind
  function automatic int segment_offset(input int k, input int d);
    int offset;
    offset = 0;
    for (int e = 0; e < d; e++) if (int'(dom_kind(e)) == k) offset += dom_segs(e);
    return offset;
  endfunction

  function automatic logic [N_SEG-1:0] used_segments(input int d);
    logic [N_SEG-1:0] mask;
    mask = '0;
    for (int s = 0; s < N_SEG; s++) mask[s] = s < dom_segs(d);
    return mask;
  endfunction

  // ===========================================================================
  // Shared signals
  // ===========================================================================
  logic        [     N_DOM-1:0]             grant;
  logic        [KIND_IDX_W-1:0]             release_ptr_r;
  logic        [KIND_IDX_W-1:0]             release_ptr_nxt;
  logic        [    N_KIND-1:0]             grant_kind;
  logic        [    N_KIND-1:0]             charge_kind;
  logic        [    N_KIND-1:0]             release_net;
  logic        [    N_KIND-1:0]             can_release;
  logic        [    N_KIND-1:0]             release_kind;
  logic        [    N_KIND-1:0]             charged_zero;
  logic        [    N_KIND-1:0][COST_W-1:0] kind_cost;
  logic        [KIND_IDX_W-1:0]             release_try;
  logic                                     release_found;
  logic        [    COST_W-1:0]             inflight_r;
  logic        [    COST_W-1:0]             inflight_nxt;
  logic signed [    HEAD_W-1:0]             headroom_r;
  logic signed [    HEAD_W-1:0]             headroom_nxt;

  // ===========================================================================
  // Segments in flight and charged counts, per kind
  // ===========================================================================
  logic        [     N_DOM-1:0][ N_SEG-1:0] in_flight;

`ifndef SYNTHESIS
`ifdef VERILATOR
  logic [N_KIND-1:0][5:0] charged_count;
`endif
`endif

  for (genvar d = 0; d < N_DOM; d++) begin : g_flight
    assign in_flight[d] = i_seg_en[d] & ~i_seg_ack[d] & used_segments(d);
  end

  for (genvar k = 0; k < N_KIND; k++) begin : g_kind
    localparam int SEGS = kind_segments(k);
    localparam int CNT_W = $clog2(SEGS + 1);
    localparam logic [N_DOM-1:0] DOMAINS = kind_domains(k);

    logic [ CNT_W-1:0] charged_r;
    logic [COST_W-1:0] cost_r;
    logic [ CNT_W-1:0] flight_count;
    logic [  SEGS-1:0] kind_flight;

    for (genvar d = 0; d < N_DOM; d++) begin : g_dom
      if (DOMAINS[d]) begin : g_member
        assign kind_flight[segment_offset(k, d)+:dom_segs(d)] = in_flight[d][dom_segs(d)-1:0];
      end
    end

    always_comb begin
      flight_count = '0;
      for (int b = 0; b < SEGS; b++) flight_count = flight_count + CNT_W'(kind_flight[b]);
    end

    // The last grant's enable is already high, so it counts in flight and
    // a segment is released in the cycle its acknowledge is first seen.
    assign can_release[k]  = charged_r > flight_count;
    assign charged_zero[k] = charged_r == '0;
    assign grant_kind[k]   = |(grant & DOMAINS);
    assign kind_cost[k]    = cost_r;

    // A grant of a kind with a charge waiting for release takes that charge
    // over, and cancels a release of the same kind in the same cycle.
    // Charging it on top would count a re-enabled segment twice and let
    // charged_r pass the segment count.
    assign charge_kind[k]  = grant_kind[k] && !can_release[k];
    assign release_net[k]  = release_kind[k] && !grant_kind[k];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) charged_r <= '0;
      else charged_r <= charged_r - CNT_W'(release_net[k]) + CNT_W'(charge_kind[k]);
    end

    // A segment is released at the cost it was charged at, so a new cost is
    // taken only while nothing of this kind is charged.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) cost_r <= i_cost[k];
      else if (charged_zero[k] && !grant_kind[k]) cost_r <= i_cost[k];
    end

`ifndef SYNTHESIS
`ifdef VERILATOR
    a_charged_max :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(charged_r) <= SEGS)
    else $error("rush arbiter: charged count of kind %0d above %0d", k, SEGS);

    assign charged_count[k] = 6'(charged_r);

    a_charged_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) charged_r >= flight_count)
    else $error("rush arbiter: kind %0d has more segments in flight than charged", k);
`endif
`endif
  end

  // ===========================================================================
  // Fit against registered headroom
  // ===========================================================================
  logic              idle;
  logic [N_KIND-1:0] fit_kind;
  logic [ N_DOM-1:0] fit_dom;

  assign idle = &charged_zero;

  for (genvar k = 0; k < N_KIND; k++) begin : g_fit
    assign fit_kind[k] = idle || (headroom_r >= $signed({1'b0, kind_cost[k]}));
  end

  for (genvar d = 0; d < N_DOM; d++) begin : g_fit_dom
    assign fit_dom[d] = fit_kind[dom_kind(d)];
  end

  // ===========================================================================
  // Round-robin grant
  // ===========================================================================
  logic [    N_DOM-1:0] eligible;
  logic [DOM_IDX_W-1:0] grant_ptr_r;
  logic [DOM_IDX_W-1:0] grant_index;
  logic [    N_DOM-1:0] after_last;
  logic [    N_DOM-1:0] upper;
  logic [    N_DOM-1:0] pick_from;
  logic [    N_DOM-1:0] lower_or;

  assign eligible   = i_req & fit_dom;

  assign after_last = {N_DOM{1'b1}} << (grant_ptr_r + DOM_IDX_W'(1));
  assign upper      = eligible & after_last;
  assign pick_from  = |upper ? upper : eligible;

  // Prefix OR in log steps
  always_comb begin
    lower_or = pick_from;
    for (int level = 0; level < DOM_IDX_W; level++) begin
      lower_or = lower_or | (lower_or << (1 << level));
    end
  end

  assign grant   = pick_from & ~(lower_or << 1);
  assign o_grant = grant;

  always_comb begin
    grant_index = '0;
    for (int d = 0; d < N_DOM; d++) grant_index = grant_index | (grant[d] ? DOM_IDX_W'(d) : '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) grant_ptr_r <= DOM_IDX_W'(N_DOM - 1);
    else if (|grant) grant_ptr_r <= grant_index;
  end

  // ===========================================================================
  // Release, one kind per cycle in turn
  // ===========================================================================
  always_comb begin
    release_kind    = '0;
    release_ptr_nxt = release_ptr_r;
    release_found   = 1'b0;
    for (int step = 1; step <= N_KIND; step++) begin
      release_try = release_ptr_r + KIND_IDX_W'(step);
      if (!release_found && can_release[release_try]) begin
        release_found             = 1'b1;
        release_kind[release_try] = 1'b1;
        release_ptr_nxt           = release_try;
      end
    end
  end

  // ===========================================================================
  // Charged cost and headroom
  // ===========================================================================
  logic [COST_W-1:0] release_cost;
  logic [COST_W-1:0] grant_cost;
  logic [COST_W:0] charged_sum;
  logic signed [HEAD_W-1:0] headroom_free;

  always_comb begin
    release_cost = '0;
    grant_cost   = '0;
    for (int k = 0; k < N_KIND; k++) begin
      release_cost = release_cost | ({COST_W{release_net[k]}} & kind_cost[k]);
      grant_cost   = grant_cost | ({COST_W{charge_kind[k]}} & kind_cost[k]);
    end
  end

  // The charged cost is the sum of charged counts times kind costs, so a
  // release never takes it below zero, and a grant either fits the headroom
  // or is made from idle, so it never passes COST_W bits.
  assign charged_sum = {1'b0, inflight_r} - {1'b0, release_cost} + {1'b0, grant_cost};
  assign inflight_nxt = charged_sum[COST_W-1:0];

  // The release comes late from the in-flight count and the grant from the
  // pick, so both meet the budget less the charged cost in one three-input
  // add. The sum always fits HEAD_W bits, so wrapped carries are harmless.
  assign headroom_free = $signed({1'b0, i_budget}) - $signed({1'b0, inflight_r});
  assign headroom_nxt = headroom_free + $signed({1'b0, release_cost}) - $signed({1'b0, grant_cost});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r    <= '0;
      headroom_r    <= '0;
      release_ptr_r <= KIND_IDX_W'(N_KIND - 1);
    end else begin
      inflight_r    <= inflight_nxt;
      headroom_r    <= headroom_nxt;
      release_ptr_r <= release_ptr_nxt;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  // Reference in-flight cost and count, summed over every used segment
  int unsigned                         flight_cost;
  int unsigned                         flight_total;
  logic        [ N_DOM-1:0][N_SEG-1:0] seg_en_prev_r;
  logic        [ N_DOM-1:0][N_SEG-1:0] seg_rise;
  logic        [ N_DOM-1:0]            grant_prev_r;
  logic                                rst_n_prev_r;
  logic        [COST_W-1:0]            budget_d1_r;
  logic        [COST_W-1:0]            budget_d2_r;

  always_comb begin
    flight_cost  = 0;
    flight_total = 0;
    for (int d = 0; d < N_DOM; d++) begin
      for (int s = 0; s < N_SEG; s++) begin
        if (in_flight[d][s]) begin
          flight_cost  = flight_cost + 32'(kind_cost[dom_kind(d)]);
          flight_total = flight_total + 1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    seg_en_prev_r <= i_seg_en;
    grant_prev_r  <= grant;
    rst_n_prev_r  <= i_rst_n;
    budget_d1_r   <= i_budget;
    budget_d2_r   <= budget_d1_r;
  end

  assign seg_rise = i_seg_en & ~seg_en_prev_r;

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant))
  else $error("rush arbiter: more than one grant");

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~i_req) == '0)
  else $error("rush arbiter: grant without request");

  // The grant of the last cycle was checked against the budget before it
  a_within_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_prev_r)
    grant_prev_r != '0 |-> flight_cost <= 32'(budget_d2_r) || flight_total <= 1)
  else $error("rush arbiter: %0d units in flight over budget", flight_cost);

  a_charged_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !charged_sum[COST_W])
  else $error("rush arbiter: charged cost overflow");

  a_release_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r >= release_cost)
  else $error("rush arbiter: release of %0d above charged %0d", release_cost, inflight_r);

  // Charged cost of the register table and the headroom derived from it
  logic [COST_W+5:0] charged_cost;

  always_comb begin
    charged_cost = '0;
    for (int k = 0; k < N_KIND; k++) begin
      charged_cost = charged_cost + (COST_W + 6)'(charged_count[k]) * (COST_W + 6)'(kind_cost[k]);
    end
  end

  a_inflight_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(inflight_r) == 32'(charged_cost))
  else $error("rush arbiter: charged cost %0d, counts give %0d", inflight_r, charged_cost);

  a_headroom :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_prev_r) headroom_r == $signed(
      {1'b0, budget_d1_r}
  ) - $signed(
      {1'b0, inflight_r}
  ))
  else $error("rush arbiter: headroom does not follow the budget");

  a_idle_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) idle && i_req != '0 |-> grant != '0)
  else $error("rush arbiter: idle with a request and no grant");

  for (genvar d = 0; d < N_DOM; d++) begin : g_assert_dom
    localparam logic [N_SEG-1:0] USED = used_segments(d);

    a_enable_granted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seg_rise[d] != '0 |-> grant_prev_r[d] && rst_n_prev_r)
    else $error("rush arbiter: domain %0d enabled a segment without a grant", d);

    a_enable_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(seg_rise[d]))
    else $error("rush arbiter: domain %0d enabled two segments at once", d);

    a_unused_low :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_seg_en[d] & ~USED) == '0)
    else $error("rush arbiter: domain %0d enabled an unused segment", d);

    // An eligible request waits at most N_DOM - 1 cycles
    logic [DOM_IDX_W-1:0] waited_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !eligible[d] || grant[d]) waited_r <= '0;
      else if (waited_r != '1) waited_r <= waited_r + DOM_IDX_W'(1);
    end

    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eligible[d] && 32'(waited_r) >= N_DOM - 1 |-> grant[d])
    else $error("rush arbiter: domain %0d waited %0d cycles while eligible", d, waited_r);
  end
`endif
`endif

endmodule
