// =============================================================================
// pnc_est_count.sv : activity counters, drain and estimation windows
// =============================================================================

module pnc_est_count
  import pnc_pkg::*;
#(
    localparam int N_PAIR   = 2 * N_DOM,
    localparam int PAIR_W   = $clog2(N_PAIR),
    localparam int COUNT_W  = 22,
    localparam int LTICK_W  = 13,
    localparam int ROW_W    = 2 * COUNT_W + LTICK_W,
    localparam int WINDOW_W = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick,

    // Window and events
    input logic       [WINDOW_W-1:0]              i_window_log2,
    input logic       [   N_DOM-1:0][N_CLASS-1:0] i_dom_activity,
    input seq_state_e [   N_DOM-1:0]              i_dom_state,
    input logic       [   N_RET-1:0]              i_retained,

    // Processing side
    output logic                o_rd_slot,
    input  logic                i_rd_en,
    input  logic                i_rd_bank,
    input  logic [  PAIR_W-1:0] i_rd_pair,
    output logic [   ROW_W-1:0] o_rd_data,
    input  logic                i_proc_done,
    output logic                o_flip,
    output logic                o_flip_bank,
    output logic [WINDOW_W-1:0] o_flip_k
);

  localparam int SMALL_W = 7;
  localparam int SWEEP = 2 * N_PAIR;
  localparam int SWEEP_W = $clog2(SWEEP);
  localparam int ROW_ADDR_W = $clog2(2 * N_PAIR);
  localparam int TICKS_W = 13;
  localparam logic [WINDOW_W-1:0] K_MAX = WINDOW_W'(8);

  // ===========================================================================
  // Leaking states
  // ===========================================================================
  function automatic logic leaking(input logic [4:0] state);
    unique case (state)
      // An arm that returns never reads as hit in Verilator 5.052
      // verilator coverage_off
      SEQ_X_CLK, SEQ_X_RST, SEQ_X_RESTORE, SEQ_X_ISO, SEQ_X_QUIESCE, SEQ_RUN, SEQ_N_HOLD,
      SEQ_N_QUIESCE, SEQ_N_CLKGATE, SEQ_N_WAIT, SEQ_N_FLUSH, SEQ_N_SAVE, SEQ_N_ISO, SEQ_N_RST,
      SEQ_A_UNWIND, SEQ_X_HOLD, SEQ_N_RETAIN, SEQ_X_RRESTORE, SEQ_R_FAULT:
      return 1'b1;
      default: return 1'b0;
      // verilator coverage_on
    endcase
  endfunction

  // ===========================================================================
  // Sweep position
  // ===========================================================================
  logic [SWEEP_W-1:0] sweep_r;
  logic               visit_cycle;
  logic [ PAIR_W-1:0] visit_pair;
  logic               sweep_last;

  assign visit_cycle = !sweep_r[0];
  assign visit_pair  = sweep_r[SWEEP_W-1:1];
  assign sweep_last  = sweep_r == SWEEP_W'(SWEEP - 1);
  assign o_rd_slot   = sweep_r[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= '0;
    end else begin
      sweep_r <= sweep_last ? '0 : sweep_r + SWEEP_W'(1);
    end
  end

  // ===========================================================================
  // Small counters
  // ===========================================================================
  logic [ N_PAIR-1:0] visit;
  logic [SMALL_W-1:0] act_cnt_r [N_DOM] [N_CLASS];
  logic [SMALL_W-1:0] leak_cnt_r[N_DOM];
  logic [SMALL_W-1:0] ret_cnt_r [N_RET];
  logic [  N_DOM-1:0] leak_evt;
  logic [  N_RET-1:0] ret_evt;
  logic [SMALL_W-1:0] take_lo;
  logic [SMALL_W-1:0] take_hi;
  logic [SMALL_W-1:0] take_leak;

  always_comb begin
    for (int q = 0; q < N_PAIR; q++) begin
      visit[q] = visit_cycle && (visit_pair == PAIR_W'(q));
    end
  end

  for (genvar d = 0; d < N_DOM; d++) begin : g_leak_evt
    assign leak_evt[d] = i_tick && leaking(i_dom_state[d]);
  end

  assign ret_evt = i_tick ? i_retained : '0;

  // Retained ticks are drained with the second row of the domain
  for (genvar d = 0; d < N_RET; d++) begin : g_ret_count
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ret_cnt_r[d] <= '0;
      end else if (visit[2*d+1]) begin
        ret_cnt_r[d] <= SMALL_W'(ret_evt[d]);
      end else begin
        ret_cnt_r[d] <= ret_cnt_r[d] + SMALL_W'(ret_evt[d]);
      end
    end
  end

  for (genvar d = 0; d < N_DOM; d++) begin : g_count
    for (genvar c = 0; c < N_CLASS; c++) begin : g_class
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          act_cnt_r[d][c] <= '0;
        end else if (visit[2*d+c/2]) begin
          act_cnt_r[d][c] <= SMALL_W'(i_dom_activity[d][c]);
        end else begin
          act_cnt_r[d][c] <= act_cnt_r[d][c] + SMALL_W'(i_dom_activity[d][c]);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        leak_cnt_r[d] <= '0;
      end else if (visit[2*d]) begin
        leak_cnt_r[d] <= SMALL_W'(leak_evt[d]);
      end else begin
        leak_cnt_r[d] <= leak_cnt_r[d] + SMALL_W'(leak_evt[d]);
      end
    end
  end

  // Visited pair select
  always_comb begin
    take_lo   = '0;
    take_hi   = '0;
    take_leak = '0;
    for (int d = 0; d < N_DOM; d++) begin
      if (visit[2*d]) begin
        take_lo   = take_lo | act_cnt_r[d][0];
        take_hi   = take_hi | act_cnt_r[d][1];
        take_leak = take_leak | leak_cnt_r[d];
      end
      if (visit[2*d+1]) begin
        take_lo = take_lo | act_cnt_r[d][2];
        take_hi = take_hi | act_cnt_r[d][3];
      end
    end
    for (int d = 0; d < N_RET; d++) begin
      if (visit[2*d+1]) begin
        take_leak = take_leak | ret_cnt_r[d];
      end
    end
  end

  // ===========================================================================
  // Windows, bank flip and closing sweeps
  // ===========================================================================
  logic [ TICKS_W-1:0] tick_cnt_r;
  logic [WINDOW_W-1:0] k_cur_r;
  logic [WINDOW_W-1:0] k_close_r;
  logic [WINDOW_W-1:0] k_pend_r;
  logic [WINDOW_W-1:0] k_pend;
  logic [WINDOW_W-1:0] k_flip_r;
  logic                started_r;
  logic [WINDOW_W-1:0] k_in;
  logic [WINDOW_W-1:0] k_eff;
  logic [ TICKS_W-1:0] tick_last;
  logic                boundary;
  logic                bank_r;
  logic                first_r;
  logic                closing_r;
  logic                pend_r;
  logic                busy_r;
  logic                flip_r;
  logic                pend_now;
  logic                proc_free;
  logic                flip_go;

  assign k_in      = (i_window_log2 > K_MAX) ? K_MAX : i_window_log2;
  assign k_eff     = started_r ? k_cur_r : k_in;
  assign tick_last = (TICKS_W'(16) << k_eff) - TICKS_W'(1);
  assign boundary  = i_tick && (tick_cnt_r == tick_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_cnt_r <= '0;
      k_cur_r    <= '0;
      started_r  <= 1'b0;
    end else begin
      started_r <= 1'b1;
      if (!started_r || boundary) begin
        k_cur_r <= k_in;
      end
      if (boundary) begin
        tick_cnt_r <= '0;
      end else if (i_tick) begin
        tick_cnt_r <= tick_cnt_r + TICKS_W'(1);
      end
    end
  end

  // The next sweep is decided in the last cycle of the current one. A boundary
  // in that cycle still comes before the next sweep, so it closes at once.
  // A boundary that finds one pending is merged into it, and the pending one
  // keeps the code of its own window for the power.
  assign pend_now  = pend_r || boundary;
  assign k_pend    = pend_r ? k_pend_r : k_eff;
  assign proc_free = !busy_r || i_proc_done;
  assign flip_go   = sweep_last && closing_r && proc_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r    <= 1'b0;
      first_r   <= 1'b1;
      closing_r <= 1'b0;
      pend_r    <= 1'b0;
      busy_r    <= 1'b0;
      flip_r    <= 1'b0;
      k_close_r <= '0;
      k_pend_r  <= '0;
      k_flip_r  <= '0;
    end else begin
      if (!pend_r) begin
        k_pend_r <= k_eff;
      end

      flip_r <= flip_go;
      if (flip_go) begin
        busy_r <= 1'b1;
      end else if (i_proc_done) begin
        busy_r <= 1'b0;
      end

      if (sweep_last) begin
        if (flip_go) begin
          bank_r    <= !bank_r;
          first_r   <= 1'b1;
          closing_r <= pend_now;
          pend_r    <= 1'b0;
          k_close_r <= k_pend;
          k_flip_r  <= k_close_r;
        end else if (closing_r) begin
          first_r <= 1'b0;
          pend_r  <= pend_now;
        end else begin
          first_r   <= 1'b0;
          closing_r <= pend_now;
          pend_r    <= 1'b0;
          k_close_r <= k_pend;
        end
      end else if (boundary) begin
        pend_r <= 1'b1;
      end
    end
  end

  assign o_flip      = flip_r;
  assign o_flip_bank = !bank_r;
  assign o_flip_k    = k_flip_r;

  // ===========================================================================
  // Drain pipeline
  // ===========================================================================
  // Visit cycle: read the row. Next cycle: add with saturation. Cycle after:
  // write. The next visit of a row is a sweep later, so no bypass is needed.
  logic                  drain_v1_r;
  logic                  drain_first_r;
  logic [ROW_ADDR_W-1:0] drain_addr_r;
  logic [   SMALL_W-1:0] drain_lo_r;
  logic [   SMALL_W-1:0] drain_hi_r;
  logic [   SMALL_W-1:0] drain_leak_r;
  logic                  wr_en_r;
  logic [ROW_ADDR_W-1:0] wr_addr_r;
  logic [     ROW_W-1:0] wr_data_r;
  logic [ROW_ADDR_W-1:0] visit_addr;
  logic [ROW_ADDR_W-1:0] proc_addr;
  logic                  ram_re;
  logic [ROW_ADDR_W-1:0] ram_raddr;
  logic [     ROW_W-1:0] ram_rdata;
  logic [     ROW_W-1:0] old_row;
  logic [     ROW_W-1:0] new_row;

  assign visit_addr = bank_r ? ROW_ADDR_W'(N_PAIR) + ROW_ADDR_W'(visit_pair)
                             : ROW_ADDR_W'(visit_pair);
  assign proc_addr = i_rd_bank ? ROW_ADDR_W'(N_PAIR) + ROW_ADDR_W'(i_rd_pair)
                               : ROW_ADDR_W'(i_rd_pair);
  assign ram_re = visit_cycle ? !first_r : i_rd_en;
  assign ram_raddr = visit_cycle ? visit_addr : proc_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_v1_r    <= 1'b0;
      drain_first_r <= 1'b0;
      drain_addr_r  <= '0;
      drain_lo_r    <= '0;
      drain_hi_r    <= '0;
      drain_leak_r  <= '0;
      wr_en_r       <= 1'b0;
      wr_addr_r     <= '0;
      wr_data_r     <= '0;
    end else begin
      drain_v1_r <= visit_cycle;
      if (visit_cycle) begin
        drain_first_r <= first_r;
        drain_addr_r  <= visit_addr;
        drain_lo_r    <= take_lo;
        drain_hi_r    <= take_hi;
        drain_leak_r  <= take_leak;
      end
      wr_en_r <= drain_v1_r;
      if (drain_v1_r) begin
        wr_addr_r <= drain_addr_r;
        wr_data_r <= new_row;
      end
    end
  end

  // Saturating field adds
  function automatic logic [COUNT_W-1:0] sat_add_count(input logic [COUNT_W-1:0] base,
                                                       input logic [SMALL_W-1:0] add);
    logic [COUNT_W:0] sum;
    sum = {1'b0, base} + (COUNT_W + 1)'(add);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  // The tick field is not saturated. Processing and so the flip deferral are
  // bounded, which keeps a window at 4,204 ticks or fewer at any tick rate.
  logic [LTICK_W:0] tick_sum;

  assign old_row = drain_first_r ? '0 : ram_rdata;
  assign tick_sum = {1'b0, old_row[ROW_W-1-:LTICK_W]} + (LTICK_W + 1)'(drain_leak_r);
  assign new_row = {
    tick_sum[LTICK_W-1:0],
    sat_add_count(old_row[COUNT_W+:COUNT_W], drain_hi_r),
    sat_add_count(old_row[0+:COUNT_W], drain_lo_r)
  };

  pnc_rf_1r1w #(
      .DEPTH(2 * N_PAIR),
      .WIDTH(ROW_W)
  ) u_counts (
      .i_clk  (i_clk),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata),
      .i_we   (wr_en_r),
      .i_waddr(wr_addr_r),
      .i_wdata(wr_data_r)
  );

  assign o_rd_data = ram_rdata;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  a_rd_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_rd_en || o_rd_slot)
  else $error("processing read outside its slot");

  a_rd_other_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_rd_en || (i_rd_bank != bank_r))
  else $error("processing read of the bank being drained");

  a_rd_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_rd_en || (i_rd_pair < PAIR_W'(N_PAIR)))
  else $error("processing read of row pair %0d", i_rd_pair);

  a_write_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !wr_en_r || visit_cycle)
  else $error("drain write outside an even cycle");

  a_tick_field :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !drain_v1_r || !tick_sum[LTICK_W])
  else $error("tick field of a window count beyond 13 bits");

  a_flip_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flip_go |-> !busy_r || i_proc_done)
  else $error("bank flip while the other bank is still processed");

  for (genvar d = 0; d < N_DOM; d++) begin : g_sva
    for (genvar c = 0; c < N_CLASS; c++) begin : g_class
      a_small_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) act_cnt_r[d][c] <= SMALL_W'(SWEEP))
      else $error("activity counter %0d/%0d above one sweep", d, c);
    end
  end
`endif
`endif

endmodule
