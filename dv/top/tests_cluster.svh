// =============================================================================
// tests_cluster.svh : cluster gating, aborts, stuck handshakes, rush staging
// =============================================================================

// =============================================================================
// Pin probes
// =============================================================================
localparam int P_QREQ = 0;
localparam int P_QACK = 1;
localparam int P_CLK = 2;
localparam int P_SAVE = 3;
localparam int P_SAVE_ACK = 4;
localparam int P_ISO = 5;
localparam int P_RST_N = 6;
localparam int P_FLUSH = 7;
localparam int P_SEG0 = 8;

function automatic logic probe(input int p, input int d);
  logic [N_SEG-1:0] en;
  en = o_dom_seg_en[d];
  case (p)
    P_QREQ:     return o_core_quiesce_req[d];
    P_QACK:     return i_core_quiesce_ack[d];
    P_CLK:      return o_dom_clk_en[d];
    P_SAVE:     return o_dom_save_req[d];
    P_SAVE_ACK: return i_dom_save_ack[d];
    P_ISO:      return o_dom_iso[d];
    P_RST_N:    return o_dom_rst_n[d];
    P_FLUSH:    return o_l2_flush_req[d-DOM_L2_0];
    default:    return en[0];
  endcase
endfunction

// Returns the first cycle (polled after each edge) in which the probe reads val
task automatic wait_probe(input int p, input int d, input logic val, input int max_cycles,
                          output int at);
  int n;
  n  = 0;
  at = -1;
  while (n < max_cycles) begin
    @(posedge i_clk);
    #1;
    n++;
    if (probe(p, d) === val) begin
      at = cyc;
      break;
    end
  end
endtask

// Raises core c's interrupt pin k cycles after the current one
task automatic irq_after(input int c, input int k);
  repeat (k) @(posedge i_clk);
  #(CLK_HALF / 4);
  i_core_irq[c] = 1'b1;
endtask

task automatic set_timeouts(input int quiesce, input int save, input int sw);
  reg_wr(R_TIMEOUT0, {16'h0400, 16'(quiesce)});
  reg_wr(R_TIMEOUT1, {16'h0100, 16'(save)});
  reg_wr(R_TIMEOUT2, {16'h1000, 16'(sw)});
endtask

function automatic string state_name(input int s);
  case (s)
    SEQ_N_HOLD:    return "N_HOLD";
    SEQ_N_QUIESCE: return "N_QUIESCE";
    SEQ_N_CLKGATE: return "N_CLKGATE";
    SEQ_N_WAIT:    return "N_WAIT";
    SEQ_N_FLUSH:   return "N_FLUSH";
    SEQ_N_SAVE:    return "N_SAVE";
    SEQ_N_ISO:     return "N_ISO";
    SEQ_N_RST:     return "N_RST";
    SEQ_N_SWOFF:   return "N_SWOFF";
    default:       return $sformatf("state %0d", s);
  endcase
endfunction

// A wake in the clock-gated cycle turns the clock back on in the next
// cycle; one in N_WAIT does so later. The step order alone cannot tell the
// two apart, so the gap between the clock stop and restart is checked.
task automatic clock_gap_check(input int d, input int abort_at, input string what);
  int gap;
  gap = rec_find(d, 0, ST_CLK_1, 0) - rec_find(d, 0, ST_CLK_0, 0);
  if (abort_at == SEQ_N_CLKGATE)
    check_eq($sformatf("%s: clock back on in the cycle after the clock-gated cycle", what), 1, gap);
  if (abort_at == SEQ_N_WAIT)
    check(gap > 1, $sformatf("%s: clock stays off past the clock-gated cycle (gap %0d)", what, gap
          ));
endtask

