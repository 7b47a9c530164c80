// =============================================================================
// pnc_qual_l2.sv : L2 driver following a trace's dirty count
// =============================================================================

module pnc_qual_l2
  import pnc_pkg::*;
(
    input logic i_clk,
    input logic i_cold_rst_n,

    // Domain controls
    input logic i_clk_en,
    input logic i_rst_n,
    input logic i_iso,
    input logic i_pwr_good,
    input logic i_retained,

    // L2 port group
    output logic [DIRTY_W-1:0] o_dirty_gray,
    input  logic               i_flush_req,
    input  logic               i_flush_abort,
    output logic               o_flush_done,

    // Trace count, writers and flush rate
    input logic [DIRTY_W-1:0] i_target,
    input logic               i_writing,
    input int                 i_flush_num,
    input int                 i_flush_den,

    // Status
    output logic [DIRTY_W-1:0] o_dirty,
    output logic               o_line_flushed
);

  // ===========================================================================
  // Count
  // ===========================================================================
  // The count steps by one per cycle toward the trace's count: up only while
  // a core of the cluster runs and writes, down (write-back) whenever the L2
  // runs. A flush lowers it i_flush_num lines per i_flush_den cycles. The
  // lines are lost without power, except while the retention request holds
  // the arrays in retention.
  logic               running;
  logic               flushing;
  logic               fstep;
  logic               done_r;
  logic [DIRTY_W-1:0] count_r;
  logic [DIRTY_W-1:0] count_nxt;
  int                 acc_r;

  assign running  = i_clk_en && i_rst_n && !i_iso && i_pwr_good;
  assign flushing = i_flush_req && !done_r && i_clk_en && i_rst_n && i_pwr_good;
  assign fstep    = flushing && (count_r != 0) && (acc_r + i_flush_num >= i_flush_den);

  always_comb begin
    count_nxt = count_r;
    if (fstep) count_nxt = count_r - 1'b1;
    else if (running && !i_flush_req && count_r < i_target && i_writing) count_nxt = count_r + 1'b1;
    else if (running && !i_flush_req && count_r > i_target) count_nxt = count_r - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_cold_rst_n || (!i_pwr_good && !i_retained)) begin
      count_r      <= '0;
      o_dirty_gray <= '0;
      acc_r        <= 0;
    end else begin
      count_r      <= count_nxt;
      o_dirty_gray <= count_nxt ^ (count_nxt >> 1);
      if (!flushing || count_r == 0) acc_r <= 0;
      else if (fstep) acc_r <= acc_r + i_flush_num - i_flush_den;
      else acc_r <= acc_r + i_flush_num;
    end
  end

  // ===========================================================================
  // Flush handshake
  // ===========================================================================
  // Done rises once the count is zero, or at once on an abort, because the
  // line in progress is taken as not started.
  always_ff @(posedge i_clk) begin
    if (!i_cold_rst_n) begin
      done_r <= 1'b0;
    end else if (!i_flush_req) begin
      done_r <= 1'b0;
    end else if (!done_r && i_clk_en && i_pwr_good && (count_r == 0 || i_flush_abort)) begin
      done_r <= 1'b1;
    end
  end

  assign o_flush_done   = done_r;
  assign o_dirty        = count_r;
  assign o_line_flushed = fstep;

endmodule
