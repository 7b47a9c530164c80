// =============================================================================
// formal_rush_arb.sv : rush-current arbiter proof harness
// =============================================================================

module pnc_formal_rush_arb
  import pnc_pkg::*;
#(
    parameter logic [N_DOM-1:0] ACTIVE = '1
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic [COST_W-1:0]             i_budget,
    input logic [N_KIND-1:0][COST_W-1:0] i_cost,
    input logic [ N_DOM-1:0]             i_req,
    input logic [ N_DOM-1:0][ N_SEG-1:0] i_drop,
    input logic [ N_DOM-1:0][ N_SEG-1:0] i_ack_rise,
    input logic [ N_DOM-1:0][ N_SEG-1:0] i_ack_fall
);

  localparam int FLIGHT_W = 15;
  localparam int WAIT_W = 5;

  // Segments that the proof switches, none for a domain left out
  function automatic logic [N_SEG-1:0] used_mask(input int d);
    return ACTIVE[d] ? N_SEG'((1 << dom_segs(d)) - 1) : '0;
  endfunction

  // ===========================================================================
  // Sequencers and switches
  // ===========================================================================
  // A grant raises the lowest used enable that is low at the next edge. Any
  // enable may fall at any time (commit or switch-on timeout). An acknowledge
  // rises only while its enable is high and falls only while it is low.
  logic [N_DOM-1:0][N_SEG-1:0] seg_en_r;
  logic [N_DOM-1:0][N_SEG-1:0] seg_ack_r;
  logic [N_DOM-1:0][N_SEG-1:0] next_seg;
  logic [N_DOM-1:0]            grant;

  for (genvar d = 0; d < N_DOM; d++) begin : g_seq
    always_comb begin
      next_seg[d] = '0;
      for (int s = N_SEG - 1; s >= 0; s--) begin
        if (used_mask(d) [s] && !seg_en_r[d][s]) next_seg[d] = N_SEG'(1) << s;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        seg_en_r[d]  <= '0;
        seg_ack_r[d] <= '0;
      end else begin
        seg_en_r[d] <= ((seg_en_r[d] & ~i_drop[d]) | (grant[d] ? next_seg[d] : '0)) & used_mask(d);
        seg_ack_r[d] <= (seg_ack_r[d] | (seg_en_r[d] & i_ack_rise[d]))
                      & ~(~seg_en_r[d] & i_ack_fall[d]) & used_mask(
            d
        );
      end
    end
  end

  // ===========================================================================
  // Unit
  // ===========================================================================
  pnc_rush_arb u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_budget (i_budget),
      .i_cost   (i_cost),
      .i_req    (i_req & ACTIVE),
      .i_seg_en (seg_en_r),
      .i_seg_ack(seg_ack_r),
      .o_grant  (grant)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // The proof starts in reset and stays out of it. A sequencer requests only
  // while it has a used segment off whose acknowledge reads low. The request
  // of a domain left out of the proof is tied low.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    assume (i_rst_n == !init_r);
    for (int d = 0; d < N_DOM; d++) begin
      assume (!(i_req[d] && ACTIVE[d]) || (next_seg[d] != '0 && (next_seg[d] & seg_ack_r[d]) == '0));
    end
  end

  // ===========================================================================
  // Reference counts
  // ===========================================================================
  logic [   N_DOM-1:0][   N_SEG-1:0] in_flight;
  logic [  N_KIND-1:0][FLIGHT_W-1:0] kind_flight;
  logic [FLIGHT_W-1:0]               flight_total;
  logic [FLIGHT_W-1:0]               flight_cost;
  logic [  COST_W-1:0]               budget_d1_r;
  logic [  COST_W-1:0]               budget_d2_r;
  logic                              granted_r;
  logic                              run_d1_r;
  logic                              run_d2_r;

  always_comb begin
    for (int d = 0; d < N_DOM; d++) in_flight[d] = seg_en_r[d] & ~seg_ack_r[d] & used_mask(d);
  end

  function automatic logic [FLIGHT_W-1:0] times(input logic [5:0] count,
                                                input logic [COST_W-1:0] cost);
    logic [FLIGHT_W-1:0] total;
    total = '0;
    for (int b = 0; b < 6; b++) if (count[b]) total = total + (FLIGHT_W'(cost) << b);
    return total;
  endfunction

  // Cost in flight, at the cost each kind is charged at
  always_comb begin
    kind_flight  = '0;
    flight_total = '0;
    flight_cost  = '0;
    for (int d = 0; d < N_DOM; d++) begin
      for (int s = 0; s < N_SEG; s++) begin
        if (in_flight[d][s]) begin
          kind_flight[dom_kind(d)] = kind_flight[dom_kind(d)] + FLIGHT_W'(1);
          flight_total = flight_total + FLIGHT_W'(1);
        end
      end
    end
    for (int k = 0; k < N_KIND; k++) begin
      flight_cost = flight_cost + times(6'(kind_flight[k]), u_arb.kind_cost[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    budget_d1_r <= i_budget;
    budget_d2_r <= budget_d1_r;
    granted_r   <= grant != '0;
    run_d1_r    <= i_rst_n;
    run_d2_r    <= run_d1_r;
  end

  // ===========================================================================
  // Waiting time of each eligible request
  // ===========================================================================
  logic [N_DOM-1:0][WAIT_W-1:0] waited_r;

  for (genvar d = 0; d < N_DOM; d++) begin : g_wait
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !u_arb.eligible[d] || grant[d]) waited_r[d] <= '0;
      else waited_r[d] <= waited_r[d] + WAIT_W'(1);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic check;

  assign check = !init_r && i_rst_n;

  always_comb begin
    if (check) begin
      p_one_grant : assert ((grant & (grant - N_DOM'(1))) == '0);
      p_grant_requested : assert ((grant & ~(i_req & ACTIVE)) == '0);
      p_idle_progress : assert (!(u_arb.idle && (i_req & ACTIVE) != '0) || grant != '0);
    end
`ifdef CHECK_BUDGET
    if (check && run_d2_r && granted_r) begin
      p_within_budget : assert (flight_cost <= FLIGHT_W'(budget_d2_r) || flight_total <= 1);
    end
`endif
  end

`ifdef CHECK_WAIT
  always_comb begin
    if (check) begin
      l_pointer_range : assert (32'(u_arb.grant_ptr_r) < N_DOM);
    end
  end

  for (genvar d = 0; d < N_DOM; d++) begin : g_check_dom
    always_comb begin
      if (check) begin
        p_wait_bound :
        assert (!(u_arb.eligible[d] && waited_r[d] >= WAIT_W'(N_DOM - 1)) || grant[d]);
        l_wait_pointer :
        assert (waited_r[d] == '0
          || 32'(waited_r[d]) + (32'(d) + 32'(N_DOM) - 32'(u_arb.grant_ptr_r) - 1) % N_DOM
             <= N_DOM - 1);
      end
    end
  end
`endif

`ifdef CHECK_BUDGET
  // Accounting of the register table
  logic [FLIGHT_W-1:0] charged_cost;

  always_comb begin
    charged_cost = times(6'(u_arb.g_kind[0].charged_r), u_arb.kind_cost[0]) +
        times(6'(u_arb.g_kind[1].charged_r), u_arb.kind_cost[1]) +
        times(6'(u_arb.g_kind[2].charged_r), u_arb.kind_cost[2]) +
        times(6'(u_arb.g_kind[3].charged_r), u_arb.kind_cost[3]);
    if (check) begin
      l_inflight_sum : assert (FLIGHT_W'(u_arb.inflight_r) == charged_cost);
      l_charged_core : assert (FLIGHT_W'(u_arb.g_kind[0].charged_r) >= kind_flight[0]);
      l_charged_l2 : assert (FLIGHT_W'(u_arb.g_kind[1].charged_r) >= kind_flight[1]);
      l_charged_uncore : assert (FLIGHT_W'(u_arb.g_kind[2].charged_r) >= kind_flight[2]);
      l_charged_device : assert (FLIGHT_W'(u_arb.g_kind[3].charged_r) >= kind_flight[3]);
    end
    if (check && run_d1_r) begin
      l_headroom :
      assert (u_arb.headroom_r == $signed({1'b0, budget_d1_r}) - $signed({1'b0, u_arb.inflight_r}));
    end
  end
`endif

endmodule
