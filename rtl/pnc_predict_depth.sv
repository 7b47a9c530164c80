// =============================================================================
// pnc_predict_depth.sv : retention depth and promotion wait of decisions
// =============================================================================

module pnc_predict_depth
  import pnc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Retention policy of each kind
    input logic [N_BE_KIND-1:0]            i_ret_en,
    input logic [N_BE_KIND-1:0]            i_ret_deep,
    input logic [N_BE_KIND-1:0][      3:0] i_ret_promo_shift,
    input logic [N_BE_KIND-1:0]            i_ret_promo_dis,
    input logic [N_BE_KIND-1:0][DUR_W-1:0] i_ret_promo,
    input logic [    DUR_W-1:0]            i_core_tx,

    // Entry in cycle e + 1 and its register write in e + 2
    input  logic             i_entry_valid,
    input  logic [CTX_W-1:0] i_entry_ctx,
    input  logic             i_entry_table,
    input  logic             i_write,
    input  logic [CTX_W-1:0] i_write_ctx,
    output logic             o_write_ret,

    // Break-even result, taken by a waiting register
    input  logic             i_res_take,
    input  logic [CTX_W-1:0] i_res_ctx,
    input  logic             i_res_table,
    input  logic             i_res_pred_ok,
    input  logic [DUR_W-1:0] i_res_pred,
    input  logic [DUR_W-1:0] i_be_tbe,
    input  logic [DUR_W-1:0] i_be_tx,
    input  logic [DUR_W-1:0] i_be_tbe_ret,
    output logic             o_res_ret,
    output logic             o_res_now,

    // Issue
    input  logic             i_issue,
    input  logic [CTX_W-1:0] i_issue_ctx,
    output logic             o_dec_deep,
    output logic [DUR_W-1:0] o_dec_promo
);

  // ===========================================================================
  // Helpers
  // ===========================================================================
  localparam int SHIFT_W = 4;
  localparam int WIDE_W = DUR_W + (1 << SHIFT_W) - 1;
  localparam logic BE_CORE = 1'b0;

  // T_x shifted left, saturated to 16 bits
  function automatic logic [DUR_W-1:0] shift_sat(input logic [DUR_W-1:0] value,
                                                 input logic [SHIFT_W-1:0] shift);
    logic [WIDE_W-1:0] wide;
    wide = WIDE_W'(value) << shift;
    return (wide[WIDE_W-1:DUR_W] != '0) ? WAIT_INF : wide[DUR_W-1:0];
  endfunction

  // ===========================================================================
  // Entry: enable, default depth and promotion constants in e + 1
  // ===========================================================================
  logic             entry_kind;
  logic             entry_ret;
  logic [DUR_W-1:0] entry_pc;
  logic [DUR_W-1:0] entry_pw_core;
  logic             entry_deep;
  logic [DUR_W-1:0] entry_promo;

  assign entry_kind = i_entry_ctx[CTX_W-1];
  assign entry_ret = i_ret_en[entry_kind];
  assign entry_pc = i_ret_promo_dis[entry_kind] ? WAIT_INF : i_ret_promo[entry_kind];
  assign entry_pw_core = i_ret_promo_dis[BE_CORE] ? WAIT_INF : shift_sat(
      i_core_tx, i_ret_promo_shift[BE_CORE]
  );

  // Table mode decides R at once in cases B, D and E; the other modes take
  // the default depth
  assign entry_deep = !entry_ret || (!i_entry_table && i_ret_deep[entry_kind]);

  always_comb begin
    if (!entry_ret) begin
      entry_promo = WAIT_INF;
    end else if (i_entry_table && (entry_kind == BE_CORE)) begin
      entry_promo = entry_pw_core;
    end else begin
      entry_promo = entry_pc;
    end
  end

  logic             write_ret_r;
  logic             write_deep_r;
  logic [DUR_W-1:0] write_promo_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ret_r   <= 1'b0;
      write_deep_r  <= 1'b1;
      write_promo_r <= WAIT_INF;
    end else if (i_entry_valid) begin
      write_ret_r   <= entry_ret;
      write_deep_r  <= entry_deep;
      write_promo_r <= entry_promo;
    end
  end

  assign o_write_ret = write_ret_r;

  // ===========================================================================
  // Result: depth and promotion wait after break-even
  // ===========================================================================
  logic [N_CTX-1:0]            ret_r;
  logic [N_CTX-1:0]            deep_r;
  logic [N_CTX-1:0][DUR_W-1:0] promo_r;
  logic                        res_kind;
  logic                        res_off;
  logic [DUR_W-1:0]            res_pw;
  logic                        res_deep;
  logic [DUR_W-1:0]            res_promo;

  assign res_kind = i_res_ctx[CTX_W-1];
  assign res_off = i_res_pred_ok && (i_res_pred >= i_be_tbe) && (i_res_pred >= i_be_tx);
  assign o_res_ret = ret_r[i_res_ctx];
  assign o_res_now = res_off || (i_res_pred_ok && (i_res_pred >= i_be_tbe_ret));
  assign res_pw = i_ret_promo_dis[res_kind] ? WAIT_INF : shift_sat(
      i_be_tx, i_ret_promo_shift[res_kind]
  );
  assign res_deep = !o_res_ret || res_off;

  // Moving average promotes nothing that goes OFF at once; table mode
  // carries PW with either depth
  always_comb begin
    if (!o_res_ret || (res_off && !i_res_table)) begin
      res_promo = WAIT_INF;
    end else begin
      res_promo = res_pw;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_r   <= '0;
      deep_r  <= '1;
      promo_r <= {N_CTX{WAIT_INF}};
    end else begin
      for (int c = 0; c < N_CTX; c++) begin
        if (i_write && (i_write_ctx == CTX_W'(c))) begin
          ret_r[c]   <= write_ret_r;
          deep_r[c]  <= write_deep_r;
          promo_r[c] <= write_promo_r;
        end else if (i_res_take && (i_res_ctx == CTX_W'(c))) begin
          deep_r[c]  <= res_deep;
          promo_r[c] <= res_promo;
        end
      end
    end
  end

  // ===========================================================================
  // Issue
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dec_deep  <= 1'b1;
      o_dec_promo <= WAIT_INF;
    end else if (i_issue) begin
      o_dec_deep  <= deep_r[i_issue_ctx];
      o_dec_promo <= promo_r[i_issue_ctx];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  // Without retention every register holds the depth OFF and no promotion
  logic inert_ok;

  always_comb begin
    inert_ok = 1'b1;
    for (int c = 0; c < N_CTX; c++) begin
      if (!ret_r[c] && (!deep_r[c] || (promo_r[c] != WAIT_INF))) begin
        inert_ok = 1'b0;
      end
    end
  end

  a_inert :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inert_ok)
  else $error("depth or promotion wait set for a decision without retention");

  a_issue_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> i_issue_ctx < CTX_W'(N_CTX));
`endif
`endif

endmodule
