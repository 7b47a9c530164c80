// =============================================================================
// pnc_regs_log.sv : event log FIFO with round-robin source arbiter
// =============================================================================

module pnc_regs_log
  import pnc_pkg::*;
#(
    parameter  int N_SRC   = N_LOG_SRC,
    parameter  int DEPTH   = 32,
    parameter  int TIME_W  = 18,
    localparam int SRC_W   = $clog2(N_SRC),
    localparam int PTR_W   = $clog2(DEPTH),
    localparam int COUNT_W = PTR_W + 1,
    localparam int ENTRY_W = EVT_ARG_W + EVT_CODE_W + SRC_W + TIME_W,
    localparam int DROPS_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Event sources
    input  logic [ N_SRC-1:0]                 i_evt_valid,
    input  logic [ N_SRC-1:0][EVT_CODE_W-1:0] i_evt_code,
    input  logic [ N_SRC-1:0][ EVT_ARG_W-1:0] i_evt_arg,
    output logic [ N_SRC-1:0]                 o_evt_ack,
    input  logic [TIME_W-1:0]                 i_time,

    // Register side
    input  logic               i_pop,
    input  logic               i_clear,
    output logic               o_entry_valid,
    output logic [ENTRY_W-1:0] o_entry,
    output logic [COUNT_W-1:0] o_count,
    output logic [DROPS_W-1:0] o_drops,

    // Interrupt causes, one-cycle pulses
    output logic o_first,
    output logic o_dropped,
    output logic o_timeout,
    output logic o_lost,
    output logic o_uncorr
);

  // ===========================================================================
  // Round-robin pick
  // ===========================================================================
  logic [     N_SRC-1:0] mask_r;
  logic [     N_SRC-1:0] req_high;
  logic [     N_SRC-1:0] pick_high;
  logic [     N_SRC-1:0] pick_all;
  logic [     N_SRC-1:0] grant;
  logic                  push;
  logic [     SRC_W-1:0] src;
  logic [EVT_CODE_W-1:0] code;
  logic [ EVT_ARG_W-1:0] arg;

  // Lowest requester above the last one taken, else the lowest of all
  assign req_high  = i_evt_valid & mask_r;
  assign pick_high = req_high & (~req_high + N_SRC'(1));
  assign pick_all  = i_evt_valid & (~i_evt_valid + N_SRC'(1));
  assign grant     = (req_high != '0) ? pick_high : pick_all;
  assign push      = i_evt_valid != '0;

  always_comb begin
    src  = '0;
    code = '0;
    arg  = '0;
    for (int s = 0; s < N_SRC; s++) begin
      if (grant[s]) begin
        src  = src | SRC_W'(s);
        code = code | i_evt_code[s];
        arg  = arg | i_evt_arg[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (push) begin
      mask_r <= ~(grant | (grant - N_SRC'(1)));
    end
  end

  // A dropped event is acknowledged too, so its source moves on
  assign o_evt_ack = grant;

  // ===========================================================================
  // FIFO pointers
  // ===========================================================================
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [DROPS_W-1:0] drops_r;
  logic               entry_valid_r;
  logic               full;
  logic               push_ok;
  logic               pop_ok;

  // A clear frees the log before this cycle's push is taken
  assign full    = (count_r == COUNT_W'(DEPTH)) && !i_clear;
  assign push_ok = push && !full;
  assign pop_ok  = i_pop && (count_r != '0) && !i_clear;

  always_comb begin
    if (i_clear) begin
      count_nxt = COUNT_W'(push_ok);
    end else begin
      count_nxt = count_r + COUNT_W'(push_ok) - COUNT_W'(pop_ok);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r      <= '0;
      wr_ptr_r      <= '0;
      count_r       <= '0;
      drops_r       <= '0;
      entry_valid_r <= 1'b0;
    end else begin
      count_r       <= count_nxt;
      entry_valid_r <= pop_ok;

      if (push_ok) begin
        wr_ptr_r <= wr_ptr_r + PTR_W'(1);
      end

      if (i_clear) begin
        rd_ptr_r <= wr_ptr_r;
      end else if (pop_ok) begin
        rd_ptr_r <= rd_ptr_r + PTR_W'(1);
      end

      if (i_clear) begin
        drops_r <= '0;
      end else if (push && full && (drops_r != '1)) begin
        drops_r <= drops_r + DROPS_W'(1);
      end
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================
  pnc_rf_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_store (
      .i_clk  (i_clk),
      .i_re   (pop_ok),
      .i_raddr(rd_ptr_r),
      .o_rdata(o_entry),
      .i_we   (push_ok),
      .i_waddr(wr_ptr_r),
      .i_wdata({arg, code, src, i_time})
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_entry_valid = entry_valid_r;
  assign o_count = count_r;
  assign o_drops = drops_r;
  assign o_first = push_ok && ((count_r == '0) || i_clear);
  assign o_dropped = push && full;
  assign o_timeout     = push && ((code >= EVT_TO_QUIESCE) && (code <= EVT_TO_PLL)
                               || (code == EVT_FLUSH_ERR) || (code == EVT_TO_RETAIN)
                               || (code == EVT_TO_RRESTORE));
  assign o_lost = push && (code == EVT_SENSOR_LOST);
  assign o_uncorr = push && (code == EVT_RET_LOST);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));

  a_count_ptr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r[PTR_W-1:0] == PTR_W'(wr_ptr_r - rd_ptr_r));

  a_ack_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_evt_ack));

  a_ack_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_evt_ack & ~i_evt_valid) == '0);

  a_ack_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> o_evt_ack != '0);

  a_rw_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push_ok && pop_ok |-> wr_ptr_r != rd_ptr_r);

  // Reference queue and round-robin order
  logic [  SRC_W-1:0]              last_src_r;
  logic [  DEPTH-1:0][ENTRY_W-1:0] ref_queue_r;
  logic [  DEPTH-1:0][ENTRY_W-1:0] ref_queue_nxt;
  logic [COUNT_W-1:0]              ref_size_r;
  logic [COUNT_W-1:0]              ref_size_nxt;
  logic [ENTRY_W-1:0]              ref_head_r;
  logic [  N_SRC-1:0]              ref_ack;
  logic [  SRC_W-1:0]              ref_src;
  logic                            ref_lose;
  logic                            ref_store;
  logic                            ref_remove;

  always_comb begin
    ref_ack = '0;
    ref_src = '0;
    for (int step = N_SRC; step >= 1; step--) begin
      if (i_evt_valid[(int'(last_src_r)+step)%N_SRC]) begin
        ref_ack = N_SRC'(1) << ((int'(last_src_r) + step) % N_SRC);
        ref_src = SRC_W'((int'(last_src_r) + step) % N_SRC);
      end
    end
  end

  assign ref_lose   = push && (ref_size_r == COUNT_W'(DEPTH)) && !i_clear;
  assign ref_store  = push && !ref_lose;
  assign ref_remove = i_pop && (ref_size_r != '0) && !i_clear;

  always_comb begin
    ref_queue_nxt = ref_queue_r;
    ref_size_nxt  = i_clear ? '0 : ref_size_r;
    if (ref_remove) begin
      for (int i = 0; i < DEPTH - 1; i++) ref_queue_nxt[i] = ref_queue_r[i+1];
      ref_size_nxt = ref_size_r - COUNT_W'(1);
    end
    if (ref_store) begin
      ref_queue_nxt[ref_size_nxt[PTR_W-1:0]] = {
        i_evt_arg[ref_src], i_evt_code[ref_src], ref_src, i_time
      };
      ref_size_nxt = ref_size_nxt + COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_src_r <= SRC_W'(N_SRC - 1);
      ref_size_r <= '0;
    end else begin
      if (push) last_src_r <= ref_src;
      ref_size_r <= ref_size_nxt;
    end
    ref_queue_r <= ref_queue_nxt;
    if (ref_remove) ref_head_r <= ref_queue_r[0];
  end

  a_ack_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evt_ack == ref_ack)
  else $error("event log: source taken out of round-robin order");

  a_count_ref :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r == ref_size_r)
  else $error("event log: count %0d, expected %0d", count_r, ref_size_r);

  a_drop_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dropped == ref_lose)
  else $error("event log: drop does not match a full log");

  a_drops_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drops_r != '1 && !i_clear |=> drops_r == $past(
      drops_r
  ) + DROPS_W'($past(
      ref_lose
  )))
  else $error("event log: DROPS did not count a dropped event");

  a_read_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_remove |=> o_entry_valid)
  else $error("event log: read of a filled log returned no entry");

  a_read_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_remove |=> o_entry == ref_head_r)
  else $error("event log: entry lost, duplicated or out of order");
`endif
`endif

endmodule
