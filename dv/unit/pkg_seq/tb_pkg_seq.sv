// =============================================================================
// tb_pkg_seq.sv : unit testbench of the package sleep sequence
// =============================================================================

`timescale 1ns / 1ps

module tb_pkg_seq;
  import pnc_pkg::*;

`ifdef VERILATOR
  localparam int RANDOM_CYCLES = 200000;
`else
  localparam int RANDOM_CYCLES = 40000;
`endif
  localparam int MAX_REPORT = 20;

  // Package sequence states, as the specification encodes them
  localparam logic [3:0] RUN = 4'd0;
  localparam logic [3:0] PLL_OFF = 4'd1;
  localparam logic [3:0] RAIL = 4'd2;
  localparam logic [3:0] HOLD = 4'd3;
  localparam logic [3:0] SCAN = 4'd4;
  localparam logic [3:0] HANDOFF = 4'd5;
  localparam logic [3:0] RESUME = 4'd6;
  localparam logic [3:0] RELEASE = 4'd7;

  // ===========================================================================
  // Clock, results
  // ===========================================================================
  logic clk;
  logic rst_n;
  int   passed;
  int   failed;

  initial begin
    clk = 1'b0;
    forever #1.042 clk = ~clk;
  end

  task automatic check(input logic ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_REPORT) $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic                                en;
  logic            [ N_DOM-1:0]        sw_on;
  logic            [ N_DOM-1:0]        off;
  logic            [ N_DOM-1:0]        faulted;
  logic                                wake_any;
  logic                                psel;
  logic            [TICK_W-1:0]        now;
  logic                                now_valid;
  logic            [N_CORE-1:0]        arm;
  logic            [N_CORE-1:0][TICK_W-1:0] deadline;
  logic                                dvfs_sleep;
  logic            [ N_PLL-1:0]        pll_en;
  logic                                dvfs_ready;
  logic                                apb_hold;
  logic                                req;
  logic            [TICK_W-1:0]        dl_out;
  logic                                dl_valid;
  logic                                cancel;
  logic                                ack;
  logic                                wake_pulse;
  logic                                slept;
  logic            [PKG_STATE_W-1:0]   state;
  logic            [TICK_W-1:0]        residency;
  logic                                irq_sleep;
  logic                                irq_wake;
  logic                                aon_reset;
  logic                                dvfs_evt_valid;
  logic            [EVT_CODE_W-1:0]    dvfs_evt_code;
  logic            [ EVT_ARG_W-1:0]    dvfs_evt_arg;
  logic            [ EVT_ARG_W-1:0]    evt_arg;
  logic                                dvfs_evt_ack;
  logic                                evt_valid;
  logic            [EVT_CODE_W-1:0]    evt_code;
  logic                                evt_ack;

  pnc_pkg_seq u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_en            (en),
      .i_sw_on         (sw_on),
      .i_off           (off),
      .i_faulted       (faulted),
      .i_wake_any      (wake_any),
      .i_psel          (psel),
      .i_now           (now),
      .i_now_valid     (now_valid),
      .i_timer_arm     (arm),
      .i_timer_deadline(deadline),
      .o_dvfs_sleep    (dvfs_sleep),
      .i_pll_en        (pll_en),
      .i_dvfs_ready    (dvfs_ready),
      .o_apb_hold      (apb_hold),
      .o_handoff_req   (req),
      .o_deadline      (dl_out),
      .o_deadline_valid(dl_valid),
      .o_cancel        (cancel),
      .i_handoff_ack   (ack),
      .i_wake_pulse    (wake_pulse),
      .i_slept         (slept),
      .o_state         (state),
      .o_residency     (residency),
      .o_irq_sleep     (irq_sleep),
      .o_irq_wake      (irq_wake),
      .i_aon_reset     (aon_reset),
      .i_dvfs_evt_valid(dvfs_evt_valid),
      .i_dvfs_evt_code (dvfs_evt_code),
      .i_dvfs_evt_arg  (dvfs_evt_arg),
      .o_dvfs_evt_ack  (dvfs_evt_ack),
      .o_evt_valid     (evt_valid),
      .o_evt_code      (evt_code),
      .o_evt_arg       (evt_arg),
      .i_evt_ack       (evt_ack)
  );

  // ===========================================================================
  // Reference model, written from the specification
  // ===========================================================================
  logic [3:0]        m_state;
  int                m_dwell;
  int                m_step;
  logic [TICK_W-1:0] m_best;
  logic              m_best_valid;
  logic [TICK_W-1:0] m_start;
  logic [TICK_W-1:0] m_elapsed;
  logic              m_slept;
  logic              m_cancel;
  logic [TICK_W-1:0] m_residency;
  logic              m_aon;
  logic              m_sleep;
  logic              m_wake;
  logic              m_refused;

  // Counts for the report
  int                n_sleeps;
  int                n_refused_aon;
  int                n_aborts         [8];
  int                n_logged         [32];

  function automatic logic signed_neg(input logic [TICK_W-1:0] v);
    return v[TICK_W-1];
  endfunction

  function automatic logic entering_state(input logic [3:0] s);
    return s == PLL_OFF || s == RAIL || s == HOLD || s == SCAN;
  endfunction

  function automatic logic hold_state(input logic [3:0] s);
    return s == HOLD || s == SCAN || s == HANDOFF || s == RESUME;
  endfunction

  task automatic model_reset();
    m_state      = RUN;
    m_dwell      = 0;
    m_step       = 0;
    m_best       = '0;
    m_best_valid = 1'b0;
    m_start      = '0;
    m_elapsed    = '0;
    m_slept      = 1'b0;
    m_cancel     = 1'b0;
    m_residency  = '0;
    m_aon        = 1'b0;
    m_sleep      = 1'b0;
    m_wake       = 1'b0;
    m_refused    = 1'b0;
  endtask

  // Expected event offered at source 27
  task automatic model_offer(output logic valid, output logic [EVT_CODE_W-1:0] code,
                             output int which);
    valid = 1'b1;
    which = 0;
    if (m_aon) begin
      code  = EVT_AON_RESET;
      which = 1;
    end else if (m_sleep) begin
      code  = EVT_PKG_SLEEP;
      which = 2;
    end else if (m_wake) begin
      code  = EVT_PKG_WAKE;
      which = 3;
    end else if (m_refused) begin
      code  = EVT_PKG_REFUSED;
      which = 4;
    end else begin
      valid = dvfs_evt_valid;
      code  = dvfs_evt_code;
      which = 5;
    end
  endtask

  // Checks the outputs of the cycle, then advances the model by one edge
  task automatic model_cycle();
    logic                  asleep_all;
    logic                  terms;
    logic                  pend;
    logic                  a1;
    logic                  abort;
    logic                  due;
    logic [           3:0] nxt;
    logic                  exp_valid;
    logic [EVT_CODE_W-1:0] exp_code;
    int                    which;
    logic                  slept_resume;

    asleep_all = 1'b1;
    for (int d = 0; d < N_DOM; d++) if (!(off[d] && !faulted[d])) asleep_all = 1'b0;
    terms = en && now_valid && asleep_all && (sw_on == '0) && !wake_any;
    pend  = m_aon || m_sleep || m_wake || m_refused;
    a1    = !terms;

    // Outputs of this cycle
    check(state === m_state, $sformatf("state expected %0d seen %0d", m_state, state));
    check(dvfs_sleep === (entering_state(m_state) || m_state == HANDOFF), $sformatf(
          "o_dvfs_sleep in state %0d", m_state));
    check(apb_hold === hold_state(m_state), $sformatf("o_apb_hold in state %0d", m_state));
    check(req === (m_state == HANDOFF), $sformatf("o_handoff_req in state %0d", m_state));
    if (m_state == HANDOFF) begin
      check(dl_valid === m_best_valid && (!m_best_valid || dl_out === m_best),
            $sformatf("deadline expected %b %h seen %b %h", m_best_valid, m_best, dl_valid, dl_out
            ));
    end
    check(cancel === m_cancel, "o_cancel");
    check(residency === m_residency, $sformatf(
          "residency expected %h seen %h", m_residency, residency));
    slept_resume = (m_state == RESUME) && m_slept;
    check(irq_sleep === slept_resume && irq_wake === slept_resume, "interrupt pulses");
    model_offer(exp_valid, exp_code, which);
    check(evt_valid === exp_valid && (!exp_valid || evt_code === exp_code), $sformatf(
          "event expected %b %0d seen %b %0d", exp_valid, exp_code, evt_valid, evt_code));
    check(dvfs_evt_ack === (evt_ack && which == 5), "DVFS event acknowledge");
    check(evt_arg === ((which == 5) ? dvfs_evt_arg : '0), $sformatf(
          "event argument expected %0d seen %0d", (which == 5) ? dvfs_evt_arg : '0, evt_arg));
    if (evt_ack && exp_valid) n_logged[exp_code]++;

    // Step rules
    due = 1'b0;
    if (m_state == SCAN && arm[m_step]) due = !signed_neg(now - deadline[m_step]);
    abort = entering_state(m_state) && (a1 || (psel && (m_state == HOLD || m_state == SCAN)) || due);
    nxt = m_state;
    case (m_state)
      RUN: if (terms && !pend && m_dwell == 31) nxt = PLL_OFF;
      PLL_OFF: if (pll_en == '0) nxt = RAIL;
      RAIL: if (dvfs_ready) nxt = HOLD;
      HOLD: if (m_step == 3) nxt = SCAN;
      SCAN: if (m_step == 15) nxt = HANDOFF;
      HANDOFF: if (wake_pulse) nxt = RESUME;
      RESUME: nxt = RELEASE;
      RELEASE: if (!ack) nxt = RUN;
      default: nxt = RUN;
    endcase
    if (abort) begin
      nxt = RUN;
      n_aborts[m_state]++;
    end

    // Deadline search
    if (m_state == HOLD) m_best_valid = 1'b0;
    else if (m_state == SCAN && arm[m_step] && !due &&
             (!m_best_valid || signed_neg(deadline[m_step] - m_best))) begin
      m_best       = deadline[m_step];
      m_best_valid = 1'b1;
    end

    // Residency
    if (m_state == RESUME && m_slept) begin
      m_residency = m_residency + m_elapsed;
      n_sleeps++;
    end
    if (m_state == SCAN && m_step == 15) m_start = now;
    if (m_state == HANDOFF && wake_pulse) begin
      m_elapsed = now - m_start;
      m_slept   = slept;
    end

    // Cancel
    if (m_state != HANDOFF || wake_pulse) m_cancel = 1'b0;
    else if (wake_any || !asleep_all) m_cancel = 1'b1;

    // Event flags
    case (which)
      1: if (evt_ack) m_aon = 1'b0;
      2: if (evt_ack) m_sleep = 1'b0;
      3: if (evt_ack) m_wake = 1'b0;
      4: if (evt_ack) m_refused = 1'b0;
      default: ;
    endcase
    if (aon_reset) m_aon = 1'b1;
    if (m_state == RESUME && m_slept) begin
      m_sleep = 1'b1;
      m_wake  = 1'b1;
    end
    if ((m_state == RESUME && !m_slept) || abort) m_refused = 1'b1;

    // Counters
    m_dwell = (m_state == RUN && terms && !pend && m_dwell < 31) ? m_dwell + 1 : 0;
    m_step  = (nxt == m_state) ? (m_step + 1) % 16 : 0;
    m_state = nxt;
  endtask

  // ===========================================================================
  // Neighbour models: DVFS, always-on handoff, time base, log
  // ===========================================================================
  int   pll_off_delay;
  int   ready_delay;
  int   ack_delay;
  int   ack_fall_delay;
  int   pll_count;
  int   ready_count;
  int   ack_count;
  logic ack_d;
  logic slept_next;
  int   tick_period;
  int   tick_count;
  int   evt_ack_rate;

  // Environment of the random run
  int   wake_rate;
  int   psel_rate;
  int   dom_rate;
  int   aon_rate;
  int   valid_rate;
  logic env_on;
  logic rand_on;
  logic model_on;
  logic now_load;
  logic [TICK_W-1:0] now_value;

  always @(posedge clk) begin
    if (model_on && rst_n) model_cycle();
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pll_count   <= 0;
      ready_count <= 0;
      ack_count   <= 0;
      ack         <= 1'b0;
      ack_d       <= 1'b0;
      wake_pulse  <= 1'b0;
      pll_en      <= '1;
      dvfs_ready  <= 1'b0;
      slept       <= 1'b0;
    end else if (env_on) begin
      // PLLs go off some cycles after the sleep request, back on after it falls
      if (dvfs_sleep) begin
        pll_count <= pll_count + 1;
        if (pll_count >= pll_off_delay) pll_en <= '0;
      end else begin
        pll_count <= 0;
        if ($urandom_range(0, 15) == 0) pll_en <= N_PLL'($urandom());
      end

      // Ready is a flop, at the earliest two cycles after the request rises
      if (dvfs_sleep && pll_en == '0) begin
        ready_count <= ready_count + 1;
        dvfs_ready  <= ready_count >= ready_delay;
      end else begin
        ready_count <= 0;
        dvfs_ready  <= 1'b0;
      end

      // Acknowledge some cycles after the request, and after it falls
      if (req && !ack) begin
        ack_count <= ack_count + 1;
        if (ack_count >= ack_delay) begin
          ack       <= 1'b1;
          slept     <= slept_next;
          ack_count <= 0;
        end
      end else if (!req && ack) begin
        ack_count <= ack_count + 1;
        if (ack_count >= ack_fall_delay) begin
          ack       <= 1'b0;
          ack_count <= 0;
          slept     <= 1'b0;
        end
      end else begin
        ack_count <= 0;
      end
      ack_d      <= ack;
      wake_pulse <= ack && !ack_d;
    end
  end

  // Time base
  always @(posedge clk) begin
    if (now_load) begin
      now        <= now_value;
      tick_count <= 0;
    end else if (env_on) begin
      tick_count <= tick_count + 1;
      if (tick_count >= tick_period) begin
        tick_count <= 0;
        now        <= now + 1'b1;
      end
      // While the handoff runs the clock may stop, and the time base jumps
      if (req && ack && !ack_d) now <= now + TICK_W'($urandom_range(0, 5000));
    end
  end

  // ===========================================================================
  // Random environment
  // ===========================================================================
  task automatic randomize_timers();
    for (int k = 0; k < N_CORE; k++) begin
      arm[k] = $urandom_range(0, 2) == 0;
      case ($urandom_range(0, 5))
        0: deadline[k] = now - TICK_W'($urandom_range(0, 3));
        1: deadline[k] = now + TICK_W'(32'h7FFF_0000) + TICK_W'($urandom_range(0, 16'hFFF0));
        default: deadline[k] = now + TICK_W'($urandom_range(2, 4000));
      endcase
    end
  endtask

  always @(negedge clk) begin
    if (rand_on && rst_n) begin
      wake_any       = $urandom_range(0, 1023) < wake_rate;
      psel           = $urandom_range(0, 1023) < psel_rate;
      en             = $urandom_range(0, 1023) != 0;
      now_valid      = $urandom_range(0, 1023) >= valid_rate;
      aon_reset      = $urandom_range(0, 1023) < aon_rate;
      evt_ack        = $urandom_range(0, 99) < evt_ack_rate;
      sw_on          = '0;
      off            = '1;
      faulted        = '0;
      if ($urandom_range(0, 1023) < dom_rate) begin
        case ($urandom_range(0, 2))
          0: off[$urandom_range(0, N_DOM - 1)] = 1'b0;
          1: faulted[$urandom_range(0, N_DOM - 1)] = 1'b1;
          default: sw_on[$urandom_range(0, N_DOM - 1)] = 1'b1;
        endcase
      end
      if (dvfs_evt_valid && dvfs_evt_ack) dvfs_evt_valid = 1'b0;
      if (!dvfs_evt_valid && $urandom_range(0, 63) == 0) begin
        dvfs_evt_valid = 1'b1;
        dvfs_evt_code  = $urandom_range(0, 1) ? EVT_TO_RAIL : EVT_TO_PLL;
        dvfs_evt_arg   = EVT_ARG_W'($urandom_range(0, 6));
      end
      // New delays at the start of each attempt
      if (state == RUN) begin
        pll_off_delay  = $urandom_range(0, 6);
        ready_delay    = $urandom_range(0, 8);
        ack_delay      = $urandom_range(1, 30);
        ack_fall_delay = $urandom_range(1, 8);
        slept_next     = $urandom_range(0, 3) != 0;
        if ($urandom_range(0, 7) == 0) randomize_timers();
      end
    end
  end

  // ===========================================================================
  // Directed helpers
  // ===========================================================================
  task automatic quiet_inputs();
    en             = 1'b1;
    sw_on          = '0;
    off            = '1;
    faulted        = '0;
    wake_any       = 1'b0;
    psel           = 1'b0;
    now_valid      = 1'b1;
    aon_reset      = 1'b0;
    evt_ack        = 1'b0;
    dvfs_evt_valid = 1'b0;
    dvfs_evt_code  = EVT_NONE;
    dvfs_evt_arg   = '0;
    arm            = '0;
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
  endtask

  // Drain pending events through the log
  task automatic drain_events();
    @(negedge clk);
    evt_ack = 1'b1;
    repeat (8) @(negedge clk);
    evt_ack = 1'b0;
  endtask

  // Entry with neighbours that answer at once: the request rises at P + 23
  task automatic directed_latency();
    int p;
    int seen;
    quiet_inputs();
    pll_off_delay = 0;
    ready_delay   = 0;
    ack_delay     = 4;
    ack_fall_delay = 3;
    slept_next    = 1'b1;
    do_reset();
    p = -1;
    seen = -1;
    // Cycle 0 is the first cycle out of reset
    for (int c = 0; c < 200 && seen < 0; c++) begin
      if (state == PLL_OFF && p < 0) p = c;
      if (req && seen < 0) seen = c;
      @(negedge clk);
    end
    check(p == 32, $sformatf("entry starts after 32 cycles of the entry condition (%0d)", p));
    check(seen - p == 23, $sformatf("request rises at P + 23 (%0d)", seen - p));
    wait (state == RUN);
    check(n_sleeps == 1, "one sleep counted");
    drain_events();
    check(n_logged[EVT_PKG_SLEEP] == 1 && n_logged[EVT_PKG_WAKE] == 1,
          "PKG_SLEEP and PKG_WAKE logged once each");
  endtask

  // Two deadlines either side of the wrap, the example of the specification
  task automatic directed_wrap();
    quiet_inputs();
    pll_off_delay = 0;
    ready_delay   = 0;
    ack_delay     = 4;
    slept_next    = 1'b1;
    tick_period   = 1000000;
    now_value     = 32'hFFFF_FF00;
    now_load      = 1'b1;
    @(negedge clk);
    now_load = 1'b0;
    do_reset();
    arm[3]       = 1'b1;
    deadline[3]  = 32'h0000_0100;
    arm[9]       = 1'b1;
    deadline[9]  = 32'hFFFF_FFF0;
    arm[12]      = 1'b1;
    deadline[12] = 32'h7FFF_0000;
    wait (req === 1'b1);
    @(negedge clk);
    check(dl_valid === 1'b1 && dl_out === 32'hFFFF_FFF0, $sformatf(
          "earliest deadline across the wrap: expected FFFFFFF0 seen %h", dl_out));
    wait (state == RUN);
    drain_events();

    // A timer already due refuses the entry in SCAN
    arm[5]      = 1'b1;
    deadline[5] = now - 1;
    wait (state == SCAN);
    wait (state == RUN);
    check(n_aborts[SCAN] >= 1, "a due timer aborts the entry in SCAN");
    drain_events();
    check(n_logged[EVT_PKG_REFUSED] >= 1, "the aborted entry is logged as PKG_REFUSED");
    arm         = '0;
    tick_period = 7;
  endtask

  // A wake in every cycle from the start of the entry to the wake pulse
  task automatic directed_wake_every_cycle();
    for (int at = 0; at < 40; at++) begin
      quiet_inputs();
      pll_off_delay  = 2;
      ready_delay    = 2;
      ack_delay      = 10;
      ack_fall_delay = 2;
      slept_next     = 1'b1;
      do_reset();
      wait (state == PLL_OFF);
      repeat (at) @(negedge clk);
      wake_any = 1'b1;
      repeat (2) @(negedge clk);
      wake_any = 1'b0;
      for (int c = 0; c < 60 && state != RUN; c++) @(negedge clk);
      check(state == RUN, $sformatf("wake %0d cycles into the entry: back in RUN", at));
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  // Cycle watchdog, so that a sequence that never moves fails instead of hanging
  int cycles;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == 2 * RANDOM_CYCLES + 50000) begin
      $display("FAIL watchdog: %0d cycles", cycles);
      $display("RESULT tb_pkg_seq: %0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  int seed;

  initial begin
    cycles = 0;
    seed = 32'h9A5E_0001;
    void'($urandom(seed));
    passed     = 0;
    failed     = 0;
    n_sleeps   = 0;
    for (int i = 0; i < 8; i++) n_aborts[i] = 0;
    for (int i = 0; i < 32; i++) n_logged[i] = 0;
    rst_n        = 1'b0;
    env_on       = 1'b1;
    rand_on      = 1'b0;
    model_on     = 1'b1;
    now_value    = 32'h0000_1000;
    now_load     = 1'b1;
    tick_count   = 0;
    tick_period  = 7;
    evt_ack_rate = 30;
    deadline     = '0;
    @(negedge clk);
    now_load = 1'b0;
    model_reset();
    quiet_inputs();
    wake_rate = 0;
    psel_rate = 0;
    dom_rate  = 0;
    aon_rate  = 0;
    valid_rate = 0;

    // Directed cases run with the random inputs off
    directed_latency();
    directed_wrap();
    directed_wake_every_cycle();
    $display("directed done: %0d passed, %0d failed", passed, failed);

    // Random runs at several densities
    rand_on    = 1'b1;
    wake_rate  = 2;
    psel_rate  = 1;
    dom_rate   = 2;
    aon_rate   = 0;
    valid_rate = 1;
    do_reset();
    repeat (RANDOM_CYCLES / 2) @(negedge clk);
    wake_rate  = 20;
    psel_rate  = 10;
    dom_rate   = 10;
    aon_rate   = 1;
    valid_rate = 4;
    repeat (RANDOM_CYCLES / 4) @(negedge clk);

    // Reset in mid-traffic, then random traffic from the first cycle
    do_reset();
    wake_rate = 4;
    psel_rate = 2;
    dom_rate  = 4;
    repeat (RANDOM_CYCLES / 4) @(negedge clk);
    do_reset();
    wait (state == HANDOFF);
    do_reset();
    @(negedge clk);
    check(req === 1'b0 && apb_hold === 1'b0 && dvfs_sleep === 1'b0,
          "handoff outputs low in the first cycle after a reset in HANDOFF");
    repeat (2000) @(negedge clk);

    $display("sleeps %0d, aborts PLL_OFF %0d RAIL %0d HOLD %0d SCAN %0d", n_sleeps,
             n_aborts[PLL_OFF], n_aborts[RAIL], n_aborts[HOLD], n_aborts[SCAN]);
    $display("logged AON %0d SLEEP %0d WAKE %0d REFUSED %0d TO_RAIL %0d TO_PLL %0d",
             n_logged[EVT_AON_RESET], n_logged[EVT_PKG_SLEEP], n_logged[EVT_PKG_WAKE],
             n_logged[EVT_PKG_REFUSED], n_logged[EVT_TO_RAIL], n_logged[EVT_TO_PLL]);
    check(n_sleeps > 20, "random run reached package sleep");
    for (int s = PLL_OFF; s <= SCAN; s++) check(n_aborts[s] > 0, $sformatf(
          "random run aborted in state %0d", s));
    check(n_logged[EVT_AON_RESET] > 0 && n_logged[EVT_TO_RAIL] > 0,
          "random run logged always-on resets and DVFS events");
    $display("RESULT tb_pkg_seq: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
