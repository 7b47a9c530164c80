// =============================================================================
// pnc_timers.sv : round-robin check of the core wake timers
// =============================================================================

module pnc_timers #(
    parameter  int N_TIMER = 16,
    parameter  int TB_W    = 32,
    localparam int PTR_W   = $clog2(N_TIMER)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic [   TB_W-1:0]           i_now,
    input  logic                         i_now_valid,
    input  logic                         i_fire_all,
    input  logic [N_TIMER-1:0]           i_arm,
    input  logic [N_TIMER-1:0][TB_W-1:0] i_deadline,
    output logic [N_TIMER-1:0]           o_fire
);

  logic [  PTR_W-1:0] ptr_r;
  logic [N_TIMER-1:0] spent_r;
  logic [N_TIMER-1:0] fire_r;
  logic [N_TIMER-1:0] live;
  logic [N_TIMER-1:0] select;
  logic [   TB_W-1:0] diff;
  logic               due;
  logic [N_TIMER-1:0] fire_nxt;

  // ===========================================================================
  // One timer per cycle
  // ===========================================================================
  assign live   = i_arm & ~spent_r;
  assign select = N_TIMER'(1) << ptr_r;
  assign diff   = i_now - i_deadline[ptr_r];
  assign due    = i_now_valid && !diff[TB_W-1];

  assign fire_nxt = live & ({N_TIMER{i_fire_all}} | (due ? select : '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r   <= '0;
      spent_r <= '0;
      fire_r  <= '0;
    end else begin
      ptr_r   <= (ptr_r == PTR_W'(N_TIMER - 1)) ? '0 : ptr_r + 1'b1;
      spent_r <= (spent_r | fire_nxt) & i_arm;
      fire_r  <= fire_nxt;
    end
  end

  assign o_fire = fire_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  // The reset reaches these flops at the first edge only
  /* verilator lint_off PROCASSINIT */  // simulation-only edge count, starts at 0
  int unsigned sva_edges = 0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge i_clk) begin
    if (sva_edges < 2) begin
      sva_edges <= sva_edges + 1;
    end
  end

  // Timers that have fired since their arm bit was last low
  logic [N_TIMER-1:0] fired_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fired_q <= '0;
    end else begin
      fired_q <= (fired_q | o_fire) & i_arm;
    end
  end

  a_fire_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || sva_edges < 2) (o_fire & fired_q) == '0);

  a_fire_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || sva_edges < 2) $past(
      i_rst_n
  ) |-> (o_fire & ~$past(
      i_arm
  )) == '0);

  a_fire_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || sva_edges < 2) $past(
      i_fire_all
  ) && $past(
      i_rst_n
  ) |-> ($past(
      i_arm
  ) & ~(o_fire | fired_q)) == '0);

  a_round_robin_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || sva_edges < 2) !$past(
      i_now_valid
  ) && !$past(
      i_fire_all
  ) |-> o_fire == '0);
`endif
`endif

endmodule
