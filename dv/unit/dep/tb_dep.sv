// =============================================================================
// tb_dep.sv : unit testbench for the domain tree and rush arbiter
// =============================================================================

module tb_dep;
  import pnc_pkg::*;

  // ===========================================================================
  // Clock, reset and counters
  // ===========================================================================
  localparam int HALF = 5;
  localparam int WATCHDOG = 200000;
  localparam int MAX_REPORT = 20;

  // Icarus runs a tenth of the random traffic to keep its run short
`ifdef VERILATOR
  localparam int TRAFFIC_DIV = 1;
`else
  localparam int TRAFFIC_DIV = 10;
`endif

  logic clk;
  logic rst_n;
  int   cycle;
  int   passed;
  int   failed;

  initial begin
    clk = 1'b0;
    forever #HALF clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog: %0d cycles", cycle);
      failed = failed + 1;
      $display("RESULT tb_dep: %0d passed, %0d failed", passed, failed);
      $finish;
    end
  end

  task automatic note_fail(input string what);
    failed = failed + 1;
    if (failed <= MAX_REPORT) $display("FAIL cycle %0d: %s", cycle, what);
  endtask

  task automatic check(input logic ok, input string what);
    if (ok === 1'b1) passed = passed + 1;
    else note_fail(what);
  endtask

  // ===========================================================================
  // Stimulus generator (xorshift, identical in every simulator)
  // ===========================================================================
  logic [31:0] rng;

  function automatic logic [31:0] rand32();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  // True with probability num/1024
  function automatic logic chance(input int num);
    return int'(rand32() % 1024) < num;
  endfunction

  function automatic int range(input int lo, input int hi);
    return lo + int'(rand32() % (hi - lo + 1));
  endfunction

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic [     COST_W-1:0]             budget;
  logic [     N_KIND-1:0][COST_W-1:0] cost;
  logic [     COST_W-1:0]             budget_cmd;
  logic [     N_KIND-1:0][COST_W-1:0] cost_cmd;
  logic [      N_DOM-1:0]             sw_on;
  logic [     N_CORE-1:0]             core_idle;
  logic [     N_CORE-1:0]             core_irq;
  logic [     N_CORE-1:0]             timer_fire;
  logic [      N_DEV-1:0]             dev_wake;
  logic                               ext_wake;
  logic [      N_DOM-1:0]             st_off;
  logic [      N_DOM-1:0]             st_gated;
  logic [      N_DOM-1:0]             st_pwr_good;
  logic [      N_DOM-1:0]             st_clk_on;
  logic [      N_DOM-1:0]             st_iso;
  logic [      N_DOM-1:0]             st_awake;
  logic [      N_DOM-1:0]             st_promote;
  logic [      N_DOM-1:0]             st_down;
  logic [      N_DOM-1:0]             st_down_set;
  logic                               ret_on;
  logic [      N_DOM-1:0]             st_ret;
  logic [      N_DOM-1:0]             st_ret_busy;
  logic [      N_DOM-1:0]             st_committed;
  logic [      N_DOM-1:0]             st_ret_fail;
  logic [      N_DOM-1:0]             st_deep;
  logic [      N_DOM-1:0]             st_deep_hold;
  logic [      N_DOM-1:0]             st_flush_hold;
  logic [      N_DOM-1:0]             st_run;
  logic [      N_DOM-1:0]             st_lost;
  logic [      N_DOM-1:0]             seg_req;
  logic [      N_DOM-1:0][ N_SEG-1:0] seg_en;
  logic [      N_DOM-1:0][ N_SEG-1:0] seg_ack;
  logic [N_DOM*N_SEG-1:0]             en_bits;
  logic [N_DOM*N_SEG-1:0]             ack_bits;

  assign seg_en  = en_bits;
  assign seg_ack = ack_bits;

  // With retention off, down follows off as the sequencers give it
  assign st_down = ret_on ? st_down_set : st_off;
  logic [ N_DOM-1:0] wake;
  logic [ N_DOM-1:0] entry_ok;
  logic [ N_DOM-1:0] iso_ok;
  logic [ N_DOM-1:0] parent_pg;
  logic [ N_DOM-1:0] parent_clk;
  logic [ N_DOM-1:0] parent_iso_off;
  logic [N_CORE-1:0] core_promote;
  logic [ N_DOM-1:0] grant;
  logic [ N_DOM-1:0] ret_ok;
  logic [ N_DOM-1:0] depth_off;
  logic [N_CORE-1:0] promote_deep;
  logic [ N_DOM-1:0] promote_now;
  logic [ N_DOM-1:0] parent_run;
  logic [ N_DOM-1:0] parent_lost;
  logic [ N_DOM-1:0] child_ret_fail;
  logic [ N_DOM-1:0] child_ret_busy;

  pnc_dep u_dep (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_rush_budget   (budget),
      .i_seg_cost      (cost),
      .i_sw_on         (sw_on),
      .i_core_idle     (core_idle),
      .i_core_irq      (core_irq),
      .i_timer_fire    (timer_fire),
      .i_dev_wake      (dev_wake),
      .i_ext_wake      (ext_wake),
      .i_off           (st_off),
      .i_gated         (st_gated),
      .i_pwr_good      (st_pwr_good),
      .i_clk_on        (st_clk_on),
      .i_iso           (st_iso),
      .i_awake         (st_awake),
      .i_promote       (st_promote),
      .i_down          (st_down),
      .i_ret           (st_ret),
      .i_ret_busy      (st_ret_busy),
      .i_committed     (st_committed),
      .i_ret_fail      (st_ret_fail),
      .i_deep          (st_deep),
      .i_deep_hold     (st_deep_hold),
      .i_flush_hold    (st_flush_hold),
      .i_run           (st_run),
      .i_lost          (st_lost),
      .i_seg_req       (seg_req),
      .i_seg_en        (seg_en),
      .i_seg_ack       (seg_ack),
      .o_wake          (wake),
      .o_entry_ok      (entry_ok),
      .o_iso_ok        (iso_ok),
      .o_parent_pg     (parent_pg),
      .o_parent_clk    (parent_clk),
      .o_parent_iso_off(parent_iso_off),
      .o_core_promote  (core_promote),
      .o_seg_grant     (grant),
      .o_ret_ok        (ret_ok),
      .o_depth_off     (depth_off),
      .o_promote_deep  (promote_deep),
      .o_promote_now   (promote_now),
      .o_parent_run    (parent_run),
      .o_parent_lost   (parent_lost),
      .o_child_ret_fail(child_ret_fail),
      .o_child_ret_busy(child_ret_busy)
  );

  // ===========================================================================
  // Domain tree as tabled in the specification
  // ===========================================================================
  localparam int NONE = -1;

  function automatic int tb_parent(input int d);
    if (d < 16) return 16 + d / 4;
    if (d < 20) return 20;
    if (d == 20) return 21;
    if (d == 21) return NONE;
    if (d == 23 || d == 24) return 22;
    return 21;
  endfunction

  // Kinds: core 0, L2 1, LLC and fabric 2, devices 3
  function automatic int tb_kind(input int d);
    if (d < 16) return 0;
    if (d < 20) return 1;
    if (d < 22) return 2;
    return 3;
  endfunction

  function automatic int tb_segs(input int d);
    if (d < 16 || d == 22 || d == 26) return 2;
    return 4;
  endfunction

  function automatic int kind_total(input int k);
    int total;
    total = 0;
    for (int d = 0; d < N_DOM; d++) if (tb_kind(d) == k) total = total + tb_segs(d);
    return total;
  endfunction

  function automatic logic tb_own_wake(input int d);
    if (d < 16) begin
      return core_irq[d] | timer_fire[d] | sw_on[d] | (!core_idle[d] && st_awake[d])
           | (d == 0 && ext_wake);
    end
    if (d >= 22) return dev_wake[d-22] | sw_on[d];
    return sw_on[d];
  endfunction

  // A lost core or L2 and every core of a lost L2 drop their wakes
  function automatic logic tb_wake_dropped(input int d);
    if (d < 16) return st_lost[d] || st_lost[tb_parent(d)];
    if (d < 20) return st_lost[d];
    return 1'b0;
  endfunction

  function automatic logic tb_is_ancestor_or_self(input int a, input int d);
    int x;
    x = d;
    while (x != NONE) begin
      if (x == a) return 1'b1;
      x = tb_parent(x);
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Tree rule checks
  // ===========================================================================
  logic [ N_DOM-1:0] exp_wake;
  logic [ N_DOM-1:0] exp_entry_ok;
  logic [ N_DOM-1:0] exp_iso_ok;
  logic [ N_DOM-1:0] exp_parent_pg;
  logic [ N_DOM-1:0] exp_parent_clk;
  logic [ N_DOM-1:0] exp_parent_iso_off;
  logic [N_CORE-1:0] exp_core_promote;
  logic [ N_DOM-1:0] exp_ret_ok;
  logic [ N_DOM-1:0] exp_depth_off;
  logic [N_CORE-1:0] exp_promote_deep;
  logic [ N_DOM-1:0] exp_promote_now;
  logic [ N_DOM-1:0] exp_parent_run;
  logic [ N_DOM-1:0] exp_parent_lost;
  logic [ N_DOM-1:0] exp_child_ret_fail;
  logic [ N_DOM-1:0] exp_child_ret_busy;

  // Coverage of each expected bit at 0 and at 1
  localparam int N_TREE_OUT = 12 * N_DOM + 3 * N_CORE;
  logic [N_TREE_OUT-1:0] seen_zero;
  logic [N_TREE_OUT-1:0] seen_one;

  // Off, or for a core down, with no used switch enable or acknowledge high
  function automatic logic tb_dark(input int e);
    logic acks;
    acks = 1'b0;
    for (int s = 0; s < tb_segs(e); s++) acks = acks | ack_bits[e*N_SEG+s] | en_bits[e*N_SEG+s];
    return ((e < 16) ? st_down[e] : st_off[e]) && !acks;
  endfunction

  task automatic tree_model();
    logic all_gated;
    logic all_off;
    logic has_child;
    for (int d = 0; d < N_DOM; d++) begin
      exp_wake[d] = 1'b0;
      for (int e = 0; e < N_DOM; e++) begin
        if (tb_is_ancestor_or_self(d, e) && tb_own_wake(e) && !tb_wake_dropped(e))
          exp_wake[d] = 1'b1;
      end

      exp_ret_ok[d]         = 1'b1;
      exp_child_ret_fail[d] = 1'b0;
      exp_child_ret_busy[d] = 1'b0;
      for (int e = 0; e < N_DOM; e++) begin
        if (tb_parent(e) == d) begin
          if (!st_committed[e]) exp_ret_ok[d] = 1'b0;
          if (st_ret_fail[e]) exp_child_ret_fail[d] = 1'b1;
          if (st_ret_busy[e]) exp_child_ret_busy[d] = 1'b1;
        end
      end
      exp_depth_off[d]   = (d < 16) ? st_deep_hold[tb_parent(d)] : 1'b0;
      exp_promote_now[d] = (d < 16) ? st_flush_hold[tb_parent(d)] : 1'b0;
      exp_parent_run[d]  = (tb_parent(d) == NONE) ? 1'b1 : st_run[tb_parent(d)];
      exp_parent_lost[d] = (d < 16) ? st_lost[tb_parent(d)] : 1'b0;

      all_gated = 1'b1;
      all_off   = 1'b1;
      has_child = 1'b0;
      for (int e = 0; e < N_DOM; e++) begin
        if (tb_parent(e) == d) begin
          has_child = 1'b1;
          if (!st_gated[e]) all_gated = 1'b0;
          if (!tb_dark(e)) all_off = 1'b0;
        end
      end
      exp_iso_ok[d]   = all_off;
      exp_entry_ok[d] = (tb_kind(d) == 1) ? all_gated : all_off;
      if (!has_child) exp_entry_ok[d] = 1'b1;

      if (tb_parent(d) == NONE) begin
        exp_parent_pg[d]      = 1'b1;
        exp_parent_clk[d]     = 1'b1;
        exp_parent_iso_off[d] = 1'b1;
      end else begin
        exp_parent_pg[d]      = st_pwr_good[tb_parent(d)];
        exp_parent_clk[d]     = st_clk_on[tb_parent(d)];
        exp_parent_iso_off[d] = !st_iso[tb_parent(d)];
      end
    end
    for (int i = 0; i < N_CORE; i++) begin
      exp_core_promote[i] = st_promote[16+i/4];
      exp_promote_deep[i] = st_deep[16+i/4];
    end
  endtask

  task automatic tree_compare(input string tag);
    logic [N_TREE_OUT-1:0] expect_all;
    logic [N_TREE_OUT-1:0] seen_all;
    tree_model();
    expect_all = {
      exp_parent_lost[N_CORE-1:0],
      exp_child_ret_busy,
      exp_child_ret_fail,
      exp_parent_run,
      exp_promote_now,
      exp_promote_deep,
      exp_depth_off,
      exp_ret_ok,
      exp_core_promote,
      exp_parent_iso_off,
      exp_parent_clk,
      exp_parent_pg,
      exp_iso_ok,
      exp_entry_ok,
      exp_wake
    };
    seen_all = {
      parent_lost[N_CORE-1:0],
      child_ret_busy,
      child_ret_fail,
      parent_run,
      promote_now,
      promote_deep,
      depth_off,
      ret_ok,
      core_promote,
      parent_iso_off,
      parent_clk,
      parent_pg,
      iso_ok,
      entry_ok,
      wake
    };
    // Only a core has a parent that can be lost
    if (parent_lost[N_DOM-1:N_CORE] !== '0)
      note_fail($sformatf("tree %s: parent_lost %h", tag, parent_lost));
    seen_zero = seen_zero | ~expect_all;
    seen_one = seen_one | expect_all;
    if (seen_all === expect_all) begin
      passed = passed + 1;
    end else begin
      note_fail($sformatf(
                {
                  "tree %s: sw_on=%h idle=%h irq=%h timer=%h dev=%h ext=%b off=%h ",
                  "gated=%h pg=%h clk=%h iso=%h awake=%h promote=%h"
                },
                tag,
                sw_on,
                core_idle,
                core_irq,
                timer_fire,
                dev_wake,
                ext_wake,
                st_off,
                st_gated,
                st_pwr_good,
                st_clk_on,
                st_iso,
                st_awake,
                st_promote
                ));
      if (failed <= MAX_REPORT) begin
        $display("  wake     expected %h seen %h", exp_wake, wake);
        $display("  entry_ok expected %h seen %h", exp_entry_ok, entry_ok);
        $display("  iso_ok   expected %h seen %h", exp_iso_ok, iso_ok);
        $display("  pg/clk/iso expected %h/%h/%h seen %h/%h/%h", exp_parent_pg, exp_parent_clk,
                 exp_parent_iso_off, parent_pg, parent_clk, parent_iso_off);
        $display("  promote  expected %h seen %h", exp_core_promote, core_promote);
        $display("  down=%h ret=%h busy=%h committed=%h fail=%h deep=%h hold=%h flush=%h run=%h lost=%h",
                 st_down, st_ret, st_ret_busy, st_committed, st_ret_fail, st_deep, st_deep_hold,
                 st_flush_hold, st_run, st_lost);
        $display("  ret_ok %h/%h depth_off %h/%h deep %h/%h now %h/%h run %h/%h fail %h/%h busy %h/%h",
                 exp_ret_ok, ret_ok, exp_depth_off, depth_off, exp_promote_deep, promote_deep,
                 exp_promote_now, promote_now, exp_parent_run, parent_run, exp_child_ret_fail,
                 child_ret_fail, exp_child_ret_busy, child_ret_busy);
      end
    end
  endtask

  task automatic clear_tree_inputs();
    sw_on       = '0;
    core_idle   = '1;
    core_irq    = '0;
    timer_fire  = '0;
    dev_wake    = '0;
    ext_wake    = 1'b0;
    st_off      = '0;
    st_gated    = '0;
    st_pwr_good = '0;
    st_clk_on   = '0;
    st_iso      = '0;
    st_awake    = '0;
    st_promote  = '0;
    clear_ret_inputs();
  endtask

  // Retention disabled: down equals off and every other retention input is 0
  task automatic clear_ret_inputs();
    ret_on        = 1'b0;
    st_down_set   = '0;
    st_ret        = '0;
    st_ret_busy   = '0;
    st_committed  = '0;
    st_ret_fail   = '0;
    st_deep       = '0;
    st_deep_hold  = '0;
    st_flush_hold = '0;
    st_run        = '0;
    st_lost       = '0;
  endtask

  // Random vector, each bit set with probability num/1024
  function automatic logic [31:0] sparse(input int width, input int num);
    logic [31:0] v;
    v = '0;
    for (int b = 0; b < width; b++) v[b] = chance(num);
    return v;
  endfunction

  task automatic tree_random(input int vectors);
    int               mode;
    logic [N_DOM-1:0] iso_prev;
    logic [N_DOM-1:0] iso_ok_prev;
    for (int v = 0; v < vectors; v++) begin
      @(negedge clk);
      iso_prev    = st_iso;
      iso_ok_prev = iso_ok;
      mode        = range(0, 3);
      clear_tree_inputs();
      if (mode == 0) begin
        // One wake source alone
        case (range(
            0, 6
        ))
          0: sw_on[range(0, N_DOM-1)] = 1'b1;
          1: core_irq[range(0, N_CORE-1)] = 1'b1;
          2: timer_fire[range(0, N_CORE-1)] = 1'b1;
          3: dev_wake[range(0, N_DEV-1)] = 1'b1;
          4: ext_wake = 1'b1;
          default: begin
            core_idle[range(0, N_CORE-1)] = 1'b0;
            st_awake = N_DOM'(sparse(N_DOM, 512));
          end
        endcase
      end else if (mode == 1) begin
        sw_on      = N_DOM'(sparse(N_DOM, 16));
        core_irq   = N_CORE'(sparse(N_CORE, 16));
        timer_fire = N_CORE'(sparse(N_CORE, 16));
        dev_wake   = N_DEV'(sparse(N_DEV, 64));
        ext_wake   = chance(64);
        core_idle  = ~N_CORE'(sparse(N_CORE, 64));
        st_awake   = N_DOM'(sparse(N_DOM, 512));
      end
      // Status with high and low densities so that every child set fills
      st_off      = N_DOM'(sparse(N_DOM, (mode >= 2) ? 960 : 512));
      st_gated    = N_DOM'(sparse(N_DOM, (mode == 3) ? 960 : 512)) | st_off;
      st_pwr_good = N_DOM'(sparse(N_DOM, 512));
      st_clk_on   = N_DOM'(sparse(N_DOM, 512));
      st_promote  = N_DOM'(sparse(N_DOM, 256));
      // Retention status in half of the vectors. A retained domain is not
      // off, and a lost one is off.
      if (chance(512)) begin
        ret_on        = 1'b1;
        st_down_set   = st_off | N_DOM'(sparse(N_DOM, 400));
        st_ret        = N_DOM'(sparse(N_DOM, 300)) & ~st_off;
        // No L2 is retained under an LLC that is off
        if (st_off[20]) st_ret[19:16] = 4'h0;
        st_ret_busy   = N_DOM'(sparse(N_DOM, 400));
        st_committed  = st_down_set | N_DOM'(sparse(N_DOM, 200));
        st_ret_fail   = N_DOM'(sparse(N_DOM, 200));
        st_deep       = N_DOM'(sparse(N_DOM, 512));
        st_deep_hold  = N_DOM'(sparse(N_DOM, 300));
        st_flush_hold = N_DOM'(sparse(N_DOM, 300));
        st_run        = N_DOM'(sparse(N_DOM, 512));
        st_lost       = N_DOM'(sparse(N_DOM, (mode == 0) ? 40 : 100)) & st_off;
      end
      // Switch acknowledges, unused segments included, so faulted children
      // with a switch still on appear among the off ones
      for (int d = 0; d < N_DOM; d++) ack_bits[d*N_SEG+:N_SEG] = N_SEG'(sparse(N_SEG, 160));
      // Isolation rises only where the unit allowed it in the cycle before,
      // as a sequencer does
      st_iso = N_DOM'(sparse(N_DOM, 512)) & (iso_prev | iso_ok_prev);
      #1;
      tree_compare("random");
    end
  endtask

  // Each wake source alone reaches exactly its domain and every ancestor
  task automatic tree_directed();
    logic [N_DOM-1:0] chain;
    for (int d = 0; d < N_DOM; d++) begin
      @(negedge clk);
      clear_tree_inputs();
      sw_on[d] = 1'b1;
      #1;
      chain = '0;
      for (int a = d; a != NONE; a = tb_parent(a)) chain[a] = 1'b1;
      check(wake === chain, $sformatf(
            "sw_on of domain %0d: wake expected %h seen %h", d, chain, wake));
      tree_compare("sw_on alone");
    end

    // A core out of WFI holds its ancestors awake only while awake
    @(negedge clk);
    clear_tree_inputs();
    core_idle[9] = 1'b0;
    #1;
    check(wake === '0, $sformatf("core 9 not idle but asleep: wake expected 0 seen %h", wake));
    st_awake[9] = 1'b1;
    #1;
    chain = '0;
    chain[9] = 1'b1;
    chain[18] = 1'b1;
    chain[20] = 1'b1;
    chain[21] = 1'b1;
    check(wake === chain, $sformatf("core 9 awake: wake expected %h seen %h", chain, wake));

    // External wake reaches core 0 and the package
    @(negedge clk);
    clear_tree_inputs();
    ext_wake = 1'b1;
    #1;
    chain = '0;
    chain[0] = 1'b1;
    chain[16] = 1'b1;
    chain[20] = 1'b1;
    chain[21] = 1'b1;
    check(wake === chain, $sformatf("external wake: expected %h seen %h", chain, wake));

    // GPU slice 1 wake reaches GPU common and the fabric only
    @(negedge clk);
    clear_tree_inputs();
    dev_wake[2] = 1'b1;
    #1;
    chain = '0;
    chain[24] = 1'b1;
    chain[22] = 1'b1;
    chain[21] = 1'b1;
    check(wake === chain, $sformatf("GPU slice 1 wake: expected %h seen %h", chain, wake));

    // L2 entry waits for all four cores to gate, isolation for all off
    @(negedge clk);
    clear_tree_inputs();
    st_gated[11:8] = 4'b0111;
    st_off[11:8]   = 4'b0011;
    #1;
    check(!entry_ok[18] && !iso_ok[18],
          "L2 2 with core 11 running: entry_ok and iso_ok must be low");
    st_gated[11] = 1'b1;
    #1;
    check(entry_ok[18] && !iso_ok[18],
          "L2 2 with all cores gated, two on: entry_ok high and iso_ok low expected");
    st_off[11:8] = 4'b1111;
    #1;
    check(entry_ok[18] && iso_ok[18], "L2 2 with all cores off: entry_ok and iso_ok high expected");
    tree_compare("L2 2 entry");

    // Faulted core with a switch acknowledge still high keeps its L2 powered
    @(negedge clk);
    clear_tree_inputs();
    st_gated[7:4] = 4'hF;
    st_off[7:4] = 4'hF;
    ack_bits[5*N_SEG+1] = 1'b1;
    #1;
    check(entry_ok[17] && !iso_ok[17],
          "L2 1 with core 5 faulted and its segment 1 on: entry_ok high, iso_ok low expected");
    tree_compare("faulted core");
    ack_bits[5*N_SEG+1] = 1'b0;
    ack_bits[5*N_SEG+3] = 1'b1;
    #1;
    check(entry_ok[17] && iso_ok[17],
          "L2 1 with an unused core segment acknowledge high: iso_ok high expected");
    tree_compare("unused acknowledge");
    ack_bits = '0;

    // Faulted L2 and GPU slice with a switch still on block the entry of their parents
    st_off[19:16] = 4'hF;
    st_off[26:20] = 7'h7F;
    ack_bits[18*N_SEG+3] = 1'b1;
    ack_bits[24*N_SEG+0] = 1'b1;
    #1;
    check(!entry_ok[20] && !iso_ok[20],
          "LLC with L2 2 faulted and a switch on: entry_ok and iso_ok low expected");
    check(!entry_ok[22] && !iso_ok[22],
          "GPU common with slice 1 faulted and a switch on: entry_ok and iso_ok low expected");
    check(entry_ok[21] && iso_ok[21],
          "fabric with its children off and dark: entry_ok and iso_ok high expected");
    tree_compare("faulted L2 and slice");
    ack_bits[18*N_SEG+3] = 1'b0;
    ack_bits[24*N_SEG+0] = 1'b0;
    #1;
    check(entry_ok[20] && iso_ok[20] && entry_ok[22] && iso_ok[22],
          "LLC and GPU common once the switches read off: entry_ok and iso_ok high expected");
    tree_compare("switches off");
    ack_bits = '0;
  endtask

  // Retention rules, each case with its expected values from the tree table
  task automatic tree_directed_ret();
    logic [N_DOM-1:0] chain;

    // Cores of cluster 2 retained: dark for the L2, which may then retain
    @(negedge clk);
    clear_tree_inputs();
    ret_on             = 1'b1;
    st_gated[11:8]     = 4'hF;
    st_down_set[11:8]  = 4'hF;
    st_committed[11:8] = 4'b0111;
    #1;
    check(entry_ok[18] && iso_ok[18] && !ret_ok[18],
          "L2 2 with cores retained, core 11 not committed: entry and iso high, ret_ok low");
    tree_compare("cores retained");
    st_committed[11] = 1'b1;
    ack_bits[10*N_SEG+1] = 1'b1;
    #1;
    check(ret_ok[18] && !iso_ok[18],
          "L2 2 with cores committed, core 10 switch on: ret_ok high and iso_ok low expected");
    tree_compare("retained core switch on");
    ack_bits = '0;
    en_bits[9*N_SEG] = 1'b1;
    #1;
    check(!iso_ok[18], "L2 2 with core 9 down, its enable high and acknowledge low: iso_ok low");
    tree_compare("down core enable on");
    en_bits = '0;
    #1;
    check(iso_ok[18] && ret_ok[18] && ret_ok[17] == 1'b0,
          "L2 2 with cores retained and dark: iso_ok and ret_ok high, L2 1 ret_ok low");
    check(ret_ok[11:0] == 12'hFFF, "cores have no children: ret_ok high expected");

    // A retained L2 keeps the LLC and so the fabric on
    st_off[19:16]      = 4'b1011;
    st_down_set[19:16] = 4'hF;
    st_ret[18]         = 1'b1;
    st_off[26:22]      = 5'h1F;
    #1;
    check(!iso_ok[20] && !entry_ok[20], "LLC with L2 2 retained: entry_ok and iso_ok low expected");
    tree_compare("L2 retained");
    st_off[18] = 1'b1;
    st_ret[18] = 1'b0;
    #1;
    check(iso_ok[20] && entry_ok[20], "LLC with every L2 off: entry_ok and iso_ok high expected");
    tree_compare("L2 off");

    // Child failure and busy status reach only the core's own L2
    @(negedge clk);
    clear_tree_inputs();
    ret_on          = 1'b1;
    st_ret_fail[5]  = 1'b1;
    st_ret_busy[12] = 1'b1;
    #1;
    chain     = '0;
    chain[17] = 1'b1;
    check(child_ret_fail === chain, $sformatf(
          "core 5 failed: child_ret_fail expected %h seen %h", chain, child_ret_fail));
    chain     = '0;
    chain[19] = 1'b1;
    check(child_ret_busy === chain, $sformatf(
          "core 12 busy: child_ret_busy expected %h seen %h", chain, child_ret_busy));
    tree_compare("child status");

    // Parent depth, flush hold and deep bit reach the four cores only
    @(negedge clk);
    clear_tree_inputs();
    ret_on            = 1'b1;
    st_deep_hold[17]  = 1'b1;
    st_flush_hold[19] = 1'b1;
    st_deep[16]       = 1'b1;
    st_deep_hold[20]  = 1'b1;
    st_flush_hold[20] = 1'b1;
    #1;
    check(depth_off === N_DOM'(16'h00F0), $sformatf(
          "L2 1 deep hold: depth_off expected 00000f0 seen %h", depth_off));
    check(promote_now === N_DOM'(16'hF000), $sformatf(
          "L2 3 flush hold: promote_now expected 000f000 seen %h", promote_now));
    check(promote_deep === 16'h000F, $sformatf(
          "L2 0 deep: promote_deep expected 000f seen %h", promote_deep));
    check(wake === '0, $sformatf("promotion status raised a wake: %h", wake));
    tree_compare("parent depth");

    // Parent in RUN
    @(negedge clk);
    clear_tree_inputs();
    ret_on     = 1'b1;
    st_run[20] = 1'b1;
    st_run[18] = 1'b1;
    #1;
    chain            = '0;
    chain[19:16]     = 4'hF;
    chain[11:8]      = 4'hF;
    chain[DOM_FABRIC] = 1'b1;
    check(parent_run === chain, $sformatf(
          "LLC and L2 2 running: parent_run expected %h seen %h", chain, parent_run));
    tree_compare("parent run");

    // Lost L2: no wake reaches it, its cores or, through them, any ancestor
    @(negedge clk);
    clear_tree_inputs();
    ret_on       = 1'b1;
    st_off[17]   = 1'b1;
    st_lost[17]  = 1'b1;
    core_irq[5]  = 1'b1;
    timer_fire[6] = 1'b1;
    sw_on[17]    = 1'b1;
    #1;
    check(wake === '0, $sformatf("wakes under lost L2 1: expected none seen %h", wake));
    check(parent_lost === N_DOM'(16'h00F0),
          $sformatf("cores 4 to 7 see lost L2 1: parent_lost expected 00f0 seen %h", parent_lost));
    tree_compare("lost L2");
    core_irq[0] = 1'b1;
    #1;
    chain     = '0;
    chain[0]  = 1'b1;
    chain[16] = 1'b1;
    chain[20] = 1'b1;
    chain[21] = 1'b1;
    check(wake === chain, $sformatf(
          "core 0 wake beside lost L2 1: expected %h seen %h", chain, wake));

    // Lost core: its own wake is dropped, its neighbours still wake the L2
    @(negedge clk);
    clear_tree_inputs();
    ret_on      = 1'b1;
    st_off[3]   = 1'b1;
    st_lost[3]  = 1'b1;
    core_irq[3] = 1'b1;
    #1;
    check(wake === '0, $sformatf("lost core 3 wake: expected none seen %h", wake));
    core_irq[2] = 1'b1;
    #1;
    chain     = '0;
    chain[2]  = 1'b1;
    chain[16] = 1'b1;
    chain[20] = 1'b1;
    chain[21] = 1'b1;
    check(wake === chain, $sformatf("core 2 wake beside lost core 3: expected %h seen %h", chain,
                                    wake));
    tree_compare("lost core");

    // Retention off: a core that is down but reported off only then is dark
    @(negedge clk);
    clear_tree_inputs();
    st_gated[15:12] = 4'hF;
    st_off[15:12]   = 4'b0111;
    #1;
    check(!iso_ok[19], "L2 3 with retention off and core 15 on: iso_ok low expected");
    ret_on             = 1'b1;
    st_down_set[15:12] = 4'hF;
    #1;
    check(iso_ok[19], "L2 3 with core 15 retained: iso_ok high expected");
    tree_compare("down against off");
  endtask

  task automatic tree_coverage();
    logic [N_TREE_OUT-1:0] constant_bits;
    // Outputs fixed by the tree: entry and iso of childless domains, parent of the fabric
    constant_bits = '0;
    for (int d = 0; d < N_DOM; d++) begin
      logic has_child;
      has_child = 1'b0;
      for (int e = 0; e < N_DOM; e++) if (tb_parent(e) == d) has_child = 1'b1;
      if (!has_child) begin
        constant_bits[N_DOM+d]   = 1'b1;
        constant_bits[2*N_DOM+d] = 1'b1;
      end
      if (tb_parent(d) == NONE) begin
        constant_bits[3*N_DOM+d] = 1'b1;
        constant_bits[4*N_DOM+d] = 1'b1;
        constant_bits[5*N_DOM+d] = 1'b1;
        constant_bits[9*N_DOM+2*N_CORE+d] = 1'b1;
      end
      // Retention outputs fixed by the tree: child rules of childless
      // domains, parent rules of domains other than cores
      if (!has_child) begin
        constant_bits[6*N_DOM+N_CORE+d]    = 1'b1;
        constant_bits[10*N_DOM+2*N_CORE+d] = 1'b1;
        constant_bits[11*N_DOM+2*N_CORE+d] = 1'b1;
      end
      if (d >= N_CORE) begin
        constant_bits[7*N_DOM+N_CORE+d]   = 1'b1;
        constant_bits[8*N_DOM+2*N_CORE+d] = 1'b1;
      end
    end
    check(((seen_zero & seen_one) | constant_bits) === '1, $sformatf(
          "tree outputs not covered at both values: %h", ~((seen_zero & seen_one) | constant_bits)
          ));
  endtask

  // ===========================================================================
  // Switch and sequencer model for the arbiter tests
  // ===========================================================================
  localparam int S_OFF = 0;
  localparam int S_UP = 1;
  localparam int S_WAIT = 2;
  localparam int S_ON = 3;
  localparam int S_DOWN = 4;
  localparam int S_HOLD = 5;
  localparam int N_SLOT = N_DOM * N_SEG;

  // Traffic knobs
  logic             arb_on;
  int               wake_rate;
  logic [N_DOM-1:0] wake_allow;
  int               ack_min;
  int               ack_max;
  int               off_max;
  int               on_min;
  int               on_max;
  int               stuck_slot;
  int               timeout;
  int               hold_time;
  int               retry_gap;
  logic             budget_wander;
  logic             cost_wander;
  logic             indep_check;

  // Per-domain and per-segment state
  int               dstate        [ N_DOM];
  int               granted       [ N_DOM];
  int               dtimer        [ N_DOM];
  int               age           [N_SLOT];
  int               delay         [N_SLOT];
  int               off_age       [N_SLOT];
  int               off_delay     [N_SLOT];
  int               wait_cycles   [ N_DOM];
  int               grant_count;
  int               grant_cycle   [    64];
  int               grant_log_n;
  int               timeouts_seen;
  int               takeovers;

  function automatic int slot(input int d, input int s);
    return d * N_SEG + s;
  endfunction

  // Called between clock edges only, so the cycle process sees it at one edge
  task automatic domain_force_wake(input int d);
    dstate[d]  = S_UP;
    granted[d] = 0;
  endtask

  // ===========================================================================
  // Reference model of the arbiter
  // ===========================================================================
  int                m_charged     [N_KIND];
  int                m_cost        [N_KIND];
  int                m_flight      [N_KIND];
  int                m_inflight;
  int                m_headroom;
  int                m_last_grant;
  int                m_release_ptr;
  int                m_expect;
  logic [ N_DOM-1:0] grant_prev;
  logic [COST_W-1:0] budget_d1;
  logic [COST_W-1:0] budget_d2;

  task automatic model_reset();
    for (int k = 0; k < N_KIND; k++) begin
      m_charged[k] = 0;
      m_cost[k]    = int'(cost[k]);
    end
    m_inflight    = 0;
    m_headroom    = 0;
    m_last_grant  = NONE;
    m_release_ptr = N_KIND - 1;
  endtask

  function automatic logic model_idle();
    for (int k = 0; k < N_KIND; k++) if (m_charged[k] != 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int model_pick();
    int d;
    for (int step = 1; step <= N_DOM; step++) begin
      d = (m_last_grant + step + N_DOM) % N_DOM;
      if (seg_req[d] && (model_idle() || m_headroom >= m_cost[tb_kind(d)])) return d;
    end
    return NONE;
  endfunction

  task automatic model_step(input int pick);
    int   release_kind;
    int   k;
    int   base;
    logic charge;

    // Segments in flight this cycle, the last cycle's grant included
    for (k = 0; k < N_KIND; k++) m_flight[k] = 0;
    for (int d = 0; d < N_DOM; d++) begin
      for (int s = 0; s < tb_segs(d); s++) begin
        if (en_bits[slot(d, s)] && !ack_bits[slot(d, s)])
          m_flight[tb_kind(d)] = m_flight[tb_kind(d)] + 1;
      end
    end

    release_kind = NONE;
    for (int step = 1; step <= N_KIND && release_kind == NONE; step++) begin
      k = (m_release_ptr + step) % N_KIND;
      if (m_charged[k] > m_flight[k]) release_kind = k;
    end

    // A grant of a kind that waits for its release turn takes over a charge
    charge = pick != NONE;
    if (pick != NONE) begin
      k = tb_kind(pick);
      if (m_charged[k] > m_flight[k] && release_kind != k) begin
        charge    = 1'b0;
        takeovers = takeovers + 1;
      end
    end

    base = m_inflight;
    if (release_kind != NONE) base = base - m_cost[release_kind];
    if (base < 0) note_fail($sformatf("model: charged cost %0d below 0", base));

    m_inflight = base + (charge ? m_cost[tb_kind(pick)] : 0);
    if (m_inflight > 255) note_fail($sformatf("model: charged cost %0d above 255", m_inflight));

    // Costs are taken only by kinds with nothing charged and no grant
    for (k = 0; k < N_KIND; k++) begin
      if (m_charged[k] == 0 && !(pick != NONE && tb_kind(pick) == k)) m_cost[k] = int'(cost[k]);
    end
    m_headroom = int'(budget) - m_inflight;

    if (release_kind != NONE) begin
      m_charged[release_kind] = m_charged[release_kind] - 1;
      m_release_ptr = release_kind;
    end
    if (charge) m_charged[tb_kind(pick)] = m_charged[tb_kind(pick)] + 1;
    if (pick != NONE) m_last_grant = pick;
    for (k = 0; k < N_KIND; k++) begin
      if (m_charged[k] > kind_total(k)) begin
        note_fail($sformatf(
                  "model: %0d kind-%0d segments charged, %0d exist", m_charged[k], k, kind_total(k)
                  ));
      end
    end
  endtask

  // In-flight cost and count from the switch model alone
  task automatic flight_check();
    int total_cost;
    int total_count;
    total_cost  = 0;
    total_count = 0;
    for (int d = 0; d < N_DOM; d++) begin
      for (int s = 0; s < tb_segs(d); s++) begin
        if (en_bits[slot(d, s)] && !ack_bits[slot(d, s)]) begin
          total_cost  = total_cost + int'(cost[tb_kind(d)]);
          total_count = total_count + 1;
        end
      end
    end
    check(total_cost <= int'(budget_d2) || total_count <= 1, $sformatf(
          "over budget after a grant: %0d units in %0d segments, budget %0d",
          total_cost,
          total_count,
          budget_d2
          ));
  endtask

  // ===========================================================================
  // Cycle process: compare, then advance the model and the switches
  // ===========================================================================
  always @(posedge clk) begin : cycle_process
    logic              all_acked;
    logic              all_low;
    logic              rising;
    logic [ N_DOM-1:0] expired;
    logic [N_SLOT-1:0] unacked;
    int                next;
    int                x;
    if (arb_on) begin
      if (!rst_n) begin
        model_reset();
        for (int d = 0; d < N_DOM; d++) begin
          dstate[d]  = S_OFF;
          granted[d] = 0;
        end
        en_bits    <= '0;
        seg_req    <= '0;
        grant_prev <= '0;
      end else begin
        // Grant against the model
        m_expect = model_pick();
        if ((m_expect == NONE && grant == '0)
            || (m_expect != NONE && grant == (N_DOM'(1) << m_expect))) begin
          passed = passed + 1;
        end else begin
          note_fail($sformatf(
                    {
                      "grant: req=%h budget=%0d cost=%0d/%0d/%0d/%0d headroom=%0d ",
                      "charged=%0d/%0d/%0d/%0d expected domain %0d, seen %h"
                    },
                    seg_req,
                    budget,
                    cost[0],
                    cost[1],
                    cost[2],
                    cost[3],
                    m_headroom,
                    m_charged[0],
                    m_charged[1],
                    m_charged[2],
                    m_charged[3],
                    m_expect,
                    grant
                    ));
        end
        if (indep_check && grant_prev != '0) flight_check();

        if (grant != '0) begin
          grant_count = grant_count + 1;
          if (grant_log_n < 64) begin
            grant_cycle[grant_log_n] = cycle;
            grant_log_n = grant_log_n + 1;
          end
        end

        model_step(m_expect);
        grant_prev <= grant;

        // Switch model, a grant raising the lowest enable that is low
        expired = '0;
        unacked = '0;
        for (int d = 0; d < N_DOM; d++) begin
          next = NONE;
          for (int s = tb_segs(d) - 1; s >= 0; s--) if (!en_bits[slot(d, s)]) next = s;
          for (int s = 0; s < tb_segs(d); s++) begin
            x = slot(d, s);
            if (grant[d] && s == next) begin
              en_bits[slot(d, s)] <= 1'b1;
              age[x]   = 0;
              delay[x] = range(ack_min, ack_max);
              if (delay[x] == 0 && x != stuck_slot) ack_bits[slot(d, s)] <= 1'b1;
            end else if (en_bits[slot(d, s)]) begin
              age[x] = age[x] + 1;
              rising = age[x] == delay[x] && x != stuck_slot;
              if (rising) ack_bits[slot(d, s)] <= 1'b1;
              if (!ack_bits[slot(d, s)] && timeout > 0 && age[x] >= timeout) begin
                if (retry_gap < 0) begin
                  en_bits[slot(d, s)] <= 1'b0;
                  dstate[d] = S_HOLD;
                  dtimer[d] = hold_time;
                  timeouts_seen = timeouts_seen + 1;
                end else if (!grant[d] && !rising) begin
                  expired[d] = 1'b1;
                end
              end
              if (!ack_bits[slot(d, s)] && !rising) unacked[x] = 1'b1;
              off_age[x]   = 0;
              off_delay[x] = range(0, off_max);
            end else if (ack_bits[slot(d, s)]) begin
              if (off_age[x] >= off_delay[x]) ack_bits[slot(d, s)] <= 1'b0;
              off_age[x] = off_age[x] + 1;
            end
          end
          if (grant[d]) begin
            granted[d] = granted[d] + 1;
            if (granted[d] == tb_segs(d)) dstate[d] = S_WAIT;
          end

          // Switch-on timeout with a quick retry: unacknowledged enables drop
          // together and the domain requests them again after retry_gap cycles
          if (expired[d]) begin
            for (int s = 0; s < tb_segs(d); s++) begin
              if (unacked[slot(d, s)]) begin
                en_bits[slot(d, s)] <= 1'b0;
                granted[d] = granted[d] - 1;
              end
            end
            dstate[d] = (retry_gap == 0) ? S_UP : S_HOLD;
            dtimer[d] = retry_gap;
            timeouts_seen = timeouts_seen + 1;
          end
        end

        // Sequencer model
        for (int d = 0; d < N_DOM; d++) begin
          all_acked = 1'b1;
          all_low   = 1'b1;
          for (int s = 0; s < tb_segs(d); s++) begin
            if (!ack_bits[slot(d, s)] || !en_bits[slot(d, s)]) all_acked = 1'b0;
            if (ack_bits[slot(d, s)] || en_bits[slot(d, s)]) all_low = 1'b0;
          end
          if (dstate[d] == S_UP || dstate[d] == S_WAIT) wait_cycles[d] = wait_cycles[d] + 1;
          else wait_cycles[d] = 0;
          if (wait_cycles[d] > 20000) begin
            note_fail($sformatf("domain %0d never switched on", d));
            wait_cycles[d] = 0;
          end
          case (dstate[d])
            S_WAIT: begin
              if (all_acked) begin
                dstate[d] = S_ON;
                dtimer[d] = range(on_min, on_max);
              end
            end
            S_ON: begin
              if (dtimer[d] == 0) begin
                dstate[d] = S_DOWN;
                for (int s = 0; s < N_SEG; s++) en_bits[slot(d, s)] <= 1'b0;
              end else dtimer[d] = dtimer[d] - 1;
            end
            S_HOLD: begin
              if (retry_gap >= 0) begin
                if (dtimer[d] == 0) dstate[d] = S_UP;
                else dtimer[d] = dtimer[d] - 1;
              end else if (dtimer[d] == 0) begin
                dstate[d] = S_DOWN;
                for (int s = 0; s < N_SEG; s++) en_bits[slot(d, s)] <= 1'b0;
                if (stuck_slot / N_SEG == d) stuck_slot = NONE;
              end else dtimer[d] = dtimer[d] - 1;
            end
            S_DOWN: begin
              if (all_low) dstate[d] = S_OFF;
            end
            S_OFF: begin
              if (all_low && wake_allow[d] && chance(wake_rate)) domain_force_wake(d);
            end
            default: ;
          endcase
        end
        for (int d = 0; d < N_DOM; d++) seg_req[d] <= dstate[d] == S_UP;

        // Configuration that moves under traffic
        if (budget_wander && chance(8)) budget_cmd = COST_W'(range(0, 80));
        if (cost_wander && chance(4)) cost_cmd[range(0, N_KIND-1)] = COST_W'(range(0, 40));
      end
      budget_d1 <= budget;
      budget_d2 <= budget_d1;
    end
    budget <= budget_cmd;
    cost   <= cost_cmd;
  end

  // ===========================================================================
  // Arbiter test helpers
  // ===========================================================================
  task automatic arb_reset(input int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic traffic_defaults();
    wake_rate     = 0;
    wake_allow    = '1;
    ack_min       = 1;
    ack_max       = 8;
    off_max       = 4;
    on_min        = 5;
    on_max        = 60;
    stuck_slot    = NONE;
    timeout       = 0;
    hold_time     = 20;
    retry_gap     = -1;
    budget_wander = 1'b0;
    cost_wander   = 1'b0;
    indep_check   = 1'b1;
  endtask

  // Let every domain switch off and the arbiter drain
  task automatic drain();
    logic busy;
    wake_rate = 0;
    on_min    = 0;
    on_max    = 0;
    for (int n = 0; n < 20000; n++) begin
      @(negedge clk);
      busy = 1'b0;
      for (int d = 0; d < N_DOM; d++) if (dstate[d] != S_OFF) busy = 1'b1;
      if (seg_en != '0 || seg_ack != '0) busy = 1'b1;
      if (!busy) break;
    end
    repeat (100) @(posedge clk);
    @(negedge clk);
    check(seg_en == '0 && seg_ack == '0, "traffic did not drain");
  endtask

  // No charge may remain: with a zero budget only the idle rule can grant
  task automatic leak_check(input int d);
    int start;
    drain();
    budget_cmd = '0;
    cost_cmd   = {N_KIND{8'hff}};
    repeat (3) @(posedge clk);
    @(negedge clk);
    start = grant_count;
    wake_allow = '0;
    domain_force_wake(d);
    repeat (2) @(negedge clk);
    check(grant_count == start + 1, $sformatf("domain %0d not granted from idle: charge leaked", d
          ));
    drain();
  endtask

  // ===========================================================================
  // Simultaneous wake of all 16 cores against the bound
  // ===========================================================================
  // With ack_low below ack_delay the delays vary and the formula is a bound
  task automatic wake_bound(input int core_cost, input int budget_units, input int ack_low,
                            input int ack_delay);
    int n;
    int loop;
    int t0;
    int expect_cycle;
    int bad;
    traffic_defaults();
    ack_min    = ack_low;
    ack_max    = ack_delay;
    on_min     = 5000;
    on_max     = 5000;
    wake_allow = '0;
    budget_cmd = COST_W'(budget_units);
    cost_cmd   = {COST_W'(8), COST_W'(8), COST_W'(8), COST_W'(core_cost)};
    arb_reset(3);
    repeat (4) @(posedge clk);
    @(negedge clk);
    grant_log_n = 0;
    for (int i = 0; i < N_CORE; i++) domain_force_wake(i);
    // Requests read high from the next cycle
    @(negedge clk);
    t0 = cycle;
    repeat (2000) @(negedge clk);

    loop = ack_delay + 2;
    if (core_cost == 0) n = 1000;
    else if (core_cost > budget_units) n = 1;
    else n = budget_units / core_cost;
    bad = 0;
    if (grant_log_n != 2 * N_CORE) begin
      note_fail($sformatf(
                "wake bound c=%0d B=%0d D=%0d: %0d grants, expected 32",
                core_cost,
                budget_units,
                ack_delay,
                grant_log_n
                ));
    end else begin
      for (int i = 0; i < 2 * N_CORE; i++) begin
        expect_cycle = t0 + i + (i / n) * ((loop > n) ? loop - n : 0);
        if (grant_cycle[i] > expect_cycle || (ack_low == ack_delay && grant_cycle[i] != expect_cycle))
        begin
          bad = bad + 1;
          if (bad == 1) begin
            note_fail($sformatf(
                      "wake bound c=%0d B=%0d D=%0d: grant %0d at t0+%0d, expected t0+%0d",
                      core_cost,
                      budget_units,
                      ack_delay,
                      i,
                      grant_cycle[i] - t0,
                      expect_cycle - t0
                      ));
          end
        end
      end
      if (bad == 0) begin
        passed = passed + 1;
        $display("wake bound c=%0d B=%0d D=%0d..%0d: last grant t0+%0d, bound t0+%0d", core_cost,
                 budget_units, ack_low, ack_delay, grant_cycle[2*N_CORE-1] - t0, expect_cycle - t0);
      end
    end
    for (int i = 0; i < N_CORE; i++) begin
      check(dstate[i] == S_ON, $sformatf("wake bound: core %0d not on", i));
    end
    drain();
  endtask

  // ===========================================================================
  // Stuck segment: the timeout must release its cost (DR2)
  // ===========================================================================
  task automatic stuck_segment();
    int on_count;
    traffic_defaults();
    ack_min    = 2;
    ack_max    = 6;
    on_min     = 5000;
    on_max     = 5000;
    timeout    = 40;
    hold_time  = 200;
    wake_allow = '0;
    budget_cmd = 8'd8;
    cost_cmd   = {8'd8, 8'd8, 8'd8, 8'd8};
    arb_reset(3);
    repeat (4) @(posedge clk);
    @(negedge clk);
    stuck_slot    = slot(5, 1);
    timeouts_seen = 0;
    for (int i = 0; i < N_CORE; i++) domain_force_wake(i);
    repeat (1500) @(negedge clk);
    on_count = 0;
    for (int i = 0; i < N_CORE; i++) if (dstate[i] == S_ON) on_count = on_count + 1;
    check(on_count == N_CORE - 1 && timeouts_seen == 1, $sformatf(
          "stuck segment: %0d cores on and %0d timeouts, expected 15 and 1", on_count, timeouts_seen
          ));

    // Retry of core 5 after its hold, switch now working
    for (int n = 0; n < 1000 && dstate[5] != S_OFF; n++) @(negedge clk);
    domain_force_wake(5);
    repeat (100) @(negedge clk);
    check(dstate[5] == S_ON, "stuck segment: core 5 not on after retry");
    drain();
  endtask

  // ===========================================================================
  // Switch-on timeouts retried at once
  // ===========================================================================
  // Enables drop and are granted again while other charges wait for release,
  // in the cycle they first read low and one cycle later
  task automatic quick_retry();
    traffic_defaults();
    timeout       = 5;
    ack_min       = 1;
    ack_max       = 9;
    timeouts_seen = 0;
    takeovers     = 0;
    retry_gap     = 0;
    random_traffic(4000, 60, 255, {8'd1, 8'd1, 8'd1, 8'd1});
    random_traffic(3000, 60, 0, {8'd0, 8'd0, 8'd0, 8'd0});
    retry_gap = 1;
    random_traffic(4000, 60, 40, {8'd4, 8'd6, 8'd5, 8'd3});
    random_traffic(3000, 60, 255, {8'd1, 8'd1, 8'd1, 8'd1});
    drain();
    check(timeouts_seen > 100 && takeovers > 10, $sformatf(
          "quick retry: %0d timeouts and %0d charges taken over, expected over 100 and 10",
          timeouts_seen,
          takeovers
          ));
    $display("quick retry: %0d timeouts, %0d charges taken over", timeouts_seen, takeovers);
    traffic_defaults();
    leak_check(24);
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================
  // A new cost applies once its kind has drained, so traffic drains first
  task automatic random_traffic(input int cycles, input int rate, input int budget_units,
                                input logic [N_KIND*COST_W-1:0] costs);
    int keep_on_min;
    int keep_on_max;
    if (costs != cost_cmd) begin
      keep_on_min = on_min;
      keep_on_max = on_max;
      drain();
      on_min = keep_on_min;
      on_max = keep_on_max;
    end
    budget_cmd = COST_W'(budget_units);
    cost_cmd   = costs;
    // Let the arbiter take the new costs before the first request
    repeat (3) @(posedge clk);
    wake_rate = rate;
    repeat (cycles / TRAFFIC_DIV) @(posedge clk);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    rng           = 32'h1234_5678;
    cycle         = 0;
    passed        = 0;
    failed        = 0;
    arb_on        = 1'b0;
    rst_n         = 1'b0;
    seen_zero     = '0;
    seen_one      = '0;
    grant_count   = 0;
    grant_log_n   = 0;
    budget_cmd    = '0;
    cost_cmd      = '0;
    seg_req       = '0;
    en_bits       = '0;
    ack_bits      = '0;
    grant_prev    = '0;
    budget_d1     = '0;
    budget_d2     = '0;
    timeouts_seen = 0;
    takeovers     = 0;
    for (int d = 0; d < N_DOM; d++) begin
      dstate[d]      = S_OFF;
      granted[d]     = 0;
      dtimer[d]      = 0;
      wait_cycles[d] = 0;
    end
    for (int x = 0; x < N_SLOT; x++) begin
      age[x]       = 0;
      delay[x]     = 0;
      off_age[x]   = 0;
      off_delay[x] = 0;
    end
    traffic_defaults();
    model_reset();
    clear_tree_inputs();
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Tree rules
    tree_directed();
    tree_directed_ret();
    tree_random(4000 / TRAFFIC_DIV);
    @(negedge clk);
    ack_bits = '0;
    tree_coverage();
    $display("tree rules done: %0d passed, %0d failed", passed, failed);

    // Arbiter, with every domain powered good so that any segment may be on
    clear_tree_inputs();
    st_pwr_good = '1;
    @(posedge clk);
    arb_on = 1'b1;
    arb_reset(3);

    wake_bound(4, 255, 4, 4);
    wake_bound(4, 16, 4, 4);
    wake_bound(10, 25, 6, 6);
    wake_bound(50, 20, 2, 2);
    wake_bound(0, 0, 3, 3);
    wake_bound(5, 5, 0, 0);
    wake_bound(3, 32, 7, 7);
    wake_bound(4, 16, 0, 6);
    wake_bound(10, 25, 2, 9);
    wake_bound(50, 20, 1, 5);
    wake_bound(3, 12, 0, 12);
    $display("wake bounds done: %0d passed, %0d failed", passed, failed);

    stuck_segment();
    $display("stuck segment done: %0d passed, %0d failed", passed, failed);

    traffic_defaults();
    random_traffic(4000, 20, 24, {8'd4, 8'd6, 8'd5, 8'd3});
    random_traffic(4000, 60, 255, {8'd4, 8'd6, 8'd5, 8'd3});
    random_traffic(4000, 40, 3, {8'd4, 8'd6, 8'd5, 8'd3});
    random_traffic(3000, 40, 0, {8'd0, 8'd0, 8'd0, 8'd0});
    ack_min = 0;
    ack_max = 20;
    random_traffic(4000, 40, 40, {8'd12, 8'd9, 8'd30, 8'd1});
    leak_check(3);
    $display("random traffic done: %0d passed, %0d failed", passed, failed);

    quick_retry();
    $display("quick retries done: %0d passed, %0d failed", passed, failed);

    // Budget moving under traffic
    traffic_defaults();
    budget_wander = 1'b1;
    random_traffic(6000, 40, 30, {8'd4, 8'd6, 8'd5, 8'd3});
    budget_wander = 1'b0;
    leak_check(20);

    // Costs moving under traffic: the model stays exact, the budget check is off
    traffic_defaults();
    cost_wander = 1'b1;
    indep_check = 1'b0;
    random_traffic(6000, 40, 30, {8'd4, 8'd6, 8'd5, 8'd3});
    cost_wander = 1'b0;
    indep_check = 1'b1;
    drain();
    leak_check(26);
    $display("configuration changes done: %0d passed, %0d failed", passed, failed);

    // Reset in mid-traffic, then requests in the first cycle after it
    traffic_defaults();
    random_traffic(1000, 80, 20, {8'd4, 8'd6, 8'd5, 8'd3});
    arb_reset(2);
    @(negedge clk);
    for (int d = 0; d < N_DOM; d++) domain_force_wake(d);
    random_traffic(3000, 80, 20, {8'd4, 8'd6, 8'd5, 8'd3});
    arb_reset(5);
    random_traffic(3000, 80, 20, {8'd4, 8'd6, 8'd5, 8'd3});
    drain();
    leak_check(0);
    $display("reset under traffic done: %0d passed, %0d failed", passed, failed);

    $display("grants made: %0d", grant_count);
    $display("RESULT tb_dep: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
