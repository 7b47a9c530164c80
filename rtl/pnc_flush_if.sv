// =============================================================================
// pnc_flush_if.sv : L2 dirty count, flush handshake and watchdog
// =============================================================================

module pnc_flush_if
  import pnc_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [TIMEOUT_W-1:0] i_to_flush,

    // Dirty count
    input  logic [DIRTY_W-1:0] i_dirty_gray_s,
    output logic [DIRTY_W-1:0] o_dirty,

    // Sequencer side
    input  logic i_go,
    input  logic i_pause,
    output logic o_busy,
    output logic o_done,
    output logic o_error,

    // L2 side
    output logic o_l2_flush_req,
    output logic o_l2_flush_abort,
    input  logic i_l2_flush_done_s
);

  // ===========================================================================
  // Gray decode
  // ===========================================================================
  logic [DIRTY_W-1:0] dirty_bin;
  logic [DIRTY_W-1:0] dirty_r;

  always_comb begin
    dirty_bin[DIRTY_W-1] = i_dirty_gray_s[DIRTY_W-1];
    for (int i = DIRTY_W - 2; i >= 0; i--) begin
      dirty_bin[i] = dirty_bin[i+1] ^ i_dirty_gray_s[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dirty_r <= '0;
    end else begin
      dirty_r <= dirty_bin;
    end
  end

  assign o_dirty = dirty_r;

  // ===========================================================================
  // Flush handshake state
  // ===========================================================================
  typedef enum logic [1:0] {
    FL_IDLE  = 2'd0,
    FL_FLUSH = 2'd1,
    FL_ABORT = 2'd2,
    FL_DRAIN = 2'd3
  } flush_state_e;

  flush_state_e state_r;
  flush_state_e state_nxt;

  // ===========================================================================
  // Done high at the request
  // ===========================================================================
  logic go_prev_r;
  logic stale_done;

  assign stale_done = (state_r == FL_IDLE) && i_go && !go_prev_r && i_l2_flush_done_s;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      go_prev_r <= 1'b0;
    end else begin
      go_prev_r <= i_go;
    end
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================
  localparam int PRE_W = 4;

  logic                 req_r;
  logic                 progress;
  logic                 owed;
  logic                 wd_clear;
  logic                 wd_count;
  logic                 wd_expire;
  logic [    PRE_W-1:0] wd_pre_r;
  logic [TIMEOUT_W-1:0] wd_units_r;
  logic                 error_r;

  assign progress = dirty_bin < dirty_r;
  assign owed = (state_r != FL_IDLE) && (req_r != i_l2_flush_done_s);
  assign wd_clear = !owed || (i_to_flush == '0) || progress;
  assign wd_count = !wd_clear && !i_pause;
  assign wd_expire = wd_count && (wd_pre_r == '1)
                  && ({1'b0, wd_units_r} + 1'b1 >= {1'b0, i_to_flush});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wd_pre_r   <= '0;
      wd_units_r <= '0;
      error_r    <= 1'b0;
    end else begin
      error_r <= wd_expire || stale_done;
      if (wd_clear || wd_expire) begin
        wd_pre_r   <= '0;
        wd_units_r <= '0;
      end else if (wd_count) begin
        wd_pre_r <= wd_pre_r + PRE_W'(1);
        if (wd_pre_r == '1) begin
          wd_units_r <= wd_units_r + TIMEOUT_W'(1);
        end
      end
    end
  end

  assign o_error = error_r;

  // ===========================================================================
  // Flush handshake
  // ===========================================================================
  logic abort_r;
  logic finish;
  logic finish_r;
  logic done_r;

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      // No start in the error cycle, which the sequencer spends dropping go
      FL_IDLE: begin
        if (i_go && !i_l2_flush_done_s && !error_r) begin
          state_nxt = FL_FLUSH;
        end
      end
      FL_FLUSH: begin
        if (i_l2_flush_done_s) begin
          state_nxt = FL_DRAIN;
        end else if (!i_go || wd_expire) begin
          state_nxt = FL_ABORT;
        end
      end
      FL_ABORT: begin
        if (i_l2_flush_done_s) begin
          state_nxt = FL_DRAIN;
        end
      end
      default: begin
        if (!i_l2_flush_done_s && !i_go) begin
          state_nxt = FL_IDLE;
        end
      end
    endcase
  end

  assign finish = (state_r == FL_FLUSH) && i_l2_flush_done_s;

  // Done is reported a cycle after the request falls, so that a count change
  // that crossed its synchronizer one cycle behind done is already decoded.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= FL_IDLE;
      req_r    <= 1'b0;
      abort_r  <= 1'b0;
      finish_r <= 1'b0;
      done_r   <= 1'b0;
    end else begin
      state_r  <= state_nxt;
      req_r    <= (state_nxt == FL_FLUSH) || (state_nxt == FL_ABORT);
      abort_r  <= state_nxt == FL_ABORT;
      finish_r <= finish;
      done_r   <= finish_r;
    end
  end

  assign o_l2_flush_req   = req_r;
  assign o_l2_flush_abort = abort_r;
  assign o_busy           = req_r || (i_l2_flush_done_s && (state_r != FL_IDLE));
  assign o_done           = done_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  // Previous values, valid once a cycle out of reset has passed
  logic run_q;
  logic req_q;
  logic abort_q;
  logic done_s_q;
  logic o_done_q;
  logic req_q2;
  logic abort_q2;
  logic req_rise;
  logic req_fall;
  logic abort_rise;
  logic abort_fall;
  logic done_ok;

  always_ff @(posedge i_clk) begin
    run_q    <= i_rst_n;
    req_q    <= o_l2_flush_req;
    abort_q  <= o_l2_flush_abort;
    done_s_q <= i_l2_flush_done_s;
    o_done_q <= o_done;
    req_q2   <= req_q;
    abort_q2 <= abort_q;
  end

  assign req_rise   = run_q && o_l2_flush_req && !req_q;
  assign req_fall   = run_q && !o_l2_flush_req && req_q;
  assign abort_rise = run_q && o_l2_flush_abort && !abort_q;
  assign abort_fall = run_q && !o_l2_flush_abort && abort_q;
  assign done_ok    = !o_done || (!o_l2_flush_req && !o_done_q);

  a_abort_with_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_l2_flush_abort || o_l2_flush_req)
  else $error("flush abort without flush request");

  a_req_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !req_rise || !done_s_q)
  else $error("flush request raised while done was high");

  a_req_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !req_fall || done_s_q)
  else $error("flush request dropped before done");

  a_abort_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !abort_fall || req_fall)
  else $error("flush abort dropped with the request still high");

  a_abort_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !abort_rise || (req_q && !done_s_q))
  else $error("flush abort raised outside a running flush");

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_ok)
  else $error("flush done pulse while requesting or longer than one cycle");

  a_done_normal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_done || (req_q2 && !abort_q2))
  else $error("flush done after an aborted flush");

  a_error_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_error |=> !o_error)
  else $error("flush error pulse longer than one cycle");

  a_stale_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stale_done |=> o_error && !o_busy && !o_l2_flush_req && !o_l2_flush_abort && !o_done)
  else $error("done high at the request not reported at once");

  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == FL_IDLE && !stale_done |=> !o_error)
  else $error("flush error pulse out of IDLE without a protocol error");
`endif
`endif

endmodule
