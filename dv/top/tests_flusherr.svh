// =============================================================================
// tests_flusherr.svh : flush done already high when the flush request rises
// =============================================================================

// Entry of cluster 0 with the done of L2 0 raised before the entry and held
// until a request comes. Go rises with done high, so the entry must end
// three cycles after the clock restart of N_FLUSH, with no request at the
// pins, FLUSH_ERR logged and the L2 held clock gated as after TO_FLUSH.
task automatic fe_err_entry(input string what);
  int idle_at;
  int flush_on;
  int done_on;
  int clk_off;
  fl_setup(what);
  rec_clear_all();
  l2_done_mode[0] = pnc_bfm_pkg::DONE_EARLY;
  wait_cycles(20);
  core_enter_wfi(16'h000F, idle_at);
  fl_wait_gated_again(what, clk_off);

  done_on  = rec_find(FL_L2, 0, ST_FDONE_1, 0);
  flush_on = rec_find(FL_L2, 0, ST_CLK_1, 0);
  check(done_on >= 0 && flush_on > done_on, $sformatf("%s: done rose before the flush step", what));
  check(flush_err_expected(done_on, flush_on), $sformatf(
        "%s: done at the pins early enough to be high when go rises", what));
  check_eq($sformatf("%s: clock stop three cycles after the clock restart of N_FLUSH", what),
           flush_err_clk_off(flush_on), clk_off);
  measure($sformatf("%s_flush_step_cycles", what), clk_off - flush_on);
  check_eq($sformatf("%s: no flush request at the L2 pins", what), -1, rec_find(
           FL_L2, 0, ST_FLUSH_1, 0));
  check(i_l2_flush_done[0] === 1'b1, $sformatf("%s: done still high", what));
  fl_check_held(SC_FLUSH_ERR, clk_off, what);
endtask

// =============================================================================
// Test: flush_err_done_high
// =============================================================================
task automatic t_flush_err_done_high();
  fe_err_entry("flush_err_done_high");
endtask

// =============================================================================
// Test: flush_err_wake
// =============================================================================
// After the protocol error the L2 model returns to normal, and a wake of the
// four cores must bring L2 0 back through the unwind of its clock-gated
// wait. The next entry then flushes every line and powers the L2 down.
task automatic t_flush_err_wake();
  fe_err_entry("flush_err_wake");
  fl_wake_reenter("flush_err_wake");
endtask

// =============================================================================
// Test: flush_err_offsets
// =============================================================================
// Cluster 0 enters with L2 0 holding dirty lines, and the done of L2 0 rises
// at the pins in a cycle swept across the go cycle g, the first cycle with go
// high. Core 3 acknowledges quiesce late, so L2 0 waits in N_HOLD for it and
// g comes FE_ACK_TO_GO cycles after that acknowledge at the pins: two
// synchronizer edges, the N_QUIESCE and N_HOLD steps, one cycle of N_CLKGATE
// for a wait of 0, and go raised in the first cycle of N_FLUSH. The model
// decides each outcome from the recorded pins. A done seen at the interface
// in g ends the entry with FLUSH_ERR three cycles after the N_FLUSH clock
// restart. A later done finds the request raised and completes the flush with
// lines left, so L2 0 flushes again with a normal done and powers down.
localparam int FE_N_OFFSET = 10;
localparam int FE_ACK_TO_GO = 6;
localparam int FE_QDELAY = 200;

task automatic t_flush_err_offsets();
  int          idle_at;
  int          ack_at;
  int          gate_at;
  int          flush_on;
  int          done_on;
  int          clk_off;
  int          go_at;
  int          offset;
  int          spent;
  int          st;
  int          n_err;
  int          n_flush;
  logic        err;
  logic        seen_last_err;
  logic        seen_first_late;
  logic [31:0] data;
  logic [31:0] flushed0;
  string       what;

  wd_limit = 200000;
  fl_setup("flush_err_offsets");
  reg_wr(R_PKG_CTRL, 32'h0);
  l2_flush_cycles[0] = 16'd2;
  core_qdelay[3]     = 16'(FE_QDELAY);
  n_err              = 0;
  n_flush            = 0;
  seen_last_err      = 1'b0;
  seen_first_late    = 1'b0;

  for (int k = 0; k < FE_N_OFFSET; k++) begin
    what = $sformatf("flush_err_offsets step %0d", k);
    check_eq($sformatf("%s: L2 0 holds its dirty lines", what), FL_DIRTY, l2_dirty[0]);
    flushed0 = l2_flushed[0];
    reg_wr(R_LOG_CTRL, 32'h1);
    reg_wr(R_IRQ_STATUS, 32'h3FF);
    rec_clear_all();
    core_enter_wfi(16'h000F, idle_at);

    // Done raised k cycles after the quiesce acknowledge of core 3
    wait_probe(P_QACK, 3, 1'b1, 2 * FE_QDELAY + 400, ack_at);
    check(ack_at > 0, $sformatf("%s: core 3 acknowledges quiesce", what));
    repeat (k) @(posedge i_clk);
    #1;
    l2_done_mode[0] = pnc_bfm_pkg::DONE_EARLY;

    // Clock stopped again, or the first request fallen
    spent = 0;
    while (rec_find(FL_L2, 0, ST_CLK_0, 1) < 0 && rec_find(FL_L2, 0, ST_FLUSH_0, 0) < 0
           && spent < 4000) begin
      @(posedge i_clk);
      #1;
      spent++;
    end
    if (rec_find(FL_L2, 0, ST_FLUSH_0, 0) >= 0) l2_done_mode[0] = pnc_bfm_pkg::DONE_NORMAL;

    gate_at  = rec_find(3, 0, ST_CLK_0, 0);
    flush_on = rec_find(FL_L2, 0, ST_CLK_1, 0);
    done_on  = rec_find(FL_L2, 0, ST_FDONE_1, 0);
    check(gate_at >= 0 && flush_on >= 0 && done_on >= 0, $sformatf(
          "%s: core 3 clock stop, N_FLUSH clock restart and done seen at the pins", what));
    check_eq($sformatf("%s: L2 0 stops its clock in the cycle after core 3", what), gate_at + 1,
             rec_find(FL_L2, 0, ST_CLK_0, 0));
    go_at = flush_on + 1;
    check_eq($sformatf("%s: go rises %0d cycles after the acknowledge of core 3", what,
                       FE_ACK_TO_GO), ack_at + FE_ACK_TO_GO, go_at);
    offset = done_on - go_at;
    err    = flush_err_expected(done_on, flush_on);
    note($sformatf("%s: acknowledge %0d, core 3 gated %0d, N_FLUSH clock %0d, done %0d", what,
                   ack_at, gate_at, flush_on, done_on));
    note($sformatf("%s: done %0d cycles from go, error expected %0d", what, offset, err));
    measure($sformatf("flush_err_offsets_done_to_go_%0d", k), offset);
    if (offset == -DONE_SYNC && err) seen_last_err = 1'b1;
    if (offset == 1 - DONE_SYNC && !err) seen_first_late = 1'b1;

    if (err) begin
      n_err++;
      clk_off = rec_find(FL_L2, 0, ST_CLK_0, 1);
      check_eq($sformatf("%s: clock stop three cycles after the N_FLUSH restart", what),
               flush_err_clk_off(flush_on), clk_off);
      check_eq($sformatf("%s: no flush request at the L2 pins", what), -1, rec_find(
               FL_L2, 0, ST_FLUSH_1, 0));
      read_dom_state(FL_L2, st);
      check_eq($sformatf("%s: L2 0 held in N_WAIT", what), exp_final_state(SC_FLUSH_ERR, 0), st);
      compare_steps(FL_L2, 0, KIND_L2, SC_FLUSH_ERR, 0, 1'b0, what);
      for (int c = 0; c < 4; c++) begin
        wait_off(c, 2000, spent);
        check(dom_is_off(c), $sformatf("%s: core %0d off", what, c));
      end

      // Log read with done still high and the request low
      wait_cycles(3 * LOG_ARB);
      sl_log_read();
      check_eq($sformatf("%s: one FLUSH_ERR of L2 0", what), 1, fe_log_count(EVT_FLUSH_ERR));
      check_eq($sformatf("%s: no TO_FLUSH", what), 0, fe_log_count(EVT_TO_FLUSH));
      reg_rd(R_IRQ_STATUS, data);
      check(data[IRQ_TIMEOUT] === 1'b1, $sformatf("%s: IRQ_STATUS.TIMEOUT set", what));
      check_eq($sformatf("%s: L2 0 keeps its dirty lines", what), FL_DIRTY, l2_dirty[0]);
      l2_done_mode[0] = pnc_bfm_pkg::DONE_NORMAL;
    end else begin
      n_flush++;
      wait_off(FL_L2, 8000, spent);
      check(dom_is_off(FL_L2), $sformatf("%s: L2 0 powers down after a late done", what));
      check_eq($sformatf("%s: request raised the cycle after go", what), go_at + 1, rec_find(
               FL_L2, 0, ST_FLUSH_1, 0));
      check(rec_find(FL_L2, 0, ST_FLUSH_1, 1) > rec_find(FL_L2, 0, ST_FLUSH_0, 0), $sformatf(
            "%s: a second request after the completion with lines left", what));
      check_eq($sformatf("%s: no flush abort", what), -1, rec_find(FL_L2, 0, ST_ABORT_1, 0));
      check_eq($sformatf("%s: every dirty line flushed", what), flushed0 + FL_DIRTY,
               l2_flushed[0]);
      wait_cycles(3 * LOG_ARB);
      sl_log_read();
      check_eq($sformatf("%s: no FLUSH_ERR", what), 0, fe_log_count(EVT_FLUSH_ERR));
      check_eq($sformatf("%s: no TO_FLUSH", what), 0, fe_log_count(EVT_TO_FLUSH));
      check_eq($sformatf("%s: L2 0 logs GATED", what), 1, fe_log_count(EVT_GATED));
      reg_rd(R_IRQ_STATUS, data);
      check(data[IRQ_TIMEOUT] === 1'b0, $sformatf("%s: no TIMEOUT interrupt", what));
    end

    // Cluster 0 back up with its dirty lines
    wait_cycles(8);
    for (int c = 0; c < 4; c++) i_core_irq[c] = 1'b1;
    wait_running_mask(N_DOM'(4'hF) | (N_DOM'(1) << FL_L2), 4000, spent);
    check(spent < 4000, $sformatf("%s: L2 0 and its cores run after the wake", what));
    wait_cycles(8);
    for (int c = 0; c < 4; c++) i_core_irq[c] = 1'b0;
    l2_dirty_en[0] = 1'b1;
    wait_cycles(100);
    l2_dirty_en[0] = 1'b0;
    wait_cycles(40);

    // The late acknowledge of core 3 also falls late after the wake
    spent = 0;
    while ((o_core_quiesce_req[3] || i_core_quiesce_ack[3]) && spent < 2 * FE_QDELAY + 400) begin
      @(posedge i_clk);
      #1;
      spent++;
    end
    check(!o_core_quiesce_req[3] && !i_core_quiesce_ack[3], $sformatf(
          "%s: quiesce handshake of core 3 at rest", what));
  end

  measure("flush_err_offsets_errors", n_err);
  measure("flush_err_offsets_flushes", n_flush);
  check(n_err > 0 && n_flush > 0, "flush_err_offsets: offsets on both sides of the go cycle");
  check(seen_last_err && seen_first_late, $sformatf(
        "flush_err_offsets: done %0d and %0d cycles from go both swept", -DONE_SYNC, 1 - DONE_SYNC
        ));
  reg_expect(R_DOM_FAULT, 32'h0, "flush_err_offsets: no domain faulted");
  core_qdelay[3] = 16'd4;
endtask

function automatic int fe_log_count(input int code);
  int n;
  n = 0;
  for (int i = 0; i < sl_log_n; i++) if (sl_log_code[i] == code && sl_log_src[i] == FL_L2) n++;
  return n;
endfunction
