// =============================================================================
// formal_regs_log.sv : event log FIFO proof harness
// =============================================================================

module pnc_formal_regs_log
  import pnc_pkg::*;
#(
    parameter int N_SRC  = 3,
    parameter int DEPTH  = 4,
    parameter int TIME_W = 2
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic [ N_SRC-1:0]                 i_evt_valid,
    input logic [ N_SRC-1:0][EVT_CODE_W-1:0] i_evt_code,
    input logic [ N_SRC-1:0][ EVT_ARG_W-1:0] i_evt_arg,
    input logic [TIME_W-1:0]                 i_time,
    input logic                              i_pop,
    input logic                              i_clear
);

  localparam int SRC_W = $clog2(N_SRC);
  localparam int COUNT_W = $clog2(DEPTH) + 1;
  localparam int ENTRY_W = EVT_ARG_W + EVT_CODE_W + SRC_W + TIME_W;
  localparam int DROPS_W = 8;

  // ===========================================================================
  // Unit
  // ===========================================================================
  logic [  N_SRC-1:0] evt_ack;
  logic               entry_valid;
  logic [ENTRY_W-1:0] entry;
  logic [COUNT_W-1:0] count;
  logic [DROPS_W-1:0] drops;
  logic               first;
  logic               dropped;
  logic               timeout;
  logic               lost;
  logic               uncorr;

  pnc_regs_log #(
      .N_SRC (N_SRC),
      .DEPTH (DEPTH),
      .TIME_W(TIME_W)
  ) u_log (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_evt_valid  (i_evt_valid),
      .i_evt_code   (i_evt_code),
      .i_evt_arg    (i_evt_arg),
      .o_evt_ack    (evt_ack),
      .i_time       (i_time),
      .i_pop        (i_pop),
      .i_clear      (i_clear),
      .o_entry_valid(entry_valid),
      .o_entry      (entry),
      .o_count      (count),
      .o_drops      (drops),
      .o_first      (first),
      .o_dropped    (dropped),
      .o_timeout    (timeout),
      .o_lost       (lost),
      .o_uncorr     (uncorr)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // The proof starts in reset. One APB transfer per cycle, so a LOG_DATA read
  // and a LOG_CTRL write never meet.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (!(i_pop && i_clear));
  end

  // ===========================================================================
  // Reference log
  // ===========================================================================
  logic [     SRC_W-1:0]              last_r;
  logic [     DEPTH-1:0][ENTRY_W-1:0] queue_r;
  logic [   COUNT_W-1:0]              size_r;
  logic [   DROPS_W-1:0]              lost_r;
  logic                               read_valid_r;
  logic [   ENTRY_W-1:0]              read_entry_r;

  logic [     N_SRC-1:0]              expect_ack;
  logic [     SRC_W-1:0]              taken_src;
  logic                               taken;
  logic [   ENTRY_W-1:0]              taken_entry;
  logic                               full;
  logic                               lose;
  logic                               store;
  logic                               remove;
  logic [     DEPTH-1:0][ENTRY_W-1:0] queue_nxt;
  logic [   COUNT_W-1:0]              size_nxt;
  logic [EVT_CODE_W-1:0]              taken_code;

  // First valid source after the one taken last
  always_comb begin
    expect_ack = '0;
    taken_src  = '0;
    taken      = 1'b0;
    for (int step = 1; step <= N_SRC; step++) begin
      int s;
      s = (int'(last_r) + step) % N_SRC;
      if (!taken && i_evt_valid[s]) begin
        taken         = 1'b1;
        expect_ack[s] = 1'b1;
        taken_src     = SRC_W'(s);
      end
    end
  end

  assign taken_code  = i_evt_code[taken_src];
  assign taken_entry = {i_evt_arg[taken_src], taken_code, taken_src, i_time};
  assign full        = size_r == COUNT_W'(DEPTH);
  assign lose        = taken && full && !i_clear;
  assign store       = taken && !lose;
  assign remove      = i_pop && (size_r != '0);

  always_comb begin
    queue_nxt = queue_r;
    size_nxt  = size_r;
    if (i_clear) begin
      size_nxt = '0;
    end else if (remove) begin
      for (int i = 0; i < DEPTH - 1; i++) queue_nxt[i] = queue_r[i+1];
      size_nxt = size_r - COUNT_W'(1);
    end
    if (store) begin
      queue_nxt[size_nxt[COUNT_W-2:0]] = taken_entry;
      size_nxt = size_nxt + COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r       <= SRC_W'(N_SRC - 1);
      size_r       <= '0;
      lost_r       <= '0;
      read_valid_r <= 1'b0;
    end else begin
      if (taken) last_r <= taken_src;
      size_r       <= size_nxt;
      read_valid_r <= remove;
      if (i_clear) lost_r <= '0;
      else if (lose && lost_r != '1) lost_r <= lost_r + DROPS_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
    if (remove) read_entry_r <= queue_r[0];
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic check;

  assign check = !init_r && i_rst_n;

  always_comb begin
    if (check) begin
      p_ack_order : assert (evt_ack == expect_ack);
      p_count : assert (count == size_r);
      p_drops : assert (drops == lost_r);
      p_read_valid : assert (entry_valid == read_valid_r);
      p_read_entry : assert (!entry_valid || entry == read_entry_r);
      p_first : assert (first == (store && (size_r == '0 || i_clear)));
      p_dropped : assert (dropped == lose);
      p_timeout :
      assert (timeout == (taken && (taken_code >= EVT_CODE_W'(4) && taken_code <= EVT_CODE_W'(11)
                                    || taken_code == EVT_CODE_W'(20)
                                    || taken_code == EVT_CODE_W'(22)
                                    || taken_code == EVT_CODE_W'(23))));
      p_lost : assert (lost == (taken && taken_code == EVT_CODE_W'(21)));
      p_uncorr : assert (uncorr == (taken && taken_code == EVT_CODE_W'(24)));
    end
  end

endmodule
