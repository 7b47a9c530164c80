// =============================================================================
// tests_flusherr.svh : flush done already high when the flush request rises
// =============================================================================

localparam int FE_EVT_FLUSH_ERR = 20;
localparam int FE_EVT_TO_FLUSH = 5;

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
// Cluster 0 enters with L2 0 holding dirty lines, and its done rises 0 to
// FE_N_OFFSET - 1 cycles after the clocks of all four cores have stopped,
// with the model delays drawn from the seed. The outcome follows from the
// pins alone: a done at the pins in or before the cycle before the N_FLUSH
// clock restart is high at the interface when go rises, which must end the
// entry with FLUSH_ERR three cycles after the restart. A later done finds
// the request raised and is taken as a completion with lines left, so the
// L2 flushes again and powers down with no error, as in release 1.0.
localparam int FE_N_OFFSET = 10;

task automatic t_flush_err_offsets(input int run_seed);
  int          idle_at;
  int          gated_at;
  int          flush_on;
  int          done_on;
  int          clk_off;
  int          spent;
  int          st;
  int          n_err;
  int          n_flush;
  logic        err;
  logic [31:0] data;
  logic [31:0] flushed0;
  string       what;

  wd_limit    = 800000;
  bfm_seed    = 32'(run_seed);
  bfm_rand_en = 1'b1;
  fl_setup("flush_err_offsets");
  reg_wr(R_PKG_CTRL, 32'h0);
  l2_flush_cycles[0] = 16'd2;
  n_err   = 0;
  n_flush = 0;

  for (int k = 0; k < FE_N_OFFSET; k++) begin
    what = $sformatf("flush_err_offsets offset %0d", k);
    check_eq($sformatf("%s: L2 0 holds its dirty lines", what), FL_DIRTY, l2_dirty[0]);
    flushed0 = l2_flushed[0];
    reg_wr(R_LOG_CTRL, 32'h1);
    reg_wr(R_IRQ_STATUS, 32'h3FF);
    rec_clear_all();
    core_enter_wfi(16'h000F, idle_at);

    // Done k cycles after the last core clock stop
    spent = 0;
    while (o_dom_clk_en[3:0] != 4'h0 && spent < 4000) begin
      @(posedge i_clk);
      #1;
      spent++;
    end
    gated_at = cyc;
    wait_cycles(k);
    l2_done_mode[0] = pnc_bfm_pkg::DONE_EARLY;

    // Either the clock stops again or the L2 powers down
    spent = 0;
    while (rec_find(FL_L2, 0, ST_CLK_0, 1) < 0 && !dom_is_off(FL_L2) && spent < 8000) begin
      @(posedge i_clk);
      #1;
      spent++;
    end
    flush_on = rec_find(FL_L2, 0, ST_CLK_1, 0);
    done_on  = rec_find(FL_L2, 0, ST_FDONE_1, 0);
    clk_off  = rec_find(FL_L2, 0, ST_CLK_0, 1);
    check(flush_on >= 0 && done_on >= 0, $sformatf("%s: flush step and done seen at the pins",
                                                   what));
    err = flush_err_expected(done_on, flush_on);
    note($sformatf("%s: cores gated %0d, N_FLUSH clock %0d, done %0d, error expected %0d", what,
                   gated_at, flush_on, done_on, err));
    measure($sformatf("flush_err_offsets_done_to_flush_%0d", k), flush_on - done_on);
    wait_cycles(3 * LOG_ARB);
    sl_log_read();
    check_eq($sformatf("%s: no TO_FLUSH", what), 0, fe_log_count(FE_EVT_TO_FLUSH));
    if (err) begin
      n_err++;
      check_eq($sformatf("%s: clock stop three cycles after the N_FLUSH restart", what),
               flush_err_clk_off(flush_on), clk_off);
      check_eq($sformatf("%s: no flush request at the L2 pins", what), -1, rec_find(
               FL_L2, 0, ST_FLUSH_1, 0));
      read_dom_state(FL_L2, st);
      check_eq($sformatf("%s: L2 0 held in N_WAIT", what), exp_final_state(SC_FLUSH_ERR, 0), st);
      compare_steps(FL_L2, 0, KIND_L2, SC_FLUSH_ERR, 0, 1'b0, what);
      check_eq($sformatf("%s: one FLUSH_ERR of L2 0", what), 1, fe_log_count(FE_EVT_FLUSH_ERR));
      reg_rd(R_IRQ_STATUS, data);
      check(data[IRQ_TIMEOUT] === 1'b1, $sformatf("%s: IRQ_STATUS.TIMEOUT set", what));
      check_eq($sformatf("%s: L2 0 keeps its dirty lines", what), FL_DIRTY, l2_dirty[0]);
    end else begin
      n_flush++;
      wait_off(FL_L2, 8000, spent);
      check(dom_is_off(FL_L2), $sformatf("%s: L2 0 powers down after a late done", what));
      check_eq($sformatf("%s: request raised the cycle after go", what), flush_on + 2, rec_find(
               FL_L2, 0, ST_FLUSH_1, 0));
      check_eq($sformatf("%s: every dirty line flushed", what), flushed0 + FL_DIRTY,
               l2_flushed[0]);
      check_eq($sformatf("%s: no FLUSH_ERR", what), 0, fe_log_count(FE_EVT_FLUSH_ERR));
      reg_rd(R_IRQ_STATUS, data);
      check(data[IRQ_TIMEOUT] === 1'b0, $sformatf("%s: no TIMEOUT interrupt", what));
    end

    // Normal L2, cluster 0 back up with its dirty lines
    l2_done_mode[0] = pnc_bfm_pkg::DONE_NORMAL;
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
  end

  measure("flush_err_offsets_errors", n_err);
  measure("flush_err_offsets_flushes", n_flush);
  check(n_err > 0 && n_flush > 0, "flush_err_offsets: offsets on both sides of the go cycle");
  reg_expect(R_DOM_FAULT, 32'h0, "flush_err_offsets: no domain faulted");
endtask

function automatic int fe_log_count(input int code);
  int n;
  n = 0;
  for (int i = 0; i < sl_log_n; i++) if (sl_log_code[i] == code && sl_log_src[i] == FL_L2) n++;
  return n;
endfunction