// =============================================================================
// Test: cluster_gate
// =============================================================================
// Cluster 1 in always mode with 120 dirty lines: the four cores idle in one
// cycle, the cores power down, the L2 holds for them, flushes and powers
// down. Then core 6 wakes and brings its L2 back first.
task automatic t_cluster_gate();
  int spent;
  int a;
  int idle_at;
  int r0;
  int f_at;
  wait_boot("cluster_gate");
  set_modes(MODE_FIXED, MODE_ALWAYS, MODE_FIXED, MODE_FIXED);
  cluster_up(1, "cluster_gate");
  reg_wr(R_LOG_CTRL, 32'h1);
  l2_dirty_max[1] = DIRTY_W'(120);
  l2_dirty_en[1]  = 1'b1;
  wait_cycles(600);
  l2_dirty_en[1] = 1'b0;
  check_eq("L2 1 holds 120 dirty lines", 120, l2_dirty[1]);
  wait_cycles(10);
  reg_expect(R_L2_DIRTY + 4, 32'd120, "L2_DIRTY[1] reads the synchronized count");

  rec_clear_all();
  core_enter_wfi(16'h00F0, idle_at);
  wait_probe(P_FLUSH, DOM_L2_0 + 1, 1'b1, 3000, f_at);
  check(f_at > 0, "L2 1 starts its flush");
  for (int c = 4; c < 8; c++) begin
    a = rec_find(c, 0, ST_CLK_0, 0);
    check(a >= 0 && a < f_at, $sformatf(
          "core %0d passed its clock-gate step before the L2 flush starts", c));
  end
  wait_off(DOM_L2_0 + 1, 4000, spent);
  check(dom_is_off(DOM_L2_0 + 1), "L2 1 reaches off");
  for (int c = 4; c < 8; c++) begin
    check(dom_is_off(c), $sformatf("core %0d off", c));
    compare_steps(c, 0, KIND_CORE, SC_ENTRY, 0, 1'b0, $sformatf("core %0d entry", c));
  end
  compare_steps(DOM_L2_0 + 1, 0, KIND_L2, SC_ENTRY, 0, 1'b0, "L2 1 entry");
  check_eq("L2 1 flushed every dirty line", 120, l2_flushed[1]);
  check_eq("L2 1 saved once", 1, dom_saves[DOM_L2_0+1]);
  log_check(DOM_L2_0 + 1, SC_ENTRY, 0, "L2 1 entry");

  rec_clear_all();
  raise_irq(6, r0);
  wait_running_mask(N_DOM'(1) << 6, 3000, spent);
  check(spent < 3000, "core 6 runs after its interrupt");
  measure("cluster_gate_core6_exit_cycles", cyc - r0);
  i_core_irq[6] = 1'b0;
  wait_cycles(10);
  compare_steps(DOM_L2_0 + 1, 0, KIND_L2, SC_EXIT, 0, 1'b1, "L2 1 exit");
  compare_steps(6, 0, KIND_CORE, SC_EXIT, 0, 1'b1, "core 6 exit");
  check(rec_find(6, 0, ST_SEG_ON, 0) >= rec_find(DOM_L2_0 + 1, 0, ST_PG, 0),
        "core 6 switch-on starts only after L2 1 power good");
  check(dom_is_off(4) && dom_is_off(5) && dom_is_off(7), "cores 4, 5 and 7 stay off");
endtask

// =============================================================================
// Test: cluster_abort_core
// =============================================================================
// A wake in every entry step of core 5, the commit cycle included. Each run
// lands the synchronized wake in the target step from a pin anchor, using the
// step timing of the sequencer specification, and compares the port steps
// with the model's abort path.
task automatic core_abort_run(input int abort_at);
  int    spent;
  int    idle_at;
  int    a;
  int    k;
  int    anchor;
  int    st;
  logic  val;
  string what;
  what = $sformatf("core 5 abort in %s", state_name(abort_at));
  harness_defaults();
  // A wait of 4 ticks for the clock-gate and wait cases, so that the
  // clock-gated step is followed by N_WAIT, not by the save
  set_modes(MODE_FIXED,
            (abort_at == SEQ_N_WAIT || abort_at == SEQ_N_CLKGATE) ? MODE_FIXED : MODE_ALWAYS,
            MODE_FIXED, MODE_FIXED);
  reg_wr(R_LOG_CTRL, 32'h1);
  anchor = P_SAVE_ACK;
  val    = 1'b1;
  k      = 0;
  case (abort_at)
    SEQ_N_QUIESCE: begin
      core_qdelay[5] = 16'd40;
      anchor         = P_QREQ;
    end
    SEQ_N_CLKGATE: begin
      anchor = P_QACK;
      k      = 1;
    end
    SEQ_N_WAIT: begin
      anchor = P_CLK;
      val    = 1'b0;
      k      = 20;
    end
    SEQ_N_SAVE: begin
      dom_save_delay[5] = 16'd30;
      anchor            = P_SAVE;
    end
    SEQ_N_ISO: k = 2;
    SEQ_N_RST: k = 3;
    SEQ_N_SWOFF: k = 4;
    default: ;
  endcase
  rec_clear_all();
  core_enter_wfi(16'h0020, idle_at);
  wait_probe(anchor, 5, val, 3000, a);
  check(a > 0, $sformatf("%s: anchor seen", what));
  irq_after(5, k);
  wait_running_mask(N_DOM'(1) << 5, 3000, spent);
  check(spent < 3000, $sformatf("%s: core 5 back to running", what));
  wait_cycles(10);
  i_core_irq[5] = 1'b0;
  wait_cycles(20);
  compare_steps(5, 0, KIND_CORE, SC_ABORT, abort_at, 1'b1, what);
  clock_gap_check(5, abort_at, what);
  read_dom_state(5, st);
  check_eq($sformatf("%s: DOM_STATE reads RUN", what), SEQ_RUN, st);
  log_check(5, SC_ABORT, abort_at, what);
endtask

task automatic t_cluster_abort_core();
  wait_boot("cluster_abort_core");
  reg_wr(R_POLICY_DELAY, 32'h0080_0004);
  cluster_up(1, "cluster_abort_core");
  for (int i = 0; entry_state(KIND_CORE, i) >= 0; i++) core_abort_run(entry_state(KIND_CORE, i));
  check_eq("core 5 never lost state", 0, dom_err_lost[5]);
  check_eq("core 5 never left isolation before a restore", 0, dom_err_exposed[5]);
endtask

// =============================================================================
// Test: cluster_abort_l2
// =============================================================================
// A wake in every entry step of L2 1, raised by core 4's interrupt.
task automatic l2_abort_run(input int abort_at);
  int    spent;
  int    idle_at;
  int    a;
  int    k;
  int    anchor;
  int    adom;
  int    st;
  logic  val;
  string what;
  what = $sformatf("L2 1 abort in %s", state_name(abort_at));
  harness_defaults();
  set_modes(MODE_FIXED,
            (abort_at == SEQ_N_WAIT || abort_at == SEQ_N_CLKGATE) ? MODE_FIXED : MODE_ALWAYS,
            MODE_FIXED, MODE_FIXED);
  reg_wr(R_LOG_CTRL, 32'h1);
  adom            = DOM_L2_0 + 1;
  anchor          = P_SAVE_ACK;
  val             = 1'b1;
  k               = 0;
  l2_dirty_max[1] = DIRTY_W'(100);
  case (abort_at)
    SEQ_N_HOLD: begin
      for (int c = 4; c < 8; c++) core_qdelay[c] = 16'd120;
      adom   = 7;
      anchor = P_QREQ;
      k      = 40;
    end
    SEQ_N_CLKGATE: begin
      core_qdelay[7] = 16'd40;
      adom           = 7;
      anchor         = P_QACK;
      k              = 2;
    end
    SEQ_N_WAIT: begin
      anchor = P_CLK;
      val    = 1'b0;
      k      = 20;
    end
    SEQ_N_FLUSH: begin
      l2_flush_cycles[1] = 16'd8;
      anchor             = P_FLUSH;
      k                  = 50;
    end
    SEQ_N_SAVE: begin
      dom_save_delay[adom] = 16'd30;
      anchor               = P_SAVE;
    end
    SEQ_N_ISO: k = 2;
    SEQ_N_RST: k = 3;
    SEQ_N_SWOFF: k = 4;
    default: ;
  endcase
  l2_dirty_en[1] = 1'b1;
  wait_cycles((abort_at == SEQ_N_FLUSH) ? 250 : 60);
  l2_dirty_en[1] = 1'b0;
  rec_clear_all();
  core_enter_wfi(16'h00F0, idle_at);
  wait_probe(anchor, adom, val, 5000, a);
  check(a > 0, $sformatf("%s: anchor seen", what));
  if (abort_at == SEQ_N_HOLD) begin
    read_dom_state(DOM_L2_0 + 1, st);
    check_eq($sformatf("%s: L2 1 holds for its cores before the wake", what), SEQ_N_HOLD, st);
    irq_after(4, 0);
  end else begin
    irq_after(4, k);
  end
  wait_running_mask((N_DOM'(1) << 4) | (N_DOM'(1) << (DOM_L2_0 + 1)), 4000, spent);
  check(spent < 4000, $sformatf("%s: L2 1 and core 4 back to running", what));
  wait_cycles(10);
  i_core_irq[4] = 1'b0;
  wait_cycles(30);
  compare_steps(DOM_L2_0 + 1, 0, KIND_L2, SC_ABORT, abort_at, 1'b1, what);
  clock_gap_check(DOM_L2_0 + 1, abort_at, what);
  read_dom_state(DOM_L2_0 + 1, st);
  check_eq($sformatf("%s: DOM_STATE of L2 1 reads RUN", what), SEQ_RUN, st);
  log_check(DOM_L2_0 + 1, SC_ABORT, abort_at, what);

  // Bring the other three cores back for the next run
  for (int c = 5; c < 8; c++) i_core_irq[c] = 1'b1;
  wait_running_mask(N_DOM'(16'h00E0), 4000, spent);
  check(spent < 4000, $sformatf("%s: cores 5-7 back to running", what));
  wait_cycles(10);
  for (int c = 5; c < 8; c++) i_core_irq[c] = 1'b0;
  wait_cycles(10);
endtask

// The steps are split over two tests to keep each run short: up to the
// flush, and from the save to the switch-off.
task automatic t_cluster_abort_l2(input logic late);
  wait_boot("cluster_abort_l2");
  reg_wr(R_POLICY_DELAY, 32'h0080_0004);
  cluster_up(1, "cluster_abort_l2");
  for (int i = 0; entry_state(KIND_L2, i) >= 0; i++) begin
    if ((entry_state(KIND_L2, i) >= SEQ_N_SAVE) == late) l2_abort_run(entry_state(KIND_L2, i));
  end
endtask

// =============================================================================
// Test: cluster_abort_l2_done
// =============================================================================
// A wake of L2 1 swept one cycle at a time across the end of its flush. The
// sequencer takes a wake in N_FLUSH ahead of a done, and the flush interface
// takes done ahead of a fall of go, so a wake that reaches the sequencer
// from the cycle before the interface sees done (t - 1) to the first N_SAVE
// cycle (t + 3) ends the flush normally, with no abort at the pins, and
// returns to RUN before the save request rises. Earlier wakes abort the
// flush and later ones abort the save.
localparam int ABORT_DONE_WINDOW = 5;

// Outcome of one run: flush aborted, flush ended before the wake took
// effect, or save request raised
localparam int OUT_FLUSH_ABORT = 0;
localparam int OUT_FLUSHED = 1;
localparam int OUT_SAVE = 2;

// Runs the monitor's chain search on the first n steps loaded into domain
// d's segment, then empties the segment
task automatic chain_loaded(input int d, input int n, input logic from_off, input logic to_off,
                            output logic found);
  seg_n[d] = n;
  seq_chain(d, from_off, to_off, found);
  seg_n[d] = 0;
endtask

// Loads a step list into domain d's monitor segment and asks the chain
// search whether it leads from running to running
task automatic chain_try(input int d, input int n, input int s0, input int s1, input int s2,
                         input int s3, input int s4, input int s5, output logic found);
  int l[6];
  l = '{s0, s1, s2, s3, s4, s5};
  for (int i = 0; i < n; i++) seg_step[d][i] = l[i];
  seg_from_off[d] = 1'b0;
  chain_loaded(d, n, 1'b0, 1'b0, found);
endtask

// Same with the order steps recorded at domain d's pins
task automatic chain_rec(input int d, output logic found);
  int n;
  n = 0;
  for (int i = 0; i < rec_n[d] && n < SEG_N; i++) begin
    if (is_order_step(rec_step[d][i])) begin
      seg_step[d][n] = rec_step[d][i];
      n++;
    end
  end
  seg_from_off[d] = 1'b0;
  chain_loaded(d, n, 1'b0, 1'b0, found);
endtask

task automatic t_cluster_abort_l2_done();
  int    spent;
  int    idle_at;
  int    r_at;
  int    outcome;
  int    last;
  int    n_out    [3];
  int    first_out[3];
  int    l2;
  logic  found;
  string what;
  l2 = DOM_L2_0 + 1;
  wait_boot("cluster_abort_l2_done");
  cluster_up(1, "cluster_abort_l2_done");
  harness_defaults();
  set_modes(MODE_FIXED, MODE_ALWAYS, MODE_FIXED, MODE_FIXED);
  reg_wr(R_LOG_CTRL, 32'h1);
  l2_dirty_max[1]    = DIRTY_W'(8);
  l2_flush_cycles[1] = 16'd2;
  last               = OUT_FLUSH_ABORT;
  for (int i = 0; i < 3; i++) begin
    n_out[i]     = 0;
    first_out[i] = -1;
  end

  for (int k = 0; k < 30; k++) begin
    what           = $sformatf("L2 1 woken %0d cycles after its flush request", k);
    l2_dirty_en[1] = 1'b1;
    wait_cycles(60);
    l2_dirty_en[1] = 1'b0;
    seq_log_drain();
    rec_clear_all();
    core_enter_wfi(16'h00F0, idle_at);
    wait_probe(P_FLUSH, l2, 1'b1, 3000, r_at);
    check(r_at > 0, $sformatf("%s: flush request seen", what));
    irq_after(4, k);
    wait_running_mask((N_DOM'(1) << 4) | (N_DOM'(1) << l2), 3000, spent);
    check(spent < 3000, $sformatf("%s: L2 1 and core 4 back to running", what));
    wait_cycles(10);
    i_core_irq[4] = 1'b0;
    wait_cycles(30);

    // Outcome from the pins, then its model path
    if (rec_find(l2, 0, ST_ABORT_1, 0) >= 0) outcome = OUT_FLUSH_ABORT;
    else if (rec_find(l2, 0, ST_SAVE_1, 0) >= 0) outcome = OUT_SAVE;
    else outcome = OUT_FLUSHED;
    note($sformatf("%s: outcome %0d", what, outcome));
    n_out[outcome]++;
    if (first_out[outcome] < 0) first_out[outcome] = k;
    check(outcome >= last, $sformatf(
          "%s: outcome %0d follows outcome %0d of the earlier wake", what, outcome, last));
    last = outcome;
    chain_rec(l2, found);
    check(found, $sformatf("%s: the monitor matches the steps with a chain of scenarios", what));
    case (outcome)
      OUT_FLUSH_ABORT: begin
        compare_steps(l2, 0, KIND_L2, SC_ABORT, SEQ_N_FLUSH, 1'b1, what);
        log_check(l2, SC_ABORT, SEQ_N_FLUSH, what);
      end
      OUT_FLUSHED: begin
        compare_steps(l2, 0, KIND_L2, SC_ABORT_FLUSHED, SEQ_N_FLUSH, 1'b1, what);
        log_check(l2, SC_ABORT_FLUSHED, SEQ_N_FLUSH, what);
        check_eq($sformatf("%s: every dirty line flushed", what), 0, l2_dirty[1]);
      end
      default: begin
        compare_steps(l2, 0, KIND_L2, SC_ABORT, SEQ_N_SAVE, 1'b1, what);
        log_check(l2, SC_ABORT, SEQ_N_SAVE, what);
      end
    endcase

    // Bring the other three cores back for the next run
    for (int c = 5; c < 8; c++) i_core_irq[c] = 1'b1;
    wait_running_mask(N_DOM'(16'h00E0), 3000, spent);
    check(spent < 3000, $sformatf("%s: cores 5-7 back to running", what));
    wait_cycles(10);
    for (int c = 5; c < 8; c++) i_core_irq[c] = 1'b0;
    wait_cycles(10);
    if (outcome == OUT_SAVE && n_out[OUT_SAVE] >= 2) break;
  end
  check(n_out[OUT_FLUSH_ABORT] > 0, "a wake before the window aborts the flush at the pins");
  check_eq("wake cycles that end the flush normally and return to RUN", ABORT_DONE_WINDOW,
           n_out[OUT_FLUSHED]);
  check(n_out[OUT_SAVE] > 0, "a wake after the window aborts the save");

  // The monitor's chain search accepts the order for an L2 only, and only
  // from running to running
  chain_try(l2, 4, ST_CLK_0, ST_CLK_1, ST_FLUSH_1, ST_FLUSH_0, 0, 0, found);
  check(found && chain_len == 1 && chain_scen[0] == SC_ABORT_FLUSHED,
        "monitor: L2 flush ended before the abort, read as one such scenario");
  chain_try(l2, 5, ST_CLK_0, ST_CLK_1, ST_FLUSH_1, ST_ABORT_1, ST_FLUSH_0, 0, found);
  check(found && chain_scen[0] == SC_ABORT && chain_abort[0] == SEQ_N_FLUSH,
        "monitor: L2 flush abort read as an abort in N_FLUSH");
  chain_try(l2, 4, ST_CLK_0, ST_FLUSH_1, ST_CLK_1, ST_FLUSH_0, 0, 0, found);
  check(!found, "monitor: flush request before the clock restarts is rejected");
  chain_try(l2, 3, ST_CLK_0, ST_CLK_1, ST_FLUSH_1, 0, 0, 0, found);
  check(!found, "monitor: flush request left high on the return to RUN is rejected");
  chain_try(l2, 5, ST_CLK_0, ST_CLK_1, ST_FLUSH_1, ST_FLUSH_0, ST_SAVE_1, 0, found);
  check(!found, "monitor: save request left high on the return to RUN is rejected");
  chain_try(l2, 4, ST_CLK_0, ST_CLK_1, ST_FLUSH_0, ST_FLUSH_1, 0, 0, found);
  check(!found, "monitor: flush request falling before it rose is rejected");
  chain_try(4, 6, ST_QREQ_1, ST_CLK_0, ST_CLK_1, ST_FLUSH_1, ST_FLUSH_0, ST_QREQ_0, found);
  check(!found, "monitor: a flush in a core's steps is rejected");
  chain_try(DOM_LLC, 4, ST_CLK_0, ST_CLK_1, ST_FLUSH_1, ST_FLUSH_0, 0, 0, found);
  check(!found, "monitor: a flush in the LLC's steps is rejected");
endtask

// =============================================================================
// Test: cluster_stuck
// =============================================================================
// Stuck acknowledges before and after the commit point and at switch-on.
task automatic t_cluster_stuck();
  int          spent;
  int          idle_at;
  int          r0;
  int          st;
  logic [31:0] data;
  logic [15:0] restores;

  wait_boot("cluster_stuck");
  set_modes(MODE_FIXED, MODE_ALWAYS, MODE_FIXED, MODE_FIXED);
  set_timeouts(4, 4, 4);
  cluster_up(1, "cluster_stuck");

  // Save acknowledge stuck on core 5: left clock gated, TO_SAVE logged
  reg_wr(R_LOG_CTRL, 32'h1);
  reg_wr(R_IRQ_STATUS, 32'h7F);
  dom_save_stuck[5] = 1'b1;
  rec_clear_all();
  core_enter_wfi(16'h0020, idle_at);
  wait_cycles(200);
  compare_steps(5, 0, KIND_CORE, SC_TO_SAVE, 0, 1'b0, "core 5 save timeout");
  read_dom_state(5, st);
  check_eq("core 5 left clock gated (N_WAIT) after the save timeout", SEQ_N_WAIT, st);
  check(dom_pg[5] && !o_dom_iso[5] && o_dom_rst_n[5] && !o_dom_clk_en[5],
        "core 5 powered, out of reset, not isolated, clock stopped");
  log_check(5, SC_TO_SAVE, 0, "core 5 save timeout");
  reg_rd(R_IRQ_STATUS, data);
  check(data[IRQ_TIMEOUT] === 1'b1, "IRQ_STATUS.TIMEOUT set by the save timeout");
  dom_save_stuck[5] = 1'b0;
  rec_clear_all();
  raise_irq(5, r0);
  wait_running_mask(N_DOM'(1) << 5, 500, spent);
  check(spent < 500, "core 5 wakes from the clock-gated state");
  i_core_irq[5] = 1'b0;
  wait_cycles(10);
  compare_steps(5, 0, KIND_CORE, SC_UNGATE, 0, 1'b0, "core 5 wake after save timeout");

  // Quiesce acknowledge too slow on core 6: request withdrawn, stays in RUN
  reg_wr(R_LOG_CTRL, 32'h1);
  core_qdelay[6] = 16'd2000;
  rec_clear_all();
  core_enter_wfi(16'h0040, idle_at);
  wait_cycles(200);
  compare_steps(6, 0, KIND_CORE, SC_ABORT, SEQ_N_QUIESCE, 1'b0, "core 6 quiesce timeout");
  read_dom_state(6, st);
  check_eq("core 6 stays in RUN after the quiesce timeout", SEQ_RUN, st);
  log_collect(6);
  check(log_n == 1 && log_codes[0] == EVT_TO_QUIESCE, "core 6 logs TO_QUIESCE");
  core_qdelay[6] = 16'd4;
  raise_irq(6, r0);
  wait_cycles(20);
  i_core_irq[6] = 1'b0;

  // Switch-off acknowledge stuck on core 7 after the commit point
  reg_wr(R_LOG_CTRL, 32'h1);
  dom_stuck_off[7] = 4'b0010;
  restores         = dom_restores[7];
  rec_clear_all();
  core_enter_wfi(16'h0080, idle_at);
  wait_cycles(400);
  read_dom_state(7, st);
  check_eq("core 7 in FAULT after the switch-off timeout", SEQ_FAULT, st);
  check(o_dom_iso[7] && !o_dom_rst_n[7] && (o_dom_seg_en[7] == '0),
        "core 7 held isolated and in reset with every enable low");
  reg_expect(R_DOM_FAULT, 32'h1 << 7, "DOM_FAULT shows core 7");
  compare_steps(7, 0, KIND_CORE, SC_FAULT, 0, 1'b0, "core 7 switch-off timeout");
  log_check(7, SC_FAULT, 0, "core 7 switch-off timeout");
  dom_stuck_off[7] = '0;
  wait_cycles(20);
  rec_clear_all();
  raise_irq(7, r0);
  wait_running_mask(N_DOM'(1) << 7, 2000, spent);
  check(spent < 2000, "core 7 wakes from FAULT");
  i_core_irq[7] = 1'b0;
  wait_cycles(10);
  compare_steps(7, 0, KIND_CORE, SC_EXIT, 0, 1'b1, "core 7 exit from FAULT runs the restore");
  check_eq("core 7 restored once", restores + 1, dom_restores[7]);
  reg_expect(R_DOM_FAULT, 32'h0, "DOM_FAULT clear after the exit");

  // Switch-on acknowledge stuck on core 9 with a one-segment budget
  reg_wr(R_LOG_CTRL, 32'h1);
  reg_wr(R_RUSH_BUDGET, 32'h1);
  dom_stuck_on[9]  = 4'b0010;
  wake_chk_mask[9] = 1'b1;
  i_core_irq[9]    = 1'b1;
  wait_cycles(600);
  read_dom_state(9, st);
  check_eq("core 9 held in X_HOLD after the switch-on timeout", SEQ_X_HOLD, st);
  check(o_dom_seg_en[9][1] === 1'b0, "core 9 unacknowledged segment enable dropped");
  check(o_dom_iso[9] === 1'b1, "core 9 isolated while held");
  reg_expect(R_DOM_FAULT, 32'h1 << 9, "DOM_FAULT shows core 9");
  log_collect(9);
  check(log_n >= 1 && log_codes[0] == EVT_TO_SWITCH, "core 9 logs TO_SWITCH");

  // Every other off core wakes and runs despite the broken switch
  for (int c = 1; c < N_CORE; c++) if (c != 9 && !dom_running(c)) i_core_irq[c] = 1'b1;
  wait_running_mask(N_DOM'(16'hFDFF), 6000, spent);
  check(spent < 6000, "the other 15 cores reach running with core 9's switch stuck");
  measure("stuck_switch_other_cores_running_cycles", spent);
  for (int c = 1; c < N_CORE; c++) if (c != 9) i_core_irq[c] = 1'b0;

  // Repair and retry
  dom_stuck_on[9] = '0;
  wait_cycles(20);
  rec_clear_all();
  reg_wr(R_DOM_RETRY, 32'h1 << 9);
  wait_running_mask(N_DOM'(1) << 9, 2000, spent);
  check(spent < 2000, "core 9 reaches running after DOM_RETRY");
  i_core_irq[9]    = 1'b0;
  wake_chk_mask[9] = 1'b0;
  reg_expect(R_DOM_FAULT, 32'h0, "DOM_FAULT clear after the retry");
  reg_wr(R_RUSH_BUDGET, 32'h10);
endtask

// =============================================================================
// Test: cluster_slow_quiesce
// =============================================================================
// All four cores of cluster 1 idle in one cycle with a 60-cycle quiesce. The
// L2 must hold until every core is clock gated before it gates its own clock
// or flushes.
task automatic t_cluster_slow_quiesce();
  int spent;
  int idle_at;
  int l2_gate;
  int cores_gated;
  int st;
  int a;
  int f_at;
  wait_boot("cluster_slow_quiesce");
  set_modes(MODE_FIXED, MODE_ALWAYS, MODE_FIXED, MODE_FIXED);
  cluster_up(1, "cluster_slow_quiesce");
  for (int c = 4; c < 8; c++) core_qdelay[c] = 16'd60;
  l2_dirty_max[1] = DIRTY_W'(100);
  l2_dirty_en[1]  = 1'b1;
  wait_cycles(450);
  l2_dirty_en[1] = 1'b0;
  rec_clear_all();
  core_enter_wfi(16'h00F0, idle_at);
  wait_cycles(40);
  read_dom_state(DOM_L2_0 + 1, st);
  check_eq("L2 1 holds (N_HOLD) while its cores quiesce", SEQ_N_HOLD, st);

  // Each core's clock-gate step (its first clock stop in this entry) must
  // come before the L2 stops its own clock, which comes before its flush.
  wait_probe(P_FLUSH, DOM_L2_0 + 1, 1'b1, 3000, f_at);
  check(f_at > 0, "L2 1 starts its flush");
  l2_gate     = rec_find(DOM_L2_0 + 1, 0, ST_CLK_0, 0);
  cores_gated = -1;
  for (int c = 4; c < 8; c++) begin
    a = rec_find(c, 0, ST_CLK_0, 0);
    check(a >= 0, $sformatf("core %0d clock gated", c));
    if (a > cores_gated) cores_gated = a;
  end
  check(l2_gate > 0 && l2_gate > cores_gated && f_at > l2_gate, $sformatf(
        "L2 1 clock gated (cycle %0d) after the last core (cycle %0d), flush after (cycle %0d)",
        l2_gate,
        cores_gated,
        f_at
        ));
  wait_off(DOM_L2_0 + 1, 4000, spent);
  check(dom_is_off(DOM_L2_0 + 1), "L2 1 reaches off");
  check_eq("L2 1 flushed every dirty line", 100, l2_flushed[1]);
  compare_steps(DOM_L2_0 + 1, 0, KIND_L2, SC_ENTRY, 0, 1'b0, "L2 1 entry after slow quiesce");
endtask

// =============================================================================
// Test: cluster_rush16
// =============================================================================
// All 16 cores wake in one cycle with their L2s held on. The arbiter may
// grant at most one segment per cycle, keep the cost in flight within the
// budget, and the last core must run by the bound of the dep specification.
task automatic rush_run(input int budget, input string what);
  int spent;
  int p;
  int n;
  int offset;
  int bound;
  int rises;
  int inflight;
  int run_at[N_CORE];
  int last;
  int max_inflight;
  logic [N_DOM-1:0][N_SEG-1:0] en_q;
  logic [N_SEG-1:0] rise_v;
  logic [N_SEG-1:0] fl_v;
  logic done;

  reg_wr(R_RUSH_BUDGET, budget);
  n      = rush_n(budget, 4);
  offset = rush_grant_offset(31, n, (int'(dom_on_delay[0][0]) + 2) + 2);
  bound  = 2 + 1 + offset + 10 + int'(dom_on_delay[0][0]) + int'(dom_restore_delay[0]);
  note($sformatf(
       "%s: budget %0d, n = %0d, last grant offset %0d, bound %0d cycles",
       what,
       budget,
       n,
       offset,
       bound
       ));
  for (int c = 0; c < N_CORE; c++) run_at[c] = -1;
  en_q = o_dom_seg_en;
  @(posedge i_clk);
  #(CLK_HALF / 4);
  i_core_irq   = '1;
  p            = cyc;
  max_inflight = 0;
  done         = 1'b0;
  spent        = 0;
  while (!done && spent < 6000) begin
    @(posedge i_clk);
    #1;
    spent++;
    rises    = 0;
    inflight = 0;
    for (int d = 0; d < N_DOM; d++) begin
      rise_v = ~en_q[d] & o_dom_seg_en[d] & seg_mask(d);
      fl_v   = o_dom_seg_en[d] & ~i_dom_seg_ack[d] & seg_mask(d);
      for (int s = 0; s < N_SEG; s++) begin
        if (rise_v[s]) rises++;
        if (fl_v[s]) inflight++;
      end
    end
    en_q = o_dom_seg_en;
    if (inflight > max_inflight) max_inflight = inflight;
    if (rises > 1) check(1'b0, $sformatf("%s: %0d segment enables rose in one cycle", what, rises));
    if (inflight > 1 && inflight * 4 > budget)
      check(1'b0, $sformatf(
            "%s: %0d core segments in flight exceed budget %0d", what, inflight, budget));
    done = 1'b1;
    for (int c = 0; c < N_CORE; c++) begin
      if (run_at[c] < 0 && dom_running(c)) run_at[c] = cyc - p;
      if (run_at[c] < 0) done = 1'b0;
    end
  end
  last = 0;
  for (int c = 0; c < N_CORE; c++) if (run_at[c] > last) last = run_at[c];
  check(done, $sformatf("%s: all 16 cores reach running", what));
  measure($sformatf("rush16_b%0d_last_core_running_cycles", budget), last);
  measure($sformatf("rush16_b%0d_max_segments_in_flight", budget), max_inflight);
  check_le($sformatf("%s: last core running within the dep bound", what), bound + 2, last);
  wait_cycles(10);
  i_core_irq = '0;
  wait_cycles(10);
endtask

task automatic all_cores_off(input string what);
  int   spent;
  int   idle_at;
  logic all_off;
  core_enter_wfi(16'hFFFF, idle_at);
  spent = 0;
  do begin
    @(posedge i_clk);
    #1;
    spent++;
    all_off = 1'b1;
    for (int c = 0; c < N_CORE; c++) if (!dom_is_off(c)) all_off = 1'b0;
  end while (!all_off && spent < 6000);
  check(all_off, $sformatf("%s: all 16 cores off", what));
endtask

task automatic t_cluster_rush16();
  int spent;
  wait_boot("cluster_rush16");
  set_modes(MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS);
  reg_wr(R_DOM_ON, 32'h000F_0000);
  wake_cores(16'hFFFE, "cluster_rush16");
  for (int i = 0; i < 2; i++) begin
    all_cores_off($sformatf("rush run %0d", i));
    rush_run((i == 0) ? 16 : 2,
             (i == 0) ? "rush budget 16 (4 core segments)" : "rush budget 2 (below one segment)");
  end
endtask

// =============================================================================
// Test: cluster_stale_decision
// =============================================================================
// The four cores of cluster 1 idle together in moving-average mode; core 7
// wakes 20 cycles later, inside the cluster decision's latency, then idles
// again after firmware switched the cluster to mode never. The first
// cluster decision belongs to an event that has ended and must be dropped:
// L2 1 may only clock gate, never flush or switch off.
task automatic t_cluster_stale_decision();
  int   spent;
  int   idle_at;
  int   st;
  logic bad;
  wait_boot("cluster_stale_decision");
  be_commit(coef(32'h1800, 32'h100, 32'h300, 32'h10, 32'h8889, 3), coef(
            32'h4000, 32'h100, 32'h100, 32'h40, 32'h8889, 16));
  set_fallback(8'h04);
  set_modes(MODE_FIXED, MODE_MAVG, MODE_FIXED, MODE_FIXED);
  cluster_up(1, "cluster_stale_decision");
  note($sformatf(
       "model: L2 fallback wait %0d ticks, core fallback wait %0d ticks",
       be_fallback(
           be_tbe(coef(32'h4000, 32'h100, 32'h100, 32'h40, 32'h8889, 16), 0), 8'h04
       ),
       be_fallback(
           be_tbe(coef(32'h1800, 32'h100, 32'h300, 32'h10, 32'h8889, 3), 0), 8'h04
       )
       ));
  core_enter_wfi(16'h00F0, idle_at);
  irq_after(7, 20);
  set_modes(MODE_FIXED, MODE_NEVER, MODE_FIXED, MODE_FIXED);
  wait_running_mask(N_DOM'(1) << 7, 500, spent);
  check(spent < 500, "core 7 wakes inside the cluster decision latency");
  wait_cycles(5);
  i_core_irq[7] = 1'b0;
  core_enter_wfi(16'h0080, idle_at);

  // Watch L2 1 for 40 ticks
  bad   = 1'b0;
  spent = 0;
  while (spent < 40 * tick_cycles()) begin
    @(posedge i_clk);
    #1;
    spent++;
    if (o_l2_flush_req[1] || o_dom_seg_en[DOM_L2_0+1] != 4'hF) bad = 1'b1;
  end
  check(!bad, "L2 1 never flushes or switches off on the ended event's decision");
  read_dom_state(DOM_L2_0 + 1, st);
  check_eq("L2 1 clock gated with an infinite wait (N_WAIT)", SEQ_N_WAIT, st);
  read_dom_state(7, st);
  check_eq("core 7 clock gated with an infinite wait (N_WAIT)", SEQ_N_WAIT, st);
endtask

// =============================================================================
// Test: l2_iso_wait
// =============================================================================
// L2 1 saves while core 7 is still in a slow save, so it parks in N_ISO
// with its clock stopped until core 7 is off. The online monitor must take
// the park as part of one entry, both when the entry goes on to off and
// when a wake of core 7 ends it with an abort. The chain search is then fed
// pin orders that the sequencer specification forbids.
localparam int L2W_DOM = DOM_L2_0 + 1;

// Pins of a parked L2: powered, out of reset, clock stopped, isolation and
// every request low
function automatic logic l2w_parked_pins();
  return !o_dom_clk_en[L2W_DOM] && o_dom_rst_n[L2W_DOM] && !o_dom_iso[L2W_DOM] &&
      dom_pg[L2W_DOM] && !o_dom_save_req[L2W_DOM] && !o_l2_flush_req[1];
endfunction

// Waits until L2 1 reads N_ISO and checks that it stays parked for longer
// than the monitor's quiet span
task automatic l2w_hold_check(input string what);
  int st;
  int n;
  n = 0;
  do begin
    read_dom_state(L2W_DOM, st);
    n++;
  end while (st != SEQ_N_ISO && n < 400);
  check_eq($sformatf("%s: L2 1 saved and waits in N_ISO", what), SEQ_N_ISO, st);

  // The read may have sampled the first N_ISO cycle, which still runs the clock
  wait_cycles(2);
  check(l2w_parked_pins(), $sformatf("%s: L2 1 parked with its clock stopped in N_ISO", what));
  wait_cycles(SEG_QUIET + 4);
  read_dom_state(L2W_DOM, st);
  check_eq($sformatf("%s: L2 1 still in N_ISO after the quiet span", what), SEQ_N_ISO, st);
  check(l2w_parked_pins() && !dom_is_off(7), $sformatf(
        "%s: L2 1 still parked while core 7 is not off", what));
endtask

// Cycles of the parked entry against the L2 wait table: the clock stops one
// cycle after the save request falls, runs again for the reset cycle after
// isolation, and stops with the segment enables one cycle later
task automatic l2w_park_timing(input string what);
  int save_fall;
  int park;
  int iso;
  int clk_on;
  int rst;
  int clk_off;
  int seg_off;
  save_fall = rec_find(L2W_DOM, 0, ST_SAVE_0, 0);
  park      = rec_find(L2W_DOM, 0, ST_CLK_0, 1);
  iso       = rec_find(L2W_DOM, 0, ST_ISO_1, 0);
  clk_on    = rec_find(L2W_DOM, 0, ST_CLK_1, 1);
  rst       = rec_find(L2W_DOM, 0, ST_RST_0, 0);
  clk_off   = rec_find(L2W_DOM, 0, ST_CLK_0, 2);
  seg_off   = rec_find(L2W_DOM, 0, ST_SEG_OFF, 0);
  check(save_fall >= 0 && park == save_fall + 1, $sformatf(
        "%s: clock stops one cycle after the save request falls (cycles %0d, %0d)", what,
        save_fall, park));
  check(iso > park, $sformatf("%s: isolation rises with the clock stopped (cycle %0d)", what, iso));
  check(iso >= 0 && clk_on == iso + 1 && rst == iso + 1, $sformatf(
        "%s: clock and reset one cycle after isolation (cycles %0d, %0d, %0d)", what, iso, clk_on,
        rst));
  check(clk_on >= 0 && clk_off == clk_on + 1 && seg_off == clk_on + 1, $sformatf(
        "%s: clock and enables low one cycle after the reset (cycles %0d, %0d)", what, clk_off,
        seg_off));
endtask

// Loads a segment of n order steps (8 bits each, first in the low byte) for
// domain d and runs the monitor's chain search on it
task automatic l2w_chain(input int d, input logic from_off, input logic to_off,
                         input logic [127:0] steps, input int n, input logic accept,
                         input string what);
  logic found;
  for (int i = 0; i < n; i++) seg_step[d][i] = int'(steps[8*i+:8]);
  found = 1'b0;
  chain_loaded(d, n, from_off, to_off, found);
  check(found == accept, $sformatf(
        "%s: chain search %s the order", what, accept ? "accepts" : "rejects"));
endtask

task automatic t_l2_iso_wait();
  int spent;
  int idle_at;
  int r0;
  wait_boot("l2_iso_wait");
  reg_wr(R_POLICY_DELAY, 32'h0080_0004);
  set_modes(MODE_FIXED, MODE_FIXED, MODE_FIXED, MODE_FIXED);
  cluster_up(1, "l2_iso_wait");
  dom_save_delay[7] = 16'd300;
  seqmon_start("l2_iso_wait");

  // Wait ended by the last core switching off
  rec_clear_all();
  core_enter_wfi(16'h00F0, idle_at);
  l2w_hold_check("entry to off");
  wait_off(L2W_DOM, 3000, spent);
  check(dom_is_off(L2W_DOM), "entry to off: L2 1 reaches off");
  compare_steps(L2W_DOM, 0, KIND_L2, SC_PARK_ENTRY, 0, 1'b0, "entry to off: L2 1");
  l2w_park_timing("entry to off");
  compare_steps(7, 0, KIND_CORE, SC_ENTRY, 0, 1'b0, "entry to off: core 7");
  wait_cycles(SEG_QUIET + 8);
  wake_cores(16'h00F0, "l2_iso_wait");
  wait_cycles(SEG_QUIET + 8);

  // Wait ended by a wake of core 7 in its save
  rec_clear_all();
  core_enter_wfi(16'h00F0, idle_at);
  l2w_hold_check("wake in the wait");
  raise_irq(7, r0);
  wait_running_mask((N_DOM'(1) << 7) | (N_DOM'(1) << L2W_DOM), 2000, spent);
  check(spent < 2000, "wake in the wait: core 7 and L2 1 back to running");
  i_core_irq[7] = 1'b0;
  compare_steps(L2W_DOM, 0, KIND_L2, SC_PARK_WAKE, SEQ_N_ISO, 1'b1, "wake in the wait: L2 1");
  check(!dom_running(4) && !dom_running(5) && !dom_running(6),
        "wake in the wait: cores 4 to 6 stay down");
  dom_save_delay[7] = 16'd5;
  wake_cores(16'h0070, "l2_iso_wait");
  seqmon_finish("l2_iso_wait", 4000);

  // The tail alone, and isolation late or missing
  l2w_chain(L2W_DOM, 1'b0, 1'b1, {8'(ST_SEG_OFF), 8'(ST_CLK_0), 8'(ST_RST_0), 8'(ST_ISO_1)}, 4,
            1'b0, "tail after the save alone");
  l2w_chain(L2W_DOM, 1'b0, 1'b1, {
            8'(ST_SEG_OFF),
            8'(ST_CLK_0),
            8'(ST_RST_0),
            8'(ST_ISO_1),
            8'(ST_SAVE_0),
            8'(ST_SAVE_1),
            8'(ST_FLUSH_0),
            8'(ST_FLUSH_1),
            8'(ST_CLK_1),
            8'(ST_CLK_0)
            }, 10, 1'b1, "whole entry");
  l2w_chain(L2W_DOM, 1'b0, 1'b1, {
            8'(ST_SEG_OFF),
            8'(ST_CLK_0),
            8'(ST_ISO_1),
            8'(ST_RST_0),
            8'(ST_SAVE_0),
            8'(ST_SAVE_1),
            8'(ST_FLUSH_0),
            8'(ST_FLUSH_1),
            8'(ST_CLK_1),
            8'(ST_CLK_0)
            }, 10, 1'b0, "reset before isolation");
  l2w_chain(L2W_DOM, 1'b0, 1'b1, {
            8'(ST_SEG_OFF),
            8'(ST_RST_0),
            8'(ST_ISO_1),
            8'(ST_CLK_0),
            8'(ST_SAVE_0),
            8'(ST_SAVE_1),
            8'(ST_FLUSH_0),
            8'(ST_FLUSH_1),
            8'(ST_CLK_1),
            8'(ST_CLK_0)
            }, 10, 1'b0, "clock stop before isolation");
  l2w_chain(L2W_DOM, 1'b0, 1'b1, {
            8'(ST_SEG_OFF),
            8'(ST_CLK_0),
            8'(ST_RST_0),
            8'(ST_SAVE_0),
            8'(ST_SAVE_1),
            8'(ST_FLUSH_0),
            8'(ST_FLUSH_1),
            8'(ST_CLK_1),
            8'(ST_CLK_0)
            }, 9, 1'b0, "switch-off without isolation");

  // Parked orders
  l2w_chain(L2W_DOM, 1'b0, 1'b1, {
            8'(ST_SEG_OFF),
            8'(ST_CLK_0),
            8'(ST_RST_0),
            8'(ST_CLK_1),
            8'(ST_ISO_1),
            8'(ST_CLK_0),
            8'(ST_SAVE_0),
            8'(ST_SAVE_1),
            8'(ST_FLUSH_0),
            8'(ST_FLUSH_1),
            8'(ST_CLK_1),
            8'(ST_CLK_0)
            }, 12, 1'b1, "parked entry");
  l2w_chain(L2W_DOM, 1'b0, 1'b1, {
            8'(ST_SEG_OFF),
            8'(ST_CLK_0),
            8'(ST_CLK_1),
            8'(ST_RST_0),
            8'(ST_ISO_1),
            8'(ST_CLK_0),
            8'(ST_SAVE_0),
            8'(ST_SAVE_1),
            8'(ST_FLUSH_0),
            8'(ST_FLUSH_1),
            8'(ST_CLK_1),
            8'(ST_CLK_0)
            }, 12, 1'b0, "parked entry, reset before the clock restarts");
  l2w_chain(L2W_DOM, 1'b0, 1'b1, {
            8'(ST_SEG_OFF),
            8'(ST_CLK_0),
            8'(ST_RST_0),
            8'(ST_ISO_1),
            8'(ST_CLK_1),
            8'(ST_CLK_0),
            8'(ST_SAVE_0),
            8'(ST_SAVE_1),
            8'(ST_FLUSH_0),
            8'(ST_FLUSH_1),
            8'(ST_CLK_1),
            8'(ST_CLK_0)
            }, 12, 1'b0, "parked entry, clock restarted before isolation");
  l2w_chain(L2W_DOM, 1'b0, 1'b1, {
            8'(ST_SEG_OFF),
            8'(ST_RST_0),
            8'(ST_ISO_1),
            8'(ST_CLK_0),
            8'(ST_SAVE_0),
            8'(ST_SAVE_1),
            8'(ST_FLUSH_0),
            8'(ST_FLUSH_1),
            8'(ST_CLK_1),
            8'(ST_CLK_0)
            }, 10, 1'b0, "parked entry, reset with the clock stopped");
  l2w_chain(L2W_DOM, 1'b0, 1'b0, {
            8'(ST_CLK_1),
            8'(ST_CLK_0),
            8'(ST_SAVE_0),
            8'(ST_SAVE_1),
            8'(ST_FLUSH_0),
            8'(ST_FLUSH_1),
            8'(ST_CLK_1),
            8'(ST_CLK_0)
            }, 8, 1'b1, "wake in the park");
  l2w_chain(L2W_DOM, 1'b0, 1'b0, {
            8'(ST_ISO_0),
            8'(ST_CLK_1),
            8'(ST_ISO_1),
            8'(ST_CLK_0),
            8'(ST_SAVE_0),
            8'(ST_SAVE_1),
            8'(ST_FLUSH_0),
            8'(ST_FLUSH_1),
            8'(ST_CLK_1),
            8'(ST_CLK_0)
            }, 10, 1'b1, "wake in the park after isolation");
  l2w_chain(L2W_DOM, 1'b0, 1'b0, {
            8'(ST_CLK_1),
            8'(ST_ISO_0),
            8'(ST_ISO_1),
            8'(ST_CLK_0),
            8'(ST_SAVE_0),
            8'(ST_SAVE_1),
            8'(ST_FLUSH_0),
            8'(ST_FLUSH_1),
            8'(ST_CLK_1),
            8'(ST_CLK_0)
            }, 10, 1'b0, "wake in the park, isolation released with the clock stopped");
  l2w_chain(L2W_DOM, 1'b0, 1'b0, {
            8'(ST_CLK_0),
            8'(ST_SAVE_0),
            8'(ST_SAVE_1),
            8'(ST_FLUSH_0),
            8'(ST_FLUSH_1),
            8'(ST_CLK_1),
            8'(ST_CLK_0)
            }, 7, 1'b0, "wake in the park, clock left stopped");
  l2w_chain(4, 1'b0, 1'b0, {
            8'(ST_QREQ_0),
            8'(ST_CLK_1),
            8'(ST_CLK_0),
            8'(ST_SAVE_0),
            8'(ST_SAVE_1),
            8'(ST_CLK_1),
            8'(ST_CLK_0),
            8'(ST_QREQ_1)
            }, 8, 1'b0, "core parked in N_ISO");
endtask
