// =============================================================================
// tests_flush.svh : L2 flush done held high and the flush watchdog
// =============================================================================

localparam int FL_L2 = DOM_L2_0;
localparam logic [15:0] FL_TO = 16'd4;
localparam int FL_DIRTY = 5;
localparam int FL_DONE_AFTER = 4;
localparam logic [N_DOM-1:0] FL_CLUSTER = (N_DOM'(1) << FL_L2) | N_DOM'(4'hF);

// =============================================================================
// Interrupt pin recorder
// =============================================================================
int   fl_irq_rise;
logic fl_irq_q;

initial fl_irq_rise = -1;

always @(posedge i_clk) begin
  #1;
  if (o_irq === 1'b1 && fl_irq_q !== 1'b1 && fl_irq_rise < 0) fl_irq_rise = cyc;
  fl_irq_q = o_irq;
end

// =============================================================================
// Event log snapshot
// =============================================================================
logic [31:0] fl_log   [32];
int          fl_log_n;

task automatic fl_log_read();
  logic [31:0] data;
  int          n;
  fl_log_n = 0;
  n        = 0;
  do begin
    reg_rd(R_LOG_DATA, data);
    if (data[31] && fl_log_n < 32) begin
      note($sformatf("log entry: code %0d source %0d time %0d", data[27:23], data[22:18], data[17:0]
           ));
      fl_log[fl_log_n] = data;
      fl_log_n++;
    end
    n++;
  end while (data[31] && n < 40);
endtask

// Codes of domain d in the snapshot, in log order, against the model's list
task automatic fl_log_expect(input int d, input int scen, input string what);
  int    got [32];
  int    ng;
  int    ne;
  logic  ok;
  string s;
  ng = 0;
  for (int i = 0; i < fl_log_n; i++) begin
    if (int'(fl_log[i][22:18]) == d) begin
      got[ng] = int'(fl_log[i][27:23]);
      ng++;
    end
  end
  ne = 0;
  while (ne < 3 && exp_event(scen, 0, ne) != EVT_NONE) ne++;
  ok = (ng == ne);
  for (int i = 0; i < ne && i < ng; i++) if (got[i] != exp_event(scen, 0, i)) ok = 0;
  if (!ok) begin
    s = "";
    for (int i = 0; i < ng; i++) s = {s, $sformatf(" %0d", got[i])};
    $display("  expected codes: %0d %0d %0d (0 = none), seen:%s", exp_event(scen, 0, 0), exp_event(
             scen, 0, 1), exp_event(scen, 0, 2), s);
  end
  check(ok, $sformatf("%s: dom %0d event log matches the model", what, d));
endtask

// =============================================================================
// Setup
// =============================================================================
// Cluster 0 in always mode with all four cores up, FL_DIRTY dirty lines in
// L2 0 and a watchdog of 16 x FL_TO cycles. The I/O domain is released and
// package sleep permitted, so that only L2 0 can hold up the LLC, the fabric
// and the package. The log and the interrupt status start empty, and only
// IRQ_TIMEOUT is enabled.
task automatic fl_setup(input string what);
  int spent;
  wait_boot(what);
  set_modes(MODE_ALWAYS, MODE_FIXED, MODE_FIXED, MODE_FIXED);
  reg_wr(R_POLICY_DELAY, 32'h0002_0040);
  reg_wr(R_TIMEOUT0, {FL_TO, 16'h0100});
  cluster_up(0, what);

  l2_dirty_lines[0]  = 16'd1;
  l2_dirty_cycles[0] = 16'd4;
  l2_dirty_max[0]    = DIRTY_W'(FL_DIRTY);
  l2_dirty_en[0]     = 1'b1;
  wait_cycles(100);
  l2_dirty_en[0]     = 1'b0;
  l2_flush_cycles[0] = 16'd0;
  check_eq($sformatf("%s: L2 0 holds its dirty lines", what), FL_DIRTY, l2_dirty[0]);

  reg_wr(R_DOM_OFF, 32'h1 << DOM_IO);
  wait_off(DOM_IO, 2000, spent);
  check(dom_is_off(DOM_IO), $sformatf("%s: the released I/O domain reaches off", what));
  reg_wr(R_PKG_CTRL, 32'h1);
  wait_cycles(10);
  reg_wr(R_LOG_CTRL, 32'h1);
  reg_wr(R_IRQ_STATUS, 32'h3FF);
  reg_wr(R_IRQ_ENABLE, 32'h1 << IRQ_TIMEOUT);
  wait_cycles(4);
  check(o_irq === 1'b0, $sformatf("%s: interrupt low before the entry", what));
  fl_irq_rise = -1;
endtask

// Waits until L2 0 stops its clock a second time, which ends its flush step
task automatic fl_wait_gated_again(input string what, output int clk_off);
  int n;
  n = 0;
  while (rec_find(
      FL_L2, 0, ST_CLK_0, 1
  ) < 0 && n < 6000) begin
    @(posedge i_clk);
    #1;
    n++;
  end
  clk_off = rec_find(FL_L2, 0, ST_CLK_0, 1);
  check(clk_off >= 0, $sformatf("%s: L2 0 stops its clock again after its flush step", what));
endtask

// State after a TO_FLUSH: L2 0 clock gated in N_WAIT with its lines, the
// cores off, the LLC, fabric and package held up, TO_FLUSH logged with the
// interrupt raised two cycles after the log took it.
task automatic fl_check_held(input int scen, input int clk_off, input string what);
  int          st;
  logic [31:0] data;
  logic [31:0] entries0;
  int          t_lo;
  int          t_hi;
  int          t_seen;
  int          core_gated;
  int          l2_at;
  int          spent;

  read_dom_state(FL_L2, st);
  check_eq($sformatf("%s: DOM_STATE of L2 0 reads N_WAIT", what), exp_final_state(scen, 0), st);
  check(dom_pg[FL_L2] && !o_dom_iso[FL_L2] && o_dom_rst_n[FL_L2] && !o_dom_clk_en[FL_L2], $sformatf(
        "%s: L2 0 powered, out of reset, not isolated, clock stopped", what));
  check_eq($sformatf("%s: L2 0 keeps its dirty lines", what), FL_DIRTY, l2_dirty[0]);
  reg_expect(R_L2_DIRTY, FL_DIRTY, $sformatf("%s: L2_DIRTY[0] reads the held count", what));
  compare_steps(FL_L2, 0, KIND_L2, scen, 0, 1'b0, what);

  // A protocol error can end the L2 step before its cores have switched off
  for (int c = 0; c < 4; c++) begin
    wait_off(c, 2000, spent);
    check(dom_is_off(c), $sformatf("%s: core %0d off", what, c));
    compare_steps(c, 0, KIND_CORE, SC_ENTRY, 0, 1'b0, $sformatf("%s core %0d", what, c));
  end
  check_eq($sformatf("%s: L2 0 never raises the flush abort", what), -1, rec_find(
           FL_L2, 0, ST_ABORT_1, 0));

  // Interrupt from the log taking TO_FLUSH in its first pending cycle
  check_eq($sformatf("%s: o_irq rises two cycles after the clock stop", what), clk_off + 2,
           fl_irq_rise);

  // Three more watchdog periods change nothing
  reg_rd(R_PKG_STATUS, entries0);
  wait_cycles(3 * flush_wd_cycles(FL_TO) + 2 * tick_cycles() * 4);
  read_dom_state(FL_L2, st);
  check_eq($sformatf("%s: L2 0 still in N_WAIT three watchdog periods later", what),
           exp_final_state(scen, 0), st);
  check(!seq_takes_decision(st) && !seq_dark(st), $sformatf(
        "%s: the model keeps L2 0 out of decisions and not dark", what));
  check_eq($sformatf("%s: one flush request only", what), -1, rec_find(
           FL_L2, 0, ST_FLUSH_1, (scen == SC_TO_FLUSH) ? 1 : 0));
  check(dom_running(DOM_LLC) && dom_running(DOM_FABRIC), $sformatf(
        "%s: LLC and fabric stay running", what));
  for (int d = 0; d < N_DOM; d++) begin
    if (!FL_CLUSTER[d])
      check_eq($sformatf("%s: dom %0d shows no step at its pins", what, d), 0, rec_n[d]);
  end
  check(o_clk_req === 1'b1, $sformatf("%s: control clock still requested", what));
  reg_rd(R_PKG_STATUS, data);
  check_eq($sformatf("%s: no package sleep entry", what), entries0[31:16], data[31:16]);

  // Log: four GATED of the cores and the timeout or error of L2 0 at the
  // clock stop, which may come before the last GATED
  reg_expect(R_LOG_STATUS, 32'd5, $sformatf("%s: LOG_STATUS holds five entries", what));
  fl_log_read();
  check_eq($sformatf("%s: five entries read", what), 5, fl_log_n);
  core_gated = 0;
  l2_at      = fl_log_n - 1;
  for (int i = 0; i < fl_log_n; i++) begin
    if (fl_log[i][27:23] == EVT_GATED && fl_log[i][22:18] < 4)
      core_gated = core_gated | (1 << fl_log[i][22:18]);
    if (fl_log[i][22:18] == FL_L2) l2_at = i;
  end
  check_eq($sformatf("%s: cores 0 to 3 each logged GATED", what), 4'hF, core_gated);
  for (int i = 0; i < fl_log_n; i++)
    check(FL_CLUSTER[fl_log[i][22:18]] === 1'b1, $sformatf(
          "%s: log entry %0d comes from cluster 0 (source %0d)", what, i, fl_log[i][22:18]));
  fl_log_expect(FL_L2, scen, what);
  t_lo   = ticks_by(clk_off, 5) & TIME_MASK;
  t_hi   = ticks_by(clk_off, 2) & TIME_MASK;
  t_seen = int'(fl_log[l2_at][17:0]);
  check_eq($sformatf("%s: the entry of L2 0 is code %0d", what, exp_event(scen, 0, 0)), log_word(
           exp_event(scen, 0, 0), FL_L2, t_seen), fl_log[l2_at]);
  check(((t_seen - t_lo) & TIME_MASK) <= ((t_hi - t_lo) & TIME_MASK), $sformatf(
        "%s: L2 0 entry TIME %0d within NOW %0d to %0d of its cycle", what, t_seen, t_lo, t_hi));
  reg_expect(R_IRQ_STATUS, 32'(log_irq_bits(EVT_GATED, 0) | log_irq_bits(exp_event(scen, 0, 0), 1)
             ), $sformatf("%s: IRQ_STATUS holds LOG and TIMEOUT", what));
  check(o_irq === 1'b1, $sformatf("%s: o_irq stays high", what));
  reg_wr(R_IRQ_STATUS, 32'h3FF);
  wait_cycles(3);
  check(o_irq === 1'b0, $sformatf("%s: o_irq falls once IRQ_STATUS is cleared", what));
endtask

// =============================================================================
// Test: flush_done_held
// =============================================================================
// The case of the design review: L2 0 with five dirty lines and a decision
// of wait 0 raises done four cycles after the request and holds it. The
// flush ends with the count nonzero, the request falls, and the watchdog
// expires 16 x TIMEOUT0.FLUSH cycles later, which leaves L2 0 clock gated
// with TO_FLUSH logged.
task automatic fl_held_entry(input string what);
  int idle_at;
  int req_on;
  int done_on;
  int req_off;
  int clk_off;
  fl_setup(what);
  l2_done_mode[0]  = pnc_bfm_pkg::DONE_HOLD_AFTER;
  l2_done_after[0] = 16'(FL_DONE_AFTER);
  rec_clear_all();
  core_enter_wfi(16'h000F, idle_at);
  fl_wait_gated_again(what, clk_off);

  req_on  = rec_find(FL_L2, 0, ST_FLUSH_1, 0);
  done_on = rec_find(FL_L2, 0, ST_FDONE_1, 0);
  req_off = rec_find(FL_L2, 0, ST_FLUSH_0, 0);
  check(req_on >= 0 && done_on >= 0 && req_off >= 0, $sformatf(
        "%s: request, done and request fall seen at the L2 pins", what));
  check_eq($sformatf("%s: L2 model raises done four cycles after the request", what), FL_DONE_AFTER,
           done_on - req_on);
  check_eq($sformatf("%s: request falls three cycles after done", what), DONE_SYNC + 1,
           req_off - done_on);
  check_eq($sformatf("%s: clock stop 16 x TIMEOUT0.FLUSH + 1 cycles after the request fall", what),
           to_flush_held_clk_off(req_off, FL_TO), clk_off);
  measure($sformatf("%s_req_fall_to_clk_stop_cycles", what), clk_off - req_off);
  check(i_l2_flush_done[0] === 1'b1 && !o_l2_flush_req[0], $sformatf(
        "%s: done still high with the request low", what));
  fl_check_held(SC_TO_FLUSH, clk_off, what);
endtask

task automatic t_flush_done_held();
  fl_held_entry("flush_done_held");
endtask

// =============================================================================
// Test: flush_done_stuck
// =============================================================================
// Done of L2 0 goes high before any request and stays high. Go rises with
// done high, which the flush interface reports as a protocol error at once:
// no request at the pins, the clock stops three cycles after it restarted
// for N_FLUSH, and FLUSH_ERR is logged however long done was high before.
task automatic t_flush_done_stuck();
  int idle_at;
  int done_on;
  int flush_on;
  int clk_off;
  fl_setup("flush_done_stuck");
  rec_clear_all();
  l2_done_mode[0] = pnc_bfm_pkg::DONE_HOLD_NOW;
  wait_cycles(3 * flush_wd_cycles(FL_TO) + 7);
  core_enter_wfi(16'h000F, idle_at);
  fl_wait_gated_again("flush_done_stuck", clk_off);

  done_on  = rec_find(FL_L2, 0, ST_FDONE_1, 0);
  flush_on = rec_find(FL_L2, 0, ST_CLK_1, 0);
  check(done_on >= 0 && flush_on > done_on, "flush_done_stuck: done rose before the flush step");
  check_eq("flush_done_stuck: clock stop at the protocol error of N_FLUSH", flush_err_clk_off(
           flush_on), clk_off);
  measure("flush_done_stuck_flush_step_cycles", clk_off - flush_on);
  check_eq("flush_done_stuck: no flush request", -1, rec_find(FL_L2, 0, ST_FLUSH_1, 0));
  fl_check_held(SC_FLUSH_ERR, clk_off, "flush_done_stuck");
endtask

// =============================================================================
// Test: flush_hold_wake
// =============================================================================
// After the held-done timeout the L2 model returns to normal and the four
// cores of cluster 0 wake. L2 0 unwinds from N_WAIT with ABORT logged, the
// cores run their exit with a restore, and a second entry flushes every line
// and powers L2 0 down, after which the LLC and fabric follow.
task automatic t_flush_hold_wake();
  fl_held_entry("flush_hold_wake");
  fl_wake_reenter("flush_hold_wake");
endtask

// From L2 0 held clock gated: the L2 model returns to normal, a wake of the
// four cores unwinds the L2, and a second entry flushes and powers it down
task automatic fl_wake_reenter(input string what);
  int               spent;
  int               idle_at;
  logic [     31:0] flushed0;
  logic [N_DOM-1:0] cores;
  int               st;
  logic [     15:0] saves0;

  // Normal L2, package sleep forbidden so that the clock keeps running
  reg_wr(R_PKG_CTRL, 32'h0);
  l2_done_mode[0]    = pnc_bfm_pkg::DONE_NORMAL;
  l2_flush_cycles[0] = 16'd2;
  wait_cycles(8);
  check(i_l2_flush_done[0] === 1'b0, {what, ": done falls once the L2 is normal"});
  reg_wr(R_LOG_CTRL, 32'h1);

  rec_clear_all();
  cores = N_DOM'(4'hF);
  for (int c = 0; c < 4; c++) i_core_irq[c] = 1'b1;
  wait_running_mask(cores | (N_DOM'(1) << FL_L2), 3000, spent);
  check(spent < 3000, {what, ": L2 0 and its cores run after the wake"});
  wait_cycles(8);
  for (int c = 0; c < 4; c++) i_core_irq[c] = 1'b0;
  wait_cycles(40);
  read_dom_state(FL_L2, st);
  check_eq({what, ": L2 0 in RUN"}, SEQ_RUN, st);
  compare_steps(FL_L2, 0, KIND_L2, SC_UNGATE, 0, 1'b0, {what, " L2 0 wake"});
  for (int c = 0; c < 4; c++)
    compare_steps(c, 0, KIND_CORE, SC_EXIT, 0, 1'b1, $sformatf({what, " core %0d exit"}, c));
  check(!o_l2_flush_req[0] && !o_l2_flush_abort[0] && !i_l2_flush_done[0],
        {what, ": flush handshake of L2 0 at rest"});
  for (int d = 0; d < N_DOM; d++) begin
    if (!FL_CLUSTER[d])
      check_eq($sformatf({what, ": dom %0d shows no step at its pins"}, d), 0, rec_n[d]);
  end
  fl_log_read();
  fl_log_expect(FL_L2, SC_UNGATE, {what, " wake"});
  for (int c = 0; c < 4; c++) fl_log_expect(c, SC_EXIT, {what, " wake"});
  check_eq({what, ": no state lost on L2 0"}, 0, dom_err_lost[FL_L2]);

  // Second entry with a normal L2, then the LLC and the fabric
  flushed0 = l2_flushed[0];
  saves0   = dom_saves[FL_L2];
  rec_clear_all();
  core_enter_wfi(16'h000F, idle_at);
  wait_off(FL_L2, 6000, spent);
  check(dom_is_off(FL_L2), {what, ": L2 0 reaches off on its next entry"});
  compare_steps(FL_L2, 0, KIND_L2, SC_ENTRY, 0, 1'b0, {what, " L2 0 entry"});
  check_eq({what, ": L2 0 flushed every dirty line"}, flushed0 + FL_DIRTY, l2_flushed[0]);
  for (int c = 0; c < 4; c++)
    compare_steps(c, 0, KIND_CORE, SC_ENTRY, 0, 1'b0, $sformatf({what, " core %0d entry"}, c
                  ));
  check_eq({what, ": L2 0 saved once in its second entry"}, saves0 + 16'd1,
           dom_saves[FL_L2]);
  wait_off(DOM_FABRIC, 8000, spent);
  check(dom_is_off(DOM_LLC) && dom_is_off(DOM_FABRIC),
        {what, ": LLC and fabric power down once L2 0 is off"});
  wait_cycles(40);
  fl_log_read();
  fl_log_expect(FL_L2, SC_ENTRY, {what, " entry"});
  for (int c = 0; c < 4; c++) fl_log_expect(c, SC_ENTRY, {what, " entry"});
  fl_log_expect(DOM_LLC, SC_ENTRY, {what, " entry"});
  fl_log_expect(DOM_FABRIC, SC_ENTRY, {what, " entry"});
  reg_expect(R_DOM_FAULT, 32'h0, {what, ": no domain faulted"});
endtask
