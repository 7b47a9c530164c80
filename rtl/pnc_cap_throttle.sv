// =============================================================================
// pnc_cap_throttle.sv : Per-cluster current throttle
// =============================================================================

module pnc_cap_throttle
  import pnc_pkg::*;
#(
    localparam int CUR_WEIGHT_W = 6,
    localparam int CUR_LIMIT_W  = 12
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [     N_CORE-1:0][     N_CLASS-1:0] i_core_activity,
    input logic [    N_CLASS-1:0][CUR_WEIGHT_W-1:0] i_cur_weight,
    input logic [  N_CLUSTER-1:0][ CUR_LIMIT_W-1:0] i_cur_limit,
    input logic [CUR_LIMIT_W-1:0]                   i_cur_hyst,

    output logic [N_CLUSTER-1:0] o_throttle
);

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int WIN = 8;
  localparam int WIN_LOG2 = 3;
  localparam int CORE_SUM_W = CUR_WEIGHT_W + 2;
  localparam int CYCLE_SUM_W = CORE_SUM_W + 2;
  localparam int WIN_SUM_W = CYCLE_SUM_W + WIN_LOG2;
  localparam int THRESH_W = CUR_LIMIT_W + WIN_LOG2;

  // ===========================================================================
  // Weighted sum per cluster: a four-level adder tree
  // ===========================================================================
  logic [   N_CORE-1:0][    N_CLASS-1:0][CUR_WEIGHT_W-1:0] gated;
  logic [   N_CORE-1:0][ CORE_SUM_W-1:0]                   core_sum;
  logic [N_CLUSTER-1:0][CYCLE_SUM_W-1:0]                   cycle_sum;
  logic [N_CLUSTER-1:0][CYCLE_SUM_W-1:0]                   cycle_sum_r;

  for (genvar k = 0; k < N_CORE; k++) begin : g_core
    for (genvar j = 0; j < N_CLASS; j++) begin : g_class
      assign gated[k][j] = i_core_activity[k][j] ? i_cur_weight[j] : '0;
    end
    assign core_sum[k] = (CORE_SUM_W'(gated[k][0]) + CORE_SUM_W'(gated[k][1]))
                       + (CORE_SUM_W'(gated[k][2]) + CORE_SUM_W'(gated[k][3]));
  end

  for (genvar c = 0; c < N_CLUSTER; c++) begin : g_cluster
    assign cycle_sum[c] = (CYCLE_SUM_W'(core_sum[4*c]) + CYCLE_SUM_W'(core_sum[4*c+1]))
                        + (CYCLE_SUM_W'(core_sum[4*c+2]) + CYCLE_SUM_W'(core_sum[4*c+3]));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_sum_r <= '0;
    end else begin
      cycle_sum_r <= cycle_sum;
    end
  end

  // ===========================================================================
  // Sliding sum over the last 8 cycles
  // ===========================================================================
  logic [N_CLUSTER-1:0][      WIN-1:0][CYCLE_SUM_W-1:0] line_r;
  logic [N_CLUSTER-1:0][WIN_SUM_W-1:0]                  win_sum_r;

  for (genvar c = 0; c < N_CLUSTER; c++) begin : g_window
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        line_r[c]    <= '0;
        win_sum_r[c] <= '0;
      end else begin
        line_r[c]    <= {line_r[c][WIN-2:0], cycle_sum_r[c]};
        win_sum_r[c] <= win_sum_r[c] + WIN_SUM_W'(cycle_sum_r[c]) - WIN_SUM_W'(line_r[c][WIN-1]);
      end
    end
  end

  // ===========================================================================
  // Compare against 8 x limit and 8 x (limit - hysteresis)
  // ===========================================================================
  logic [N_CLUSTER-1:0] throttle_r;
  logic [N_CLUSTER-1:0] set_hit;
  logic [N_CLUSTER-1:0] release_hit;

  always_comb begin
    for (int c = 0; c < N_CLUSTER; c++) begin
      logic [CUR_LIMIT_W:0] low;
      low = {1'b0, i_cur_limit[c]} - {1'b0, i_cur_hyst};
      set_hit[c] = THRESH_W'(win_sum_r[c]) > {i_cur_limit[c], WIN_LOG2'(0)};
      // A hysteresis at or above the limit leaves no release level
      release_hit[c] = !low[CUR_LIMIT_W] &&
          (THRESH_W'(win_sum_r[c]) < {low[CUR_LIMIT_W-1:0], WIN_LOG2'(0)});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      throttle_r <= '0;
    end else begin
      for (int c = 0; c < N_CLUSTER; c++) begin
        if (set_hit[c]) begin
          throttle_r[c] <= 1'b1;
        end else if (release_hit[c]) begin
          throttle_r[c] <= 1'b0;
        end
      end
    end
  end

  assign o_throttle = throttle_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  // The running sum equals the sum of its delay line
  for (genvar c = 0; c < N_CLUSTER; c++) begin : g_sva
    logic [WIN_SUM_W-1:0] line_total;
    always_comb begin
      line_total = '0;
      for (int i = 0; i < WIN; i++) line_total = line_total + WIN_SUM_W'(line_r[c][i]);
    end

    a_window_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) win_sum_r[c] == line_total)
    else $error("sliding sum of cluster %0d lost track of its delay line", c);

    a_throttle_set :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) set_hit[c] |=> throttle_r[c])
    else $error("cluster %0d above its limit without throttle", c);
  end
`endif
`endif

endmodule
