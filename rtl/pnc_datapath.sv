// =============================================================================
// pnc_datapath.sv : shared pipelined multiply, shift, add and saturate
// =============================================================================

module pnc_datapath
  import pnc_pkg::*;
#(
    parameter int TAG_W = 8
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_valid,
    input  dp_op_t              i_op,
    input  logic   [ TAG_W-1:0] i_tag,
    output logic                o_valid,
    output logic   [DP_R_W-1:0] o_res,
    output logic   [ TAG_W-1:0] o_tag
);

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int HALF_W = DP_B_W / 2;
  localparam int PP_W = DP_A_W + HALF_W;
  localparam int PROD_W = DP_A_W + DP_B_W;
  localparam int SUM_W = DP_R_W + 1;

  // ===========================================================================
  // Issue stage
  // ===========================================================================
  logic               op_valid_r;
  dp_op_t             op_r;
  logic   [TAG_W-1:0] op_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
      op_tag_r   <= '0;
    end else begin
      op_valid_r <= i_valid;
      if (i_valid) begin
        op_tag_r <= i_tag;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      op_r <= i_op;
    end
  end

  // ===========================================================================
  // Multiply stage 1: two partial products
  // ===========================================================================
  logic                  mul1_valid_r;
  logic [      PP_W-1:0] pp_lo_r;
  logic [      PP_W-1:0] pp_hi_r;
  logic [DP_SHIFT_W-1:0] mul1_shift_r;
  logic [    DP_C_W-1:0] mul1_c_r;
  logic [     TAG_W-1:0] mul1_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul1_valid_r <= 1'b0;
      mul1_tag_r   <= '0;
    end else begin
      mul1_valid_r <= op_valid_r;
      if (op_valid_r) begin
        mul1_tag_r <= op_tag_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_valid_r) begin
      pp_lo_r      <= PP_W'(op_r.a) * PP_W'(op_r.b[HALF_W-1:0]);
      pp_hi_r      <= PP_W'(op_r.a) * PP_W'(op_r.b[DP_B_W-1:HALF_W]);
      mul1_shift_r <= op_r.shift;
      mul1_c_r     <= op_r.c;
    end
  end

  // ===========================================================================
  // Multiply stage 2: product
  // ===========================================================================
  logic                  mul2_valid_r;
  logic [    PROD_W-1:0] prod_r;
  logic [DP_SHIFT_W-1:0] mul2_shift_r;
  logic [    DP_C_W-1:0] mul2_c_r;
  logic [     TAG_W-1:0] mul2_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul2_valid_r <= 1'b0;
      mul2_tag_r   <= '0;
    end else begin
      mul2_valid_r <= mul1_valid_r;
      if (mul1_valid_r) begin
        mul2_tag_r <= mul1_tag_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (mul1_valid_r) begin
      prod_r       <= (PROD_W'(pp_hi_r) << HALF_W) + PROD_W'(pp_lo_r);
      mul2_shift_r <= mul1_shift_r;
      mul2_c_r     <= mul1_c_r;
    end
  end

  // ===========================================================================
  // Add stage
  // ===========================================================================
  // Only the low result bits enter the adder; any product bit left above them
  // after the shift forces saturation on its own, which keeps the carry chain
  // at 33 bits.
  logic [PROD_W-1:0] shifted;
  logic              shifted_high;
  logic              add_valid_r;
  logic [ SUM_W-1:0] sum_r;
  logic              sum_high_r;
  logic [ TAG_W-1:0] add_tag_r;

  assign shifted      = prod_r >> mul2_shift_r;
  assign shifted_high = |shifted[PROD_W-1:DP_R_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      add_valid_r <= 1'b0;
      add_tag_r   <= '0;
    end else begin
      add_valid_r <= mul2_valid_r;
      if (mul2_valid_r) begin
        add_tag_r <= mul2_tag_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (mul2_valid_r) begin
      sum_r      <= SUM_W'(shifted[DP_R_W-1:0]) + SUM_W'(mul2_c_r);
      sum_high_r <= shifted_high;
    end
  end

  // ===========================================================================
  // Compare and saturate stage
  // ===========================================================================
  logic              res_valid_r;
  logic [DP_R_W-1:0] res_r;
  logic [ TAG_W-1:0] res_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
      res_tag_r   <= '0;
    end else begin
      res_valid_r <= add_valid_r;
      if (add_valid_r) begin
        res_tag_r <= add_tag_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (add_valid_r) begin
      res_r <= (sum_high_r || sum_r[DP_R_W]) ? '1 : sum_r[DP_R_W-1:0];
    end
  end

  assign o_valid = res_valid_r;
  assign o_res   = res_r;
  assign o_tag   = res_tag_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  localparam int LATENCY = 5;

  // Issue history; checks start once the whole pipeline has run out of reset
  logic [LATENCY-1:0]            run_hist_r;
  logic [LATENCY-1:0]            valid_hist_r;
  logic [LATENCY-1:0][TAG_W-1:0] tag_hist_r;
  logic                          run_long;
  logic                          latency_ok;
  logic                          tag_ok;

  always_ff @(posedge i_clk) begin
    run_hist_r   <= {run_hist_r[LATENCY-2:0], i_rst_n};
    valid_hist_r <= {valid_hist_r[LATENCY-2:0], i_valid};
    tag_hist_r   <= {tag_hist_r[LATENCY-2:0], i_tag};
  end

  assign run_long   = &run_hist_r;
  assign latency_ok = !run_long || (o_valid == valid_hist_r[LATENCY-1]);
  assign tag_ok     = !run_long || !o_valid || (o_tag == tag_hist_r[LATENCY-1]);

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) latency_ok)
  else $error("result valid does not follow issue by %0d cycles", LATENCY);

  a_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_ok)
  else $error("result tag does not match its issue");

  // Reference result of the operation issued five cycles before
  localparam logic [DP_R_W:0] RES_MAX = {1'b0, {DP_R_W{1'b1}}};

  dp_op_t [LATENCY-1:0] op_hist_r;
  logic   [       63:0] ref_product;
  logic   [       64:0] ref_sum;
  logic   [ DP_R_W-1:0] ref_res;
  logic                 res_ok;

  always_ff @(posedge i_clk) begin
    op_hist_r <= {op_hist_r[LATENCY-2:0], i_op};
  end

  assign ref_product = (64'(op_hist_r[LATENCY-1].a) * 64'(op_hist_r[LATENCY-1].b))
                       >> op_hist_r[LATENCY-1].shift;
  assign ref_sum = 65'(ref_product) + 65'(op_hist_r[LATENCY-1].c);
  assign ref_res = (ref_sum > 65'(RES_MAX)) ? '1 : ref_sum[DP_R_W-1:0];
  assign res_ok = !run_long || !o_valid || (o_res == ref_res);

  a_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) res_ok)
  else $error("result %0h, expected %0h", o_res, ref_res);
`endif
`endif

endmodule
