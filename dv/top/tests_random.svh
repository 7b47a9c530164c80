// =============================================================================
// tests_random.svh : random top-level regression on named seeds
// =============================================================================

// =============================================================================
// Stimulus helpers
// =============================================================================
function automatic int rnd(input int n);
  return (n <= 1) ? 0 : int'($urandom % n);
endfunction

// Random policy of every cluster, fixed delay of 2 to 9 ticks
task automatic rand_policy();
  logic [31:0] data;
  data = '0;
  for (int k = 0; k < N_CLUSTER; k++) data[4*k+:MODE_W] = MODE_W'(rnd(6));
  reg_wr(R_POLICY_DELAY, {16'(2 + rnd(8)), 16'(2 + rnd(8))});
  reg_wr(R_POLICY_MODE, data);
endtask

// Random coefficients, committed as one set
task automatic rand_coef();
  be_commit(coef(32'h800 + rnd(32'h2000), 32'h100, 32'h100 + rnd(32'h400), 32'h10, 32'h8889,
                 1 + rnd(8)), coef(32'h1000 + rnd(32'h4000), 32'h80 + rnd(32'h100),
                                   32'h80 + rnd(32'h200), 32'h40, 32'h8889, 4 + rnd(16)));
endtask

// Model delays at the top of their ranges; each handshake draws below them
task automatic rand_model_ranges();
  for (int c = 0; c < N_CORE; c++) core_qdelay[c] = 16'd24;
  for (int l = 0; l < N_CLUSTER; l++) begin
    l2_dirty_lines[l]  = 16'd1;
    l2_dirty_cycles[l] = 16'(4 + rnd(12));
    l2_dirty_max[l]    = DIRTY_W'(64 + rnd(400));
    l2_flush_lines[l]  = 16'd1;
    l2_flush_cycles[l] = 16'(1 + rnd(4));
  end
  l2_dirty_en       = '1;
  l2_dirty_by_cores = 1'b1;
  for (int d = 0; d < N_DOM; d++) begin
    for (int s = 0; s < N_SEG; s++) begin
      dom_on_delay[d][s]  = 16'd12;
      dom_off_delay[d][s] = 16'd8;
    end
    dom_save_delay[d]    = 16'd16;
    dom_restore_delay[d] = 16'd16;
    dom_release_delay[d] = 16'd4;
    wake_bound[d]        = 4000;
  end
  for (int r = 0; r < N_RAIL; r++) begin
    rail_slew[r]   = 16'd4;
    rail_settle[r] = 16'd8;
  end
  for (int p = 0; p < N_PLL; p++) pll_lock_cycles[p] = 16'd80;
  bfm_rand_en = 1'b1;
endtask

function automatic logic [N_CORE-1:0] running_cores();
  logic [N_CORE-1:0] m;
  for (int c = 0; c < N_CORE; c++) m[c] = core_executing[c];
  return m;
endfunction

// Arms core c's wake timer 2 to 9 ticks ahead
task automatic rand_timer(input int c);
  logic [31:0] now;
  reg_rd(R_NOW, now);
  reg_wr(R_TIMER_DL + 4 * c, now + 32'(2 + rnd(8)));
  reg_wr(R_TIMER_ARM, 32'h1 << c);
endtask

// =============================================================================
// Test: rand_sN, and rand with +SEED=n
// =============================================================================
// Every round picks one action: idle or wake of random cores, all 16 cores
// idle or woken in one cycle, wake timers, device and external wakes,
// P-state requests, policy and coefficient changes, with random model
// delays throughout. Invariant checkers, the wake bound, the sequence
// monitor with its event log comparison, and the decision check of the
// modes the model predicts exactly (never, always, fixed delay) are on.
task automatic t_random(input int seed_n);
  string             what;
  int                rounds;
  int                act;
  int                spent;
  int                idle_at;
  logic [N_CORE-1:0] m;
  logic [31:0]       data;
  what = $sformatf("rand seed %0d", seed_n);
  void'($urandom(seed_n));
  bfm_seed = 32'(seed_n);
`ifdef VERILATOR
  rounds = 60;
`else
  rounds = 10;
`endif
  if ($value$plusargs("ROUNDS=%d", rounds)) note($sformatf("%s: %0d rounds", what, rounds));
  wait_boot(what);
  rand_model_ranges();
  reg_wr(R_TIMEOUT0, {16'h0400, 16'h0100});
  rand_policy();
  for (int k = 0; k < N_PLL; k++) pst_req[k] = 3'(2 + rnd(6));
  pstate_write(what);
  wake_cores(16'hFFFE, what);
  wait_cycles(50);
  dec_chk_en = 1'b1;
  seqmon_start(what);

  for (int round = 0; round < rounds; round++) begin
    act = rnd(12);
    case (act)
      0, 1, 2: begin
        m = running_cores() & 16'($urandom);
        core_enter_wfi(m, idle_at);
      end
      3, 4: begin
        m = ~running_cores() & 16'($urandom);
        for (int c = 0; c < N_CORE; c++) if (m[c]) i_core_irq[c] = 1'b1;
        wait_cycles(20 + rnd(200));
        for (int c = 0; c < N_CORE; c++) if (m[c] && core_executing[c]) i_core_irq[c] = 1'b0;
      end
      5: begin
        seq_log_drain();
        core_enter_wfi(16'hFFFF, idle_at);
        wait_drain(rnd(3) == 0 ? rnd(100) : 400 + rnd(2000));
        i_core_irq = '1;
        wait_running_mask(N_DOM'(16'hFFFF), 6000, spent);
        seq_log_drain();
        check(spent < 6000, $sformatf("%s round %0d: all 16 cores woken at once run", what, round));
        i_core_irq = '0;
      end
      6: begin
        m = running_cores() & 16'($urandom) & 16'hFFFE;
        for (int c = 0; c < N_CORE; c++) if (m[c]) rand_timer(c);
        core_enter_wfi(m, idle_at);
      end
      7: begin
        act = rnd(N_DEV);
        if (dom_is_off(DEV_BASE + act) || rnd(2) == 0) begin
          i_dev_wake[act] = 1'b1;
          wait_running_mask(N_DOM'(1) << (DEV_BASE + act), 6000, spent);
          check(dom_running(DEV_BASE + act), $sformatf("%s round %0d: device %0d woken", what,
                                                       round, act));
          i_dev_wake[act] = 1'b0;
        end else begin
          reg_wr(R_DOM_OFF, 32'h1 << (DEV_BASE + act));
        end
      end
      8: begin
        if (!core_executing[0]) begin
          i_ext_wake = 1'b1;
          wait_running_mask(N_DOM'(1), 6000, spent);
          check(dom_running(0), $sformatf("%s round %0d: external wake runs core 0", what, round
                ));
          i_ext_wake = 1'b0;
        end
      end
      9: begin
        for (int k = 0; k < N_PLL; k++) if (rnd(2) == 0) pst_req[k] = 3'(rnd(N_PSTATE));
        pstate_write(what);
      end
      10: rand_policy();
      default: rand_coef();
    endcase
    wait_drain(rnd(600));
    for (int c = 0; c < N_CORE; c++) if (i_core_irq[c] && core_executing[c]) i_core_irq[c] = 1'b0;
    seq_log_drain();
  end

  // Everything back to running, then the sequence and log comparison
  dec_chk_en = 1'b0;
  seq_log_drain();
  i_core_irq = '1;
  reg_wr(R_DOM_ON, 32'h07C0_0000);
  wait_drain(300);
  wait_running_mask(N_DOM'(32'h07FF_FFFF), 12000, spent);
  check(spent < 12000, $sformatf("%s: every domain running at the end", what));
  wait_cycles(8);
  i_core_irq = '0;
  requests_complete(what, 12000);
  seqmon_finish(what, 8000);
  note($sformatf("%s: %0d decisions checked against the model", what, dec_checked));
  reg_rd(R_DOM_FAULT, data);
  check_eq($sformatf("%s: no domain faulted", what), 32'h0, data);
endtask
